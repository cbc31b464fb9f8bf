// Two-entry skid buffer of the remote AXI manager whose entries a link reset can drop.
module agd_axi_mgr_skid #(
    parameter int unsigned Width = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush_skid,  // drops the entry behind the output, takes nothing
    input  logic             flush_out,   // drops the output entry too
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [Width-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data,
    output logic             out_fill,    // a new entry enters the output register
    output logic [Width-1:0] fill_data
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

  assign out_load  = !out_valid_q || out_ready;
  assign skid_load = !out_load && in_valid && !skid_valid_q;
  assign out_fill  = out_load && (skid_valid_q || in_valid) && !flush_skid;
  assign fill_data = skid_valid_q ? skid_data_q : in_data;

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (flush_skid) begin
      out_valid_q  <= out_valid_q && !out_ready && !flush_out;
      skid_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q  <= skid_valid_q || in_valid;
      skid_valid_q <= 1'b0;
    end else if (skid_load) begin
      skid_valid_q <= 1'b1;
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data_q <= fill_data;
    end
    if (skid_load) begin
      skid_data_q <= in_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_skid_behind_out :
  assert property (skid_valid_q |-> out_valid_q);

  a_flush_out_with_skid :
  assert property (flush_out |-> flush_skid);

  a_out_stable :
  assert property (out_valid && !out_ready && !flush_out |=> out_valid && $stable(out_data));

  a_known :
  assert property (!$isunknown({in_valid, out_ready, flush_skid, flush_out}));
`endif

endmodule
