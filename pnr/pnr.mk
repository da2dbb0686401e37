# LAYOUT AT REDUCED SIZES
# Sizes of the slice package for the layout, applied by dv/formal/reduce_pkg.py.
PNR_SIZES := \
  WAYS=4 WAY_W=2 \
  ENTRIES=64 ENTRY_W=6 ENTRY_CNT_W=7 AXI_ID_W=6 \
  TARGETS=64 TARGET_W=6 TARGET_CNT_W=7 \
  FENCES=4 FENCE_W=2 \
  WB_ENTRIES=4 WB_W=2 WB_CNT_W=3 \
  WDB_ENTRIES=16 WDB_W=4 \
  RQ_ENTRIES=8 RQ_W=3 RQ_CNT_W=4 \
  REQUESTERS=16 REQ_ID_W=4 \
  FWT_ENTRIES=4 FWT_CNT_W=3

PNR_DIR      ?= $(BUILD)/pnr
PNR_CORES    ?= 3
PNR_BUDGET_S ?= 3600
FLOW_HOME    ?= /opt/orfs/flow

# Macros whose abstract the layout reads with a wider blockage (see pnr/config.mk)
PNR_BLOCKED_MACROS := $(shell sed -n 's/^PNR_BLOCKED_MACROS *= *//p' pnr/config.mk)

PNR_ROOT     = $(abspath $(PNR_DIR))
PNR_FILELIST = $(PNR_ROOT)/rtl/bzm.f
PNR_WORK     = $(PNR_ROOT)/flow
PNR_RESULTS  = $(PNR_WORK)/results/asap7/$(TOP)/base
PNR_NETLIST  = $(PNR_ROOT)/synth/$(TOP).v
PNR_FLOW     = $(MAKE) -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath pnr/config.mk) \
  WORK_HOME=$(PNR_WORK) FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$(shell command -v $(PNR)) \
  SYNTH_NETLIST_FILES=$(PNR_NETLIST) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-rtl pnr-synth pnr-flow pnr-signoff pnr-equiv pnr-check

pnr: pnr-check

# Reduced package and a file list that reads it in place of the shipped one
pnr-rtl:
	@test -d "$(ASAP7_DIR)" || { echo "pnr: ASAP7 platform not found at '$(ASAP7_DIR)' (set FLOW_HOME)"; exit 1; }
	@mkdir -p $(PNR_ROOT)/rtl
	python3 dv/formal/reduce_pkg.py rtl/bzm_pkg.sv $(PNR_ROOT)/rtl/bzm_pkg.sv $(PNR_SIZES)
	@{ echo $(PNR_ROOT)/rtl/bzm_pkg.sv; \
	   for file in $$(grep -v '^bzm_pkg.sv$$' rtl/bzm_files.f) $$(cat rtl/bzm_macros.f); do \
	     echo $(abspath rtl)/$$file; done; } > $(PNR_FILELIST)
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -f $(PNR_FILELIST)

pnr-synth: pnr-rtl
	@rm -rf $(PNR_ROOT)/synth
	@SYNTH="$(SYNTH)" SYNTH_TOP="$(TOP)" SYNTH_FILELIST="$(PNR_FILELIST)" SYNTH_LIBS="$(SYNTH_LIBS)" \
	  SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_SDC="$(SYNTH_SDC)" SYNTH_DONT_USE="$(ASAP7_DONT_USE)" \
	  SYNTH_RESET=i_rst_n SYNTH_UNITS="$(SYNTH_UNITS)" SYNTH_THREADS=$(PNR_CORES) \
	  SYNTH_STAGES="$(PNR_ROOT)/synth/stages" SYNTH_OUT="$(PNR_ROOT)/synth" sh tools/synth.sh

# The flow starts from the netlist. Its own synthesis step would copy the netlist in
# again and redo every stage, so the copies are made here and named old to make.
pnr-flow:
	@test -n "$(shell command -v $(PNR))" || { echo "pnr: the router '$(PNR)' is not installed"; exit 1; }
	@rm -rf $(PNR_WORK) $(PNR_ROOT)/flow.done
	@mkdir -p $(PNR_RESULTS) $(PNR_WORK)/lef
	for macro in $(PNR_BLOCKED_MACROS); do \
	  python3 pnr/block_macro.py $(ASAP7_DIR)/lef/$$macro.lef $(PNR_WORK)/lef/$$macro.lef M4 || exit 1; done
	cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish \
	  > $(PNR_ROOT)/flow.log 2>&1 || (tail -40 $(PNR_ROOT)/flow.log; exit 1)
	@touch $(PNR_ROOT)/flow.done

pnr-signoff:
	@rm -f $(PNR_WORK)/reports/asap7/$(TOP)/base/signoff.rpt
	$(PNR_FLOW) RUN_SCRIPT=$(abspath pnr/signoff.tcl) RUN_LOG_NAME_STEM=signoff run \
	  > $(PNR_ROOT)/signoff.log 2>&1 || (tail -20 $(PNR_ROOT)/signoff.log; exit 1)

pnr-equiv:
	SYNTH="$(SYNTH)" EQUIV="$(EQUIV)" EQUIV_TOP=$(TOP) EQUIV_FILELIST=$(PNR_FILELIST) \
	  EQUIV_LIBS="$(SYNTH_LIBS)" EQUIV_NETLIST=$(PNR_RESULTS)/6_final.v \
	  EQUIV_STAGES=$(PNR_ROOT)/synth/stages EQUIV_CLOCK=i_clk EQUIV_BUDGET=$(PNR_BUDGET_S) \
	  EQUIV_THREADS=$(PNR_CORES) EQUIV_OUT=$(PNR_ROOT)/equiv sh tools/equiv.sh

# A layout that stops short still gets its reports and proof where it can, and the
# check then fails on what is missing.
pnr-check:
	$(MAKE) pnr-synth
	-$(MAKE) pnr-flow
	-$(MAKE) pnr-signoff
	-$(MAKE) pnr-equiv
	python3 pnr/check.py $(PNR_ROOT)
