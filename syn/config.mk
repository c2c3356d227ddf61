# =============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# =============================================================================
# MZD_ROOT (the repository), MZD_TOP (the block, mzd_top by default),
# MZD_FILELIST (rtl/mzd.f by default) and MZD_PARAMS (top parameters as name
# value pairs) come from syn/synth.sh and syn/pnr.sh. One config and one SDC
# serve every block. A top with a file of its own name in syn/ is a wrapper
# (mzd_build, or a unit with integer parameters) and is read after the list.

MZD_FILELIST              ?= $(MZD_ROOT)/rtl/mzd.f
MZD_PARAMS                ?=
MZD_WRAPPER_FILE           = $(wildcard $(MZD_ROOT)/syn/$(MZD_TOP).sv)

export PLATFORM            = asap7
export DESIGN_NAME         = $(MZD_TOP)
export DESIGN_NICKNAME     = $(MZD_TOP)

export VERILOG_FILES       = $(shell sed -e '/^\s*\/\//d' -e '/^\s*$$/d' -e 's|^|$(MZD_ROOT)/|' $(MZD_FILELIST)) \
                             $(MZD_WRAPPER_FILE)
export VERILOG_TOP_PARAMS  = $(MZD_PARAMS)
export VERILOG_DEFINES     = -DMZD_ASAP7_MACROS
export SDC_FILE            = $(MZD_ROOT)/syn/mzd.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 1
export ADDER_MAP_FILE      =

# Two constant ROMs map to logic: the reciprocal square root seed table of
# mzd_chol (384 x 40) and the edge table of the LDPC sequencer, which Yosys
# reads as 1,024 words of up to 80 bits. Every RAM sits behind mzd_ram_sp or
# mzd_ram_1r1w and maps to macros.
export SYNTH_MEMORY_MAX_BITS = 81920

export CORNERS             = WC BC
export CORNER              = WC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The RAM wrappers of rtl/common map to these macros under MZD_ASAP7_MACROS.
# syn/timing.tcl reads the same list of Liberty views.
MZD_MACROS                 = fakeram7_256x256 fakeram_256x128 fakeram7_64x256 fakeram7_128x64 \
                             fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS     = $(foreach macro,$(MZD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(MZD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY     = fake.*
# The macro placer keeps the halo free on every side, also against the core
# edge, where the port pins sit. The placement blockage stays at 2 um, so the
# hold buffers of the port and macro pins have room beside the macros.
export MACRO_PLACE_HALO    = 6 6
export MACRO_BLOCKAGE_HALO = 2

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.5

# Hold repair runs after clock tree synthesis and after global routing, each
# time against the worse of the two corners, and never after detailed routing.
# The margin keeps 10 ps in hand for the routed parasitics, which left a
# port-to-macro path of mzd_sched 3.4 ps short at the BC corner without it.
export HOLD_SLACK_MARGIN   = 10
