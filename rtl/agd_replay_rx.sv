// Receive side of the replay engine: seq check, error episodes and the far trailer.
module agd_replay_rx
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    localparam int unsigned FailBits = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic [FailBits-1:0] crc_fail_retrain,
    input logic                flush,

    // CRC CHECKER
    input logic                rx_valid,
    input logic [SlotBits-1:0] rx_first_slot,  // lowest slot of the beat
    input logic [SlotBits-1:0] rx_trailer,     // highest slot of the beat
    input logic                rx_last,
    input logic                rx_crc_ok,
    input logic                rx_crc_poison,
    input logic                rx_crc_repeat,
    input logic                rx_cut,

    // VERDICT
    output logic                          rx_flit_done,
    output logic                          rx_accept,
    output logic                          far_valid,
    output agd_stamp_t                    far_stamp,
    output logic       [CfgEpochBits-1:0] far_cfg_epoch,
    output logic                          far_seq_empty,

    // IDLE FLIT COUNTS
    output logic                              far_counts_valid,
    output logic [NumVcs-1:0][CreditBits-1:0] far_counts,

    // LOCAL TRANSMITTER
    output logic [SeqBits-1:0] local_ack_seq,
    output logic               local_nak,

    // STATUS
    output logic retrain_req,
    output logic crc_error,
    output logic nak_sent,
    output logic duplicate
);

  typedef logic [NumVcs-1:0][CreditBits-1:0] counts_t;

  agd_trailer_t                    trailer;
  logic                            flit_end;
  logic                            sequenced;
  logic         [     SeqBits-1:0] distance;
  logic                            in_order;
  logic                            ahead;
  logic                            behind;
  logic                            readable;  // trailer fields hold, whatever the CRC code
  logic                            poison_known;
  logic                            good;
  logic                            bad;
  logic                            poison_keep;
  logic                            episode_open;
  logic                            fail_limit;

  logic         [     SeqBits-1:0] expected_q;
  logic         [     SeqBits-1:0] last_accepted_q;
  logic                            episode_q;
  logic                            poison_valid_q;
  logic         [     SeqBits-1:0] poison_seq_q;
  logic         [    FailBits-1:0] fail_count_q;

  logic                            flit_done_q;
  logic                            accept_q;
  logic                            far_valid_q;
  agd_stamp_t                      far_stamp_q;
  logic         [CfgEpochBits-1:0] far_cfg_epoch_q;
  logic                            far_seq_empty_q;
  logic                            retrain_q;
  logic                            crc_error_q;
  logic                            nak_sent_q;
  logic                            duplicate_q;
  counts_t                         far_counts_q;
  logic                            far_counts_valid_q;
  logic                            first_beat_q;

  // CLASSIFY
  // The sign of the 10-bit distance splits ahead from behind. Legal flits are at most
  // ReplayDepth-1 ahead or ReplayDepth behind, so the split point itself is never reached.
  assign trailer = agd_trailer_t'(rx_trailer);
  assign flit_end = rx_valid && rx_last && !flush;
  assign sequenced = trailer.used_slots != '0 || trailer.seq_empty;
  assign distance = trailer.seq - expected_q;

  // POISON CODES
  // A repeat is good once this receiver has counted the poison of its seq or taken a copy of it.
  assign readable = rx_crc_ok || rx_crc_poison || rx_crc_repeat;
  assign poison_known = poison_valid_q && trailer.seq == poison_seq_q;
  assign good = rx_crc_ok || (rx_crc_repeat && sequenced && (poison_known || distance[SeqBits-1]));
  assign bad = !good && !rx_cut;
  assign poison_keep = flit_end && readable && !good && sequenced && !distance[SeqBits-1];

  assign in_order = good && sequenced && distance == '0;
  assign ahead = good && sequenced && distance != '0 && !distance[SeqBits-1];
  assign behind = good && sequenced && distance[SeqBits-1];
  assign episode_open = flit_end && (bad || ahead) && !episode_q;
  assign fail_limit = fail_count_q + FailBits'(1) >= crc_fail_retrain;

  // SEQ STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
      last_accepted_q <= '1;
      episode_q <= 1'b0;
      fail_count_q <= '0;
    end else if (flush) begin
      expected_q <= '0;
      last_accepted_q <= '1;
      episode_q <= 1'b0;
      fail_count_q <= '0;
    end else if (flit_end) begin
      if (in_order) begin
        expected_q <= expected_q + SeqBits'(1);
        last_accepted_q <= expected_q;
        episode_q <= 1'b0;
      end else if (episode_open) begin
        episode_q <= 1'b1;
      end

      if (good || (bad && fail_limit)) begin
        fail_count_q <= '0;
      end else if (bad) begin
        fail_count_q <= fail_count_q + FailBits'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_valid_q <= 1'b0;
      poison_seq_q   <= '0;
    end else if (flush) begin
      poison_valid_q <= 1'b0;
    end else if (poison_keep) begin
      poison_valid_q <= 1'b1;
      poison_seq_q   <= trailer.seq;
    end else if (flit_end && in_order && expected_q == poison_seq_q) begin
      poison_valid_q <= 1'b0;
    end
  end

  // VERDICT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_done_q <= 1'b0;
      accept_q <= 1'b0;
      far_valid_q <= 1'b0;
      far_counts_valid_q <= 1'b0;
      retrain_q <= 1'b0;
      crc_error_q <= 1'b0;
      nak_sent_q <= 1'b0;
      duplicate_q <= 1'b0;
    end else begin
      flit_done_q <= flit_end;
      accept_q <= flit_end && in_order;
      far_valid_q <= flit_end && good;
      far_counts_valid_q <= flit_end && good && !sequenced;
      retrain_q <= flit_end && bad && fail_limit;
      crc_error_q <= flit_end && bad;
      nak_sent_q <= episode_open;
      duplicate_q <= flit_end && behind;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_stamp_q <= '0;
      far_cfg_epoch_q <= '0;
      far_seq_empty_q <= 1'b0;
    end else if (flit_end && good) begin
      far_stamp_q.ack_seq <= trailer.ack_seq;
      far_stamp_q.nak <= trailer.nak;
      far_stamp_q.credit_vc <= trailer.credit_vc;
      far_stamp_q.credit_count <= trailer.credit_count;
      far_stamp_q.rx_ready <= trailer.rx_ready;
      far_stamp_q.rx_map_epoch <= trailer.rx_map_epoch;
      far_stamp_q.marker_req <= trailer.marker_req;
      far_cfg_epoch_q <= trailer.cfg_epoch;
      far_seq_empty_q <= trailer.seq_empty;
    end
  end

  // IDLE FLIT COUNTS
  // Slot 0 is held from beat 0 and read in the verdict cycle, one cycle after the last beat. The
  // next flit's beat 0 can arrive in that cycle at the earliest, and only overwrites the
  // register at the edge that ends it. A flush marks the next beat as beat 0, so a flit cut
  // short at a flush cannot misplace beat 0 of the flits after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_beat_q <= 1'b1;
    end else if (flush) begin
      first_beat_q <= 1'b1;
    end else if (rx_valid) begin
      first_beat_q <= rx_last;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_valid && first_beat_q) begin
      far_counts_q <= rx_first_slot[NumVcs*CreditBits-1:0];
    end
  end

  assign rx_flit_done = flit_done_q;
  assign rx_accept = accept_q;
  assign far_valid = far_valid_q;
  assign far_stamp = far_stamp_q;
  assign far_cfg_epoch = far_cfg_epoch_q;
  assign far_seq_empty = far_seq_empty_q;
  assign far_counts_valid = far_counts_valid_q;
  assign far_counts = far_counts_q;
  assign local_ack_seq = last_accepted_q;
  assign local_nak = episode_q;
  assign retrain_req = retrain_q;
  assign crc_error = crc_error_q;
  assign nak_sent = nak_sent_q;
  assign duplicate = duplicate_q;

  logic unused_trailer;
  assign unused_trailer = ^{
      trailer.crc, trailer.reserved, trailer.slot_vc, rx_first_slot[SlotBits-1:NumVcs*CreditBits]
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  initial assert (Cfg.ReplayDepth <= 2 ** (SeqBits - 1));

  assert property (!$isunknown({rx_valid, flush}));
  assert property (rx_valid && rx_last |-> !$isunknown(
      {rx_crc_ok, rx_crc_poison, rx_crc_repeat, rx_cut}
  ));
  assert property (rx_valid && rx_last |-> $onehot0(
      {rx_crc_ok, rx_crc_poison, rx_crc_repeat, rx_cut}
  ));

  // A cut flit counts nothing and moves no seq state
  assert property (flit_end && rx_cut |=> !crc_error && !nak_sent && !far_valid && !duplicate);
  assert property (flit_end && rx_cut |=> $stable(fail_count_q) && $stable(episode_q));

  // A poisoned flit is counted and kept
  assert property (flit_end && rx_crc_poison |=> crc_error && !far_valid);
  assert property (flit_end && rx_crc_poison && sequenced && !distance[SeqBits-1] |=>
      poison_valid_q && poison_seq_q == $past(
      trailer.seq
  ));
  assert property (last_accepted_q + SeqBits'(1) == expected_q);

  // One NAK per episode
  assert property (!flush && !episode_q ##1 episode_q |-> nak_sent);
  assert property (nak_sent |-> episode_q && $past(!episode_q));
  assert property (episode_q && !flush |=> episode_q || $past(flit_end && in_order));

  // Verdict
  assert property (rx_accept |-> rx_flit_done && far_valid);
  assert property (far_valid |-> rx_flit_done);
  assert property (far_counts_valid |-> far_valid && !far_seq_empty);
  assert property (crc_error |-> rx_flit_done && !far_valid);
  assert property (duplicate |-> far_valid && !rx_accept && !nak_sent);
  assert property (!flush && !(flit_end && in_order) |=> $stable(expected_q));
  assert property (rx_accept |-> local_ack_seq == $past(
      expected_q
  ) && far_cfg_epoch == $past(
      trailer.cfg_epoch
  ));

  // Order across the wrap
  a_accept_in_order :
  assert property (rx_accept |-> local_ack_seq == $past(trailer.seq));

  a_duplicate_behind :
  assert property (flit_end && good && sequenced && trailer.seq != expected_q &&
      SeqBits'(expected_q - trailer.seq) <= SeqBits'(512) |=> duplicate);

  a_ahead_opens :
  assert property (flit_end && good && sequenced && !episode_q &&
      trailer.seq != expected_q && SeqBits'(trailer.seq - expected_q) < SeqBits'(512) |=>
      nak_sent);
`endif

endmodule
