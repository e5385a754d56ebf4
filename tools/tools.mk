# Team tool commands for the root Makefile

# Tools that make lint, test, elab and mutants need
TEAM_TOOLS := poppy gatesyn

# Simulation (the runners call the simulator themselves); SIM=verilator
# runs the same tests under Verilator
SIM ?= poppy
TEST_RUNNER = python3 tools/run_tests.py
MUTANT_RUNNER = python3 tools/run_mutants.py

# Elaboration check of the shipped file list: refuses latches, combinational
# loops, undriven and multiply driven nets, asynchronous resets, falling edges,
# three-state drivers and logic that only some tools would build. Macro
# models are trusted and stay black boxes.
ELAB_RULES := --rules chip --portable --no-latches --no-async --rising-only --no-three-state \
  --clock clk --reset rst_n
elab_command = gatesyn lint --top $(1) $(ELAB_RULES) \
  $(foreach model,$(MACRO_MODELS),--ours $(model)) \
  $(foreach macro,$(MACRO_NAMES),--blackbox $(macro)) \
  -F $(2)

# Synthesis and the router run inside the layout flow: the synthesis tool
# reads the flow's variables, the router stands in for OpenROAD.
ORFS_VARS = DESIGN_CONFIG=$(abspath syn/config.mk) ABQ_FILELIST=$(abspath $(FILELIST)) \
  WORK_HOME=$(abspath $(BUILD)/flow) \
  NUM_CORES=$(NPROC) OPENROAD_EXE=$(shell command -v laypnr)
SYNTH_NETLIST = $(abspath $(BUILD)/flow)/abq_top.synth.v
synth_command = $(MAKE) -f tools/flow.mk $(ORFS_VARS) SYNTH_OUT=$(SYNTH_NETLIST) team-synth && \
  $(MAKE) -f tools/flow.mk $(ORFS_VARS) SYNTH_NETLIST_FILES=$(SYNTH_NETLIST) team-synth-report
pnr_command = $(MAKE) -f tools/flow.mk $(ORFS_VARS) SYNTH_NETLIST_FILES=$(SYNTH_NETLIST) $(1)

# Equivalence of a synthesized netlist against the RTL, from a job file
EQUIV = eqcheck --config

# Line and branch coverage: every test in Verilator with coverage on, then the
# merged points of the RTL, summarised by verilator_coverage
define coverage_command
	rm -rf $(BUILD)/coverage
	-ABQ_COVERAGE=1 python3 tools/run_tests.py --sim verilator --out $(BUILD)/coverage/test --jobs $(JOBS) $(if $(TESTS),--filter '$(TESTS)')
	verilator_coverage --write $(BUILD)/coverage/merged.dat $(BUILD)/coverage/test/*/coverage.dat
	verilator_coverage --annotate $(BUILD)/coverage/annotated --annotate-min 1 $(BUILD)/coverage/merged.dat | tee $(BUILD)/coverage/summary.txt
endef
