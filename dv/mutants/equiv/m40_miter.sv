module agd_m40_miter (
    input logic       clk,
    input logic       rst_n,
    input logic       append,
    input logic [3:0] append_id,
    input logic [5:0] append_tag,
    input logic       remove,
    input logic [3:0] remove_id
);
  logic [15:0][5:0] head_gold, head_gate;
  logic [15:0] nonempty_gold, nonempty_gate;
  logic [63:0] in_use_q;
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  agd_axi_sub_order_gold u_gold (.clk, .rst_n, .append, .append_id, .append_tag, .remove, .remove_id,
                     .head(head_gold), .nonempty(nonempty_gold));
  agd_axi_sub_order_gate u_gate (.clk, .rst_n, .append, .append_id, .append_tag, .remove, .remove_id,
                     .head(head_gate), .nonempty(nonempty_gate));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_use_q <= '0;
    else begin
      if (remove) in_use_q[head_gold[remove_id]] <= 1'b0;
      if (append) in_use_q[append_tag] <= 1'b1;
    end
  end

  always_comb begin
    if (first_q) assume (!rst_n);
    if (rst_n) begin
      assume (!remove || nonempty_gold[remove_id]);
      assume (!append || !in_use_q[append_tag]);
    end
    assert (nonempty_gold == nonempty_gate);
    assert (head_gold == head_gate);
    for (int id = 0; id < 16; id++) begin
      if (nonempty_gold[id]) assert (u_gold.tail_q[id] == u_gate.tail_q[id]);
    end
    for (int entry = 0; entry < 64; entry++) begin
      assert (u_gold.next_q[entry] == u_gate.next_q[entry]);
    end
  end
endmodule
