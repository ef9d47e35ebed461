rtl/cfec_pkg.sv
rtl/cfec_codecon_tables_pkg.sv
rtl/cfec_compact.sv
rtl/cfec_crc.sv
rtl/cfec_decision.sv
dv/units/decision/tb.sv
