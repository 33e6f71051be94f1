# ============================================================================
# config.mk
# OpenROAD flow configuration shared by every unit
# ============================================================================

# ---- Design ------------------------------------------------------------------
# SYN_TOP names the top module and SYN_FILES lists its sources in dependency
# order, packages first. Both come from syn/syn.mk.

export PLATFORM           = asap7
export DESIGN_NAME        = $(SYN_TOP)
export DESIGN_NICKNAME    = $(SYN_TOP)
export VERILOG_FILES      = $(SYN_FILES)
export SDC_FILE           = $(SYN_DIR)/constraint.sdc

# ---- Synthesis ---------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export VERILOG_DEFINES    = -DSTK_RAM_MACROS
export ADDER_MAP_FILE    :=

# ---- Corners -----------------------------------------------------------------

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ---- RAM macros ----------------------------------------------------------------
# Units whose RAM wrappers map to fakeram or fakeregfile macros name their
# LEF and liberty views here.

export ADDITIONAL_LEFS   += $(SYN_MACRO_LEFS)
export ADDITIONAL_LIBS   += $(SYN_MACRO_LIBS)
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*

# ---- Floorplan and placement -------------------------------------------------

export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.55
