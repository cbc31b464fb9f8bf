[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS agd_pkg.sv gold.sv gate.sv m57_miter.sv --top agd_m57_miter
prep -top agd_m57_miter
setundef -zero -init
async2sync

[files]
rtl/agd_pkg.sv
gold.sv
gate.sv
m57_miter.sv
