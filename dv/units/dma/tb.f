rtl/cfec_pkg.sv
rtl/cfec_fifo.sv
rtl/cfec_ram_1p.sv
dv/macros/fakeram7_64x256.sv
rtl/cfec_dma_split.sv
rtl/cfec_dma_addr.sv
rtl/cfec_dma_buffer.sv
rtl/cfec_dma_rd.sv
rtl/cfec_dma_wr.sv
rtl/cfec_dma.sv
dv/units/dma/tb.sv
