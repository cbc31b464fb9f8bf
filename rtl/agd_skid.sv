// Two-entry skid buffer with registered ready, one transfer per cycle.
module agd_skid #(
    parameter int unsigned Width = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [Width-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data
);

  logic             out_valid_q;
  logic [Width-1:0] out_data_q;
  logic             skid_valid_q;
  logic [Width-1:0] skid_data_q;
  logic             out_load;
  logic             skid_load;

  assign in_ready  = !skid_valid_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

  // The output register takes the skid entry first, else the input.
  assign out_load  = !out_valid_q || out_ready;
  assign skid_load = !out_load && in_valid && !skid_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q  <= skid_valid_q || in_valid;
        skid_valid_q <= 1'b0;
      end else if (skid_load) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (skid_load) begin
      skid_data_q <= in_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (skid_valid_q |-> out_valid_q);
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));
  assert property (!$isunknown({in_valid, out_ready}));
  assert property (in_valid && in_ready && !out_valid_q |=> out_valid && out_data == $past(
      in_data
  ));

  // Ordering
  a_skid_capture :
  assert property (skid_load |=> skid_valid_q && skid_data_q == $past(in_data));

  a_skid_first :
  assert property (skid_valid_q && out_load |=> out_valid_q && out_data_q == $past(skid_data_q));
`endif

endmodule
