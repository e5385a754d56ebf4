# Synthesis hook: register polarity and a longer estimate beside the flow's synth_estimate.txt

# Every register stores the value of its source, never the complement, so the
# equivalence check can pair registers by their stored values.
set_design_rules -same_polarity

proc after_synthesis {} {
  report_estimate -path_count 4 > $::env(REPORTS_DIR)/synth_estimate_paths.txt
}
