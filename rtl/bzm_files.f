bzm_pkg.sv
bzm_ram_1p.sv
bzm_ram_1r1w.sv
bzm_region_table.sv
bzm_csr.sv
bzm_req_port.sv
bzm_req_front.sv
bzm_req_tags.sv
bzm_req_plru.sv
bzm_req_victim.sv
bzm_req_decide.sv
bzm_req_visit.sv
bzm_req.sv
bzm_mshr_fifo.sv
bzm_mshr_slots.sv
bzm_mshr_cam.sv
bzm_mshr.sv
bzm_scope.sv
bzm_fair.sv
bzm_data_bank.sv
bzm_data_rsp.sv
bzm_data_fill.sv
bzm_data_out.sv
bzm_data.sv
bzm_wb.sv
bzm_axi_read.sv
bzm_axi_write.sv
bzm_axi.sv
bzm_top.sv
