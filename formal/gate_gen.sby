# Gate walker and output stage of one input at full width: no input takes three
# gates for one cycle, no gate identity (a gate's place in the walker's
# sequence) is emitted twice or out of order, no handled gate is counted
# twice, and a gate is skipped only at or after a switch. The shared table,
# places, steps, the seen set, count, hits and the stop are free inputs every
# cycle, so the epoch and settings may change arbitrarily; only the gap
# floor and a start outside handling are assumed, as the unit guarantees.
# k-induction of depth 6 with the harness lemmas on the waiting identities.
# Identities are 12 bits and kept below 2^11, which bounds no run because the
# property compares identities only within the pipeline's four cycles.
# Left out: the shared precompute and the start estimate (their values are
# free here), the counters and the control of the top, which the unit
# testbench checks against its reference model.
[options]
mode prove
depth 6

[engines]
smtbmc --syn bitwuzla

[script]
read_slang --top abq_gate_gen_formal abq_pkg.sv abq_gate_walker.sv abq_gate_out.sv abq_gate_gen_formal.sv
prep -top abq_gate_gen_formal

[files]
../rtl/pkg/abq_pkg.sv
../rtl/gate/abq_gate_walker.sv
../rtl/gate/abq_gate_out.sv
abq_gate_gen_formal.sv
