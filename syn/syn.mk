# SYNTHESIS SETTINGS
SYNTH_DIR     ?= $(BUILD)/synth
SYNTH_THREADS ?= 4

# The slice is built for paths 8% longer than its layout estimate. The netlist view,
# timed before repair, then keeps about 100 ps where the plain build kept 12 ps.
SYNTH_DERATE  ?= 0.08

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
	  SYNTH_DERATE=$(SYNTH_DERATE) SYNTH_OUT="$(SYNTH_DIR)" sh tools/synth.sh

# ATOMIC UNIT ALU ALONE
# The lane ALU alone, to check its two stages. AMO_ALU_SDC selects the
# port budgets: the ALU's own (inputs from the buffer's register and RAM) or the unit's.
AMO_ALU_SYNTH_DIR ?= $(BUILD)/amo/alu_synth
AMO_ALU_SDC       ?= syn/bzm_amo_alu.sdc

# Synthesis otherwise builds the ALU's adders only as fast as its layout estimate asks,
# and the netlist view, timed before repair, then misses by some percent. The unit's
# targets share the figure.
AMO_SYNTH_DERATE ?= 0.08

.PHONY: amo-alu-synth

amo-alu-synth:
	@test -d "$(ASAP7_DIR)" || { echo "amo-alu-synth: ASAP7 platform not found at '$(ASAP7_DIR)' (set FLOW_HOME)"; exit 1; }
	@echo "amo-alu-synth: bzm_amo_alu at the slow corner with $(AMO_ALU_SDC), reports in $(AMO_ALU_SYNTH_DIR)"
	@SYNTH="$(SYNTH)" SYNTH_TOP=bzm_amo_alu SYNTH_FILELIST=rtl/amo/bzm_amo_alu.f SYNTH_LIBS="$(SYNTH_LIBS)" \
	  SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_SDC=$(AMO_ALU_SDC) SYNTH_DONT_USE="$(ASAP7_DONT_USE)" \
	  SYNTH_RESET=i_rst_n SYNTH_UNITS="g_fadd" SYNTH_THREADS=$(JOBS) SYNTH_DERATE=$(AMO_SYNTH_DERATE) \
	  SYNTH_OUT="$(AMO_ALU_SYNTH_DIR)" sh tools/synth.sh
