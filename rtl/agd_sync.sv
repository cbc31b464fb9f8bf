// Multi-flop synchronizer for asynchronous level inputs.
module agd_sync #(
    parameter int unsigned Width = 1,
    parameter int unsigned Stages = 2,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] in_data,
    output logic [Width-1:0] out_data
);

  logic [Stages-1:0][Width-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= {Stages{ResetValue}};
    end else begin
      stage_q[0] <= in_data;
      for (int s = 1; s < int'(Stages); s++) begin
        stage_q[s] <= stage_q[s-1];
      end
    end
  end

  assign out_data = stage_q[Stages-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Stages >= 2)
    else $fatal(1, "agd_sync needs at least two stages");
  end
`endif

endmodule
