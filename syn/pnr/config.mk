# =============================================================================
# config.mk : layout of one unit at reduced size
# =============================================================================

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------

# Top module, parameter overrides and core utilization (percent) of each unit.
# The engine and the output stage pass 40,000 cells at this size, so their
# units are laid out one by one. The register block runs in both builds'
# forms, because only the terminal form holds the early termination fields
# and counters. The transpose memory runs with the terminal
# build's symbol of 12 bits (R, W and the decision D) and sets the RAM
# wrapper's threshold to 2,048 bits, so that its banks of 3,456 bits are
# placed as macros. The output transpose takes the 1,024 bits that the output
# stage hands it, so that its banks of 32 words of 256 bits sit on 64x256
# macros.
PNR_UNITS := in_fmt lat_ctrl regs regs_term iter_seq term_seq tmem lrp_sel rel \
             tp_dec enc out_check out_tp out_reader out_pack out_release out_fifo comb

TOP_in_fmt         := pz_in_fmt
TOP_lat_ctrl       := pz_lat_ctrl
TOP_regs           := pz_regs
TOP_regs_term      := pz_regs
TOP_iter_seq       := pz_iter_seq
TOP_term_seq       := pz_term_seq
TOP_tmem           := pz_tmem
TOP_lrp_sel        := pz_lrp_sel
TOP_rel            := pz_rel
TOP_tp_dec         := pz_tp_dec
TOP_enc            := pz_enc
TOP_out_check      := pz_out_check
TOP_out_tp         := pz_out_tp
TOP_out_reader     := pz_out_reader
TOP_out_pack       := pz_out_pack
TOP_out_release    := pz_out_release
TOP_out_fifo       := pz_out_fifo
TOP_comb           := pz_comb

PARAMS_in_fmt      := N_MAX=64
PARAMS_lat_ctrl    := N_MAX=64
PARAMS_regs        := N_MAX=64
PARAMS_regs_term   := N_MAX=64 BUILD=2 NB=4
PARAMS_iter_seq    := N_MAX=64
PARAMS_term_seq    := N_MAX=64
PARAMS_tmem        := N_MAX=64 DEPTH=144 MACRO_BITS=2048 SYM_W=12
PARAMS_lrp_sel     := N_MAX=64
PARAMS_rel         :=
PARAMS_tp_dec      := N_MAX=64
PARAMS_enc         := N_MAX=64
PARAMS_out_check   := N_MAX=64
PARAMS_out_tp      := N_MAX=64 SOFT=1 MACRO_BITS=1024
PARAMS_out_reader  := N_MAX=64 SOFT=1
PARAMS_out_pack    := SOFT=1
PARAMS_out_release := SOFT=1
PARAMS_out_fifo    := SOFT=1
PARAMS_comb        := N_MAX=64 NB=8

UTIL_DEFAULT       := 40
UTIL_iter_seq      := 30
UTIL_tmem          := 30
UTIL_out_release   := 30
UTIL_comb          := 30

# Die and core (um) of units whose ports need more edge than their cells
# give. The latency controller has 1,094 pins and 140 cells.
DIE_lat_ctrl       := 0 0 45 45
CORE_lat_ctrl      := 2 2 43 43

# Hold margin (ps) of the repair steps. On the release buffer detailed
# routing took back 18 ps of the margin on wires into the macro data pins,
# which left 2.22 ps at BC, so its repair aims higher.
HOLD_DEFAULT       := 20
HOLD_out_release   := 40

# Hold buffer limit (percent of instances) of the extra repair pass. The stock
# limit of 20 % left hold missed at the fast corner on five units.
HOLD_BUFFER_DEFAULT := 100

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

ifneq ($(DIE_$(UNIT)),)
export DIE_AREA          = $(DIE_$(UNIT))
export CORE_AREA         = $(CORE_$(UNIT))
else
export CORE_UTILIZATION  = $(or $(UTIL_$(UNIT)),$(UTIL_DEFAULT))
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

export HOLD_SLACK_MARGIN   = $(or $(HOLD_$(UNIT)),$(HOLD_DEFAULT))
export HOLD_BUFFER_PERCENT = $(HOLD_BUFFER_DEFAULT)
export SETUP_SLACK_MARGIN  = 0

# Reset timed from the clock tree on, hold repaired in full after the clock
# tree and global route, then per-corner slack and unrouted nets
export PRE_CTS_TCL           = $(PNR_HOME)reset.tcl
export POST_CTS_TCL          = $(PNR_HOME)hold.tcl
export POST_GLOBAL_ROUTE_TCL = $(PNR_HOME)hold.tcl
export POST_FINAL_REPORT_TCL = $(PNR_HOME)corners.tcl

endif
