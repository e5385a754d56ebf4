# Decoy counters at 3-bit frame counts, 1-bit results, 6-bit frame numbers
# and a queue of four entries.
# count: the record side, entry queue and tap side. Records, frame starts,
# the run state and tap groups are free; frame numbers rise by one within a
# run, and tap marks follow the record side's frame starts and run ends in
# order. Every record of a data input is counted once, by class, in the frame
# of its frame starts, and a frame is handed on as whole exactly when the
# rules make it so; every tap group is counted once, in the frame that its
# tap mark closes. A bounded check of 16 cycles from reset.
# window: the judge alone, fed completed frames in the record side's order
# with free verdicts and releases. A result lies within the unbroken streak
# of whole frames it closed in, a window grows only by the frames that
# follow it, and qualified frames join a window only as the stretch that
# the last verdict names as good. A bounded check of 13 cycles from
# reset.
[tasks]
count
window

[options]
mode bmc
count: depth 16
window: depth 13

[engines]
abc bmc3

[script]
count: read_slang --top abq_decoy_formal abq_pkg.sv abq_decoy_pkg.sv abq_decoy_queue.sv abq_decoy_frame.sv abq_decoy_events.sv abq_decoy_formal.sv
window: read_slang --top abq_decoy_judge_formal abq_pkg.sv abq_decoy_pkg.sv abq_decoy_judge.sv abq_decoy_judge_formal.sv
count: prep -flatten -top abq_decoy_formal
window: prep -flatten -top abq_decoy_judge_formal

[files]
../rtl/pkg/abq_pkg.sv
../rtl/decoy/abq_decoy_pkg.sv
../rtl/decoy/abq_decoy_queue.sv
../rtl/decoy/abq_decoy_frame.sv
../rtl/decoy/abq_decoy_events.sv
../rtl/decoy/abq_decoy_judge.sv
abq_decoy_formal.sv
abq_decoy_judge_formal.sv
