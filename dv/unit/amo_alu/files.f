rtl/bzm_pkg.sv
rtl/amo/bzm_amo_pkg.sv
rtl/amo/bzm_amo_alu_pkg.sv
rtl/amo/bzm_amo_alu_fadd.sv
rtl/amo/bzm_amo_alu.sv
dv/unit/amo_alu/alu_harness.sv
