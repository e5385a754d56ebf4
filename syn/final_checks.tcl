# Slack at both corners and nets without wires, for check_layout.py

set checks [open $::env(REPORTS_DIR)/6_checks.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      puts $checks "$check $corner none"
    } else {
      puts $checks [format "%s %s %.2f" $check $corner [get_property [lindex $ends 0] slack]]
    }
  }
}

# Signal nets with two or more pins must have wires
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $checks "signal_nets $signal_nets"
puts $checks "unrouted_nets $unrouted_nets"
close $checks
