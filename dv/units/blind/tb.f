rtl/cfec_pkg.sv
rtl/cfec_fifo.sv
rtl/cfec_jobq_fetch.sv
rtl/cfec_jobq_result.sv
rtl/cfec_jobq_cpl.sv
rtl/cfec_jobq_table.sv
rtl/cfec_jobq.sv
rtl/cfec_dec_ctl_dispatch.sv
rtl/cfec_dec_ctl_release.sv
rtl/cfec_dec_ctl_retry.sv
rtl/cfec_dec_ctl.sv
dv/units/blind/tb.sv
