// Lowest set bit of a vector, found by a tree of depth log2 of its width.
module agd_axi_sub_first #(
    parameter int unsigned Width = 64,
    localparam int unsigned IndexBits = $clog2(Width)
) (
    input  logic [    Width-1:0] bits,
    output logic                 found,
    output logic [IndexBits-1:0] index
);

  for (genvar level = 0; level <= IndexBits; level++) begin : g_level
    localparam int unsigned Nodes = Width >> level;

    logic [Nodes-1:0]                valid;
    logic [Nodes-1:0][IndexBits-1:0] low;

    if (level == 0) begin : g_leaf
      assign valid = bits;
      assign low   = '0;
    end else begin : g_node
      for (genvar node = 0; node < Nodes; node++) begin : g_pair
        logic left;
        assign left = g_level[level-1].valid[2*node];
        assign valid[node] = left || g_level[level-1].valid[2*node+1];
        assign low[node] = left ? g_level[level-1].low[2*node] :
            (g_level[level-1].low[2*node+1] | IndexBits'(1 << (level - 1)));
      end
    end
  end

  assign found = g_level[IndexBits].valid[0];
  assign index = g_level[IndexBits].low[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Width >= 2 && 2 ** IndexBits == Width)
    else $fatal(1, "agd_axi_sub_first needs a power-of-two width");
  end
`endif

endmodule
