rtl/cfec_pkg.sv
rtl/cfec_fifo.sv
rtl/cfec_dec_ctl_dispatch.sv
rtl/cfec_dec_ctl_release.sv
rtl/cfec_dec_ctl_retry.sv
rtl/cfec_dec_ctl.sv
dv/units/dec_ctl/tb.sv
