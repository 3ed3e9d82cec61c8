# Hillsboro-MBIST build and checks

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := ci

TOP := hb_top
BUILDS := small large large8
SYNTH_BUILDS := small large
PNR_BUILDS := small large8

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

# Clocks of the SDC, and the pairs (launch:capture) whose crossing paths it bounds
CLOCKS := clk tck pclk
CROSSINGS := tck:clk pclk:clk clk:tck clk:pclk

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

.PHONY: ci lint test elab synth pnr formal coverage mutants format format-check check-tools versions \
  clean \
  $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix synth-,$(SYNTH_BUILDS)) \
  $(addprefix pnr-,$(PNR_BUILDS))

# Continuous integration
# The steps run side by side under make -j, each into its own log, and every step runs
# whatever another one gives. A log is printed whole when its step ends, under a lock so
# that two logs never mix. The times are wall and CPU seconds of the step and its children.
# The simulations, builds and equivalence jobs of all steps share one pool of run slots, a
# slot per core (HB_RUN_SLOTS), so that a run's time-out is not spent waiting for a core.
CI_STEPS ?= lint test elab coverage formal mutants
CI_DIR := $(BUILD_DIR)/ci

.PHONY: $(addprefix ci-,$(CI_STEPS))

ci: $(addprefix ci-,$(CI_STEPS))
	@status=0; \
	for step in $(CI_STEPS); do \
	  result=$$(cat $(CI_DIR)/$$step.status 2>/dev/null || echo "gave no result"); \
	  echo "ci: $$step $$result"; \
	  case "$$result" in passed*) ;; *) status=1 ;; esac; \
	done; \
	exit $$status

$(addprefix ci-,$(CI_STEPS)): ci-%:
	@mkdir -p $(CI_DIR)
	@rm -f $(CI_DIR)/$*.status
	@start=$$(date +%s); \
	if HB_RUN_SLOTS=$(CURDIR)/$(CI_DIR)/slots:$$(nproc) $(MAKE) --no-print-directory $* \
	  > $(CI_DIR)/$*.log 2>&1; then result=passed; else result=failed; fi; \
	times > $(CI_DIR)/$*.times; \
	cpu=$$(tail -n 1 $(CI_DIR)/$*.times | awk '{ total = 0; \
	  for (field = 1; field <= 2; field++) { split($$field, part, /[ms]/); total += 60 * part[1] + part[2] } \
	  printf "%.0f", total }'); \
	result="$$result in $$(( $$(date +%s) - start )) s, $$cpu s cpu"; \
	flock $(CI_DIR)/print.lock sh -c 'cat "$$1"; echo "ci: $$2"' sh $(CI_DIR)/$*.log "$* $$result"; \
	echo "$$result" > $(CI_DIR)/$*.status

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

# Synthesis at 80 MHz, slow corner. A build fails on a negative or missing setup slack of
# any clock or of any crossing bound.
synth: $(addprefix synth-,$(SYNTH_BUILDS))

$(addprefix synth-,$(SYNTH_BUILDS)): synth-%:
	@rm -rf $(SYNTH_DIR)/$*
	@mkdir -p $(SYNTH_DIR)/$*
	@echo "synth $*: rtl/$*.f with $(SDC)"
	@start=$$(date +%s); \
	slack_check() { \
	  slack=$$(sed -n "s/^$$1 \(-\?[0-9.]*\) ns.*/\1/p" $(SYNTH_DIR)/$*/summary.txt); \
	  if [ -z "$$slack" ]; then echo "synth $*: FAIL no slack for the $$2"; return 1; fi; \
	  if awk -v slack=$$slack 'BEGIN { exit !(slack < 0) }'; then \
	    echo "synth $*: FAIL the $$2 misses by $$slack ns"; return 1; fi; \
	}; \
	$(call synth_build,$*); \
	for report in summary results $(addprefix setup_,$(CLOCKS)); do \
	  test -s $(SYNTH_DIR)/$*/$$report.txt || { echo "synth $*: $$report.txt is missing"; exit 1; }; \
	done; \
	sed 's/^/synth $*: /' $(SYNTH_DIR)/$*/summary.txt; \
	echo "synth $*: $$(( $$(date +%s) - start )) s, reports in $(SYNTH_DIR)/$*"; \
	status=0; \
	for clock in $(CLOCKS); do \
	  slack_check "worst setup slack $$clock" "setup of $$clock" || status=1; \
	done; \
	for pair in $(CROSSINGS); do \
	  slack_check "worst crossing slack $${pair/:/ }" "crossing bound from $${pair/:/ to }" || status=1; \
	done; \
	exit $$status

