[tasks]
depth4_prove depth4 progress
depth128_prove depth128 macros progress
lanes8_prove lanes8 macros progress8
lanes16_prove lanes16 macros progress16
depth4_cover depth4 cover

[options]
progress: mode prove
progress: depth 6
progress8: mode prove
progress8: depth 18
progress16: mode prove
progress16: depth 10
cover: mode cover
cover: depth 24

[engines]
progress: smtbmc bitwuzla
progress8: smtbmc bitwuzla
progress16: smtbmc bitwuzla
cover: smtbmc yices

[script]
depth4: read_slang -DSYNTHESIS agd_pkg.sv agd_ram_1p.sv agd_replay_buf.sv agd_replay_tx.sv agd_replay_window_fv.sv --top agd_replay_window_fv -G ReplayDepth=4
depth128: read_slang -DSYNTHESIS agd_pkg.sv agd_ram_1p.sv agd_replay_buf.sv agd_replay_tx.sv fakeram_stubs.sv agd_replay_window_fv.sv --top agd_replay_window_fv -G ReplayDepth=128
lanes8: read_slang -DSYNTHESIS agd_pkg.sv agd_ram_1p.sv agd_replay_buf.sv agd_replay_tx.sv fakeram_stubs.sv agd_replay_window_fv.sv --top agd_replay_window_fv -G ReplayDepth=128 -G NumLanes=8 -G CheckLate=0
lanes16: read_slang -DSYNTHESIS agd_pkg.sv agd_ram_1p.sv agd_replay_buf.sv agd_replay_tx.sv fakeram_stubs.sv agd_replay_window_fv.sv --top agd_replay_window_fv -G ReplayDepth=128 -G NumLanes=16 -G CheckLate=0
prep -top agd_replay_window_fv
# Macro outputs become free inputs, which the window and progress properties do not read.
macros: cutpoint -blackbox
memory_map
opt_clean
async2sync

[files]
rtl/agd_pkg.sv
rtl/agd_ram_1p.sv
rtl/agd_replay_buf.sv
rtl/agd_replay_tx.sv
syn/fakeram_stubs.sv
dv/formal/agd_replay_window_fv.sv
