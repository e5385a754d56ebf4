# Build, lint and test entry points; tool commands live in tools/tools.mk

BUILD ?= build
TOP := abq_top
FILELIST := rtl/abq.f
FORMAL_DIR := formal
WAIVERS := rtl/lint/abq.vlt
NPROC := $(shell nproc)
JOBS ?= $(NPROC)
# Workers of each runner, for CI, which runs the targets side by side
TEST_JOBS ?= $(JOBS)
COVERAGE_JOBS ?= $(JOBS)
MUTANT_JOBS ?= $(JOBS)
TESTS ?=
TEST_TIMEOUT ?= 600
# Verilator runs the longest top-level tests at a few thousand cycles a
# second beside the other CI targets, so coverage gets more time per test
COVERAGE_TIMEOUT ?= 1800

OPEN_TOOLS := verilator verilator_coverage slang python3 shuf sby yosys

# Casts in the parameterised wrappers are the identity for some parameter
# values, so slang's useless-cast warning is off.
SLANG_FLAGS := -Wextra -Wno-useless-cast

include tools/tools.mk

# Files of the shipped build, as the file list names them (relative to its folder)
LISTED := $(if $(wildcard $(FILELIST)),$(addprefix $(dir $(FILELIST)),$(shell sed -e 's@//.*@@' -e 's@#.*@@' $(FILELIST) | grep -v '^[[:space:]]*[-+]')))

