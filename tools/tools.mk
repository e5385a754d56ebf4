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
FLOW_VARS = DESIGN_CONFIG=$(abspath syn/config.mk) \
  NUM_CORES=$(NPROC) OPENROAD_EXE=$(shell command -v laypnr) \
  SYNTH_GATESYN_TCL=$(abspath tools/synth_estimate.tcl)
ORFS_VARS = $(FLOW_VARS) ABQ_FILELIST=$(abspath $(FILELIST)) WORK_HOME=$(abspath $(BUILD)/flow)
SYNTH_NETLIST = $(abspath $(BUILD)/flow)/abq_top.synth.v
SYNTH_SDC = $(abspath syn/abq_synth.sdc)
synth_command = $(MAKE) -f tools/flow.mk $(ORFS_VARS) SDC_FILE=$(SYNTH_SDC) SYNTH_OUT=$(SYNTH_NETLIST) team-synth && \
  $(MAKE) -f tools/flow.mk $(ORFS_VARS) SDC_FILE=$(SYNTH_SDC) SYNTH_NETLIST_FILES=$(SYNTH_NETLIST) team-synth-report

# Layout unit by unit: each unit is synthesized and laid out as its own top
# in $(BUILD)/units, from the same config and the generic unit constraints.
# Synthesis reads a copy of rtl/ taken when it starts, which the equivalence
# check reads again later.
UNIT_WORK = $(abspath $(BUILD)/units)
unit_rtl = $(UNIT_WORK)/$(1).rtl
unit_vars = $(FLOW_VARS) ABQ_FILELIST=$(call unit_rtl,$(1))/$(notdir $(FILELIST)) \
  WORK_HOME=$(UNIT_WORK) DESIGN_NAME=$(1)
unit_netlist = $(UNIT_WORK)/$(1).synth.v
unit_dir = $(UNIT_WORK)/$(2)/asap7/$(1)/base
unit_synth_command = $(MAKE) -f tools/flow.mk $(call unit_vars,$(1)) SYNTH_OUT=$(call unit_netlist,$(1)) \
  SYNTH_GATESYN_STAGES=$(UNIT_WORK)/$(1).stages team-synth
unit_pnr_command = $(MAKE) -f tools/flow.mk $(call unit_vars,$(1)) \
  SYNTH_NETLIST_FILES=$(call unit_netlist,$(1)) finish

# Equivalence of a unit's routed netlist against its RTL, by run_equiv.py;
# only exit 0 of the checker passes. EQUIV_RESET=rst_n=0 names the reset,
# for units whose registers the checker can only pair after a reset.
# EQUIV_UNSET=chosen_after_reset lets the checker pick what unreset data
# registers hold once the reset ends, which the pass line then names.
EQUIV_BUDGET ?= 1800
EQUIV_RESET ?=
EQUIV_UNSET ?= fixed
EQUIV_THREADS ?= 2
EQUIV_LIBS = $(shell $(MAKE) -s -f tools/flow.mk $(FLOW_VARS) WORK_HOME=$(UNIT_WORK) print-WC_NLDM_LIB_FILES | sed -n 's/^WC_NLDM_LIB_FILES: //p')
equiv_unit_command = python3 tools/run_equiv.py --top $(1) \
  --netlist $(call unit_dir,$(1),results)/6_final.v --stages $(UNIT_WORK)/$(1).stages \
  $(addprefix --lib ,$(EQUIV_LIBS)) $(addprefix --blackbox ,$(MACRO_NAMES)) \
  $(addprefix --model ,$(wildcard $(call unit_rtl,$(1))/models/*.sv)) \
  $(if $(EQUIV_RESET),--reset $(EQUIV_RESET) --unset-registers $(EQUIV_UNSET)) \
  --budget $(EQUIV_BUDGET) --threads $(EQUIV_THREADS) --out $(UNIT_WORK)/equiv/$(1) \
  --filelist $(call unit_rtl,$(1))/$(notdir $(FILELIST))

# Gate-level test: the synthesized block in the top-level bench, with the
# kit's cell models in place of the RTL, started from X and without timing
# checks. The bench's own tests.list line is reused with the new file list.
GLS_TEST ?= top_smoke
GLS_TIMEOUT ?= 7200
GLS_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
define gls_command
	rm -rf $(BUILD)/gls
	mkdir -p $(BUILD)/gls
	test -f $(SYNTH_NETLIST) || { echo "error: $(SYNTH_NETLIST) is missing (make synth)"; exit 1; }
	printf '%s\n' -nospecify "-F $(abspath dv/gls/bench.f)" $(SYNTH_NETLIST) $(GLS_CELL_MODELS) \
	  > $(BUILD)/gls/gls.f
	awk '$$1 == "$(GLS_TEST)" { $$1 = "gls_" $$1; $$2 = "$(abspath $(BUILD)/gls/gls.f)"; print }' \
	  dv/top/tests.list > $(BUILD)/gls/tests.list
	test -s $(BUILD)/gls/tests.list || { echo "error: $(GLS_TEST) is not in dv/top/tests.list"; exit 1; }
	$(TEST_RUNNER) --out $(BUILD)/gls/test --jobs 1 --timeout $(GLS_TIMEOUT) $(BUILD)/gls/tests.list
endef

# Line and branch coverage: every test in Verilator with coverage on, then the
# merged points of the RTL, summarised by verilator_coverage
define coverage_command
	rm -rf $(BUILD)/coverage
	ABQ_COVERAGE=1 python3 tools/run_tests.py --sim verilator --out $(BUILD)/coverage/test --jobs $(COVERAGE_JOBS) --timeout $(COVERAGE_TIMEOUT) $(if $(TESTS),--filter '$(TESTS)')
	verilator_coverage --write $(BUILD)/coverage/merged.dat $(BUILD)/coverage/test/*/coverage.dat
	python3 tools/check_coverage.py $(BUILD)/coverage/merged.dat > $(BUILD)/coverage/summary.txt; \
	  status=$$?; cat $(BUILD)/coverage/summary.txt; exit $$status
endef
