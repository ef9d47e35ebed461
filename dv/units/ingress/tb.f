rtl/cfec_pkg.sv
rtl/cfec_tables_pkg.sv
rtl/cfec_ingress_map.sv
rtl/cfec_ingress_stream.sv
rtl/cfec_ingress_pipe.sv
rtl/cfec_chbuf.sv
rtl/cfec_ingress.sv
dv/units/ingress/tb.sv
