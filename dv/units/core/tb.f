rtl/cfec_pkg.sv
rtl/cfec_ram_1p.sv
rtl/cfec_ram_1r1w.sv
rtl/cfec_seq.sv
rtl/cfec_llr_mem.sv
rtl/cfec_array.sv
rtl/cfec_psum.sv
rtl/cfec_leaf_order.sv
rtl/cfec_metric_sum.sv
rtl/cfec_metric.sv
rtl/cfec_tail.sv
rtl/cfec_sorter.sv
rtl/cfec_flip_list.sv
rtl/cfec_decmem.sv
rtl/cfec_dec_core.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeregfile_128x64.sv
dv/units/core/tb.sv
