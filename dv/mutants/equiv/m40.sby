[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS gold.sv gate.sv m40_miter.sv --top agd_m40_miter
prep -top agd_m40_miter
memory_map
opt_clean
# Registers without a reset start equal in both copies, as in any equivalence check.
setundef -zero -init
async2sync

[files]
gold.sv
gate.sv
m40_miter.sv
