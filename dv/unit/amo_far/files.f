rtl/bzm_pkg.sv
rtl/amo/bzm_amo_pkg.sv
rtl/amo/bzm_amo_far.sv
