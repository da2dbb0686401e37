export DESIGN_NAME     = bzm_top
export DESIGN_NICKNAME = bzm_top
export PLATFORM        = asap7

PNR_SETTINGS := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# NETLIST AND CONSTRAINTS
# The netlist comes from the project's own synthesis, passed in SYNTH_NETLIST_FILES.
export SDC_FILE = $(PNR_SETTINGS)/../syn/bzm_top.sdc

# MACROS
PNR_MACROS = fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Each macro gets its halo in full on every side, with cells kept out of it. Halos
# shared between neighbours let the placer leave 2 um channels at the pin edges of
# the tag slices, too narrow for the router to reach the pins.
export RTLMP_ARGS = -halo_width $(word 1,$(MACRO_PLACE_HALO)) -halo_height $(word 2,$(MACRO_PLACE_HALO)) \
  -use_full_halo -keep_halos -target_util $(PLACE_DENSITY)

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.60

# RESET TIMING
# The reset is untimed from the floorplan until the clock tree step, because it
# reaches every register unbuffered until placement builds its tree.
export PRE_FLOORPLAN_TCL = $(PNR_SETTINGS)/reset_untimed.tcl
export PRE_CTS_TCL       = $(PNR_SETTINGS)/reset_timed.tcl
