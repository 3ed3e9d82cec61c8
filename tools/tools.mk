# Simulator, synthesis, router and equivalence tools

SIMULATOR := poppy
SIM_VERILATE := poppy verilate
SIM_RUN := poppy sim

SYNTH_TOOL := gatesyn
SYNTH_SCRIPT := tools/synth.tcl
SYNTH_THREADS := 8

EQUIV_TOOL := eqcheck
ROUTER_TOOL := laypnr
ROUTER_EXE := /usr/local/bin/laypnr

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

# Netlist of one build for layout, with tie cells and the stage files that guide the
# equivalence check ($(1) build, $(2) output folder)
define pnr_synth
$(SYNTH_TOOL) --run-record $(2)/run.json $(SYNTH_SCRIPT) $(TOP) rtl/$(1).f \
  $(SDC) $(SLOW_LIB) "$(LEF_FILES)" "$(DONT_USE_CELLS)" $(2) $(PNR_CORES) \
  $(2)/stages > $(2)/synth.log 2>&1 \
  || { tail -n 40 $(2)/synth.log; exit 1; }; \
if grep -E '^(Warning|ERROR): \[SDC-' $(2)/synth.log; then \
  echo "pnr $(1): constraints were not applied in synthesis"; exit 1; fi
endef

# The stock flow under the router, from the netlist to the final report ($(1) build,
# $(2) work folder, $(3) flow target and further variables)
define pnr_flow
$(MAKE) --no-print-directory -C $(2) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) HB_BUILD=$(1) WORK_HOME=$(CURDIR)/$(2) \
  OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(PNR_CORES) $(3)
endef

# Equivalence of a netlist with the RTL ($(1) build, $(2) netlist, $(3) output folder,
# $(4) stage files of synthesis). The three clocks are asynchronous to each other, so
# the control rule is off and crossings are left to the RTL's own checks.
define pnr_equiv
mkdir -p $(3); \
$(SYNTH_TOOL) ref --top $(TOP) --language 1364-2005 -f rtl/$(1).f \
  --findings $(3)/ref.found -o $(3)/ref.v > $(3)/ref.log 2>&1 \
  || { tail -n 20 $(3)/ref.log; exit 1; }; \
{ echo "input_paths:"; \
  echo "  - ['$(3)/ref.v', '$(3)/ref.v.boxes']"; \
  echo "  - ['$(2)', '$(3)/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(TOP)'"; \
  echo "verilog_design2_top: '$(TOP)'"; \
  echo "liberty_files: ['$(SLOW_LIB)']"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk', 'tck', 'pclk']"; \
  echo "control_rule: off"; \
  echo "hints: ['$(4)']"; \
  echo "threads: $(PNR_CORES)"; \
  echo "budget_wall_s: $(PNR_EQUIV_BUDGET)"; \
  echo "report_json: $(3)/report.json"; \
  echo "log_file: $(3)/equiv.log"; } > $(3)/job.yaml; \
$(EQUIV_TOOL) --config $(3)/job.yaml > $(3)/run.log 2>&1
endef

PNR_EQUIV_BUDGET := 3600

# Equivalence of this tree's RTL with the RTL of a revision ($(1) revision, $(2) build,
# $(3) top, $(4) output folder, $(5) extra source files read on both sides). The budget
# holds for each of the two jobs. The modules of EQUIV_BOXES stay black boxes on both sides.
EQUIV_BUDGET ?= 3600
EQUIV_THREADS ?= 2

define rtl_equiv
EQUIV_BOXES='$(EQUIV_BOXES)' tools/equiv_rtl.sh '$(1)' $(2) $(3) $(4) $(SLOW_LIB) \
  $(EQUIV_BUDGET) $(EQUIV_THREADS) "$(EQUIV_CLOCKS)" $(5)
endef

# Gate-level models of the standard cells
CELL_MODELS := $(STDCELL_DIR)/verilog/sg13g2_stdcell.v $(STDCELL_DIR)/verilog/sg13g2_udp.v

# One top-level test of the C++ testbench on a netlist ($(1) netlist, $(2) output folder,
# $(3) build define, $(4) test arguments)
define pnr_gate_test
$(SIM_VERILATE) --cc --exe --build -j $(PNR_CORES) --x-initial unique --top-module $(TOP) \
  -Wno-fatal -Mdir $(2)/obj -o hb_tb \
  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model -D$(3)" \
  $(CELL_MODELS) $(1) $(wildcard dv/tb/*.cpp) $(filter-out dv/model/test_%,$(wildcard dv/model/*.cpp)) \
  > $(2)/build.log 2>&1 || { tail -n 20 $(2)/build.log; exit 1; }; \
$(2)/obj/hb_tb $(4) > $(2)/test.log 2>&1
endef

# Reset from unknown state on a netlist, four-state with the cells' models and no
# timing ($(1) netlist, $(2) build, $(3) log, $(4) plusargs of the testbench)
define pnr_xreset
$(SIM_RUN) -nospecify +incdir+rtl/cfg/$(2) +incdir+rtl/include \
  $(addprefix -v ,$(CELL_MODELS)) $(1) dv/gate/hb_gate_xreset_tb.sv \
  --top hb_gate_xreset_tb --seed 1 $(4) > $(3) 2>&1
endef

# Versions
TOOL_VERSIONS := $(SIMULATOR) --version; $(SYNTH_TOOL) --version; $(EQUIV_TOOL) --version; \
  $(ROUTER_TOOL) --version

# Random initial state of a unit test's design under test (%SEED% and %DUT% are filled in)
SIM_RUN_RANDOM_INIT := --two-state=random:%SEED% --two-state-module %DUT%