# Layout of the small build whole and the large build cut to eight memories, from one config
PNR_DIR := $(BUILD_DIR)/pnr
PNR_CONFIG := syn/pnr/config.mk
PNR_CORES ?= 4
PNR_CORNERS := slow fast

pnr:
	@status=0; \
	for build in $(PNR_BUILDS); do \
	  $(MAKE) --no-print-directory pnr-$$build || status=1; \
	done; \
	for build in $(PNR_BUILDS); do \
	  sed "s/^/pnr $$build: /" $(PNR_DIR)/$$build/summary.txt 2>/dev/null \
	    || echo "pnr $$build: no summary"; \
	done; \
	exit $$status

# The netlist and the routed design are files of their own, so a layout that is up to
# date is not run again. The checks after them run every time, each one even after an
# earlier step failed, and each failure fails the target.
PNR_SOURCES := $(shell find rtl -name '*.v' -o -name '*.vh' -o -name '*.f') $(SDC) $(SYNTH_SCRIPT)

$(PNR_DIR)/%/synth/hb_top.v: $(PNR_SOURCES)
	@rm -rf $(PNR_DIR)/$*/synth
	@mkdir -p $(PNR_DIR)/$*/synth
	@echo "pnr $*: synthesis of rtl/$*.f"
	@$(call pnr_synth,$*,$(PNR_DIR)/$*/synth)

$(PNR_DIR)/%/routed: $(PNR_DIR)/%/synth/hb_top.v $(PNR_CONFIG)
	@rm -rf $(PNR_DIR)/$*/flow $(PNR_DIR)/$*/signoff $@
	@mkdir -p $(PNR_DIR)/$*/flow
	@echo "pnr $*: layout, log in $(PNR_DIR)/$*/flow.log"
	@start=$$(date +%s); \
	( $(call pnr_flow,$*,$(PNR_DIR)/$*/flow,finish) ) > $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/$*/flow.log; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/$*/flow.seconds
	@touch $@

# The sign-off reports of a routed design, written again when report.tcl changes
.PRECIOUS: $(PNR_DIR)/%/routed $(PNR_DIR)/%/synth/hb_top.v
$(PNR_DIR)/%/signoff/signoff.txt: $(PNR_DIR)/%/routed syn/pnr/report.tcl
	@rm -rf $(PNR_DIR)/$*/signoff
	@mkdir -p $(PNR_DIR)/$*/signoff
	@( $(call pnr_flow,$*,$(PNR_DIR)/$*/flow,run RUN_SCRIPT=$(CURDIR)/syn/pnr/report.tcl \
	  PNR_REPORT_DIR=$(CURDIR)/$(PNR_DIR)/$*/signoff) ) > $(PNR_DIR)/$*/signoff.log 2>&1 \
	  || { rm -f $@; tail -n 20 $(PNR_DIR)/$*/signoff.log; exit 1; }

$(addprefix pnr-,$(PNR_BUILDS)): pnr-%:
	@dir=$(PNR_DIR)/$*; \
	results=$$dir/flow/results/ihp-sg13g2/hb_top_$*/base; \
	reports=$$dir/flow/reports/ihp-sg13g2/hb_top_$*/base; \
	summary=$$dir/summary.txt; \
	start=$$(date +%s); status=0; \
	mkdir -p $$dir; rm -rf $$summary $$dir/equiv; \
	result() { echo "$$1" >> $$summary; echo "pnr $*: $$1"; }; \
	if $(MAKE) --no-print-directory $$dir/synth/hb_top.v; then \
	  result "synthesis $$(head -n 2 $$dir/synth/summary.txt | paste -sd ';' | sed 's/;/, /'), area $$(sed -n 's/^area //p' $$dir/synth/results.txt) um2"; \
	else result "synthesis failed"; status=1; fi; \
	if $(MAKE) --no-print-directory $$dir/routed; then \
	  result "layout routed in $$(cat $$dir/flow.seconds) s on $(PNR_CORES) cores"; \
	else result "layout failed"; status=1; fi; \
	$(MAKE) --no-print-directory $$dir/signoff/signoff.txt \
	  || { result "sign-off reports failed"; status=1; }; \
	python3 syn/pnr/check.py --signoff $$dir/signoff --route-drc $$reports/5_route_drc.rpt \
	  --corners "$(PNR_CORNERS)" --clocks "$(CLOCKS)" --crossings "$(CROSSINGS)" \
	  --summary $$summary \
	  || { result "sign-off checks failed"; status=1; }; \
	echo "pnr $*: equivalence of the routed netlist with the RTL"; \
	if ( $(call pnr_equiv,$*,$$results/6_final.v,$$dir/equiv,$$dir/synth/stages) ); then \
	  result "equivalence of the routed netlist with the RTL: proved"; \
	else tail -n 5 $$dir/equiv/run.log 2>/dev/null; \
	  result "equivalence of the routed netlist with the RTL: not proved"; status=1; fi; \
	$(MAKE) --no-print-directory gate-$* || status=1; \
	cat $$dir/gate/summary.txt >> $$summary 2>/dev/null || result "gate-level runs: no summary"; \
	result "run time of this call $$(( $$(date +%s) - start )) s"; \
	exit $$status

