# Merge proofs at three inputs, two lanes and 8-entry FIFOs (see the harness).
# structure, order, tag and loss are proofs by k-induction of depth 2. Each
# asserts one layer of the harness and assumes the layers below it, so all
# four must pass.
# Times are cut to 36 bits on a 512 u grid and the capture count stays below
# 2^22, so the results cover the first 2^22 cycles (about 11 ms) after reset.
# Left out by that cut: the wrap of the 48-bit coarse count and of the 60-bit
# time, and times in flight 2^34 u or more apart, which only simulation
# covers. The harness also never loads the time base, never holds ready low
# two cycles running and resets only at start-up.
# cover is a bounded search of 20 cycles that shows full and overflowing
# FIFOs, both lanes fed from one FIFO and a long wait are reachable.
[tasks]
structure order tag loss: inductive
cover

[options]
inductive: mode prove
inductive: depth 2
cover: mode cover
cover: depth 20

[engines]
inductive: smtbmc --syn bitwuzla
cover: smtbmc yices

[script]
structure: read_slang -G TIME_W=36 -G CAPTURE_W=22 -G GRAIN=9 -G PROVE=5'b00001 -G TRUST=5'b00000 --top abq_merge_formal abq_pkg.sv abq_timed_event_if.sv abq_lane_if.sv abq_merge_ctl_if.sv abq_merge_queue.sv abq_merge_order.sv abq_merge_select.sv abq_merge.sv abq_merge_formal.sv
order: read_slang -G TIME_W=36 -G CAPTURE_W=22 -G GRAIN=9 -G PROVE=5'b00010 -G TRUST=5'b00001 --top abq_merge_formal abq_pkg.sv abq_timed_event_if.sv abq_lane_if.sv abq_merge_ctl_if.sv abq_merge_queue.sv abq_merge_order.sv abq_merge_select.sv abq_merge.sv abq_merge_formal.sv
tag: read_slang -G TIME_W=36 -G CAPTURE_W=22 -G GRAIN=9 -G PROVE=5'b00100 -G TRUST=5'b00011 --top abq_merge_formal abq_pkg.sv abq_timed_event_if.sv abq_lane_if.sv abq_merge_ctl_if.sv abq_merge_queue.sv abq_merge_order.sv abq_merge_select.sv abq_merge.sv abq_merge_formal.sv
loss: read_slang -G TIME_W=36 -G CAPTURE_W=22 -G GRAIN=9 -G PROVE=5'b01000 -G TRUST=5'b00111 --top abq_merge_formal abq_pkg.sv abq_timed_event_if.sv abq_lane_if.sv abq_merge_ctl_if.sv abq_merge_queue.sv abq_merge_order.sv abq_merge_select.sv abq_merge.sv abq_merge_formal.sv
cover: read_slang -G TIME_W=36 -G CAPTURE_W=22 -G GRAIN=9 -G PROVE=5'b10000 -G TRUST=5'b00000 --top abq_merge_formal abq_pkg.sv abq_timed_event_if.sv abq_lane_if.sv abq_merge_ctl_if.sv abq_merge_queue.sv abq_merge_order.sv abq_merge_select.sv abq_merge.sv abq_merge_formal.sv
prep -top abq_merge_formal

[files]
../rtl/pkg/abq_pkg.sv
../rtl/if/abq_timed_event_if.sv
../rtl/if/abq_lane_if.sv
../rtl/if/abq_merge_ctl_if.sv
../rtl/merge/abq_merge_queue.sv
../rtl/merge/abq_merge_order.sv
../rtl/merge/abq_merge_select.sv
../rtl/merge/abq_merge.sv
abq_merge_formal.sv
