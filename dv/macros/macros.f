dv/macros/fakeram7_64x256.sv
dv/macros/fakeregfile_128x64.sv
