# SYNTHESIS SETTINGS
SYNTH_DIR     ?= $(BUILD)/synth
SYNTH_THREADS ?= 4
ASAP7_DIR     ?= $(FLOW_HOME)/platforms/asap7

# Slow corner, RVT, in the order of the platform's WC list. The macros come last
# because the first library sets the time unit.
ASAP7_CELL_LIBS := \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_MACROS := fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_LIBS := $(addprefix $(ASAP7_DIR)/lib/NLDM/,$(ASAP7_CELL_LIBS) $(addsuffix .lib,$(ASAP7_MACROS)))
SYNTH_LEFS := $(addprefix $(ASAP7_DIR)/lef/,asap7_tech_1x_201209.lef \
  asap7sc7p5t_28_R_1x_220121a.lef $(addsuffix .lef,$(ASAP7_MACROS)))
SYNTH_SDC  := syn/bzm_top.sdc
SYNTH_UNITS := u_req u_mshr u_scope u_fair u_data u_wb u_axi u_csr

.PHONY: synth

# FULL-SIZE SYNTHESIS
synth:
	@test -d "$(ASAP7_DIR)" || { echo "synth: ASAP7 platform not found at '$(ASAP7_DIR)' (set FLOW_HOME)"; exit 1; }
	@echo "synth: $(TOP) at the slow corner, reports in $(SYNTH_DIR)"
	@SYNTH="$(SYNTH)" SYNTH_TOP="$(TOP)" SYNTH_FILELIST="$(RTL_F)" SYNTH_LIBS="$(SYNTH_LIBS)" \
	  SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_SDC="$(SYNTH_SDC)" SYNTH_DONT_USE="$(ASAP7_DONT_USE)" \
	  SYNTH_RESET=i_rst_n SYNTH_UNITS="$(SYNTH_UNITS)" SYNTH_THREADS=$(SYNTH_THREADS) \
	  SYNTH_OUT="$(SYNTH_DIR)" sh tools/synth.sh
