rtl/cfec_pkg.sv
rtl/cfec_fifo.sv
rtl/cfec_jobq_fetch.sv
rtl/cfec_jobq_result.sv
rtl/cfec_jobq_cpl.sv
rtl/cfec_jobq_table.sv
rtl/cfec_jobq.sv
dv/units/jobq/tb_cases.sv
