// Free list of AXI bridge tags with a registered pre-picked next tag.
module agd_axi_sub_tags #(
    parameter int unsigned Tags = 64,
    localparam int unsigned TagBits = $clog2(Tags)
) (
    input logic clk,
    input logic rst_n,

    // Allocation of the pre-picked tag
    input  logic               alloc,
    output logic [TagBits-1:0] pick_tag,
    output logic               pick_valid,

    // Returns
    input logic [Tags-1:0] free_set,
    input logic            free_all,

    output logic [Tags-1:0] allocated,
    output logic            all_free
);

  logic [   Tags-1:0] free_q;
  logic [   Tags-1:0] free_next;
  logic [   Tags-1:0] others;
  logic [TagBits-1:0] pick_q;
  logic               pick_valid_q;
  logic               all_free_q;
  logic [TagBits-1:0] first_tag;
  logic               first_found;
  logic [TagBits-1:0] other_tag;
  logic               other_found;

  // Both next picks come from registers, and the allocation only selects between them.
  // Returns are seen one cycle late.
  always_comb begin
    others = free_q;
    others[pick_q] = 1'b0;
  end

  agd_axi_sub_first #(
      .Width(Tags)
  ) u_first (
      .bits (free_q),
      .found(first_found),
      .index(first_tag)
  );

  agd_axi_sub_first #(
      .Width(Tags)
  ) u_other (
      .bits (others),
      .found(other_found),
      .index(other_tag)
  );

  assign free_next = free_all ? '1 : ((alloc ? others : free_q) | free_set);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
      pick_q <= '0;
      pick_valid_q <= 1'b0;
      all_free_q <= 1'b1;
    end else begin
      free_q <= free_next;
      pick_q <= alloc ? other_tag : first_tag;
      pick_valid_q <= alloc ? other_found : first_found;
      all_free_q <= &free_next;
    end
  end

  assign pick_tag   = pick_q;
  assign pick_valid = pick_valid_q;
  assign allocated  = ~free_q;
  assign all_free   = all_free_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_pick_is_free :
  assert property (pick_valid_q |-> free_q[pick_q]);

  a_never_allocated_twice :
  assert property (alloc |-> pick_valid_q && free_q[pick_q]);

  a_never_freed_when_free :
  assert property ((free_set & free_q) == '0);

  a_all_free_flag :
  assert property (all_free_q == (&free_q));

  a_pick_offered :
  assert property ((alloc ? others : free_q) != '0 |=> pick_valid_q);
`endif

endmodule
