rtl/cfec_pkg.sv
rtl/cfec_ram_1r1w.sv
rtl/cfec_psum.sv
rtl/cfec_decmem.sv
dv/macros/fakeregfile_128x64.sv
dv/units/decmem/tb.sv
