# The lists sit in a wrapper that removes only from a nonempty list and reads the next head only
# beside a removal, as the write response path does.
[gold]
read_slang -DSYNTHESIS rtl/agd_axi_sub_order.sv m40_env.sv --top agd_m40_env
prep -top agd_m40_env
memory_map
flatten

[gate]
read_slang -DSYNTHESIS gate.sv m40_env.sv --top agd_m40_env
prep -top agd_m40_env
memory_map
flatten

# The tail of an empty list differs after reset, so only the ports, the heads, the flags and the
# links are compared. They share one partition with the tails, which lets the proof hold every
# tail that is read.
[match agd_m40_env]
nodefault
gold-match /next_head|next_valid|head|nonempty|u_order\.(head_q|nonempty_q|next_q.*)/

[partition agd_m40_env]
merge *

[strategy sby]
use sby
depth 2
engine abc pdr
