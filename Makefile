BUILD       ?= build
VERILATOR   ?= verilator
SLANG       ?= slang
JOBS        ?= 2

include tools/tools.mk
-include syn/syn.mk
-include pnr/pnr.mk
include rtl/amo/amo.mk

RTL_F       := rtl/bzm.f
RTL_SIM_F   := rtl/bzm_sim.f
MACRO_MODELS := $(addprefix rtl/,$(shell cat rtl/bzm_macros.f))
TOP         := bzm_top

.PHONY: all lint lint-verilator lint-slang elab test unit-test tb-test model model-run mutants formal gates clean

all: lint elab test

# LINT
# The slice and the atomic and reduction unit, each as its own top.
lint: lint-verilator lint-slang amo-lint

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -F $(RTL_SIM_F)

lint-slang:
	$(SLANG) --top $(TOP) -F $(RTL_SIM_F)

# ELABORATION CHECK
# The macro models are read as trusted cells, so only the slice's own logic is judged.
elab: amo-elab
	@mkdir -p $(BUILD)/elab
	$(SYNTH_LINT) --top $(TOP) $(addprefix --ours ,$(MACRO_MODELS)) -F $(RTL_F) > $(BUILD)/elab/lint.log 2>&1 || (cat $(BUILD)/elab/lint.log; exit 1)
	@cat $(BUILD)/elab/lint.log

# TESTS
include dv/unit/unit.mk
-include dv/tb/tb.mk
include dv/amo/amo.mk

test: unit-test tb-test amo-test

# MUTANTS
# Units whose share of the mutant table runs, rows run at once and compile jobs of each row.
MUTANT_UNITS      ?= req mshr scope fair data wb axi csr
MUTANT_JOBS       ?= $(JOBS)
MUTANT_BUILD_JOBS ?= 1

mutants:
	SIM="$(SIM)" SIM_VERILATE="$(SIM_VERILATE)" SIM_ELAB="$(SIM_ELAB)" MUTANT_JOBS="$(MUTANT_JOBS)" \
	  MUTANT_BUILD_JOBS="$(MUTANT_BUILD_JOBS)" bash dv/mutants/run.sh $(BUILD)/mutants $(MUTANT_UNITS)

# FORMAL PROOFS
# Each proof reads a copy of the slice package with the sizes below reduced. A proof
# passes only when sby exits 0 and every task of its .sby file logs a pass, so a
# failed, undecided or cut-off task fails the target.
SBY            ?= sby
FORMAL_DIR     := build/formal
FORMAL_TIMEOUT ?= 1800
FORMAL_PROOFS  := mshr_fifo mshr_slots mshr_open mshr_walk scope_fence wb_order wb_issue \
                  fair_replay
FORMAL_SIZES_mshr_slots  := TARGETS=4 TARGET_W=2 TARGET_CNT_W=3
FORMAL_SIZES_mshr_open   := ENTRIES=4 ENTRY_W=2 ENTRY_CNT_W=3 TARGETS=4 TARGET_W=2 TARGET_CNT_W=3 \
                            ADDR_W=9 REGION_GRAIN_W=5 SETS=2 SET_W=1 WAYS=2 WAY_W=1 TXN_TAG_W=1 \
                            REQ_ID_W=4 EPOCH_W=2 FENCES=2 FENCE_W=1
FORMAL_SIZES_mshr_walk   := ENTRIES=2 ENTRY_W=1 ENTRY_CNT_W=2 TARGETS=4 TARGET_W=2 TARGET_CNT_W=3 \
                            ADDR_W=9 REGION_GRAIN_W=5 SETS=2 SET_W=1 WAYS=2 WAY_W=1 TXN_TAG_W=1 \
                            REQ_ID_W=4 EPOCH_W=2 FENCES=2 FENCE_W=1
FORMAL_SIZES_scope_fence := FENCES=2 FENCE_W=1 ENTRIES=4 ENTRY_W=2 ENTRY_CNT_W=3 WCOUNT_W=3
FORMAL_SIZES_wb_order    := WB_ENTRIES=4 WB_W=2 WB_CNT_W=3 FWT_ENTRIES=2 FWT_CNT_W=2 ENTRIES=2 \
                            ENTRY_W=1 ENTRY_CNT_W=2 AXI_ID_W=1 ADDR_W=9 REGION_GRAIN_W=5 SETS=2 \
                            SET_W=1 SECTOR_BITS=8 SECTOR_BYTES=1 AXI_DATA_W=8 AXI_STRB_W=1 \
                            MASK_W=2 CHUNK_BITS=16 REQ_ID_W=4 TXN_TAG_W=1 EPOCH_W=2
