rtl/cfec_pkg.sv
rtl/cfec_fifo.sv
rtl/cfec_jobq_fetch.sv
rtl/cfec_jobq_result.sv
rtl/cfec_jobq_cpl.sv
rtl/cfec_jobq_table.sv
rtl/cfec_jobq.sv
formal/rings/cfec_fifo_formal.sv
formal/rings/cfec_jobq_formal.sv
dv/units/rings_sva/cfec_rings_sva.sv
dv/units/rings_sva/tb.sv
