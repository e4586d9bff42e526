# =============================================================================
# tools.mk : command lines of the team's EDA tools
# =============================================================================

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------

# Run by the test runner through bash, with FILES, TOP, SEED, PLUSARGS and DUT
# set. Every instance of the DUT modules starts from random two-state values
# drawn from the test's seed, as the Verilator runs do.
SIM_CMD = poppy sim -f "$$FILES" --top "$$TOP" --seed "$$SEED" \
          --two-state=random:"$$SEED" $$(printf -- '--two-state-module %s ' $$DUT) $$PLUSARGS

# -----------------------------------------------------------------------------
# Synthesis lint
# -----------------------------------------------------------------------------

# $(call ELAB_LINT,top,file list,trusted macro models,black boxes)
ELAB_LINT = gatesyn lint --top $(1) --rules chip --no-latches \
            $(foreach model,$(3),--ours $(model)) \
            $(foreach box,$(4),--blackbox $(box)) \
            -f $(2)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

SYNTH_REPORTS = $(SYNTH_TOP).v results.rpt cells.rpt paths.rpt worst_path.rpt summary.rpt

# Canned recipe, with the SYNTH_ settings of the build. Negative slack does not
# stop it, a failed run or a missing report does.
define SYNTH_RUN
@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must name the flow scripts"; false; }
rm -rf $(SYNTH_DIR)
mkdir -p $(SYNTH_DIR)
set -o pipefail; gatesyn tools/synth.tcl \
  -top         $(SYNTH_TOP) \
  -files       "$(SYNTH_FILES)" \
  -libs        "$(SYNTH_LIBS)" \
  -lefs        "$(SYNTH_LEFS)" \
  -rc          $(SYNTH_RC) \
  -dont_use    "$(SYNTH_DONT_USE)" \
  -sdc         $(SYNTH_SDC) \
  -reset       $(SYNTH_RESET) \
  -memory_bits $(SYNTH_MEMORY_MAX_BITS) \
  -out         $(SYNTH_DIR) \
  -threads     $(SYNTH_THREADS) \
  $(if $(SYNTH_PARAMS),-params "$(SYNTH_PARAMS)") \
  $(if $(SYNTH_STAGES),-stages $(SYNTH_STAGES)) \
  2>&1 | tee $(SYNTH_DIR)/synth.log
@for report in $(SYNTH_REPORTS); do \
  test -s $(SYNTH_DIR)/$$report || { echo "synth: FAIL, $$report is missing"; exit 1; }; \
done
@echo "synth: $(SYNTH_TOP) before repair, ideal clocks and wires by fan-out"
@sed 's/^/  /' $(SYNTH_DIR)/summary.rpt
@echo "synth: layout estimate"
@grep -h 'FLOW-040' $(SYNTH_DIR)/synth.log | sed 's/^/  /'
@echo "synth: ten worst endpoints"
@sed 's/^/  /' $(SYNTH_DIR)/paths.rpt
endef

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------

LAYOUT_EXE   := $(shell command -v laypnr)
LAYOUT_CORES ?= 2

# $(call LAYOUT_RUN,config,unit,work folder), the stock flow up to the final
# report, with the router in place of OpenROAD. The flow runs without the
# caller's -j and -k, under which its stage rules lose their constraint files.
LAYOUT_RUN = MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(abspath $(1)) UNIT=$(2) WORK_HOME=$(3) \
             OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(LAYOUT_CORES) finish

# -----------------------------------------------------------------------------
# Equivalence
# -----------------------------------------------------------------------------

EQUIV_BUDGET ?= 1800

# $(call EQUIV_RUN,top,parameters,files,netlist,folder,synthesis stages)
# The checker refuses inputs in its own folder, so they go one folder below.
define EQUIV_RUN
rm -rf $(5) && mkdir -p $(5)/in
gatesyn ref --top $(1) $(foreach p,$(2),-G $(p)) --ignore-assertions \
  $(foreach l,$(SYNTH_LIBS),--lib $(l)) --findings $(5)/ref.findings -o $(5)/in/ref.v $(3) > $(5)/ref.log 2>&1
cp $(4) $(5)/in/net.v
printf '%s\n' \
  "input_paths:" \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/net.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: '$(1)'" \
  "verilog_design2_top: '$(1)'" \
  "liberty_files:" \
  $(foreach l,$(SYNTH_LIBS),"  - '$(l)'") \
  "mode: replace" \
  "golden_x: free" \
  "coarse_cells: true" \
  "clock: ['clk']" \
  "hints: ['$(abspath $(6))']" \
  "budget_wall_s: $(EQUIV_BUDGET)" \
  "report_json: 'report.json'" \
  > $(5)/job.yaml
cd $(5) && { eqcheck --config job.yaml > eqcheck.log 2>&1; echo $$? > exit; }
endef

# -----------------------------------------------------------------------------
# Gate-level simulation
# -----------------------------------------------------------------------------

# $(call GATE_SIM,file list,top,seed,plusargs), zero delay from an unknown start
GATE_SIM = poppy sim -f $(1) --top $(2) --seed $(3) -nospecify $(4)
