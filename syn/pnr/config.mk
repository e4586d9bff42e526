# =============================================================================
# config.mk : layout of one unit at (64,57) size
# =============================================================================

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------

# Top module, parameter overrides and core utilization (percent) of each unit.
# The transpose and the sequencer stores set the RAM wrapper's threshold to
# 2,048 bits, so that their banks of about 3,200 bits are placed as macros.
PNR_UNITS := in_fmt lat_ctrl regs iter_seq term_seq tmem lrp_sel rel tp_dec \
             hi_engine enc out_stage

TOP_in_fmt       := pz_in_fmt
TOP_lat_ctrl     := pz_lat_ctrl
TOP_regs         := pz_regs
TOP_iter_seq     := pz_iter_seq
TOP_term_seq     := pz_term_seq
TOP_tmem         := pz_tmem
TOP_lrp_sel      := pz_lrp_sel
TOP_rel          := pz_rel
TOP_tp_dec       := pz_tp_dec
TOP_hi_engine    := pz_hi_engine
TOP_enc          := pz_enc
TOP_out_stage    := pz_out_stage

PARAMS_in_fmt    := N_MAX=64
PARAMS_lat_ctrl  := N_MAX=64
PARAMS_regs      := N_MAX=64
PARAMS_iter_seq  := N_MAX=64 MACRO_BITS=2048
PARAMS_term_seq  := N_MAX=64
PARAMS_tmem      := N_MAX=64 DEPTH=144 MACRO_BITS=2048
PARAMS_lrp_sel   := N_MAX=64
PARAMS_rel       :=
PARAMS_tp_dec    := N_MAX=64
PARAMS_hi_engine := N_MAX=64
PARAMS_enc       := N_MAX=64
PARAMS_out_stage := N_MAX=64 MACRO_BITS=2048

UTIL_DEFAULT     := 40
UTIL_iter_seq    := 30
UTIL_tmem        := 30
UTIL_out_stage   := 30

# The project Makefile reads the table above and stops here.
ifneq ($(PNR_TABLE_ONLY),1)

UNIT ?= in_fmt

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

PNR_HOME := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM            = asap7
export DESIGN_NAME         = $(TOP_$(UNIT))
export DESIGN_NICKNAME     = $(UNIT)
export SYNTH_NETLIST_FILES = $(WORK_HOME)/syn/$(DESIGN_NAME).v
export SDC_FILE            = $(PNR_HOME)pz_pnr.sdc

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

# Every macro size that the RAM wrapper can choose, for every unit
RAM_MACROS = fakeram7_256x32 fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39

export ADDITIONAL_LEFS   = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS   = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and repair
# -----------------------------------------------------------------------------

export CORE_UTILIZATION  = $(or $(UTIL_$(UNIT)),$(UTIL_DEFAULT))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

export HOLD_SLACK_MARGIN  = 20
export SETUP_SLACK_MARGIN = 0

# Reset timed from the clock tree on, then per-corner slack and unrouted nets
export PRE_CTS_TCL           = $(PNR_HOME)reset.tcl
export POST_FINAL_REPORT_TCL = $(PNR_HOME)corners.tcl

endif
