-f rtl/cfec.f
-f dv/macros/macros.f
-f dv/tb/tb_top.f
