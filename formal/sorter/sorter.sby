[tasks]
prove

[options]
timeout 600
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS cfec_pkg.sv cfec_sorter.sv cfec_sorter_formal.sv --top cfec_sorter_formal
prep -top cfec_sorter_formal

[files]
rtl/cfec_pkg.sv
rtl/cfec_sorter.sv
formal/sorter/cfec_sorter_formal.sv
