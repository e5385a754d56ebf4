# Frame sync progress: an acquisition decides (locks, or reports a miss and
# clears) after at most ceil(FRAMES / ACCUMULATE) scans, each after exactly
# ACCUMULATE frames, whatever the histogram, correlator and slot map do.
# Bounded to 24 cycles, enough for four scans at ACCUMULATE = 1. An
# unbounded abc pdr run had not converged after 10 minutes.
[options]
mode bmc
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