FORMAL_SIZES_wb_issue    := $(FORMAL_SIZES_wb_order)
FORMAL_SIZES_fair_replay := RQ_ENTRIES=4 RQ_W=2 RQ_CNT_W=3 REQ_ID_W=4 REQUESTERS=16 PERIOD_W=4 \
                            FAIR_PERIOD_RESET=8 ENTRIES=4 ENTRY_W=2 ENTRY_CNT_W=3 ADDR_W=9 \
                            REGION_GRAIN_W=5 SETS=2 SET_W=1 MASK_W=2 SECTOR_BYTES=1 \
                            WDB_ENTRIES=2 WDB_W=1 TXN_TAG_W=1 TARGETS=4 TARGET_W=2 \
                            TARGET_CNT_W=3 WB_ENTRIES=2 WB_W=1 WB_CNT_W=2 EPOCH_W=2

formal: $(addprefix formal-,$(FORMAL_PROOFS))

formal-%:
	@mkdir -p $(FORMAL_DIR)/pkg/$*
	python3 dv/formal/reduce_pkg.py rtl/bzm_pkg.sv $(FORMAL_DIR)/pkg/$*/bzm_pkg.sv $(FORMAL_SIZES_$*)
	TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -j $(JOBS) --prefix $(FORMAL_DIR)/$* \
	  dv/formal/$*.sby > $(FORMAL_DIR)/$*.log 2>&1 || (tail -30 $(FORMAL_DIR)/$*.log; exit 1)
	@tasks=$$(sed -n '/^\[tasks\]/,/^\[options\]/p' dv/formal/$*.sby | grep -c -v -e '^\[' -e '^$$'); \
	  passed=$$(grep -c -E 'DONE \([A-Z]+, rc=0\)' $(FORMAL_DIR)/$*.log); \
	  test $$passed -eq $$(( tasks > 0 ? tasks : 1 )) \
	  || (echo "formal-$*: $$passed of $$tasks tasks passed"; exit 1)
	@grep -E "summary: (Elapsed clock|engine)|DONE" $(FORMAL_DIR)/$*.log

# GATE-LEVEL CHECKS
# The netlist of make synth runs one top-level test with the kit's cell models, and a
# four-state run from unknown values must leave reset with every control output known.
GATES_DIR     := $(BUILD)/gates
GATES_NETLIST := $(SYNTH_DIR)/$(TOP).v
GATES_TEST    ?= smoke
GATES_SEED    ?= 1
GATES_CYCLES  ?= 20000

$(GATES_NETLIST): $(wildcard rtl/*.sv rtl/*.f) $(SYNTH_SDC)
	$(MAKE) synth

gates: $(GATES_NETLIST) $(TB_SRCS) $(TB_HDRS) dv/gates/x_reset_tb.sv
	@SIM="$(SIM)" SIM_VERILATE="$(SIM_VERILATE)" GATES_OUT="$(GATES_DIR)" GATES_NETLIST="$(GATES_NETLIST)" \
	  GATES_CELLS="$(ASAP7_DIR)/verilog/stdcell" GATES_MACROS="$(MACRO_MODELS)" GATES_PKG=rtl/bzm_pkg.sv \
	  GATES_TB_FLAGS='$(TB_VFLAGS)' GATES_TB_SRCS="$(abspath $(TB_SRCS))" GATES_TEST=$(GATES_TEST) \
	  GATES_SEED=$(GATES_SEED) GATES_CYCLES=$(GATES_CYCLES) GATES_X_TB=dv/gates/x_reset_tb.sv \
	  GATES_X_TOP=x_reset_tb sh tools/gates.sh

# PROTOCOL MODELS
model:
	MODEL_OUT=$(abspath $(BUILD))/model sh dv/model/run.sh scope_msg CONFIG=1
	MODEL_OUT=$(abspath $(BUILD))/model sh dv/model/run.sh scope_msg CONFIG=2
	MODEL_OUT=$(abspath $(BUILD))/model sh dv/model/run.sh scope_msg CONFIG=3
	MODEL_OUT=$(abspath $(BUILD))/model sh dv/model/run.sh scope_msg CONFIG=4 NREQ=3
	MODEL_OUT=$(abspath $(BUILD))/model sh dv/model/run.sh pipeline

# One model run with the arguments of a row of the protocol model notes
model-run:
	@test -n "$(MODEL_ARGS)" || { echo "model-run: set MODEL_ARGS, for example MODEL_ARGS=\"scope_msg CONFIG=3\""; exit 1; }
	MODEL_OUT=$(abspath $(BUILD))/model sh dv/model/run.sh $(MODEL_ARGS)

clean:
	rm -rf $(BUILD)
