rtl/cfec_pkg.sv
rtl/cfec_sorter.sv
dv/units/sorter/sorter_tester.sv
dv/units/sorter/tb.sv
