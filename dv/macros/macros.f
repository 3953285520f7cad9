dv/macros/mk_fakeram_model.sv
dv/macros/mk_fakeregfile_model.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram_512x8.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
