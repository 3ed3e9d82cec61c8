# Hillsboro-MBIST build and checks

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := ci

TOP := hb_top
BUILDS := small large large8
SYNTH_BUILDS := small large

BUILD_DIR := build
LINT_DIR := $(BUILD_DIR)/lint
ELAB_DIR := $(BUILD_DIR)/elab
SYNTH_DIR := $(BUILD_DIR)/synth
FORMAL_DIR := $(BUILD_DIR)/formal

# Process kit, slow corner
PDK_ROOT ?= /opt/pdk
STDCELL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SLOW_LIB := $(STDCELL_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
LEF_FILES := $(STDCELL_DIR)/lef/sg13g2_tech.lef $(STDCELL_DIR)/lef/sg13g2_stdcell.lef
DONT_USE_CELLS := sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2
SDC := syn/hb_top.sdc

# Bound checkers are linted with the RTL
SVA_FILES := $(sort $(wildcard dv/sva/*.sv))

# Generated memory tables are left as the generator writes them
FORMAT_FILES := $(sort $(filter-out rtl/cfg/%,$(shell find rtl dv/sva -name '*.v' -o -name '*.sv' -o -name '*.vh' 2>/dev/null)))

include tools/tools.mk

# Units that hb_top does not instantiate yet are linted and elaborated as tops of their own
UNIT_TOPS :=

VERILATOR_BASE := --lint-only -Wall +1364-2005ext+v rtl/lint/hb_verilator.vlt
VERILATOR_FLAGS := $(VERILATOR_BASE) --top-module $(TOP)
SLANG_FLAGS := --top $(TOP) $(addprefix --top ,$(UNIT_TOPS)) -Wextra -Wunused -Werror --error-limit 0 -q -f rtl/lint/hb_slang.f \
  --map-keyword-version '1364-2005+$(CURDIR)/rtl/.../*.v,$(CURDIR)/rtl/.../*.vh'

.PHONY: ci lint test elab synth formal coverage mutants format format-check check-tools versions \
  clean \
  $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix synth-,$(SYNTH_BUILDS))

# Continuous integration
ci:
	@status=0; \
	for step in lint test elab coverage; do \
	  $(MAKE) --no-print-directory $$step || { echo "ci: $$step failed"; status=1; }; \
	done; \
	exit $$status

# Lint
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p $(LINT_DIR)
	@echo "lint $*: Verilator -Wall and slang on rtl/$*.f with $(words $(SVA_FILES)) checker files from dv/sva"
	@status=0; \
	verilator $(VERILATOR_FLAGS) -f rtl/$*.f $(SVA_FILES) > $(LINT_DIR)/$*.verilator.log 2>&1 \
	  || { cat $(LINT_DIR)/$*.verilator.log; echo "lint $*: Verilator failed"; status=1; }; \
	for unit in $(UNIT_TOPS); do \
	  verilator $(VERILATOR_BASE) --top-module $$unit -f rtl/$*.f $(SVA_FILES) \
	    > $(LINT_DIR)/$*.$$unit.verilator.log 2>&1 \
	    || { cat $(LINT_DIR)/$*.$$unit.verilator.log; echo "lint $*: Verilator failed on $$unit"; status=1; }; \
	done; \
	slang $(SLANG_FLAGS) -f rtl/$*.f $(SVA_FILES) > $(LINT_DIR)/$*.slang.log 2>&1 \
	  || { cat $(LINT_DIR)/$*.slang.log; echo "lint $*: slang failed"; status=1; }; \
	if [ $$status -eq 0 ]; then echo "lint $*: clean"; fi; \
	exit $$status

# Tests
test:
	@test -f dv/run_tests.py || { echo "test: dv/run_tests.py is missing"; exit 1; }
	SIM_VERILATE="$(SIM_VERILATE)" SIM_RUN="$(SIM_RUN)" SIM_RUN_RANDOM_INIT="$(SIM_RUN_RANDOM_INIT)" python3 dv/run_tests.py $(TEST_ARGS)

# Elaboration by the synthesis tool
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(ELAB_DIR)
	@echo "elab $*: looking for latches, combinational loops, undriven and multiply driven nets"
	@$(call elab_build,$*)
	@$(foreach unit,$(UNIT_TOPS),$(call elab_unit,$*,$(unit));)
	@echo "elab $*: none found"

# Synthesis at 80 MHz, slow corner
synth: $(addprefix synth-,$(SYNTH_BUILDS))

$(addprefix synth-,$(SYNTH_BUILDS)): synth-%:
	@rm -rf $(SYNTH_DIR)/$*
	@mkdir -p $(SYNTH_DIR)/$*
	@echo "synth $*: rtl/$*.f with $(SDC)"
	@start=$$(date +%s); \
	$(call synth_build,$*); \
	for report in summary results setup_clk setup_tck setup_pclk; do \
	  test -s $(SYNTH_DIR)/$*/$$report.txt || { echo "synth $*: $$report.txt is missing"; exit 1; }; \
	done; \
	sed 's/^/synth $*: /' $(SYNTH_DIR)/$*/summary.txt; \
	echo "synth $*: $$(( $$(date +%s) - start )) s, reports in $(SYNTH_DIR)/$*"

# Formal proofs of unit properties, one SymbiYosys task each, run in parallel. A task is
# named by its job and task (fv_fuse.large) and its job file is found under dv/unit.
FORMAL_TASKS := fv_fuse.small fv_fuse.large fv_fuse.large_counts fv_rchain.small fv_rchain.large \
  fv_log.tiny fv_xing.steady fv_xing.resets fv_xing.hold fv_sched.small fv_safe.tiny \
  fv_port.direct fv_port.staged
FORMAL_PARALLEL ?= 8
FORMAL_TIMEOUT ?= 900

.PHONY: $(addprefix formal-,$(FORMAL_TASKS))

formal:
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k -j $(FORMAL_PARALLEL) $(addprefix formal-,$(FORMAL_TASKS)) \
	  || status=1; \
	echo "formal: every task ended after $$(( $$(date +%s) - start )) s"; \
	exit $$status

# Passes only on a proof. A failed, undecided or timed-out task prints its log's tail.
$(addprefix formal-,$(FORMAL_TASKS)): formal-%:
	@name=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); \
	job=$$(find dv/unit -name "$$name.sby" | head -n 1); \
	test -n "$$job" || { echo "formal $$name $$task: failed, no job file $$name.sby"; exit 1; }; \
	grep -qx "$$task" $$job || { echo "formal $$name $$task: failed, no such task in $$job"; exit 1; }; \
	mode=$$(sed -n -e 's/^mode *//p' -e "s/^$$task: *mode *//p" $$job | tail -n 1); \
	depth=$$(sed -n -e 's/^depth *//p' -e "s/^$$task: *depth *//p" $$job | tail -n 1); \
	mkdir -p $(FORMAL_DIR); log=$(CURDIR)/$(FORMAL_DIR)/$$name.$$task.log; \
	start=$$(date +%s); rc=0; \
	(cd $$(dirname $$job) && timeout $(FORMAL_TIMEOUT) \
	  sby -f $$name.sby -d $(CURDIR)/$(FORMAL_DIR)/$${name}_$$task $$task) > $$log 2>&1 || rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	result=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' $$log | tail -n 1); \
	if [ "$$mode" = bmc ]; then bound="bounded, depth $${depth:-20}"; else bound=unbounded; fi; \
	if [ $$rc -eq 0 ] && [ "$$result" = PASS ]; then \
	  echo "formal $$name $$task: proved ($$bound, $$seconds s)"; \
	else \
	  tail -n 20 $$log; \
	  if [ $$rc -eq 124 ]; then why="timed out after $(FORMAL_TIMEOUT) s"; \
	  else why="$${result:-no result}"; fi; \
	  echo "formal $$name $$task: failed ($$bound, $$why, $$seconds s)"; exit 1; \
	fi

# Line, branch and cover property coverage of a chosen test set, by Verilator
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_TESTS := dv/coverage/tests.txt
COVERAGE_JOBS ?= $(shell nproc)

coverage:
	@rm -rf $(BUILD_DIR)/tb/coverage/run $(COVERAGE_DIR)
	@mkdir -p $(COVERAGE_DIR)
	python3 dv/run_tests.py --coverage $(COVERAGE_TESTS) -j $(COVERAGE_JOBS) $(TEST_ARGS)
	python3 dv/coverage/report.py --runs $(BUILD_DIR)/tb/coverage/run --out $(COVERAGE_DIR) \
	  --exclusions dv/coverage/exclusions.txt --target 90

# Deliberate one-line faults of dv/mutants.txt, each on a copy of the tree
MUTANT_JOBS ?= $(shell nproc)

mutants:
	SIM_VERILATE="$(SIM_VERILATE)" SIM_RUN="$(SIM_RUN)" SIM_RUN_RANDOM_INIT="$(SIM_RUN_RANDOM_INIT)" \
	  python3 dv/mutants.py -j $(MUTANT_JOBS) $(MUTANT_ARGS)

# Formatting
format:
	verible-verilog-format --inplace $(FORMAT_FILES)

# Verible takes several files only with --inplace, and --verify keeps them unchanged
format-check:
	verible-verilog-format --verify --inplace $(FORMAT_FILES)

# Tools
check-tools:
	@for tool in $(CI_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "check-tools: $$tool is not installed"; exit 1; }; \
	done

versions:
	@$(TOOL_VERSIONS)
	@verilator --version
	@slang --version
	@verible-verilog-format --version

clean:
	rm -rf $(BUILD_DIR)
