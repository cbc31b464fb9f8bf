[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS agd_pkg.sv gold.sv gate.sv m43_miter.sv --top agd_m43_miter
prep -top agd_m43_miter
setundef -zero -init
async2sync

[files]
rtl/agd_pkg.sv
gold.sv
gate.sv
m43_miter.sv
