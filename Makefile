# Build, lint and test entry points; tool commands live in tools/tools.mk

BUILD ?= build
TOP := abq_top
FILELIST := rtl/abq.f
FORMAL_DIR := formal
WAIVERS := rtl/lint/abq.vlt
NPROC := $(shell nproc)
JOBS ?= $(NPROC)
TESTS ?=
TEST_TIMEOUT ?= 600

OPEN_TOOLS := verilator slang python3 shuf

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

.PHONY: help lint test elab formal mutants clean synth pnr coverage check-filelist check-tools

help:
	@echo "make lint       Verilator -Wall and slang on $(FILELIST) (top $(TOP))"
	@echo "make test       every test of dv/*/tests.list (TESTS=pattern, JOBS=n, SIM=verilator)"
	@echo "make elab       elaboration check for latches, loops and drivers"
	@echo "make formal     every formal/*.sby"
	@echo "make mutants    the mutants of dv/mutants/mutants.tsv for the units in units.txt"
	@echo "make synth      synthesis and a timing report at both corners"
	@echo "make pnr        place and route to GDS"
	@echo "make coverage   line and branch coverage"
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
	$(TEST_RUNNER) --out $(BUILD)/test --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --sim $(SIM) $(if $(TESTS),--filter '$(TESTS)')

elab: check-filelist
	@mkdir -p $(BUILD)/elab
	$(call elab_command,$(TOP),$(FILELIST))

formal:
	@proofs="$(wildcard $(FORMAL_DIR)/*.sby)"; \
	test -n "$$proofs" || { echo "error: no proofs in $(FORMAL_DIR)/"; exit 1; }; \
	failed=0; \
	for proof in $$proofs; do \
	  name=$$(basename $$proof .sby); work=$(abspath $(BUILD)/formal)/$$name; \
	  rm -rf $$work; mkdir -p $$work; \
	  (cd $(FORMAL_DIR) && TMPDIR=/tmp sby -f --prefix $$work/run $$name.sby) > $$work/sby.log 2>&1; \
	  code=$$?; result=PASS; found=0; \
	  for status in $$work/run/status $$work/run_*/status; do \
	    test -f $$status || continue; found=1; \
	    read word rest < $$status; test "$$word" = PASS || result=$$word; \
	  done; \
	  test $$found = 1 || result=NO_STATUS; \
	  test $$code = 0 || test $$result != PASS || result=EXIT_$$code; \
	  echo "$$name: $$result (log $(BUILD)/formal/$$name/sby.log)"; \
	  test $$result = PASS || failed=1; \
	done; exit $$failed

mutants:
	$(MUTANT_RUNNER) --out $(BUILD)/mutants --jobs $(JOBS) --timeout $(TEST_TIMEOUT)

synth: check-filelist
	$(synth_command)

pnr: synth
	$(call pnr_command,finish)

coverage:
	$(coverage_command)

clean:
	rm -rf $(BUILD)/lint $(BUILD)/test $(BUILD)/elab $(BUILD)/formal $(BUILD)/mutants $(BUILD)/flow
