+incdir+dv/amo/unit/common
-F rtl/bzm_macros.f
rtl/bzm_pkg.sv
rtl/bzm_ram_1r1w.sv
rtl/amo/bzm_amo_pkg.sv
rtl/amo/bzm_amo_hold.sv
