[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS agd_pkg.sv agd_regs_count.sv agd_regs_log.sv agd_regs.sv agd_remote.sv gold.sv gate.sv m66_miter.sv --top agd_m66_miter --blackboxed-module agd_regs --blackboxed-module agd_remote
cutpoint -blackbox
prep -top agd_m66_miter
async2sync

[files]
rtl/agd_pkg.sv
rtl/agd_regs_count.sv
rtl/agd_regs_log.sv
rtl/agd_regs.sv
rtl/agd_remote.sv
gold.sv
gate.sv
m66_miter.sv
