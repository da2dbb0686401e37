# ATOMIC AND REDUCTION UNIT
AMO_TOP     := bzm_amo_top
AMO_F       := rtl/amo/bzm_amo.f
AMO_SIM_F   := rtl/amo/bzm_amo_sim.f
AMO_VLT     := rtl/amo/lint.vlt
AMO_SYNTH_DIR   ?= $(BUILD)/amo/synth
AMO_SYNTH_SDC   := syn/bzm_amo_top.sdc
AMO_SYNTH_UNITS := u_in u_hold u_buf u_alu u_far u_down u_csr

.PHONY: amo-lint amo-lint-verilator amo-lint-slang amo-elab amo-synth

# LINT
amo-lint: amo-lint-verilator amo-lint-slang

amo-lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(AMO_TOP) rtl/lint.vlt $(AMO_VLT) -F $(AMO_SIM_F)

amo-lint-slang:
	$(SLANG) --top $(AMO_TOP) -F $(AMO_SIM_F)

# ELABORATION CHECK
# As for the slice, the macro models are read as trusted cells.
amo-elab:
	@mkdir -p $(BUILD)/amo/elab
	$(SYNTH_LINT) --top $(AMO_TOP) $(addprefix --ours ,$(MACRO_MODELS)) -F $(AMO_F) > $(BUILD)/amo/elab/lint.log 2>&1 \
	  || (cat $(BUILD)/amo/elab/lint.log; exit 1)
	@cat $(BUILD)/amo/elab/lint.log

# FULL-SIZE SYNTHESIS
# The slice's libraries and settings, with the unit's own SDC and units.
amo-synth:
	@test -d "$(ASAP7_DIR)" || { echo "amo-synth: ASAP7 platform not found at '$(ASAP7_DIR)' (set FLOW_HOME)"; exit 1; }
	@echo "amo-synth: $(AMO_TOP) at the slow corner, reports in $(AMO_SYNTH_DIR)"
	@SYNTH="$(SYNTH)" SYNTH_TOP="$(AMO_TOP)" SYNTH_FILELIST="$(AMO_F)" SYNTH_LIBS="$(SYNTH_LIBS)" \
	  SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_SDC="$(AMO_SYNTH_SDC)" SYNTH_DONT_USE="$(ASAP7_DONT_USE)" \
	  SYNTH_RESET=i_rst_n SYNTH_UNITS="$(AMO_SYNTH_UNITS)" SYNTH_THREADS=$(SYNTH_THREADS) \
	  SYNTH_DERATE=$(AMO_SYNTH_DERATE) \
	  SYNTH_OUT="$(AMO_SYNTH_DIR)" sh tools/synth.sh

# UNIT CHECKS
# Directed checks of single units, built with Verilator and run in both simulators.
AMO_UNITS     := in in_random hold hold_random down down_random front
AMO_UNIT_OUT  := $(BUILD)/amo/unit
AMO_UNIT_SEED ?= 1

.PHONY: amo-test amo-unit-test $(addprefix amo-unit-,$(AMO_UNITS))

amo-test: amo-unit-test

amo-unit-test: $(addprefix amo-unit-,$(AMO_UNITS))

define amo_unit_rules
amo-unit-$(1):
	@mkdir -p $(AMO_UNIT_OUT)/$(1)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) -Wno-fatal --Mdir $(AMO_UNIT_OUT)/$(1)/vl -o tb \
	  -f dv/amo/unit/$(1)/files.f dv/amo/unit/$(1)/tb.sv --top-module tb \
	  > $(AMO_UNIT_OUT)/$(1)/vl-build.log 2>&1 || (tail -30 $(AMO_UNIT_OUT)/$(1)/vl-build.log; exit 1)
	@echo "amo unit $(1) verilator seed $(AMO_UNIT_SEED)"
	@$(AMO_UNIT_OUT)/$(1)/vl/tb +seed=$(AMO_UNIT_SEED) > $(AMO_UNIT_OUT)/$(1)/vl.log 2>&1 || { tail -20 $(AMO_UNIT_OUT)/$(1)/vl.log; exit 1; }
	@grep -q '^PASS ' $(AMO_UNIT_OUT)/$(1)/vl.log || { tail -20 $(AMO_UNIT_OUT)/$(1)/vl.log; exit 1; }
	@echo "amo unit $(1) simulator seed $(AMO_UNIT_SEED)"
	@$(SIM) -f dv/amo/unit/$(1)/files.f dv/amo/unit/$(1)/tb.sv --top tb --seed $(AMO_UNIT_SEED) +seed=$(AMO_UNIT_SEED) \
	  > $(AMO_UNIT_OUT)/$(1)/sim.log 2>&1 || { tail -20 $(AMO_UNIT_OUT)/$(1)/sim.log; exit 1; }
	@grep -q '^PASS ' $(AMO_UNIT_OUT)/$(1)/sim.log || { tail -20 $(AMO_UNIT_OUT)/$(1)/sim.log; exit 1; }
endef

$(foreach u,$(AMO_UNITS),$(eval $(call amo_unit_rules,$(u))))
