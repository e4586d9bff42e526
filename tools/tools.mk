# =============================================================================
# tools.mk : command lines of the team's EDA tools
# =============================================================================

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------

# Run by the test runner through bash, with FILES, TOP, SEED and PLUSARGS set.
SIM_CMD = poppy sim -f "$$FILES" --top "$$TOP" --seed "$$SEED" $$PLUSARGS

# -----------------------------------------------------------------------------
# Synthesis lint
# -----------------------------------------------------------------------------

# $(call ELAB_LINT,top,file list,trusted macro models,black boxes)
ELAB_LINT = gatesyn lint --top $(1) --rules chip --no-latches \
            $(foreach model,$(3),--ours $(model)) \
            $(foreach box,$(4),--blackbox $(box)) \
            -f $(2)
