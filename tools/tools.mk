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
