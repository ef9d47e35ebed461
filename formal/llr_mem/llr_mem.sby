[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS --no-implicit-memories --blackboxed-module fakeram7_64x256 cfec_pkg.sv cfec_ram_1p.sv fakeram7_64x256.sv cfec_llr_mem.sv cfec_llr_mem_formal.sv --top cfec_llr_mem_formal
prep -top cfec_llr_mem_formal
delete t:fakeram7_64x256
opt_clean

[files]
rtl/cfec_pkg.sv
rtl/cfec_ram_1p.sv
dv/macros/fakeram7_64x256.sv
rtl/cfec_llr_mem.sv
formal/llr_mem/cfec_llr_mem_formal.sv
