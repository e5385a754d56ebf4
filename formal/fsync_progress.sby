# Frame sync progress: an acquisition decides (locks, or reports a miss and
# clears) after at most ceil(FRAMES / ACCUMULATE) scans, each after exactly
# ACCUMULATE frames, whatever the histogram, correlator and slot map do.
#
# The proof is bounded, at FRAMES and ACCUMULATE of 3 or less. Every state
# of the control waits only on free inputs, so a trace that breaks the
# bound has a shorter one that leaves each state at once and has frame
# starts only while accumulating (a frame start elsewhere only brings the
# miss nearer). That trace scans every ACCUMULATE + 4 cycles after a reset
# cycle, one idle cycle and two clear cycles. Its first excess scan comes
# by cycle 20 (FRAMES = 3, ACCUMULATE = 1, the fourth scan), so depth 24
# covers the bound at this size. The cover task reaches that case, three
# scans and the miss, within the same depth.
[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang --top abq_fsync_formal abq_pkg.sv abq_fsync_pkg.sv abq_fsync_ctrl.sv abq_fsync_formal.sv
prep -top abq_fsync_formal

[files]
../rtl/pkg/abq_pkg.sv
../rtl/fsync/abq_fsync_pkg.sv
../rtl/fsync/abq_fsync_ctrl.sv
abq_fsync_formal.sv
