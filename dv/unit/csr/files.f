rtl/bzm_pkg.sv
rtl/bzm_csr.sv
dv/unit/csr/csr_harness.sv
