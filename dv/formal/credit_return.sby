[tasks]
prove
trailers_bmc
cover

[options]
prove: mode prove
prove: depth 4
trailers_bmc: mode bmc
trailers_bmc: depth 24
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
trailers_bmc: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS agd_pkg.sv agd_credit.sv agd_credit_return_fv.sv --top agd_credit_return_fv -G CheckTrailers=0
trailers_bmc: read_slang -DSYNTHESIS agd_pkg.sv agd_credit.sv agd_credit_return_fv.sv --top agd_credit_return_fv
cover: read_slang -DSYNTHESIS agd_pkg.sv agd_credit.sv agd_credit_return_fv.sv --top agd_credit_return_fv
prep -top agd_credit_return_fv
async2sync

[files]
rtl/agd_pkg.sv
rtl/agd_credit.sv
dv/formal/agd_credit_return_fv.sv
