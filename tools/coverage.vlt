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


// Unreachable code in the RTL is left out there, by coverage_off and
// coverage_on metacomments with the reason above each
