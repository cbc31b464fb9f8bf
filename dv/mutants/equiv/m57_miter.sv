module agd_m57_miter
  import agd_pkg::*;
#(
    localparam int unsigned BeatBits = agd_beat_bits(AgdDefaultCfg)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                enable,
    input logic                flush,
    input logic                in_valid,
    input logic [BeatBits-1:0] in_data,
    input logic                in_last
);
  logic        valid_gold, valid_gate;
  logic        last_gold, last_gate;
  logic [31:0] crc_gold, crc_gate;

  agd_crc_core_gold u_gold (
      .clk, .rst_n, .enable, .flush, .in_valid, .in_data, .in_last,
      .beat_valid(valid_gold), .beat_last(last_gold), .crc(crc_gold)
  );

  agd_crc_core_gate u_gate (
      .clk, .rst_n, .enable, .flush, .in_valid, .in_data, .in_last,
      .beat_valid(valid_gate), .beat_last(last_gate), .crc(crc_gate)
  );

  // beat_last is compared only with beat_valid, the way both users of the core read it
  always_comb begin
    assert (valid_gold == valid_gate);
    assert (!valid_gold || last_gold == last_gate);
    assert (crc_gold == crc_gate);
    assert (u_gold.running_q == u_gate.running_q);
    assert (u_gold.partial_q == u_gate.partial_q);
  end
endmodule
