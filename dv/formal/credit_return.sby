[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS agd_pkg.sv agd_credit.sv agd_credit_return_fv.sv --top agd_credit_return_fv
prep -top agd_credit_return_fv
async2sync

[files]
rtl/agd_pkg.sv
rtl/agd_credit.sv
dv/formal/agd_credit_return_fv.sv
