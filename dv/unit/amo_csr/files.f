rtl/bzm_pkg.sv
rtl/amo/bzm_amo_pkg.sv
rtl/bzm_region_table.sv
rtl/amo/bzm_amo_csr.sv
dv/unit/amo_csr/csr_harness.sv