# Macro models stand in for the layout's macros; they are not part of the build
MACRO_MODELS := $(foreach model,$(sort $(wildcard rtl/models/*.sv)),\
  $(if $(filter $(abspath $(model)),$(abspath $(LISTED))),,$(model)))
MACRO_NAMES := $(basename $(notdir $(MACRO_MODELS)))

.PHONY: help lint test elab formal mutants clean synth pnr pnr-unit equiv equiv-unit gls coverage \
  driver-sequence inl check-filelist check-tools

help:
	@echo "make lint       Verilator -Wall and slang on $(FILELIST) (top $(TOP))"
	@echo "make test       every test of dv/*/tests.list (TESTS=pattern, JOBS=n, SIM=verilator)"
	@echo "make elab       elaboration check for latches, loops and drivers"
	@echo "make formal     every formal/*.sby"
	@echo "make mutants    the mutants of dv/mutants/mutants.tsv for the units in units.txt"
	@echo "make synth      synthesis and a timing report at both corners"
	@echo "make pnr        each unit of PNR_UNITS synthesized, laid out and checked on its own"
	@echo "make equiv      each laid-out unit of EQUIV_UNITS proved equal to its RTL"
	@echo "make gls        $(GLS_TEST) on the synthesized block (after make synth)"
	@echo "make coverage   line and branch coverage"
	@echo "make driver-sequence  the driver sequence with 2^20 calibration hits, and 10 ms of tracking (outside CI)"
	@echo "make inl        |INL| and RMS of 2^20-hit tables on INL_LINES lines, RTL tables on 100 (outside CI)"
	@echo "make clean      remove the outputs of these targets"
	@echo "Outputs go to $(BUILD)/; tools/README.rst says which tool runs each step."

check-filelist:
	@test -f $(FILELIST) || { echo "error: $(FILELIST) is missing"; exit 1; }
	@missing=0; for file in $(LISTED); do \
	  test -f $$file || { echo "error: $(FILELIST) names a missing file: $$file"; missing=1; }; \
	done; exit $$missing

check-tools:
	@missing=0; for tool in $(OPEN_TOOLS) $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH"; missing=1; }; \
	done; exit $$missing

lint: check-filelist
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall --top-module $(TOP) -Mdir $(BUILD)/lint/verilator \
	  $(WAIVERS) $(addprefix -v ,$(MACRO_MODELS)) -F $(FILELIST)
	slang --top $(TOP) $(SLANG_FLAGS) -Werror --error-limit 0 -q \
	  $(addprefix -v ,$(MACRO_MODELS)) -F $(FILELIST)

test:
	$(TEST_RUNNER) --out $(BUILD)/test --jobs $(TEST_JOBS) --timeout $(TEST_TIMEOUT) \
	  --sim $(SIM) $(if $(TESTS),--filter '$(TESTS)')

elab: check-filelist
	@mkdir -p $(BUILD)/elab
	$(call elab_command,$(TOP),$(FILELIST))

PROOFS ?= $(wildcard $(FORMAL_DIR)/*.sby)

# Every task of every proof runs side by side. Each task writes its exit code
# and CPU time (the shell's times, solvers included) beside its log, and a
# task that wrote no exit code, or no status, fails. A proof without tasks
# runs as the one task "main". A task still running after FORMAL_TIMEOUT
# seconds is killed with its solvers and fails.
FORMAL_TIMEOUT ?= 3600

formal:
	@proofs="$(PROOFS)"; \
	test -n "$$proofs" || { echo "error: no proofs in $(FORMAL_DIR)/"; exit 1; }; \
	for proof in $$proofs; do \
	  name=$$(basename $$proof .sby); work=$(abspath $(BUILD)/formal)/$$name; \
	  rm -rf $$work; mkdir -p $$work; \
	  tasks=$$(cd $(FORMAL_DIR) && sby --dumptasks $$name.sby) && echo $${tasks:-main} > $$work/tasks; \
	  for task in $$(cat $$work/tasks 2> /dev/null); do \
	    chosen=$$task; test $$task != main || chosen=; \
	    ( (cd $(FORMAL_DIR) && TMPDIR=/tmp timeout -s KILL $(FORMAL_TIMEOUT) sby -f -d $$work/run_$$task $$name.sby $$chosen) \
	      > $$work/run_$$task.log 2>&1; echo $$? > $$work/run_$$task.exit; times > $$work/run_$$task.cpu ) & \
	  done; \
	done; wait; \
	failed=0; \
	for proof in $$proofs; do \
	  name=$$(basename $$proof .sby); work=$(abspath $(BUILD)/formal)/$$name; \
	  result=PASS; test -s $$work/tasks || result=NO_TASKS; \
	  for task in $$(cat $$work/tasks 2> /dev/null); do \
	    code=$$(cat $$work/run_$$task.exit 2> /dev/null || echo none); word=NO_STATUS; \
	    test -f $$work/run_$$task/status && read word rest < $$work/run_$$task/status; \
	    if test "$$word" != PASS; then result=$$word; \
	    elif test "$$code" != 0; then result=EXIT_$$code; fi; \
	  done; \
	  cpu=$$(awk 'FNR == 2 { for (i = 1; i <= 2; i++) { split($$i, part, "m"); total += part[1] * 60 + part[2] } } \
	    END { printf "%.0f", total }' $$work/run_*.cpu 2> /dev/null); \
	  echo "$$name: $$result, $${cpu:-no} CPU seconds (logs in $(BUILD)/formal/$$name)"; \
	  test $$result = PASS || failed=1; \
	done; exit $$failed

mutants:
	$(MUTANT_RUNNER) --out $(BUILD)/mutants --jobs $(MUTANT_JOBS) --timeout $(TEST_TIMEOUT)

synth: check-filelist
	$(synth_command)

# Layout is taken unit by unit, smallest first, since the whole block is far
# past what the flow lays out in one piece.
PNR_UNITS ?= abq_timebase abq_tdc_fe abq_csr abq_decoy abq_slot_map abq_dma abq_servo abq_stats abq_gate_gen \
  abq_sift abq_frame_sync abq_merge abq_pilot_acq abq_tdc_cal
EQUIV_UNITS ?= $(PNR_UNITS)

pnr: check-filelist
	@mkdir -p $(BUILD)/units
	@failed=0; for unit in $(PNR_UNITS); do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || failed=1; \
	  echo "$$unit: $$(( $$(date +%s) - start )) s"; \
	done; exit $$failed

pnr-unit:
	@test -n "$(UNIT)" || { echo "error: UNIT is not set"; exit 1; }
	@mkdir -p $(BUILD)/units
	rm -rf $(call unit_rtl,$(UNIT))
	cp -r $(dir $(FILELIST)) $(call unit_rtl,$(UNIT))
	{ git rev-parse HEAD; git status --short $(dir $(FILELIST)); } > $(call unit_rtl,$(UNIT)).commit
	$(call unit_synth_command,$(UNIT)) > $(BUILD)/units/$(UNIT).synth.log 2>&1 || \
	  { tail -n 20 $(BUILD)/units/$(UNIT).synth.log; exit 1; }
	@grep -h " cells$$" $(call unit_dir,$(UNIT),reports)/synth_stat.txt | head -n 1 | sed 's/^/$(UNIT) synthesis: /'
	$(call unit_pnr_command,$(UNIT)) > $(BUILD)/units/$(UNIT).pnr.log 2>&1 || \
	  { tail -n 20 $(BUILD)/units/$(UNIT).pnr.log; exit 1; }
	python3 syn/check_layout.py --name $(UNIT) $(call unit_dir,$(UNIT),reports) $(call unit_dir,$(UNIT),logs)

equiv:
	@failed=0; for unit in $(EQUIV_UNITS); do \
	  $(MAKE) --no-print-directory equiv-unit UNIT=$$unit || failed=1; \
	done; exit $$failed

equiv-unit:
	@test -n "$(UNIT)" || { echo "error: UNIT is not set"; exit 1; }
	$(call equiv_unit_command,$(UNIT))

gls:
	$(gls_command)

coverage:
	$(coverage_command)

# The calibration alone needs 2^20 pilot edges, about 107 ms of simulated time.
# The four earlier runs of dv/top/long.list took 788 s, 179 s, 330 s and
# 272 s here, four at a time; the three second-pilot runs took 4,053 s,
# 393 s and 82 s, three at a time beside other work.
driver-sequence:
	$(TEST_RUNNER) --out $(BUILD)/driver-sequence --jobs 1 --timeout 14400 --sim $(SIM) \
	  dv/top/long.list

# The INL figure is a rate over delay lines. The model measures it on many
# lines, and ten unit-bench runs of ten lines each show that the RTL builds
# the model's tables bit for bit. It took 134 s here beside other work. It
# fails while the figure is missed on any line.
INL_LINES ?= 100000
INL_SEED ?= 1

inl:
	$(TEST_RUNNER) --out $(BUILD)/inl --jobs $(TEST_JOBS) --timeout $(TEST_TIMEOUT) --sim $(SIM) \
	  dv/tdc/inl.list
	python3 dv/model/inl.py --lines $(INL_LINES) --seed $(INL_SEED) > $(BUILD)/inl/rate.log; \
	  status=$$?; cat $(BUILD)/inl/rate.log; exit $$status

clean:
	rm -rf $(BUILD)/lint $(BUILD)/test $(BUILD)/elab $(BUILD)/formal $(BUILD)/mutants $(BUILD)/flow \
	  $(BUILD)/units $(BUILD)/gls $(BUILD)/inl
