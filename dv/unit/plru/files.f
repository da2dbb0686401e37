rtl/bzm_pkg.sv
rtl/bzm_req_plru.sv
rtl/bzm_req_victim.sv
