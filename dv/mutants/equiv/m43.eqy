[gold]
read_slang -DSYNTHESIS rtl/agd_pkg.sv rtl/agd_credit.sv --top agd_credit
prep -top agd_credit

[gate]
read_slang -DSYNTHESIS rtl/agd_pkg.sv gate.sv --top agd_credit
prep -top agd_credit

# The tie pick differs between the copies, so it and the gaps it compares stay inside the
# partition of the limit, where equal gaps give equal counts.
[match agd_credit]
gold-nomatch /g_tx\[\d+\]\.(pick_idle|offer_gap)/

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
