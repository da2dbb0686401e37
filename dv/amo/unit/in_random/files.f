+incdir+dv/amo/unit/common
rtl/bzm_pkg.sv
rtl/amo/bzm_amo_pkg.sv
rtl/amo/bzm_amo_in.sv
