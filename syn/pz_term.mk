# =============================================================================
# pz_term.mk : terminal build synthesis settings
# =============================================================================

# The terminal build shares the link build's libraries, memory limit and
# constraints, whose port rules name no port of one build only.

TERM_FILES := $(call list_files,rtl/term.f)

synth-term: SYNTH_TOP   := pz_term_top
synth-term: SYNTH_DIR   := $(BUILD)/syn-term
synth-term: SYNTH_FILES := $(TERM_FILES)
