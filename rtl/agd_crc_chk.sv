// Flit CRC checker: flags the last beat of every flit whose CRC-32 matches.
module agd_crc_chk #(
    parameter agd_pkg::agd_cfg_t Cfg = agd_pkg::AgdDefaultCfg,
    localparam int unsigned BeatBits = agd_pkg::agd_beat_bits(Cfg)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  logic [BeatBits-1:0] in_data,
    input  logic                in_last,
    output logic                out_valid,
    output logic [BeatBits-1:0] out_data,
    output logic                out_last,
    output logic                out_crc_ok  // valid with out_last
);

  localparam int unsigned CrcBits = 32;

  logic                beat_valid;
  logic                beat_last;
  logic [ CrcBits-1:0] crc;
  logic [BeatBits-1:0] data_q;
  logic                out_valid_q;
  logic                out_last_q;
  logic                out_crc_ok_q;
  logic [BeatBits-1:0] out_data_q;

  agd_crc_core #(
      .Cfg(Cfg)
  ) u_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (1'b1),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .in_last   (in_last),
      .beat_valid(beat_valid),
      .beat_last (beat_last),
      .crc       (crc)
  );

  // STAGE 1
  always_ff @(posedge clk) begin
    if (in_valid) begin
      data_q <= in_data;
    end
  end

  // STAGE 2: COMPARE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_last_q   <= 1'b0;
      out_crc_ok_q <= 1'b0;
    end else begin
      out_valid_q  <= beat_valid;
      out_last_q   <= beat_last;
      out_crc_ok_q <= beat_last && crc == data_q[BeatBits-1-:CrcBits];
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      out_data_q <= data_q;
    end
  end

  assign out_valid  = out_valid_q;
  assign out_data   = out_data_q;
  assign out_last   = out_last_q;
  assign out_crc_ok = out_crc_ok_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (!$isunknown(in_valid));
  assert property (out_crc_ok |-> out_valid && out_last);
`endif

endmodule
