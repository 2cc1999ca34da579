# ============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# ============================================================================

JX_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# ----------------------------------------------------------------------------
# Design and size
# ----------------------------------------------------------------------------
# JX_SIZE selects the file list (full: 16 ports, reduced: 4 ports).
# DESIGN_NAME may name a single unit to synthesize it on its own.
JX_SIZE                ?= reduced
export PLATFORM         = asap7
export DESIGN_NAME     ?= jx_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)_$(JX_SIZE)

JX_FILELIST             = $(JX_ROOT)/rtl/jx_$(JX_SIZE).f
export VERILOG_FILES    = $(addprefix $(JX_ROOT)/,$(filter rtl/%.v,$(shell cat $(JX_FILELIST))))
export VERILOG_INCLUDE_DIRS = $(JX_ROOT)/rtl
export VERILOG_DEFINES  = -D JX_ASAP7_MACROS \
                          $(patsubst +define+%,-D %,$(filter +define+%,$(shell cat $(JX_FILELIST))))
export SDC_FILE         = $(JX_ROOT)/syn/constraints.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
# The platform adder map is left out, so adders stay with the generic map
export ADDER_MAP_FILE     =

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
JX_MACROS               = fakeram7_128x64 fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach m,$(JX_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(JX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
# Every pin of a RAM macro sits on one edge, and the rows stop 2 um short of
# each macro. A 4 um halo leaves 4 um of rows between neighbouring macros,
# so the clock and hold buffers of the macro pins can be placed next to them.
export MACRO_PLACE_HALO = 4 4

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.55
# Hold is repaired to 20 ps above zero, so that the small changes of
# detailed routing cannot leave a BC hold path just below it
export HOLD_SLACK_MARGIN = 20

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(JX_ROOT)/syn/signoff.tcl

# ----------------------------------------------------------------------------
# Settings of one unit
# ----------------------------------------------------------------------------
# syn/config_<unit>.mk, where it exists, overrides the settings above for
# that unit alone, so that a change to it leaves the other layouts standing.
-include $(JX_ROOT)/syn/config_$(DESIGN_NAME).mk
