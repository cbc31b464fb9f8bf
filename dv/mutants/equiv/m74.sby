[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS agd_pkg.sv m74_miter.sv gold.sv gate.sv --top agd_m74_miter
hierarchy -top agd_m74_miter
flatten
setundef -undriven -anyseq
prep -top agd_m74_miter
setundef -zero -init
async2sync

[files]
rtl/agd_pkg.sv
gold.sv
gate.sv
m74_miter.sv
