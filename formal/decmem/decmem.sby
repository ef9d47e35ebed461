[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS --no-implicit-memories --blackboxed-module fakeregfile_128x64 cfec_pkg.sv cfec_ram_1r1w.sv fakeregfile_128x64.sv cfec_decmem.sv cfec_decmem_formal.sv --top cfec_decmem_formal
prep -top cfec_decmem_formal
delete t:fakeregfile_128x64
opt_clean

[files]
rtl/cfec_pkg.sv
rtl/cfec_ram_1r1w.sv
dv/macros/fakeregfile_128x64.sv
rtl/cfec_decmem.sv
formal/decmem/cfec_decmem_formal.sv
