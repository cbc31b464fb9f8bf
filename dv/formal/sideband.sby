[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 90

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS agd_pkg.sv agd_sync.sv agd_sideband.sv agd_sideband_fv.sv --top agd_sideband_fv
prep -top agd_sideband_fv
flatten
# Received frames become free, so no serial frame has to be shifted in.
cutpoint w:u_dut.frame_good w:u_dut.rx_shift
# The HELLO gate opens only after a whole frame each way, too deep for a cover search.
cover: cutpoint w:u_dut.hello_gate
# So is the frame of idle wire before the receiver comes in step.
cover: cutpoint w:u_dut.rx_idle_count
opt_clean
async2sync

[files]
rtl/agd_pkg.sv
rtl/agd_sync.sv
rtl/agd_sideband.sv
dv/formal/agd_sideband_fv.sv
