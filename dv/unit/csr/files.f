rtl/bzm_pkg.sv
rtl/bzm_region_table.sv
rtl/bzm_csr.sv
dv/unit/csr/csr_harness.sv
