`verilator_config

// Only rtl/ is measured, so the top-level test program and the harness get no line points. That
// takes about 3,000 points and 4% of the generated code off a top-level build. The other testbench
// files keep theirs, because their always blocks draw random numbers and Verilator may order them
// differently without the counters, which changes the stimulus of a seed (with every dv/ file off,
// the records of top_mixed_reset_halted changed).
coverage_off -file "dv/tests/top/tb.sv"
coverage_off -file "dv/tb/cfec_tb_harness.sv"
coverage_off -file "dv/tb/cfec_tb_axil_master.sv"
coverage_off -file "dv/tb/cfec_tb_pkg.sv"
