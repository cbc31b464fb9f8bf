[tasks]
axi_rsp_prove axi_rsp queue prove
coh_data_prove coh_data queue prove
coh_req_prove coh_req queue prove
rxbuf_prove rxbuf prove
axi_rsp_cover axi_rsp queue cover
rxbuf_cover rxbuf cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
queue: smtbmc bitwuzla
rxbuf: smtbmc yices

[script]
axi_rsp: read_slang -DSYNTHESIS agd_pkg.sv agd_packer_queue.sv agd_packer_queue_fv.sv --top agd_packer_queue_fv -G Vc=2
coh_data: read_slang -DSYNTHESIS agd_pkg.sv agd_packer_queue.sv agd_packer_queue_fv.sv --top agd_packer_queue_fv -G Vc=6
coh_req: read_slang -DSYNTHESIS agd_pkg.sv agd_packer_queue.sv agd_packer_queue_fv.sv --top agd_packer_queue_fv -G Vc=3
rxbuf: read_slang -DSYNTHESIS agd_ram_1r1w.sv agd_unpacker_rxbuf.sv agd_rxbuf_order_fv.sv --top agd_rxbuf_order_fv
prep
memory_map
opt_clean
async2sync

[files]
rtl/agd_pkg.sv
rtl/agd_packer_queue.sv
rtl/agd_ram_1r1w.sv
rtl/agd_unpacker_rxbuf.sv
dv/formal/agd_packer_queue_fv.sv
dv/formal/agd_rxbuf_order_fv.sv
