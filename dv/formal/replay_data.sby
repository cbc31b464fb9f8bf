[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS agd_pkg.sv agd_ram_1p.sv agd_replay_buf.sv agd_replay_tx.sv agd_replay_data_fv.sv --top agd_replay_data_fv
prep -top agd_replay_data_fv
memory_map
opt -fast
opt_clean
async2sync

[files]
rtl/agd_pkg.sv
rtl/agd_ram_1p.sv
rtl/agd_replay_buf.sv
rtl/agd_replay_tx.sv
dv/formal/agd_replay_data_fv.sv
