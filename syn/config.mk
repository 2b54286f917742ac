# ============================================================================
# config.mk
# OpenROAD-flow-scripts settings for kay_inr on ASAP7
# ============================================================================

# The netlist comes from the project's own synthesis (SYNTH_NETLIST_FILES,
# set by the make target), so no synthesis variable is given here.

export DESIGN_NAME = kay_inr
export PLATFORM    = asap7
export SDC_FILE    = $(DESIGN_DIR)/kay_inr.sdc

# ----------------------------------------------------------------------------
# Register-file macros
# ----------------------------------------------------------------------------

REGFILE_MACROS = fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(REGFILE_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(REGFILE_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The macros have abstracts only, so the merged GDS leaves them empty.
export GDS_ALLOW_EMPTY = fake.*

# Tile pins sit on M4 along the left and right edges. Facing tiles 2 um apart
# left the router with spacing faults and shorts between their pins, so the
# tiles are kept 6 um apart side by side. Std cells keep 2 um away.
export MACRO_PLACE_HALO    = 6 1
export MACRO_BLOCKAGE_HALO = 2

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# The macros have one typical library, which is used at both corners.

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

# The core is about a third full with the reduced build.
export DIE_AREA      = 0 0 500 500
export CORE_AREA     = 2 2 498 498
export PLACE_DENSITY = 0.55

# Register files are kept 15 um inside the core. Their power straps and pins
# are on M4, which also carries the pins on the left and right edges, and a
# tile at the edge left the router with spacing faults and shorts there.
export RTLMP_FENCE_LX = 17
export RTLMP_FENCE_LY = 17
export RTLMP_FENCE_UX = 483
export RTLMP_FENCE_UY = 483

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# Hold is repaired to 10 ps above zero, because the routed parasitics took
# the fast corner's hold slack within 1 ps of zero after a repair to zero.

export HOLD_SLACK_MARGIN = 10

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/report_corners.tcl
