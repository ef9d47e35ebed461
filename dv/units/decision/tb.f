rtl/cfec_pkg.sv
rtl/cfec_codecon_tables_pkg.sv
rtl/cfec_decision_pkg.sv
rtl/cfec_compact.sv
rtl/cfec_crc.sv
rtl/cfec_decision_extract.sv
rtl/cfec_decision_check.sv
rtl/cfec_decision_select.sv
rtl/cfec_decision_ctl.sv
rtl/cfec_decision.sv
dv/units/decision/tb.sv
