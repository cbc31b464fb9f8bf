[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS agd_pkg.sv agd_packer_xbar.sv gold.sv gate.sv m88_miter.sv --top agd_m88_miter
hierarchy -top agd_m88_miter
flatten
setundef -undriven -anyseq
prep -top agd_m88_miter
# Registers without a reset start equal in both copies, as in any equivalence check.
setundef -zero -init
async2sync

[files]
rtl/agd_pkg.sv
rtl/agd_packer_xbar.sv
gold.sv
gate.sv
m88_miter.sv
