# =============================================================================
# pz_link.mk : link build synthesis settings
# =============================================================================

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

SYNTH_TOP     := pz_link_top
SYNTH_SDC     := syn/pz_link.sdc
SYNTH_RESET   := rst_n
SYNTH_DIR     := $(BUILD)/syn
SYNTH_THREADS ?= 4

# Every array above this size sits behind the RAM wrapper on macros.
SYNTH_MEMORY_MAX_BITS := 4096

# -----------------------------------------------------------------------------
# ASAP7 slow corner, RVT
# -----------------------------------------------------------------------------

ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB := $(ASAP7_DIR)/lib/NLDM
ASAP7_LEF := $(ASAP7_DIR)/lef

# The macro libraries go last because the first library sets the time unit.
# The 256x256 and 2048x39 macros serve the terminal build's stores only,
# and the 64x21 macros the link build's output transpose.
SYNTH_LIBS := $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
              $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
              $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_LIB)/fakeram7_256x32.lib \
              $(ASAP7_LIB)/fakeram7_64x256.lib \
              $(ASAP7_LIB)/fakeram7_256x256.lib \
              $(ASAP7_LIB)/fakeram7_2048x39.lib \
              $(ASAP7_LIB)/fakeram7_64x21.lib

# Technology LEF first
SYNTH_LEFS := $(ASAP7_LEF)/asap7_tech_1x_201209.lef \
              $(ASAP7_LEF)/asap7sc7p5t_28_R_1x_220121a.lef \
              $(ASAP7_LEF)/fakeram7_256x32.lef \
              $(ASAP7_LEF)/fakeram7_64x256.lef \
              $(ASAP7_LEF)/fakeram7_256x256.lef \
              $(ASAP7_LEF)/fakeram7_2048x39.lef \
              $(ASAP7_LEF)/fakeram7_64x21.lef

SYNTH_RC := $(ASAP7_DIR)/setRC.tcl

# Same cells as the platform bars from layout
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
