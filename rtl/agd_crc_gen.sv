// Flit CRC generator: inserts the CRC-32 into the last beat of every flit.
module agd_crc_gen #(
    parameter agd_pkg::agd_cfg_t Cfg = agd_pkg::AgdDefaultCfg,
    localparam int unsigned BeatBits = agd_pkg::agd_beat_bits(Cfg)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                flush,       // link reset, drops a partial flit
    input  logic                in_valid,
    output logic                in_ready,
    input  logic [BeatBits-1:0] in_data,
    input  logic                in_last,
    input  logic                in_poison,   // inverts the CRC of this flit
    input  logic                in_repeat,   // sends the CRC of this flit as a poison repeat
    output logic                out_valid,
    input  logic                out_ready,
    output logic [BeatBits-1:0] out_data,
    output logic                out_last,
    output logic                out_poison,  // with out_last, the CRC is inverted
    output logic [         1:0] held_beats
);

  localparam int unsigned CrcBits = 32;
  localparam int unsigned PayloadBits = BeatBits - CrcBits;

  logic                enable;
  logic                out_free;
  logic                beat_valid;
  logic                beat_last;
  logic [ CrcBits-1:0] crc;
  logic [BeatBits-1:0] data_q;
  logic                poison_q;
  logic                repeat_q;
  logic [ CrcBits-1:0] crc_mask;
  logic                out_valid_q;
  logic                out_last_q;
  logic                out_poison_q;
  logic [BeatBits-1:0] out_data_q;

  // Stage 1 also loads while it is empty, so that a bubble in front of a stalled output closes.
  assign out_free = !out_valid_q || out_ready;
  assign enable   = !beat_valid || out_free;
  assign in_ready = enable;

  agd_crc_core #(
      .Cfg(Cfg)
  ) u_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .flush     (flush),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .in_last   (in_last),
      .beat_valid(beat_valid),
      .beat_last (beat_last),
      .crc       (crc)
  );

  // STAGE 1
  always_ff @(posedge clk) begin
    if (enable && in_valid) begin
      data_q   <= in_data;
      poison_q <= in_poison;
      repeat_q <= in_repeat && !in_poison;
    end
  end

  // STAGE 2: CRC INSERTION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_last_q   <= 1'b0;
      out_poison_q <= 1'b0;
    end else if (flush) begin
      out_valid_q  <= 1'b0;
      out_last_q   <= 1'b0;
      out_poison_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= beat_valid;
      out_last_q   <= beat_last;
      out_poison_q <= beat_valid && beat_last && poison_q;
    end
  end

  always_comb begin
    crc_mask = '0;
    if (poison_q) crc_mask = agd_pkg::CrcPoisonMask;
    else if (repeat_q) crc_mask = agd_pkg::CrcRepeatMask;
  end

  always_ff @(posedge clk) begin
    if (out_free && beat_valid) begin
      out_data_q <= beat_last ? {crc ^ crc_mask, data_q[PayloadBits-1:0]} : data_q;
    end
  end

  assign out_valid  = out_valid_q;
  assign out_data   = out_data_q;
  assign out_last   = out_last_q;
  assign out_poison = out_poison_q;

  // The replay engine times idle flits from this count.
  assign held_beats = 2'(beat_valid) + 2'(out_valid_q);

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (!$isunknown({flush, in_valid, out_ready}));
  assert property (in_valid && in_ready |-> !$isunknown({in_poison, in_repeat}));
  assert property (out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_last
  ) && $stable(
      out_poison
  ));
  assert property (out_poison |-> out_valid && out_last);
`endif

endmodule
