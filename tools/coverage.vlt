`verilator_config
// Coverage counts the RTL only: benches, bound checkers and macro models are left out
coverage_off -file "*tb_*"
coverage_off -file "*servo_expect_pkg*"
coverage_off -file "*/chk/*"
coverage_off -file "*/models/*"
