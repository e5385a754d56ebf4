# Synthesis hook: a longer estimate beside the flow's synth_estimate.txt

proc after_synthesis {} {
  report_estimate -path_count 4 > $::env(REPORTS_DIR)/synth_estimate_paths.txt
}
