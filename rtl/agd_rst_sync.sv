// Reset synchronizer: asynchronous assertion, synchronous deassertion.
module agd_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_n,      // asynchronous
    output logic sync_rst_n
);

  logic [Stages-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], 1'b1};
    end
  end

  assign sync_rst_n = stage_q[Stages-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Stages >= 2)
    else $fatal(1, "agd_rst_sync needs at least two stages");
  end

  assert property (@(posedge clk) !rst_n |-> !sync_rst_n);
  assert property (@(posedge clk) disable iff (!rst_n) $rose(sync_rst_n) |-> $past(rst_n, Stages));
`endif

endmodule
