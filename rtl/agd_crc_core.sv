// CRC-32 datapath shared by the flit CRC generator and checker.
module agd_crc_core #(
    parameter agd_pkg::agd_cfg_t Cfg = agd_pkg::AgdDefaultCfg,
    localparam int unsigned BeatBits = agd_pkg::agd_beat_bits(Cfg)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                enable,      // both stages advance
    input  logic                flush,       // drops a partial flit
    input  logic                in_valid,
    input  logic [BeatBits-1:0] in_data,
    input  logic                in_last,
    output logic                beat_valid,  // beat held in stage 1
    output logic                beat_last,
    output logic [        31:0] crc          // of the flit ending in stage 1
);

  localparam int unsigned CrcBits = 32;
  localparam logic [CrcBits-1:0] Poly = 32'hEDB8_8320;  // reflected IEEE 802.3
  localparam int unsigned FlitBeats = agd_pkg::agd_flit_beats(Cfg);
  localparam int unsigned PayloadBits = BeatBits - CrcBits;
  localparam int unsigned ChainBits = BeatBits + CrcBits;

  // CONSTANT MATRICES
  // Bit k of row o is bit o of the polynomial advanced over k zero bits, which is the weight
  // of a data bit followed by k more bits. Each row follows from the one before, which keeps
  // the elaboration loops short.
  typedef logic [ChainBits-1:0] chain_t;

  function automatic chain_t [CrcBits-1:0] crc_chain();
    chain_t [CrcBits-1:0] rows;
    logic   [CrcBits-1:0] state;
    rows[0] = '0;
    state   = Poly;
    for (int k = 0; k < int'(ChainBits); k++) begin
      rows[0][k] = state[0];
      state = (state >> 1) ^ (state[0] ? Poly : '0);
    end
    for (int o = 0; o < int'(CrcBits) - 1; o++) begin
      rows[o+1] = (rows[o] >> 1) ^ (Poly[o] ? rows[0] : '0);
    end
    return rows;
  endfunction

  // Rows of the matrix that steps the state back over 32 zero bits
  function automatic logic [CrcBits-1:0][CrcBits-1:0] crc_rewind();
    logic [CrcBits-1:0][CrcBits-1:0] rows;
    logic [CrcBits-1:0] state;
    rows = '0;
    for (int j = 0; j < int'(CrcBits); j++) begin
      state = CrcBits'(1) << j;
      for (int step = 0; step < int'(CrcBits); step++) begin
        state = ((state ^ (state[CrcBits-1] ? Poly : '0)) << 1) | CrcBits'(state[CrcBits-1]);
      end
      for (int o = 0; o < int'(CrcBits); o++) begin
        rows[o][j] = state[o];
      end
    end
    return rows;
  endfunction

  localparam chain_t [CrcBits-1:0] Chain = crc_chain();
  localparam logic [CrcBits-1:0][CrcBits-1:0] Rewind = crc_rewind();

  // STAGE 1: PARTIAL CRC OF ONE BEAT
  // The CRC field of the last beat is zeroed here and its 32 extra shifts are undone in stage 2.
  logic [BeatBits-1:0] masked;
  logic [BeatBits-1:0] reversed;
  logic [ CrcBits-1:0] partial;
  logic [ CrcBits-1:0] partial_q;
  logic                valid_q;
  logic                last_q;

  assign masked   = in_last ? {{CrcBits{1'b0}}, in_data[PayloadBits-1:0]} : in_data;
  assign reversed = {<<{masked}};

  always_comb begin
    for (int o = 0; o < int'(CrcBits); o++) begin
      partial[o] = ^(reversed & Chain[o][BeatBits-1:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      last_q  <= 1'b0;
    end else if (flush) begin
      valid_q <= 1'b0;
      last_q  <= 1'b0;
    end else if (enable) begin
      valid_q <= in_valid;
      last_q  <= in_valid && in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && in_valid) begin
      partial_q <= partial;
    end
  end

  // STAGE 2: COMBINE WITH THE RUNNING STATE
  // Advancing the state over n bits uses bits n-32 to n-1 of the same rows.
  logic [CrcBits-1:0] running_q;
  logic [CrcBits-1:0] running_reversed;
  logic [CrcBits-1:0] next_running;
  logic [CrcBits-1:0] final_state;

  assign running_reversed = {<<{running_q}};

  always_comb begin
    for (int o = 0; o < int'(CrcBits); o++) begin
      next_running[o] = ^(running_reversed & Chain[o][BeatBits-CrcBits+:CrcBits]) ^ partial_q[o];
      final_state[o] = (^(running_reversed & Chain[o][PayloadBits-CrcBits+:CrcBits])) ^
                       (^(partial_q & Rewind[o]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= '1;
    end else if (flush) begin
      running_q <= '1;
    end else if (enable && valid_q) begin
      running_q <= last_q ? '1 : next_running;
    end
  end

  assign beat_valid = valid_q;
  assign beat_last  = last_q;
  assign crc        = ~final_state;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned BeatIndexBits = (FlitBeats > 1) ? $clog2(FlitBeats) : 1;

  logic [BeatIndexBits-1:0] beat_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
    end else if (flush) begin
      beat_index_q <= '0;
    end else if (enable && in_valid) begin
      beat_index_q <= in_last ? '0 : beat_index_q + 1'b1;
    end
  end

  initial begin
    assert (agd_pkg::FlitBits % BeatBits == 0 && BeatBits > CrcBits)
    else $fatal(1, "beat of %0d bits does not divide the flit", BeatBits);
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (!$isunknown({enable, flush, in_valid}));
  assert property (enable && in_valid |-> !$isunknown(in_last));
  assert property (enable && in_valid |-> in_last == (32'(beat_index_q) == FlitBeats - 1));
`endif

endmodule
