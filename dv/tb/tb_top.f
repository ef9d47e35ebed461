dv/tb/cfec_tb_pkg.sv
dv/tb/cfec_tb_axil_master.sv
dv/tb/cfec_tb_axi_memory.sv
dv/tb/cfec_tb_stream_source.sv
dv/tb/cfec_tb_harness.sv
dv/tests/top/tb.sv
dv/tb/cfec_tb_software.c
