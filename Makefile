BUILD       ?= build
VERILATOR   ?= verilator
SLANG       ?= slang
JOBS        ?= 2

include tools/tools.mk
-include syn/syn.mk

RTL_F       := rtl/bzm.f
RTL_SIM_F   := rtl/bzm_sim.f
MACRO_MODELS := $(addprefix rtl/,$(shell cat rtl/bzm_macros.f))
TOP         := bzm_top

.PHONY: all lint lint-verilator lint-slang elab test unit-test tb-test model mutants clean

all: lint elab test

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -F $(RTL_SIM_F)

lint-slang:
	$(SLANG) --top $(TOP) -F $(RTL_SIM_F)

# ELABORATION CHECK
# The macro models are read as trusted cells, so only the slice's own logic is judged.
elab:
	@mkdir -p $(BUILD)/elab
	$(SYNTH_LINT) --top $(TOP) $(addprefix --ours ,$(MACRO_MODELS)) -F $(RTL_F) > $(BUILD)/elab/lint.log 2>&1 || (cat $(BUILD)/elab/lint.log; exit 1)
	@cat $(BUILD)/elab/lint.log

# TESTS
include dv/unit/unit.mk
-include dv/tb/tb.mk

test: unit-test tb-test

# MUTANTS
# Units whose share of the mutant table runs; a unit joins once its tests pass.
MUTANT_UNITS ?= mshr scope fair wb csr

mutants:
	SIM="$(SIM)" SIM_VERILATE="$(SIM_VERILATE)" SIM_ELAB="$(SIM_ELAB)" bash dv/mutants/run.sh $(BUILD)/mutants $(MUTANT_UNITS)

# PROTOCOL MODELS
model:
	MODEL_OUT=$(abspath $(BUILD))/model sh dv/model/run.sh scope_msg CONFIG=1
	MODEL_OUT=$(abspath $(BUILD))/model sh dv/model/run.sh scope_msg CONFIG=2
	MODEL_OUT=$(abspath $(BUILD))/model sh dv/model/run.sh scope_msg CONFIG=3
	MODEL_OUT=$(abspath $(BUILD))/model sh dv/model/run.sh scope_msg CONFIG=4 NREQ=3
	MODEL_OUT=$(abspath $(BUILD))/model sh dv/model/run.sh pipeline

clean:
	rm -rf $(BUILD)
