// One receive lane: input register, marker hunt, deskew FIFO and PRBS check.
module agd_deskew_lane
  import agd_pkg::*;
#(
    parameter agd_cfg_t    Cfg  = AgdDefaultCfg,
    parameter int unsigned Lane = 0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [            31:0] phy_data,
    input  logic                    phy_valid,
    input  logic                    in_map,
    input  logic [  LaneIdBits-1:0] logical,
    input  logic [MapEpochBits-1:0] epoch,
    input  logic                    fifo_enable,    // write received words into the FIFO
    input  logic                    restart,        // empty the FIFO
    input  logic                    discard,        // pop words that are not held
    input  logic                    hunt,           // hold a marker of the epoch at the head
    input  logic                    pop_all,        // release or aligned
    input  logic                    spare_hold,     // skip spare marker words in the PRBS check
    input  logic                    skip_bound,     // unlock after SkipLimit skipped words in a row
    input  logic                    prbs_report,
    output logic                    holding,
    output logic                    held_too_long,
    output logic                    empty,
    output logic [            31:0] head_word,
    output logic                    head_marker,    // valid marker with this lane's logical number
    output logic                    head_epoch_ok,  // marker of the map's epoch
    output logic                    head_retrain,   // valid retrain word with this lane's number
    output logic                    prbs_err,
    output logic                    prbs_locked,
    output logic                    valid_drop
);

  localparam int unsigned Depth = Cfg.DeskewDepth;
  localparam int unsigned PtrBits = $clog2(Depth);
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam logic [PtrBits-1:0] LastEntry = PtrBits'(Depth - 1);
  localparam int unsigned SkipLimit = 8;
  localparam int unsigned SkipBits = $clog2(SkipLimit + 1);

  typedef struct packed {
    logic        retrain;
    logic        epoch_ok;
    logic        marker;
    logic [31:0] word;
  } entry_t;

  // INPUT REGISTER
  logic [31:0] data_q;
  logic        valid_q;
  logic        valid_drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      valid_drop_q <= 1'b0;
    end else begin
      valid_q <= phy_valid;
      valid_drop_q <= valid_q && !phy_valid;
    end
  end

  always_ff @(posedge clk) begin
    data_q <= phy_data;
  end

  // MARKER CHECK
  agd_marker_t marker;
  logic        marker_ok;
  logic        lane_marker;
  logic        lane_retrain;
  logic        spare_marker;

  assign marker = agd_marker_t'(data_q);
  assign marker_ok = agd_marker_ok(marker);
  assign lane_marker = marker_ok && !marker.spare && marker.lane == logical;
  assign spare_marker = marker_ok && marker.spare && marker.lane == LaneIdBits'(Lane);
  assign lane_retrain = agd_retrain_word_ok(marker) && !marker.spare && marker.lane == logical;

  // FIFO
  entry_t                 mem         [Depth];
  entry_t                 head;
  logic   [  PtrBits-1:0] write_ptr_q;
  logic   [  PtrBits-1:0] read_ptr_q;
  logic   [CountBits-1:0] count_q;
  logic                   push;
  logic                   pop;

  assign head = mem[read_ptr_q];
  assign empty = count_q == '0;
  assign holding = hunt && in_map && !empty && head.marker && head.epoch_ok;
  assign held_too_long = holding && count_q >= CountBits'(Cfg.SkewMax + 2);
  assign push = fifo_enable && valid_q && !restart;
  assign pop = !restart && !empty && (pop_all || (discard && !holding));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else if (restart) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastEntry) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastEntry) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_q + CountBits'(push) - CountBits'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      mem[write_ptr_q] <= '{
          retrain: lane_retrain,
          epoch_ok: marker.tx_map_epoch == epoch,
          marker: lane_marker,
          word: data_q
      };
    end
  end

  assign head_word = head.word;
  assign head_marker = head.marker;
  assign head_epoch_ok = head.epoch_ok;
  assign head_retrain = head.retrain;

  // PRBS CHECK
  // A clean PRBS word can itself be a valid spare marker word of this lane (about 1 in 2^23),
  // so only a spare marker word that breaks the prediction is skipped. Skipping a lookalike
  // would leave the checker one word behind the far generator.
  logic        prbs_match;
  logic        prbs_skip;
  logic        prbs_error;
  // Error counting is left to the link manager.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] prbs_error_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign prbs_skip = spare_hold && spare_marker && !prbs_match;

  // A spare stuck on one of its own spare marker words would be skipped forever and keep its
  // lock. In the TRAIN mode a run of more skipped words than the far end sends during the PRBS
  // test (two retrain rows) drops the lock, without counting errors. A clean spare after a longer
  // marker run locks again on the next 8 PRBS words.
  logic [SkipBits-1:0] skip_run_q;
  logic                skip_overrun;

  assign skip_overrun = skip_bound && skip_run_q == SkipBits'(SkipLimit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_run_q <= '0;
    end else if (!valid_q || !prbs_skip) begin
      skip_run_q <= '0;
    end else if (skip_run_q != SkipBits'(SkipLimit)) begin
      skip_run_q <= skip_run_q + 1'b1;
    end
  end

  agd_prbs_chk u_prbs_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold       (!valid_q || prbs_skip),
      .unlock     (!valid_q || skip_overrun),
      .data_in    (data_q),
      .match      (prbs_match),
      .error      (prbs_error),
      .error_count(prbs_error_count),
      .locked     (prbs_locked)
  );

  // Errors count only while the checker was locked before the word, so a checker that is
  // still synchronizing after reset or a valid gap reports nothing.
  logic locked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      prbs_err <= 1'b0;
    end else begin
      locked_q <= prbs_locked;
      prbs_err <= prbs_error && locked_q && prbs_report;
    end
  end

  assign valid_drop = valid_drop_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The hunt stops a holding lane at SkewMax + 2 words, far below the depth.
  assert property (push && !pop |-> count_q < CountBits'(Depth));
  assert property (count_q <= CountBits'(Depth));
  assert property (!$isunknown({restart, pop_all, discard, hunt, fifo_enable}));

  // A skipped spare marker word never reports a PRBS error
  assert property (prbs_skip && valid_q |-> ##2 !prbs_err);

  // A run of skipped words longer than any in TRAIN leaves the checker unlocked
  assert property (skip_overrun |=> !prbs_locked);

  // A spare marker word that matches the prediction is checked as PRBS and passes
  assert property (spare_hold && spare_marker && prbs_match && valid_q |-> !prbs_skip ##1 !prbs_error);
`endif

endmodule
