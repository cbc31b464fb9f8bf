[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS agd_pkg.sv agd_replay_rx.sv agd_replay_rx_fv.sv --top agd_replay_rx_fv
prep -top agd_replay_rx_fv
async2sync

[files]
rtl/agd_pkg.sv
rtl/agd_replay_rx.sv
dv/formal/agd_replay_rx_fv.sv
