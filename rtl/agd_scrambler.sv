// Additive PRBS31 lane scrambler, 32 bits per cycle.
module agd_scrambler (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        load,
    input  logic [30:0] seed,
    input  logic        advance,
    input  logic [31:0] data_in,
    output logic [31:0] data_out
);

  // SEQUENCE
  // b[n] = b[n-31] ^ b[n-28]. Bit i of the state is b[n-31+i], and word bit k is b[n+k].
  function automatic logic [31:0] prbs_word(logic [30:0] state);
    logic [62:0] sequence_bits;
    sequence_bits = 63'(state);
    for (int k = 31; k < 63; k++) begin
      sequence_bits[k] = sequence_bits[k-31] ^ sequence_bits[k-28];
    end
    return sequence_bits[62:31];
  endfunction

  logic [30:0] state_q;
  logic [31:0] word;

  assign word = prbs_word(state_q);

  // Output is combinational from the state and data_in.
  assign data_out = data_in ^ word;

  // STATE
  // Reset leaves a nonzero state. Users load the lane seed before the first word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '1;
    end else if (load) begin
      state_q <= seed;
    end else if (advance) begin
      state_q <= word[31:1];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (!$isunknown({load, advance}));
  assert property (load |-> seed != '0);
  assert property (state_q != '0);
`endif

endmodule
