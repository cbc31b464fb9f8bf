// Self-synchronizing PRBS31 checker for one lane.
module agd_prbs_chk #(
    parameter int unsigned LockWords = 8,  // clean words to lock, errored words to unlock
    parameter int unsigned CountBits = 16
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 hold,         // skip this word
    input  logic                 unlock,       // drop the lock, e.g. on a valid gap
    input  logic [         31:0] data_in,
    output logic                 match,        // data_in equals its prediction
    output logic                 error,        // the last checked word had an error
    output logic [CountBits-1:0] error_count,  // bit errors while locked, saturating
    output logic                 locked
);

  localparam int unsigned RunBits = $clog2(LockWords + 1);
  localparam int unsigned PopBits = 6;

  // PREDICTION
  // Each bit is predicted from the received bits 31 and 28 places earlier, so the checker
  // needs no seed. An isolated bit error shows as three mismatches (at the bit, 28 and
  // 31 bits later), and error_count counts all three.
  logic [30:0] history_q;  // last 31 received bits, bit 0 oldest
  logic [62:0] received;
  logic [31:0] predicted;
  logic [31:0] mismatch;

  assign received = {data_in, history_q};

  always_comb begin
    for (int k = 0; k < 32; k++) begin
      predicted[k] = received[k] ^ received[k+3];
    end
  end

  assign mismatch = predicted ^ data_in;
  assign match = mismatch == '0;

  // STAGE 1: WORD CHECK AND LOCK
  logic [       31:0] mismatch_q;
  logic               error_q;
  logic               counted_q;
  logic [RunBits-1:0] clean_run_q;
  logic [RunBits-1:0] error_run_q;
  logic               locked_q;
  logic               word_error;

  // A lane stuck at zero satisfies the recurrence, so a zero word counts as an error. PRBS31
  // never has 32 zeros in a row.
  assign word_error = mismatch != '0 || data_in == '0;

  always_ff @(posedge clk) begin
    if (!hold) begin
      history_q <= data_in[31:1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mismatch_q  <= '0;
      error_q     <= 1'b0;
      counted_q   <= 1'b0;
      clean_run_q <= '0;
      error_run_q <= '0;
      locked_q    <= 1'b0;
    end else begin
      mismatch_q <= hold ? '0 : (data_in == '0 ? '1 : mismatch);
      error_q    <= !hold && word_error;
      counted_q  <= !hold && locked_q;
      if (unlock) begin
        clean_run_q <= '0;
        error_run_q <= '0;
        locked_q    <= 1'b0;
      end else if (!hold) begin
        if (word_error) begin
          clean_run_q <= '0;
          if (error_run_q != RunBits'(LockWords)) error_run_q <= error_run_q + 1'b1;
        end else begin
          error_run_q <= '0;
          if (clean_run_q != RunBits'(LockWords)) clean_run_q <= clean_run_q + 1'b1;
        end
        if (!word_error && clean_run_q == RunBits'(LockWords - 1)) begin
          locked_q <= 1'b1;
        end else if (word_error && error_run_q == RunBits'(LockWords - 1)) begin
          locked_q <= 1'b0;
        end
      end
    end
  end

  // STAGE 2: POPULATION COUNT
  logic [PopBits-1:0] bit_errors;
  logic [PopBits-1:0] bit_errors_q;
  logic               counted_2_q;

  always_comb begin
    bit_errors = '0;
    for (int k = 0; k < 32; k++) begin
      bit_errors += PopBits'(mismatch_q[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_errors_q <= '0;
      counted_2_q  <= 1'b0;
    end else begin
      bit_errors_q <= bit_errors;
      counted_2_q  <= counted_q;
    end
  end

  // STAGE 3: SATURATING COUNT
  logic [CountBits-1:0] count_q;
  logic [  CountBits:0] sum;

  assign sum = {1'b0, count_q} + (CountBits + 1)'(bit_errors_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (counted_2_q) begin
      count_q <= sum[CountBits] ? '1 : sum[CountBits-1:0];
    end
  end

  assign error       = error_q;
  assign error_count = count_q;
  assign locked      = locked_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LockWords >= 1 && CountBits >= PopBits)
    else $fatal(1, "agd_prbs_chk parameters out of range");
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (!$isunknown({hold, unlock}));
  assert property (unlock |=> !locked);
  assert property (error |-> $past(!hold));
  assert property (count_q == '1 && counted_2_q |=> count_q == '1);
`endif

endmodule
