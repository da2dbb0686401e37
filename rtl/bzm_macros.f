macros/bzm_regfile_model.sv
macros/fakeram7_256x256.sv
macros/fakeregfile_128x64.sv
macros/fakeregfile_64x64.sv
macros/fakeregfile_32x46.sv
