rtl/cfec_pkg.sv
rtl/cfec_fifo.sv
rtl/cfec_dma_split.sv
rtl/cfec_dma_rd.sv
rtl/cfec_dma_wr.sv
rtl/cfec_dma.sv
dv/units/dma/tb.sv
