[tasks]
fifo3_prove fifo3 prove
fifo4_prove fifo4 prove
skid_prove skid prove
fifo3_cover fifo3 cover
fifo4_cover fifo4 cover
skid_cover skid cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
fifo3: read_slang -DSYNTHESIS agd_fifo.sv agd_skid.sv agd_fifo_order_fv.sv --top agd_fifo_order_fv -G Depth=3
fifo4: read_slang -DSYNTHESIS agd_fifo.sv agd_skid.sv agd_fifo_order_fv.sv --top agd_fifo_order_fv -G Depth=4
skid: read_slang -DSYNTHESIS agd_fifo.sv agd_skid.sv agd_fifo_order_fv.sv --top agd_fifo_order_fv -G Skid=1
prep -top agd_fifo_order_fv
async2sync

[files]
rtl/agd_fifo.sv
rtl/agd_skid.sv
dv/formal/agd_fifo_order_fv.sv
