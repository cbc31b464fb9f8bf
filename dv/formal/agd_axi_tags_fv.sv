// Tag ownership harness for agd_axi_sub_tags.
module agd_axi_tags_fv #(
    parameter int unsigned Tags = 8,
    localparam int unsigned TagBits = $clog2(Tags)
) (
    input logic            clk,
    input logic            rst_n,
    input logic            alloc,
    input logic [Tags-1:0] free_set,
    input logic            free_all
);

  logic [TagBits-1:0] pick_tag;
  logic               pick_valid;
  logic [   Tags-1:0] allocated;
  logic               all_free;
  logic               first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  // DESIGN
  agd_axi_sub_tags #(
      .Tags(Tags)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (alloc),
      .pick_tag  (pick_tag),
      .pick_valid(pick_valid),
      .free_set  (free_set),
      .free_all  (free_all),
      .allocated (allocated),
      .all_free  (all_free)
  );

  // OWNER MODEL
  // A tag is held from its allocation until the bridge returns it. The set left after this
  // cycle's allocation decides whether the next pick can be valid, and no pick is offered in
  // the first cycle after reset.
  logic [Tags-1:0] held_q;
  logic [Tags-1:0] taken;
  logic            room_q;

  assign taken = alloc ? Tags'(1) << pick_tag : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      room_q <= 1'b0;
    end else begin
      held_q <= free_all ? '0 : (held_q | taken) & ~free_set;
      room_q <= (held_q | taken) != '1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (first_q) assume (!rst_n);
    if (rst_n) begin
      assume (!alloc || pick_valid);
      assume ((free_set & ~held_q) == '0);
    end

    if (rst_n) begin
      // A tag is never held by two transactions
      if (pick_valid) assert (!held_q[pick_tag]);
      assert (allocated == held_q);
      assert (all_free == (held_q == '0));

      // A free tag is offered one cycle after it is seen
      assert (pick_valid == room_q);
    end

    cover (rst_n && held_q == '1);
    cover (rst_n && alloc && free_set != '0 && held_q[Tags-1]);
  end

endmodule
