`verilator_config
// Coverage counts the RTL only: benches, bound checkers and macro models are left out
coverage_off -file "*tb_*"
coverage_off -file "*servo_expect_pkg*"
coverage_off -file "*/chk/*"
coverage_off -file "*/models/*"
// The simulator's own library and the bench's cover modules are not RTL; the
// covergroups of dv/cover still count, as cover points. Benches reach the
// cover modules through their own folder (dv/dma/../cover), hence the pattern.
coverage_off -file "*verilated_std.sv"
coverage_off -file "*/cover/abq_*_cover.sv"

// Default arms of state machines whose state is reset, is only ever given
// named values and has an arm for each of them: no stimulus reaches these
coverage_off -file "*/rtl/acq/abq_acq_control.sv" -lines 274
coverage_off -file "*/rtl/fsync/abq_fsync_corr.sv" -lines 152
coverage_off -file "*/rtl/fsync/abq_fsync_ctrl.sv" -lines 229
coverage_off -file "*/rtl/servo/abq_recip.sv" -lines 139

// Records are pushed only while accumulating, so at the freeze the queue
// has taken nothing yet this cycle, the test always passes and the second
// slot is never used
coverage_off -file "*/rtl/fsync/abq_fsync_hist.sv" -lines 90-93

// SIGNED is a parameter, so each instance takes one arm of these selects
// for good and neither arm counts as a branch taken
coverage_off -file "*/rtl/servo/abq_servo_sat.sv" -lines 19-21
