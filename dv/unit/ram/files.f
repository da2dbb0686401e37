rtl/macros/bzm_regfile_model.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/bzm_ram_1p.sv
rtl/bzm_ram_1r1w.sv
dv/unit/ram/ram_1p_check.sv
dv/unit/ram/ram_1r1w_check.sv
