rtl/cfec_pkg.sv
rtl/cfec_codecon_tables_pkg.sv
rtl/cfec_codecon_pkg.sv
rtl/cfec_codecon_frozen.sv
rtl/cfec_codecon_walk.sv
rtl/cfec_codecon_enc.sv
rtl/cfec_codecon.sv
dv/units/codecon/tb.sv
