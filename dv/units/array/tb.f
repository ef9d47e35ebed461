rtl/cfec_pkg.sv
rtl/cfec_ram_1p.sv
rtl/cfec_llr_mem.sv
rtl/cfec_array.sv
dv/macros/fakeram7_64x256.sv
dv/units/array/tb.sv
