// Per-ID lists of outstanding tags in request order.
module agd_axi_sub_order #(
    parameter int unsigned Tags = 64,
    parameter int unsigned Ids = 16,
    localparam int unsigned TagBits = $clog2(Tags),
    localparam int unsigned IdBits = $clog2(Ids)
) (
    input logic clk,
    input logic rst_n,

    input logic               append,
    input logic [ IdBits-1:0] append_id,
    input logic [TagBits-1:0] append_tag,

    // Removes the head of the list
    input  logic               remove,
    input  logic [ IdBits-1:0] remove_id,
    output logic [TagBits-1:0] next_head,  // head after the removal
    output logic               next_valid,

    output logic [Ids-1:0][TagBits-1:0] head,
    output logic [Ids-1:0]              nonempty
);

  logic [    Ids-1:0][TagBits-1:0] head_q;
  logic [    Ids-1:0][TagBits-1:0] tail_q;
  logic [    Ids-1:0]              nonempty_q;
  logic [TagBits-1:0]              next_q     [Tags];
  logic [TagBits-1:0]              new_head;
  logic [    Ids-1:0]              single;

  // One list loses its head per cycle, so one lookup serves all of them.
  assign new_head   = next_q[head_q[remove_id]];

  assign next_head  = new_head;
  assign next_valid = !single[remove_id];

  // LIST ENDS
  for (genvar id = 0; id < Ids; id++) begin : g_list
    logic add;
    logic drop;

    assign add = append && append_id == IdBits'(id);
    assign drop = remove && remove_id == IdBits'(id);
    assign single[id] = head_q[id] == tail_q[id];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[id] <= '0;
        tail_q[id] <= '0;
        nonempty_q[id] <= 1'b0;
      end else begin
        if (add) begin
          tail_q[id] <= append_tag;
        end
        if (drop) begin
          head_q[id] <= new_head;
        end
        if (add && (!nonempty_q[id] || (drop && single[id]))) begin
          head_q[id] <= append_tag;
        end
        if (add) begin
          nonempty_q[id] <= 1'b1;
        end else if (drop && single[id]) begin
          nonempty_q[id] <= 1'b0;
        end
      end
    end
  end

  // LINKS
  always_ff @(posedge clk) begin
    if (append && nonempty_q[append_id]) begin
      next_q[tail_q[append_id]] <= append_tag;
    end
  end

  assign head = head_q;
  assign nonempty = nonempty_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_remove_nonempty :
  assert property (remove |-> nonempty_q[remove_id]);

  a_append_at_tail :
  assert property (append |=> tail_q[$past(append_id)] == $past(append_tag));

  logic [TagBits-1:0] append_tail;
  assign append_tail = tail_q[append_id];

  a_append_linked :
  assert property (append && nonempty_q[append_id] |=> next_q[$past(
      append_tail
  )] == $past(
      append_tag
  ));

  a_remove_to_next :
  assert property (remove && !single[remove_id] |=> head_q[$past(remove_id)] == $past(new_head));
`endif

endmodule
