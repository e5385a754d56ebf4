# Setup slack of the synthesized netlist at the slow corner, one path per endpoint,
# and the constraint gaps

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

set reports $::env(REPORTS_DIR)
set corner WC
set period [get_property [lindex [all_clocks] 0] period]

# The synthesis constraints hold back the register margin (15% of the
# period) as setup uncertainty, so every endpoint under 0 ps misses it.
set margin 0

set ends [find_timing_paths -path_delay max -scenes $corner -slack_max $margin \
  -group_path_count 100000000 -endpoint_path_count 1 -sort_by_slack]

# Endpoint table
set internal_count 0
set port_count 0
set table [open $reports/synth_timing_ends.txt w]
puts $table [format "%10s  %-8s  %s" slack kind "startpoint -> endpoint"]
foreach end $ends {
  set start_name [get_full_name [get_property $end startpoint]]
  set end_name [get_full_name [get_property $end endpoint]]
  set slack [get_property $end slack]

  # Top-level ports are the only pins without an instance part
  if {[string first / $start_name] < 0 || [string first / $end_name] < 0} {
    set kind port
    incr port_count
  } else {
    set kind register
    incr internal_count
  }
  puts $table [format "%10.1f  %-8s  %s -> %s" $slack $kind $start_name $end_name]
}
close $table

# Full paths of the worst endpoints
report_checks -path_delay max -scenes $corner -slack_max $margin \
  -group_path_count 50 -endpoint_path_count 1 -sort_by_slack \
  -fields {slew cap fanout} -digits 1 > $reports/synth_timing_paths.txt

set summary [open $reports/synth_timing_summary.txt w]
puts $summary [format "corner %s, period %.0f ps, 15%% margin held back as uncertainty" $corner $period]
puts $summary "register endpoints under 0 ps: $internal_count"
puts $summary "port endpoints under 0 ps: $port_count"
puts $summary "endpoints listed: [llength $ends]"
close $summary

# Constraint gaps, every check (ports without both delays, unclocked registers,
# untimed endpoints, loops), each warning with its list. Empty means none.
check_setup -verbose > $reports/synth_timing_constraints.txt
