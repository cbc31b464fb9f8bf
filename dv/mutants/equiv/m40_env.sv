// Order lists driven as the write response path drives them, with removals only from a nonempty
// list and the next head read only beside a removal.
module agd_m40_env (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             append,
    input  logic [ 3:0]      append_id,
    input  logic [ 5:0]      append_tag,
    input  logic             remove,
    input  logic [ 3:0]      remove_id,
    output logic [ 5:0]      next_head,
    output logic             next_valid,
    output logic [15:0][5:0] head,
    output logic [15:0]      nonempty
);

  logic       legal_remove;
  logic [5:0] order_next_head;
  logic       order_next_valid;

  assign legal_remove = remove && nonempty[remove_id];

  agd_axi_sub_order u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .append    (append),
      .append_id (append_id),
      .append_tag(append_tag),
      .remove    (legal_remove),
      .remove_id (remove_id),
      .next_head (order_next_head),
      .next_valid(order_next_valid),
      .head      (head),
      .nonempty  (nonempty)
  );

  assign next_head  = legal_remove ? order_next_head : '0;
  assign next_valid = legal_remove && order_next_valid;

endmodule
