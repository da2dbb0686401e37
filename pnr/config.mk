export DESIGN_NAME     = bzm_top
export DESIGN_NICKNAME = bzm_top
export PLATFORM        = asap7

PNR_SETTINGS := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# NETLIST AND CONSTRAINTS
# The netlist comes from the project's own synthesis, passed in SYNTH_NETLIST_FILES.
export SDC_FILE = $(PNR_SETTINGS)/../syn/bzm_top.sdc

# MACROS
PNR_MACROS = fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

# The tag slices are read with M4 blocked over their whole width, as the data
# macros are. Their platform abstract leaves M4 open for 0.1 um beside the pins,
# with supply pins 0.048 um from the edge, and the router put vias and area patches
# into that strip that break the spacing to the supply pins. The copy is made in the
# work folder by pnr/block_macro.py.
PNR_BLOCKED_MACROS = fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(filter-out $(PNR_BLOCKED_MACROS),$(PNR_MACROS)),$(PLATFORM_DIR)/lef/$(macro).lef) \
  $(foreach macro,$(PNR_BLOCKED_MACROS),$(WORK_HOME)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Macros are placed in back-to-back columns with their pin edges facing open core.
export MACRO_PLACEMENT_TCL = $(PNR_SETTINGS)/macro_place.tcl

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# CLOCK TREE
# Skew is bounded at 60 ps, so that the smallest insertion of the tree, on which the
# inputs' minimum delay counts, stays near the largest. The tree builder and timing
# repair otherwise spend up to a tenth of the period on skew, and one layout put a
# tag slice's clock 187 ps ahead of the latest register at the fast corner.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 60

# FLOORPLAN AND PLACEMENT
export DIE_AREA         = 0 0 500 500
export CORE_AREA        = 10 10 490 490
export PLACE_DENSITY    = 0.50

# RESET TIMING
# The reset is untimed from the floorplan until the clock tree step, because it
# reaches every register unbuffered until placement builds its tree.
export PRE_FLOORPLAN_TCL = $(PNR_SETTINGS)/reset_untimed.tcl
export PRE_CTS_TCL       = $(PNR_SETTINGS)/reset_timed.tcl
