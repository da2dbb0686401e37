rtl/bzm_pkg.sv
rtl/bzm_scope.sv
dv/formal/scope_check.sv
dv/formal/scope_bind.sv
