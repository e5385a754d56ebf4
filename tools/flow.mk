# The layout flow, with the team's synthesis in place of the flow's own

include $(FLOW_HOME)/Makefile

# Synthesis from the flow's variables into SYNTH_OUT; later steps read it
# back through SYNTH_NETLIST_FILES.
.PHONY: team-synth team-synth-report
team-synth:
	rm -rf $(RESULTS_DIR) $(REPORTS_DIR) $(LOG_DIR) $(OBJECTS_DIR)
	mkdir -p $(RESULTS_DIR) $(REPORTS_DIR) $(LOG_DIR) $(dir $(SYNTH_OUT))
	gatesyn --orfs -o $(SYNTH_OUT) > $(LOG_DIR)/1_gatesyn.log 2>&1 || \
	  { tail -n 30 $(LOG_DIR)/1_gatesyn.log; exit 1; }
	@grep -h " cells$$" $(REPORTS_DIR)/synth_stat.txt | head -n 1
	@grep -h "^Path from" $(REPORTS_DIR)/synth_estimate.txt | head -n 5
	@test -s $(REPORTS_DIR)/synth_estimate_paths.txt || \
	  { echo "error: synth_estimate_paths.txt is missing or empty"; exit 1; }

# Static timing of that netlist at both corners, by the router, then every
# endpoint that misses the register margin at the slow corner. The router's
# check_setup writes nothing when every port has both delays and every
# register and endpoint is timed, so any line in its report fails the target,
# and so does a missing report.
SYNTH_TIMING_TCL ?= $(ABQ_ROOT)/syn/synth_timing.tcl
.PHONY: team-synth-timing do-team-synth-timing
team-synth-report: synth-report
	$(UNSET_AND_MAKE) do-team-synth-timing
	@echo "Reports in $(REPORTS_DIR)"
	@grep -h "^tns \|^wns \|^worst slack " $(REPORTS_DIR)/1_Post_synthesis.rpt
	@cat $(REPORTS_DIR)/synth_timing_summary.txt
	@echo "worst endpoints (synth_timing_ends.txt):"
	@sed -n 2,6p $(REPORTS_DIR)/synth_timing_ends.txt
	@test -f $(REPORTS_DIR)/synth_timing_constraints.txt || \
	  { echo "error: synth_timing_constraints.txt is missing"; exit 1; }
	@! test -s $(REPORTS_DIR)/synth_timing_constraints.txt || \
	  { echo "error: constraint gaps (synth_timing_constraints.txt):"; \
	    grep -v "^  " $(REPORTS_DIR)/synth_timing_constraints.txt; exit 1; }
	@echo "constraints: no gap (synth_timing_constraints.txt is empty)"

team-synth-timing:
	$(UNSET_AND_MAKE) do-team-synth-timing

do-team-synth-timing:
	rm -f $(REPORTS_DIR)/synth_timing_*.txt
	$(OPENROAD_CMD) $(SYNTH_TIMING_TCL) > $(LOG_DIR)/1_3_synth_timing.log 2>&1 || \
	  { tail -n 20 $(LOG_DIR)/1_3_synth_timing.log; exit 1; }
