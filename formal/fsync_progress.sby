# Frame sync progress: an acquisition decides (locks, or reports a miss and
# clears) after at most ceil(FRAMES / ACCUMULATE) scans, each after exactly
# ACCUMULATE frames, whatever the histogram, correlator and slot map do. The
# scan ends when the harness says so, so it may span any number of frame
# starts, and no clear, miss or lock comes before it ends.
#
# prove is k-induction of depth 4 at full size (FRAMES and ACCUMULATE up to
# 255), so the result is unbounded. The harness states the invariants that
# tie its own frame counts to the control's state, frame counts and clear,
# and every one of them is proved along with the bound.
# cover is a bounded search of 24 cycles that reaches the longest case at
# FRAMES = 3 and ACCUMULATE = 1 (three scans and then the miss, at step 19),
# and a pass and a miss of a scan during which frame start FRAMES came (both
# at step 9).
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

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
