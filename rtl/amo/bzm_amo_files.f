../bzm_pkg.sv
../bzm_ram_1r1w.sv
../bzm_region_table.sv
bzm_amo_pkg.sv
bzm_amo_alu_pkg.sv
bzm_amo_in.sv
bzm_amo_hold.sv
bzm_amo_buf_pick.sv
bzm_amo_buf.sv
bzm_amo_alu_fadd.sv
bzm_amo_alu.sv
bzm_amo_far.sv
bzm_amo_down.sv
bzm_amo_csr.sv
bzm_amo_top.sv
