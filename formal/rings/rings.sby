[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24
cover: vcd off
timeout 900

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS --no-implicit-memories cfec_pkg.sv cfec_fifo.sv cfec_jobq_fetch.sv cfec_jobq_table.sv cfec_jobq_result.sv cfec_jobq_cpl.sv cfec_jobq.sv cfec_fifo_formal.sv cfec_jobq_formal.sv --top cfec_jobq_formal
cover: read_slang -DSYNTHESIS --no-implicit-memories -G RESETS=0 -G TOGGLE=0 cfec_pkg.sv cfec_fifo.sv cfec_jobq_fetch.sv cfec_jobq_table.sv cfec_jobq_result.sv cfec_jobq_cpl.sv cfec_jobq.sv cfec_fifo_formal.sv cfec_jobq_formal.sv --top cfec_jobq_formal
prep -top cfec_jobq_formal
cover: chformal -remove -assert

[files]
rtl/cfec_pkg.sv
rtl/cfec_fifo.sv
rtl/cfec_jobq_fetch.sv
rtl/cfec_jobq_table.sv
rtl/cfec_jobq_result.sv
rtl/cfec_jobq_cpl.sv
rtl/cfec_jobq.sv
formal/rings/cfec_fifo_formal.sv
formal/rings/cfec_jobq_formal.sv
