[tasks]
tags_prove tags prove
order_prove order prove
tags_cover tags cover
order_cover order cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
tags: read_slang -DSYNTHESIS agd_axi_sub_first.sv agd_axi_sub_tags.sv agd_axi_tags_fv.sv --top agd_axi_tags_fv
order: read_slang -DSYNTHESIS agd_axi_sub_order.sv agd_axi_order_fv.sv --top agd_axi_order_fv
tags: prep -top agd_axi_tags_fv
order: prep -top agd_axi_order_fv
async2sync

[files]
rtl/agd_axi_sub_first.sv
rtl/agd_axi_sub_tags.sv
rtl/agd_axi_sub_order.sv
dv/formal/agd_axi_tags_fv.sv
dv/formal/agd_axi_order_fv.sv