# Gate-level runs on the synthesized netlist: one top-level test of the C++ testbench, whose
# arguments come from the named line of the test list, and the reset from unknown state with
# por_en low and with por_en high, which also starts the power-on sequence from unknown state.
# They need no layout, so they also run alone after the synthesis step.
PNR_GATE_TEST_small := regs_reset_small
PNR_GATE_DEFINE_small := HB_BUILD_SMALL
PNR_GATE_TEST_large8 := regs_reset_large8
PNR_GATE_DEFINE_large8 := HB_BUILD_LARGE8

.PHONY: $(addprefix gate-,$(PNR_BUILDS))

$(addprefix gate-,$(PNR_BUILDS)): gate-%:
	@dir=$(PNR_DIR)/$*; gate=$$dir/gate; summary=$$gate/summary.txt; status=0; \
	rm -rf $$gate; mkdir -p $$gate; \
	result() { echo "$$1" >> $$summary; echo "pnr $*: $$1"; }; \
	if ! $(MAKE) --no-print-directory $$dir/synth/hb_top.v; then \
	  result "gate-level runs: no synthesized netlist"; exit 1; fi; \
	echo "pnr $*: $(PNR_GATE_TEST_$*) on the synthesized netlist"; \
	args=$$(python3 dv/run_tests.py --gate-args $(PNR_GATE_TEST_$*)); \
	if ( $(call pnr_gate_test,$$dir/synth/hb_top.v,$$gate,$(PNR_GATE_DEFINE_$*),$$args) ) \
	  && grep -q '^PASS ' $$gate/test.log && ! grep -q '^FAIL ' $$gate/test.log; then \
	  result "gate-level $(PNR_GATE_TEST_$*) on the $* netlist: pass"; \
	else tail -n 5 $$gate/test.log 2>/dev/null; \
	  result "gate-level $(PNR_GATE_TEST_$*) on the $* netlist: fail"; status=1; fi; \
	for por in low high; do \
	  log=$$gate/xreset_por_$$por.log; \
	  echo "pnr $*: reset from unknown state on the synthesized netlist, por_en $$por"; \
	  plusargs=; if [ $$por = high ]; then plusargs=+por_en; fi; \
	  if ( $(call pnr_xreset,$$dir/synth/hb_top.v,$*,$$log,$$plusargs) ) \
	    && grep -q '^xreset: .* known on every cycle' $$log \
	    && { [ $$por = low ] || grep -q '^xreset: ready ' $$log; }; then \
	    result "reset from X, por_en $$por: $$(sed -n 's/^xreset: //p' $$log | paste -sd ';' | sed 's/;/, /')"; \
	  else tail -n 5 $$log; result "reset from X, por_en $$por: fail"; status=1; fi; \
	done; \
	exit $$status

# Equivalence of this tree's RTL with the RTL of a revision, at one build and top (not in
# CI). EQUIV_FILES are read on both sides, such as a wrapper that fixes the parameters of
# the modules under proof, and the modules of EQUIV_BOXES stay black boxes on both sides.
EQUIV_REF ?=
EQUIV_BUILD ?= small
EQUIV_TOP ?= $(TOP)
EQUIV_FILES ?=
EQUIV_BOXES ?=
EQUIV_CLOCKS ?= clk tck pclk
EQUIV_DIR := $(BUILD_DIR)/equiv

.PHONY: equiv

equiv:
	@test -n "$(EQUIV_REF)" || { echo "equiv: name the reference revision, as in EQUIV_REF=main"; exit 1; }
	@$(call rtl_equiv,$(EQUIV_REF),$(EQUIV_BUILD),$(EQUIV_TOP),$(EQUIV_DIR)/$(EQUIV_BUILD)_$(EQUIV_TOP)$(if $(EQUIV_BOXES),_boxed),$(EQUIV_FILES))

