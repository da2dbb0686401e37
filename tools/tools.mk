# Commands of the simulator, synthesis, router and equivalence checker
SIM          ?= poppy sim
SIM_VERILATE ?= poppy verilate
SYNTH        ?= gatesyn
SYNTH_LINT   ?= gatesyn lint --rules chip --no-latches
PNR          ?= laypnr
EQUIV        ?= eqcheck
SIM_ELAB     ?= poppy elab

# MUTANT EQUIVALENCE
# One unit with a waived mutant row against the unit itself, from reset (outside CI).
EQUIV_UNIT_M23 := bzm_axi rtl/bzm_pkg.sv rtl/bzm_axi_read.sv rtl/bzm_axi_write.sv rtl/bzm_axi.sv
EQUIV_UNIT_M24 := bzm_data_bank rtl/bzm_pkg.sv rtl/macros/fakeram7_256x256.sv rtl/bzm_ram_1p.sv \
                  rtl/bzm_data_bank.sv

mutant-equiv-%:
	SYNTH="$(SYNTH)" EQUIV="$(EQUIV)" SYNTH_LIBS="$(SYNTH_LIBS)" \
	  bash tools/mutant_equiv.sh $(BUILD)/equiv/$* $* $(EQUIV_UNIT_$*)
