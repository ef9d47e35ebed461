+define+CFEC_GATE_LEVEL
rtl/cfec_pkg.sv
-f dv/macros/macros.f
-f dv/tb/tb_top.f
