rtl/cfec_pkg.sv
rtl/cfec_ram_1p.sv
rtl/cfec_ram_1r1w.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeregfile_128x64.sv
rtl/cfec_llr_mem.sv
rtl/cfec_decmem.sv
formal/llr_mem/cfec_llr_mem_formal.sv
formal/decmem/cfec_decmem_formal.sv
dv/units/ownership_sva/cfec_llr_mem_sva.sv
dv/units/ownership_sva/cfec_decmem_sva.sv
dv/units/ownership_sva/tb.sv
