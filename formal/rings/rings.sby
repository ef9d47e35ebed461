[options]
mode bmc
depth 15

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -G RESETS=0 -G TOGGLE=0 cfec_pkg.sv cfec_fifo.sv cfec_jobq_fetch.sv cfec_jobq_table.sv cfec_jobq_result.sv cfec_jobq_cpl.sv cfec_jobq.sv cfec_jobq_formal.sv --top cfec_jobq_formal
prep -top cfec_jobq_formal

[files]
rtl/cfec_pkg.sv
rtl/cfec_fifo.sv
rtl/cfec_jobq_fetch.sv
rtl/cfec_jobq_table.sv
rtl/cfec_jobq_result.sv
rtl/cfec_jobq_cpl.sv
rtl/cfec_jobq.sv
formal/rings/cfec_jobq_formal.sv
