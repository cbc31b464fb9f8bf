// Flit CRC checker: gives the verdict of every flit on its last beat.
module agd_crc_chk #(
    parameter agd_pkg::agd_cfg_t Cfg = agd_pkg::AgdDefaultCfg,
    localparam int unsigned BeatBits = agd_pkg::agd_beat_bits(Cfg)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                flush,           // closes a partial flit as cut
    input  logic                in_valid,
    input  logic [BeatBits-1:0] in_data,
    input  logic                in_last,
    input  logic                in_cut,          // padding beat of a flit cut short
    output logic                out_valid,
    output logic [BeatBits-1:0] out_data,
    output logic                out_last,
    output logic                out_crc_ok,      // valid with out_last
    output logic                out_crc_poison,  // valid with out_last
    output logic                out_crc_repeat,  // valid with out_last
    output logic                out_cut          // valid with out_last
);

  localparam int unsigned CrcBits = 32;
  localparam int unsigned FlitBeats = agd_pkg::agd_flit_beats(Cfg);
  localparam int unsigned IndexBits = (FlitBeats > 1) ? $clog2(FlitBeats) : 1;
  localparam logic [IndexBits-1:0] LastIndex = IndexBits'(FlitBeats - 1);

  logic                 core_valid;
  logic [ BeatBits-1:0] core_data;
  logic                 core_last;
  logic [IndexBits-1:0] index_q;
  logic                 padding_q;
  logic                 beat_cut_q;
  logic [  CrcBits-1:0] crc_field;
  logic                 beat_valid;
  logic                 beat_last;
  logic [  CrcBits-1:0] crc;
  logic [ BeatBits-1:0] data_q;
  logic                 out_valid_q;
  logic                 out_last_q;
  logic                 out_crc_ok_q;
  logic                 out_crc_poison_q;
  logic                 out_crc_repeat_q;
  logic                 out_cut_q;
  logic [ BeatBits-1:0] out_data_q;

  // PADDING OF A FLUSHED FLIT
  // A flush in the middle of a flit fills the flit up with zero beats and marks it cut, so
  // every flit downstream still ends with a last beat. The deskew unit sends nothing for
  // many rows after a flush, so the padding never meets new beats.
  assign core_valid = padding_q || in_valid;
  assign core_data  = padding_q ? '0 : in_data;
  assign core_last  = padding_q ? (index_q == LastIndex) : in_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q   <= '0;
      padding_q <= 1'b0;
    end else begin
      if (core_valid) begin
        index_q <= core_last ? '0 : index_q + 1'b1;
      end
      if (core_valid && core_last) begin
        padding_q <= 1'b0;
      end else if (flush && (index_q != '0 || core_valid)) begin
        padding_q <= 1'b1;
      end
    end
  end

  agd_crc_core #(
      .Cfg(Cfg)
  ) u_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (1'b1),
      .flush     (1'b0),
      .in_valid  (core_valid),
      .in_data   (core_data),
      .in_last   (core_last),
      .beat_valid(beat_valid),
      .beat_last (beat_last),
      .crc       (crc)
  );

  // STAGE 1
  always_ff @(posedge clk) begin
    if (core_valid) begin
      data_q <= core_data;
    end
  end

  // Padding runs to the last beat, so the flag of the last beat covers the whole flit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_cut_q <= 1'b0;
    end else if (core_valid) begin
      beat_cut_q <= padding_q || in_cut;
    end
  end

  // STAGE 2: COMPARE
  assign crc_field = data_q[BeatBits-1-:CrcBits];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q      <= 1'b0;
      out_last_q       <= 1'b0;
      out_crc_ok_q     <= 1'b0;
      out_crc_poison_q <= 1'b0;
      out_crc_repeat_q <= 1'b0;
      out_cut_q        <= 1'b0;
    end else begin
      out_valid_q      <= beat_valid;
      out_last_q       <= beat_last;
      out_crc_ok_q     <= beat_last && !beat_cut_q && crc == crc_field;
      out_crc_poison_q <= beat_last && !beat_cut_q && (crc ^ agd_pkg::CrcPoisonMask) == crc_field;
      out_crc_repeat_q <= beat_last && !beat_cut_q && (crc ^ agd_pkg::CrcRepeatMask) == crc_field;
      out_cut_q        <= beat_last && beat_cut_q;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      out_data_q <= data_q;
    end
  end

  assign out_valid = out_valid_q;
  assign out_data = out_data_q;
  assign out_last = out_last_q;
  assign out_crc_ok = out_crc_ok_q;
  assign out_crc_poison = out_crc_poison_q;
  assign out_crc_repeat = out_crc_repeat_q;
  assign out_cut = out_cut_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (!$isunknown({in_valid, flush}));
  assert property (in_valid |-> !$isunknown(in_cut));
  assert property (padding_q |-> !in_valid);
  assert property ((out_crc_ok || out_crc_poison || out_crc_repeat || out_cut) |-> out_valid && out_last);
  assert property ($onehot0({out_crc_ok, out_crc_poison, out_crc_repeat, out_cut}));
`endif

endmodule
