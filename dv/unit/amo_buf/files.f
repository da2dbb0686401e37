rtl/bzm_pkg.sv
rtl/amo/bzm_amo_pkg.sv
rtl/macros/bzm_regfile_model.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/bzm_ram_1r1w.sv
rtl/amo/bzm_amo_buf_pick.sv
rtl/amo/bzm_amo_buf.sv
