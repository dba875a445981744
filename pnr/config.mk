# ============================================================================
# config.mk : Layout settings of the pnr build on ASAP7
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# DESIGN_NAME is the top (tg_top or one unit) and SYNTH_NETLIST_FILES its
# netlist, both given by the Makefile.
export PLATFORM        = asap7
export DESIGN_NAME     ?= tg_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE        = $(dir $(DESIGN_CONFIG))../syn/tg_top.sdc

# ----------------------------------------------------------------------------
# Macros and corners
# ----------------------------------------------------------------------------
MACRO_NAMES = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 \
              fakeregfile_128x64 fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# The macros have one Liberty file each, which both corners share.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2

# The port delays count from the clock at one register from the floorplan
# on, as the SDC describes.
export POST_SYNTH_TCL     = $(dir $(DESIGN_CONFIG))synth_post.tcl

# The reset reaches every control register through one unbuffered net until
# placement buffers it, so the floorplan repairs time the data paths alone.
export PRE_FLOORPLAN_TCL  = $(dir $(DESIGN_CONFIG))floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))floorplan_post.tcl

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# Hold is repaired with 20 ps in hand, because the macros' 50 ps hold time
# on write data lost half a picosecond between repair and extraction.
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL      = $(dir $(DESIGN_CONFIG))cts_post.tcl

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))final_corners.tcl
