rtl/bzm_pkg.sv
rtl/bzm_scope.sv
