// CRC units at 32 and 8 lanes, scramblers and a PRBS checker for the C++ codec bench.
module agd_codec_top #(
    localparam int unsigned WideBits   = agd_pkg::agd_beat_bits(agd_pkg::AgdDefaultCfg),
    localparam int unsigned NarrowBits = agd_pkg::agd_beat_bits(agd_pkg::AgdSmallCfg),
    localparam int unsigned NumLanes   = 3
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // generator, 32 lanes
    input  logic                        gen_wide_flush,
    input  logic                        gen_wide_in_valid,
    output logic                        gen_wide_in_ready,
    input  logic [  WideBits-1:0]       gen_wide_in_data,
    input  logic                        gen_wide_in_last,
    input  logic                        gen_wide_in_poison,
    input  logic                        gen_wide_in_repeat,
    output logic                        gen_wide_out_valid,
    input  logic                        gen_wide_out_ready,
    output logic [  WideBits-1:0]       gen_wide_out_data,
    output logic                        gen_wide_out_last,
    output logic                        gen_wide_out_poison,
    output logic [           1:0]       gen_wide_held_beats,
    // checker, 32 lanes
    input  logic                        chk_wide_in_valid,
    input  logic [  WideBits-1:0]       chk_wide_in_data,
    input  logic                        chk_wide_in_last,
    input  logic                        chk_wide_in_cut,
    output logic                        chk_wide_out_valid,
    output logic [  WideBits-1:0]       chk_wide_out_data,
    output logic                        chk_wide_out_last,
    output logic                        chk_wide_out_crc_ok,
    output logic                        chk_wide_out_crc_poison,
    output logic                        chk_wide_out_crc_repeat,
    output logic                        chk_wide_out_cut,
    // generator, 8 lanes
    input  logic                        gen_narrow_flush,
    input  logic                        gen_narrow_in_valid,
    output logic                        gen_narrow_in_ready,
    input  logic [NarrowBits-1:0]       gen_narrow_in_data,
    input  logic                        gen_narrow_in_last,
    input  logic                        gen_narrow_in_poison,
    input  logic                        gen_narrow_in_repeat,
    output logic                        gen_narrow_out_valid,
    input  logic                        gen_narrow_out_ready,
    output logic [NarrowBits-1:0]       gen_narrow_out_data,
    output logic                        gen_narrow_out_last,
    output logic                        gen_narrow_out_poison,
    output logic [           1:0]       gen_narrow_held_beats,
    // checker, 8 lanes
    input  logic                        chk_narrow_in_valid,
    input  logic [NarrowBits-1:0]       chk_narrow_in_data,
    input  logic                        chk_narrow_in_last,
    input  logic                        chk_narrow_in_cut,
    output logic                        chk_narrow_out_valid,
    output logic [NarrowBits-1:0]       chk_narrow_out_data,
    output logic                        chk_narrow_out_last,
    output logic                        chk_narrow_out_crc_ok,
    output logic                        chk_narrow_out_crc_poison,
    output logic                        chk_narrow_out_crc_repeat,
    output logic                        chk_narrow_out_cut,
    // scrambler with a free seed
    input  logic                        scr_load,
    input  logic [          30:0]       scr_seed,
    input  logic                        scr_advance,
    input  logic [          31:0]       scr_data_in,
    output logic [          31:0]       scr_data_out,
    // scramblers of lanes 0, 1 and 31 on zero data
    input  logic                        lane_load,
    input  logic                        lane_advance,
    output logic [  NumLanes-1:0][30:0] lane_seed,
    output logic [  NumLanes-1:0][31:0] lane_word,
    // PRBS checker
    input  logic                        prbs_hold,
    input  logic                        prbs_unlock,
    input  logic [          31:0]       prbs_data,
    output logic                        prbs_error,
    output logic [          15:0]       prbs_error_count,
    output logic                        prbs_locked
);

  localparam int unsigned LaneIds[NumLanes] = '{0, 1, 31};

  // CRC
  agd_crc_gen #(
      .Cfg(agd_pkg::AgdDefaultCfg)
  ) u_gen_wide (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (gen_wide_flush),
      .in_valid  (gen_wide_in_valid),
      .in_ready  (gen_wide_in_ready),
      .in_data   (gen_wide_in_data),
      .in_last   (gen_wide_in_last),
      .in_poison (gen_wide_in_poison),
      .in_repeat (gen_wide_in_repeat),
      .out_valid (gen_wide_out_valid),
      .out_ready (gen_wide_out_ready),
      .out_data  (gen_wide_out_data),
      .out_last  (gen_wide_out_last),
      .out_poison(gen_wide_out_poison),
      .held_beats(gen_wide_held_beats)
  );

  agd_crc_chk #(
      .Cfg(agd_pkg::AgdDefaultCfg)
  ) u_chk_wide (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (1'b0),
      .in_valid      (chk_wide_in_valid),
      .in_data       (chk_wide_in_data),
      .in_last       (chk_wide_in_last),
      .in_cut        (chk_wide_in_cut),
      .out_valid     (chk_wide_out_valid),
      .out_data      (chk_wide_out_data),
      .out_last      (chk_wide_out_last),
      .out_crc_ok    (chk_wide_out_crc_ok),
      .out_crc_poison(chk_wide_out_crc_poison),
      .out_crc_repeat(chk_wide_out_crc_repeat),
      .out_cut       (chk_wide_out_cut)
  );

  agd_crc_gen #(
      .Cfg(agd_pkg::AgdSmallCfg)
  ) u_gen_narrow (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (gen_narrow_flush),
      .in_valid  (gen_narrow_in_valid),
      .in_ready  (gen_narrow_in_ready),
      .in_data   (gen_narrow_in_data),
      .in_last   (gen_narrow_in_last),
      .in_poison (gen_narrow_in_poison),
      .in_repeat (gen_narrow_in_repeat),
      .out_valid (gen_narrow_out_valid),
      .out_ready (gen_narrow_out_ready),
      .out_data  (gen_narrow_out_data),
      .out_last  (gen_narrow_out_last),
      .out_poison(gen_narrow_out_poison),
      .held_beats(gen_narrow_held_beats)
  );

  agd_crc_chk #(
      .Cfg(agd_pkg::AgdSmallCfg)
  ) u_chk_narrow (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (1'b0),
      .in_valid      (chk_narrow_in_valid),
      .in_data       (chk_narrow_in_data),
      .in_last       (chk_narrow_in_last),
      .in_cut        (chk_narrow_in_cut),
      .out_valid     (chk_narrow_out_valid),
      .out_data      (chk_narrow_out_data),
      .out_last      (chk_narrow_out_last),
      .out_crc_ok    (chk_narrow_out_crc_ok),
      .out_crc_poison(chk_narrow_out_crc_poison),
      .out_crc_repeat(chk_narrow_out_crc_repeat),
      .out_cut       (chk_narrow_out_cut)
  );

  // SCRAMBLERS
  agd_scrambler u_scrambler (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (scr_load),
      .seed    (scr_seed),
      .advance (scr_advance),
      .data_in (scr_data_in),
      .data_out(scr_data_out)
  );

  for (genvar i = 0; i < NumLanes; i++) begin : g_lane
    assign lane_seed[i] = agd_pkg::agd_prbs_seed(agd_pkg::LaneIdBits'(LaneIds[i]));

    agd_scrambler u_scrambler (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (lane_load),
        .seed    (lane_seed[i]),
        .advance (lane_advance),
        .data_in ('0),
        .data_out(lane_word[i])
    );
  end

  // PRBS CHECKER
  agd_prbs_chk #(
      .LockWords(8),
      .CountBits(16)
  ) u_prbs_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold       (prbs_hold),
      .unlock     (prbs_unlock),
      .data_in    (prbs_data),
      .match      (),
      .error      (prbs_error),
      .error_count(prbs_error_count),
      .locked     (prbs_locked)
  );

endmodule
