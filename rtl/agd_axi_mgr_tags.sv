// Per-ID lists of outstanding tags, linked through a next-tag table indexed by tag.
module agd_axi_mgr_tags #(
    parameter int unsigned Tags = 64,
    parameter int unsigned Ids = 16,
    localparam int unsigned TagBits = $clog2(Tags),
    localparam int unsigned IdBits = $clog2(Ids),
    localparam int unsigned CountBits = $clog2(Tags + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 push,
    input  logic [   IdBits-1:0] push_id,
    input  logic [  TagBits-1:0] push_tag,
    input  logic [   IdBits-1:0] head_id,
    output logic [  TagBits-1:0] head_tag,
    output logic                 head_valid,
    input  logic                 pop,         // removes the head of list head_id
    output logic                 empty,
    output logic [CountBits-1:0] total
);

  logic [  TagBits-1:0] head_q    [ Ids];
  logic [  TagBits-1:0] tail_q    [ Ids];
  logic [CountBits-1:0] count_q   [ Ids];
  logic [  TagBits-1:0] next_q    [Tags];
  logic [CountBits-1:0] total_q;
  logic [  TagBits-1:0] head_next;

  assign head_tag   = head_q[head_id];
  assign head_valid = count_q[head_id] != '0;
  assign head_next  = next_q[head_q[head_id]];
  assign empty      = total_q == '0;
  assign total      = total_q;

  // LIST HEADS AND TAILS
  for (genvar id = 0; id < int'(Ids); id++) begin : g_list
    logic push_here;
    logic pop_here;

    assign push_here = push && push_id == IdBits'(id);
    assign pop_here  = pop && head_id == IdBits'(id);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[id]  <= '0;
        tail_q[id]  <= '0;
        count_q[id] <= '0;
      end else begin
        // A list of one entry that is popped and pushed at once takes the pushed tag as head.
        if (pop_here) begin
          head_q[id] <= (count_q[id] == CountBits'(1)) ? push_tag : head_next;
        end else if (push_here && count_q[id] == '0) begin
          head_q[id] <= push_tag;
        end
        if (push_here) begin
          tail_q[id] <= push_tag;
        end
        count_q[id] <= count_q[id] + CountBits'(push_here) - CountBits'(pop_here);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
    end else begin
      total_q <= total_q + CountBits'(push) - CountBits'(pop);
    end
  end

  // LINKS
  // Written only behind a live tail and read only behind a live head, so the table needs no reset.
  always_ff @(posedge clk) begin
    if (push && count_q[push_id] != '0) begin
      next_q[tail_q[push_id]] <= push_tag;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [Tags-1:0] in_use_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use_q <= '0;
    end else begin
      if (pop) begin
        in_use_q[head_tag] <= 1'b0;
      end
      if (push) begin
        in_use_q[push_tag] <= 1'b1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_no_underflow :
  assert property (pop |-> head_valid);

  a_no_overflow :
  assert property (push |-> total_q < CountBits'(Tags) || pop);

  a_tag_unique :
  assert property (push |-> !in_use_q[push_tag] || (pop && head_tag == push_tag));

  a_total_bound :
  assert property (total_q <= CountBits'(Tags));

  a_known :
  assert property (!$isunknown({push, pop}));
`endif

endmodule
