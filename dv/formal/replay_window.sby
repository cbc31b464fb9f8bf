[tasks]
depth4_prove depth4 prove
depth128_prove depth128 macros prove
lanes8_prove lanes8 macros prove
depth4_cover depth4 cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
depth4: read_slang -DSYNTHESIS agd_pkg.sv agd_ram_1p.sv agd_replay_tx.sv agd_replay_window_fv.sv --top agd_replay_window_fv -G ReplayDepth=4
depth128: read_slang -DSYNTHESIS agd_pkg.sv agd_ram_1p.sv agd_replay_tx.sv fakeram_stubs.sv agd_replay_window_fv.sv --top agd_replay_window_fv -G ReplayDepth=128
lanes8: read_slang -DSYNTHESIS agd_pkg.sv agd_ram_1p.sv agd_replay_tx.sv fakeram_stubs.sv agd_replay_window_fv.sv --top agd_replay_window_fv -G ReplayDepth=128 -G NumLanes=8
prep -top agd_replay_window_fv
# Macro outputs become free inputs, which the window properties do not read.
macros: cutpoint -blackbox
memory_map
opt_clean
async2sync

[files]
rtl/agd_pkg.sv
rtl/agd_ram_1p.sv
rtl/agd_replay_tx.sv
syn/fakeram_stubs.sv
dv/formal/agd_replay_window_fv.sv
