[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS agd_pkg.sv gold.sv gate.sv m65_miter.sv --top agd_m65_miter
prep -top agd_m65_miter
setundef -zero -init
async2sync

[files]
rtl/agd_pkg.sv
gold.sv
gate.sv
m65_miter.sv
