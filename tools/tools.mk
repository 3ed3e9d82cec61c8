# Simulator, synthesis, router and equivalence tools

SIMULATOR := poppy
SIM_VERILATE := poppy verilate
SIM_RUN := poppy sim

SYNTH_TOOL := gatesyn
SYNTH_SCRIPT := tools/synth.tcl
SYNTH_THREADS := 8

EQUIV_TOOL := eqcheck
ROUTER_TOOL := laypnr

CI_TOOLS := $(SIMULATOR) $(SYNTH_TOOL)

# Elaboration checks of one build
# The chip rules refuse combinational loops and undriven or multiply driven nets, and
# --no-latches adds latches. A passing run prints nothing of its own, so the exit code
# alone decides.
define elab_build
$(SYNTH_TOOL) --run-record $(ELAB_DIR)/$(1).json lint --top $(TOP) --rules chip \
  --no-latches --language 1364-2005 -f rtl/$(1).f > $(ELAB_DIR)/$(1).log 2>&1 \
  || { grep -v '^generated-by:' $(ELAB_DIR)/$(1).log; exit 1; }
endef

# Elaboration checks of one unit of a build read as its own top
define elab_unit
$(SYNTH_TOOL) --run-record $(ELAB_DIR)/$(1).$(2).json lint --top $(2) --rules chip \
  --no-latches --language 1364-2005 -f rtl/$(1).f > $(ELAB_DIR)/$(1).$(2).log 2>&1 \
  || { grep -v '^generated-by:' $(ELAB_DIR)/$(1).$(2).log; exit 1; }
endef

# Synthesis of one build
# A constraint that the tool cannot apply is only a warning (SDC-002), so any SDC
# message fails the run to avoid timing the design against partial constraints.
define synth_build
$(SYNTH_TOOL) --run-record $(SYNTH_DIR)/$(1)/run.json $(SYNTH_SCRIPT) $(TOP) rtl/$(1).f \
  $(SDC) $(SLOW_LIB) "$(LEF_FILES)" "$(DONT_USE_CELLS)" $(SYNTH_DIR)/$(1) \
  $(SYNTH_THREADS) > $(SYNTH_DIR)/$(1)/synth.log 2>&1 \
  || { tail -n 40 $(SYNTH_DIR)/$(1)/synth.log; exit 1; }; \
if grep -E '^(Warning|ERROR): \[SDC-' $(SYNTH_DIR)/$(1)/synth.log; then \
  echo "synth $(1): constraints were not applied"; exit 1; fi
endef

# Versions
TOOL_VERSIONS := $(SIMULATOR) --version; $(SYNTH_TOOL) --version; $(EQUIV_TOOL) --version; \
  $(ROUTER_TOOL) --version

# Random initial state of a unit test's design under test (%SEED% and %DUT% are filled in)
SIM_RUN_RANDOM_INIT := --two-state=random:%SEED% --two-state-module %DUT%