# Formal proofs of unit properties, one SymbiYosys task each, run in parallel. A task is
# named by its job and task (fv_fuse.large) and its job file is found under dv/unit.
FORMAL_TASKS := fv_fuse.small fv_fuse.large fv_fuse.large_counts fv_fuse.small_due fv_fuse.large_due \
  fv_rchain.small fv_rchain.large \
  fv_log.tiny fv_xing.steady fv_xing.resets fv_xing.hold fv_sched.small fv_safe.tiny \
  fv_port.direct fv_port.staged fv_port.twoport fv_bira_lane.tiny fv_release.rlat2
# Tasks whose proof does not close yet. make formal leaves them out, and each one runs
# alone by name (make formal-fv_log.tiny runs one task), where it fails while it stays undecided.
FORMAL_OPEN_TASKS :=
FORMAL_PARALLEL ?= 8
# Each process of a task may use 900 CPU seconds, so a machine loaded by the other CI steps
# does not turn a slow proof into a failure. The wall-clock limit only stops a hang.
FORMAL_CPU_LIMIT ?= 900
FORMAL_TIMEOUT ?= 3600

.PHONY: $(addprefix formal-,$(FORMAL_TASKS) $(FORMAL_OPEN_TASKS))

formal:
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k -j $(FORMAL_PARALLEL) $(addprefix formal-,$(FORMAL_TASKS)) \
	  || status=1; \
	echo "formal: every task ended after $$(( $$(date +%s) - start )) s"; \
	exit $$status

# Passes only on a proof. A failed, undecided or timed-out task prints its log's tail.
$(addprefix formal-,$(FORMAL_TASKS) $(FORMAL_OPEN_TASKS)): formal-%:
	@name=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); \
	job=$$(find dv/unit -name "$$name.sby" | head -n 1); \
	test -n "$$job" || { echo "formal $$name $$task: failed, no job file $$name.sby"; exit 1; }; \
	grep -qx "$$task" $$job || { echo "formal $$name $$task: failed, no such task in $$job"; exit 1; }; \
	mode=$$(sed -n -e 's/^mode *//p' -e "s/^$$task: *mode *//p" $$job | tail -n 1); \
	depth=$$(sed -n -e 's/^depth *//p' -e "s/^$$task: *depth *//p" $$job | tail -n 1); \
	mkdir -p $(FORMAL_DIR); log=$(CURDIR)/$(FORMAL_DIR)/$$name.$$task.log; \
	start=$$(date +%s); rc=0; \
	(cd $$(dirname $$job) && ulimit -t $(FORMAL_CPU_LIMIT) && timeout $(FORMAL_TIMEOUT) \
	  sby -f $$name.sby -d $(CURDIR)/$(FORMAL_DIR)/$${name}_$$task $$task) > $$log 2>&1 || rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	result=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' $$log | tail -n 1); \
	if [ "$$mode" = bmc ]; then bound="bounded, depth $${depth:-20}"; else bound=unbounded; fi; \
	if [ $$rc -eq 0 ] && [ "$$result" = PASS ]; then \
	  echo "formal $$name $$task: proved ($$bound, $$seconds s)"; \
	else \
	  tail -n 20 $$log; \
	  if [ $$rc -eq 124 ]; then why="timed out after $(FORMAL_TIMEOUT) s"; \
	  elif grep -q 'CPU time limit\|Killed\|SIGXCPU' $$log; then why="over $(FORMAL_CPU_LIMIT) CPU seconds"; \
	  else why="$${result:-no result}"; fi; \
	  echo "formal $$name $$task: failed ($$bound, $$why, $$seconds s)"; exit 1; \
	fi

# Line, branch and cover property coverage of a chosen test set, by Verilator
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_TESTS ?= dv/coverage/tests.txt
COVERAGE_JOBS ?= $(shell nproc)

coverage:
	@rm -rf $(BUILD_DIR)/tb/coverage/run $(COVERAGE_DIR)
	@mkdir -p $(COVERAGE_DIR)
	python3 dv/run_tests.py --coverage $(COVERAGE_TESTS) -j $(COVERAGE_JOBS) $(TEST_ARGS)
	python3 dv/coverage/report.py --runs $(BUILD_DIR)/tb/coverage/run --out $(COVERAGE_DIR) \
	  --tests $(COVERAGE_TESTS) --exclusions dv/coverage/exclusions.txt --target 90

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
