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

# Static timing of that netlist at both corners, by the router
team-synth-report: synth-report
	@echo "Reports in $(REPORTS_DIR)"
	@grep -h "^tns \|^wns \|^worst slack " $(REPORTS_DIR)/1_Post_synthesis.rpt
