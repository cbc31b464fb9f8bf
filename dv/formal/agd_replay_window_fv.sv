// Sequence window harness for agd_replay_tx.
module agd_replay_window_fv
  import agd_pkg::*;
#(
    parameter int unsigned NumLanes = 32,
    parameter int unsigned ReplayDepth = 4,
    parameter bit CheckProgress = 1'b1,
    parameter bit CheckLate = 1'b1,
    localparam agd_cfg_t Cfg = '{
        NumLanes: NumLanes,
        NumSpares: (NumLanes == 32) ? 2 : 1,
        ReplayDepth: ReplayDepth,
        RxBufDepth: 256,
        TxQueueDepth: 4,
        DeskewDepth: 16,
        SkewMax: 8,
        MarkerRows: 4096,
        AlignMarkerRows: 32,
        SbBitClocks: 8,
        BRespDepth: 64,
        AxiTags: 64
    },
    localparam int unsigned BeatBits = agd_beat_bits(Cfg)
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic          [            15:0]                 replay_timeout,
    input logic          [             3:0]                 replay_escalate,
    input logic                                             poison,
    input logic                                             poison_dropped,
    input logic                                             tx_enable,
    input logic                                             link_active,
    input logic                                             flush,
    input logic                                             resume,
    input logic          [CfgEpochBits-1:0]                 cfg_epoch,
    input logic                                             seq_empty_req,
    input logic                                             pk_valid,
    input logic          [    BeatBits-1:0]                 pk_data,
    input logic                                             pk_last,
    input agd_flit_hdr_t                                    pk_hdr,
    input logic                                             tx_ready,
    input logic          [             1:0]                 take_wait,
    input logic          [             2:0]                 beat_rows,
    input logic          [             1:0]                 below_beats,
    input logic          [      VcBits-1:0]                 credit_vc,
    input logic          [  CreditBits-1:0]                 credit_count,
    input logic          [      NumVcs-1:0][CreditBits-1:0] credit_counts,
    input logic                                             rx_ready,
    input logic          [MapEpochBits-1:0]                 rx_map_epoch,
    input logic                                             marker_req,
    input logic          [     SeqBits-1:0]                 local_ack_seq,
    input logic                                             local_nak,
    input logic                                             far_valid,
    input logic          [     SeqBits-1:0]                 far_ack_seq,
    input logic                                             far_nak
);

  typedef logic [SeqBits-1:0] seq_t;

  localparam seq_t Depth = seq_t'(ReplayDepth);
  localparam logic [1:0] SourceNew = 2'd1;  // SrcNew of agd_replay_tx
  localparam logic [1:0] SourceReplay = 2'd3;
  localparam int unsigned FlitBeats = agd_flit_beats(Cfg);
  localparam logic [4:0] WaitMax = 5'(2 * FlitBeats - 1);  // the flit in progress and one idle flit

  logic                    seq_empty_ack;
  logic                    pk_ready;
  logic                    tx_valid;
  logic [    BeatBits-1:0] tx_data;
  logic                    tx_last;
  logic                    tx_poison;
  logic                    credit_stamped;
  logic                    new_valid;
  seq_t                    new_seq;
  logic [CfgEpochBits-1:0] new_epoch;
  seq_t                    oldest_seq;
  seq_t                    unacked_count;
  logic                    retrain_req;
  logic                    all_acked;
  logic                    lost_flits;
  logic [             7:0] lost_count;
  logic                    replay_started;
  logic                    ack_out_of_window;
  logic                    first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  // DESIGN
  agd_replay_tx #(
      .Cfg      (Cfg),
      .OutStages(2)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .replay_timeout   (replay_timeout),
      .replay_escalate  (replay_escalate),
      .poison           (poison),
      .poison_dropped   (poison_dropped),
      .tx_enable        (tx_enable),
      .link_active      (link_active),
      .flush            (flush),
      .resume           (resume),
      .cfg_epoch        (cfg_epoch),
      .seq_empty_req    (seq_empty_req),
      .seq_empty_ack    (seq_empty_ack),
      .pk_valid         (pk_valid),
      .pk_ready         (pk_ready),
      .pk_data          (pk_data),
      .pk_last          (pk_last),
      .pk_hdr           (pk_hdr),
      .tx_valid         (tx_valid),
      .tx_ready         (tx_ready),
      .tx_data          (tx_data),
      .tx_last          (tx_last),
      .tx_poison        (tx_poison),
      .take_wait        (take_wait),
      .beat_rows        (beat_rows),
      .below_beats      (below_beats),
      .credit_vc        (credit_vc),
      .credit_count     (credit_count),
      .credit_counts    (credit_counts),
      .credit_stamped   (credit_stamped),
      .rx_ready         (rx_ready),
      .rx_map_epoch     (rx_map_epoch),
      .marker_req       (marker_req),
      .local_ack_seq    (local_ack_seq),
      .local_nak        (local_nak),
      .far_valid        (far_valid),
      .far_ack_seq      (far_ack_seq),
      .far_nak          (far_nak),
      .new_valid        (new_valid),
      .new_seq          (new_seq),
      .new_epoch        (new_epoch),
      .oldest_seq       (oldest_seq),
      .unacked_count    (unacked_count),
      .retrain_req      (retrain_req),
      .all_acked        (all_acked),
      .lost_flits       (lost_flits),
      .lost_count       (lost_count),
      .replay_started   (replay_started),
      .ack_out_of_window(ack_out_of_window)
  );

  // SEQ MODEL
  // The model counts new flits from 0 after reset and flush. new_valid trails the start by a
  // cycle, so the count including it is the seq the transmitter will give next.
  seq_t next_q;
  seq_t next_now;

  assign next_now = next_q + seq_t'(new_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
    end else if (flush) begin
      next_q <= '0;
    end else begin
      next_q <= next_now;
    end
  end

  // FAR ACK MODEL
  // An ACK on far_valid is registered and then applied against the window of that cycle, so
  // its effect on oldest_seq shows two cycles after it arrives.
  logic stage_valid_q;
  seq_t stage_seq_q;
  logic stage_nak_q;
  logic applied_valid_q;
  seq_t applied_seq_q;
  logic applied_nak_q;
  logic prev_flush_q;
  seq_t prev_oldest_q;
  seq_t prev_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q   <= 1'b0;
      stage_seq_q     <= '0;
      stage_nak_q     <= 1'b0;
      applied_valid_q <= 1'b0;
      applied_seq_q   <= '0;
      applied_nak_q   <= 1'b0;
      prev_flush_q    <= 1'b1;
      prev_oldest_q   <= '0;
      prev_next_q     <= '0;
    end else begin
      stage_valid_q   <= far_valid && !flush;
      stage_seq_q     <= far_ack_seq;
      stage_nak_q     <= far_nak;
      applied_valid_q <= stage_valid_q;
      applied_seq_q   <= stage_seq_q;
      applied_nak_q   <= stage_nak_q;
      prev_flush_q    <= flush;
      prev_oldest_q   <= oldest_seq;
      prev_next_q     <= next_now;
    end
  end

  seq_t window_size;
  seq_t ack_reach;
  logic ack_taken;

  assign window_size = prev_next_q - prev_oldest_q;
  assign ack_reach   = applied_seq_q - prev_oldest_q + seq_t'(1);
  assign ack_taken   = !prev_flush_q && applied_valid_q && ack_reach <= window_size;

  // NAK MODEL
  // A NAK acts only when the previous ACK taken was not a NAK of the same seq. A replay that
  // started in the cycle the NAK was applied and already began at the seq after it serves it.
  logic seen_nak_q;
  seq_t seen_seq_q;
  logic nak_act;
  logic prev_start_q;
  seq_t prev_head_q;
  logic prev_nak_act_q;
  logic nak_served;
  logic replay_due;
  logic pending_q;
  logic timer_due_q;  // a timer expiry in the previous cycle, which replays from the oldest

  assign nak_act    = ack_taken && applied_nak_q && !(seen_nak_q && seen_seq_q == applied_seq_q);
  assign nak_served = prev_start_q && prev_head_q == applied_seq_q + seq_t'(1);
  assign replay_due = (nak_act && !nak_served) || timer_due_q || pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_nak_q     <= 1'b0;
      seen_seq_q     <= '0;
      prev_start_q   <= 1'b0;
      prev_head_q    <= '0;
      prev_nak_act_q <= 1'b0;
      timer_due_q    <= 1'b0;
      pending_q      <= 1'b0;
    end else begin
      if (prev_flush_q) begin
        seen_nak_q <= 1'b0;
      end else if (ack_taken) begin
        seen_nak_q <= applied_nak_q;
        seen_seq_q <= applied_seq_q;
      end
      prev_start_q   <= u_dut.start_replay && !flush;
      prev_head_q    <= u_dut.replay_head;
      prev_nak_act_q <= u_dut.nak_act;
      timer_due_q    <= u_dut.timer_expired && !flush &&
          !(u_dut.start_replay && u_dut.resume_replay);
      pending_q      <= !flush && replay_due && !u_dut.start_replay && next_now != oldest_seq;
    end
  end

  // REPLAY ORDER
  // After its first flit a replay sends the next seq at every start until it reaches the
  // newest flit. A flush, a new replay request or an ACK that passes the pointer restarts
  // it from the oldest entry, which the due-replay checks cover.
  logic continue_valid_q;
  seq_t continue_seq_q;
  logic ended_q;  // a replay was running in the previous cycle and nothing restarted it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q <= 1'b0;
    end else begin
      ended_q <= u_dut.replaying_q && !flush && !u_dut.replay_restart && !u_dut.replay_skip;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      continue_valid_q <= 1'b0;
      continue_seq_q   <= '0;
    end else if (flush || u_dut.replay_restart || u_dut.replay_skip) begin
      continue_valid_q <= 1'b0;
    end else if (u_dut.start_replay) begin
      continue_valid_q <= 1'b1;
      continue_seq_q   <= u_dut.replay_head + seq_t'(1);
    end
  end

  // ESCALATION MODEL
  // Timer expiries since the last ACK progress. The expiry that finds replay_escalate already
  // counted requests a retrain. replay_started pulses for every replay request with entries
  // left, so it bounds the expiries from above at the port.
  logic [3:0] expiries_q;
  logic [4:0] replays_q;
  logic       retrain_due_q;
  logic [3:0] escalate_q;  // limit the retrain request was decided against

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expiries_q    <= '0;
      replays_q     <= '0;
      retrain_due_q <= 1'b0;
      escalate_q    <= '0;
    end else begin
      escalate_q    <= replay_escalate;
      if (flush || !link_active || u_dut.ack_progress) begin
        expiries_q <= '0;
      end else if (u_dut.timer_expired && expiries_q != '1) begin
        expiries_q <= expiries_q + 1'b1;
      end
      if (flush || oldest_seq != prev_oldest_q) begin
        replays_q <= '0;
      end else if (replay_started && replays_q != '1) begin
        replays_q <= replays_q + 1'b1;
      end
      retrain_due_q <= !flush && u_dut.timer_expired && expiries_q >= replay_escalate;
    end
  end

  // REPLAY PROGRESS
  // Cycles a NAK replay with entries left has waited while transmission ran without a stall.
  // A new flit whose packer drops valid before its last beat stalls it too.
  logic [4:0] wait_q;
  logic       waiting;
  logic       running;

  assign waiting = replay_due && next_now != oldest_seq && !u_dut.start_replay;
  assign running = tx_enable && tx_ready && !flush && !resume &&
      (pk_valid || !(u_dut.flit_active_q && u_dut.flit_source_q == SourceNew));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (waiting && running) begin
      wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  // WRITE QUEUES
  // Bank of the last beat written, for the spacing of writes to one bank. spaced_q holds while
  // no two far trailers have come in consecutive cycles since reset, and calm_q while besides
  // resume has come only in the first cycle of tx_enable, as the link manager raises it.
  logic wrote_q;
  logic wrote_bank_q;
  logic far_valid_q;
  logic enable_q;
  logic spaced_q;
  logic calm_q;
  logic held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrote_q      <= 1'b0;
      wrote_bank_q <= 1'b0;
      far_valid_q  <= 1'b0;
      enable_q     <= 1'b0;
      spaced_q     <= 1'b1;
      calm_q       <= 1'b1;
    end else begin
      wrote_q      <= u_dut.direct_write;
      wrote_bank_q <= u_dut.write_tag[0];
      far_valid_q  <= far_valid;
      enable_q     <= tx_enable;
      spaced_q     <= spaced_q && !(far_valid && far_valid_q);
      calm_q       <= calm_q && !(far_valid && far_valid_q) && resume == (tx_enable && !enable_q);
    end
  end

  // A replayed beat that would go in this cycle but for a late read
  assign held = (u_dut.decide && u_dut.choice == SourceReplay && u_dut.ram_free &&
                 (u_dut.flit_active_q || !u_dut.replay_late) && u_dut.first_late) ||
      (u_dut.flit_active_q && u_dut.flit_source_q == SourceReplay && u_dut.ram_free &&
       u_dut.late_flit);

  // PROPERTIES
  always_comb begin
    if (first_q) assume (!rst_n);
    assume (beat_rows == 3'd1 || beat_rows == 3'd2 || beat_rows == 3'd4);
    assume (3'(take_wait) < beat_rows);

    if (rst_n) begin
      // Window never exceeds the replay buffer
      assert (seq_t'(next_now - oldest_seq) <= Depth);
      assert (unacked_count == seq_t'(next_now - oldest_seq));

      // New flits take consecutive seqs modulo 1,024
      if (new_valid) assert (new_seq == next_q);

      // An entry is freed only by an ACK in the window that covers it
      if (!prev_flush_q && oldest_seq != prev_oldest_q) begin
        assert (ack_taken && oldest_seq == applied_seq_q + seq_t'(1));
      end

      // An ACK in the window is applied, one outside it is ignored and counted
      if (ack_taken) assert (oldest_seq == applied_seq_q + seq_t'(1));
      if (!prev_flush_q) begin
        assert (ack_out_of_window == (applied_valid_q && ack_reach > window_size));
      end

      // One replay per NAK episode
      if (!prev_flush_q) assert (prev_nak_act_q == nak_act);

      // A NAK of n replays from n+1, or from the oldest entry once later ACKs pass it
      if (nak_act && !nak_served) assert (u_dut.replay_seq_q == oldest_seq);
      if (replay_due && u_dut.start_replay) assert (u_dut.replay_head == oldest_seq);

      // A replay sends the unacknowledged flits in seq order, then new flits resume
      if (u_dut.start_replay && continue_valid_q && !u_dut.resume_replay) begin
        assert (u_dut.replay_head == continue_seq_q);
      end
      if (u_dut.start_sequenced) assert (!u_dut.replaying_q);
      if (ended_q && !u_dut.replaying_q && continue_valid_q) begin
        assert (continue_seq_q == u_dut.next_seq_q);
      end

      // A timer expiry replays from the oldest entry
      if (timer_due_q && !prev_flush_q) assert (u_dut.replay_seq_q == oldest_seq);

      // Retrain at the expiry after replay_escalate expiries without progress
      assert (retrain_req == retrain_due_q);
      if (retrain_req) begin
        assert (32'(replays_q) + 32'(replay_started) > 32'(escalate_q) || replays_q == '1);
      end

      // A due replay starts within WaitMax cycles
      if (CheckProgress) assert (wait_q <= WaitMax);

      // Replays stay inside the window
      if (u_dut.start_replay) begin
        assert (seq_t'(u_dut.replay_head - oldest_seq) < seq_t'(next_now - oldest_seq));
      end
    end

    // Model against design state, so that induction closes at a small depth
    if (rst_n) begin
      assert (u_dut.next_seq_q == next_now);
      assert (u_dut.unacked_q == seq_t'(u_dut.next_seq_q - u_dut.oldest_q));
      assert (u_dut.ack_valid_q == stage_valid_q);
      assert (u_dut.ack_seq_q == stage_seq_q);
      assert (u_dut.ack_nak_q == stage_nak_q);
      assert (u_dut.nak_seen_q == (prev_flush_q ? 1'b0 : ack_taken ? applied_nak_q : seen_nak_q));
      if (!prev_flush_q && ack_taken)
        assert (u_dut.nak_seen_seq_q == applied_seq_q);
        else if (seen_nak_q) assert (u_dut.nak_seen_seq_q == seen_seq_q);
      if (u_dut.replaying_q) assert (seq_t'(u_dut.replay_seq_q - oldest_seq) < unacked_count);
      if (pending_q && next_now != oldest_seq) begin
        assert (u_dut.replaying_q && u_dut.replay_seq_q == oldest_seq);
      end
      if (new_valid) assert (u_dut.flit_seq_q == seq_t'(u_dut.next_seq_q - 1'b1));
      assert (u_dut.flit_active_q == (u_dut.flit_beat_q != '0));
      assert (u_dut.escalate_q == expiries_q);
      if (continue_valid_q) assert (u_dut.replay_seq_q == continue_seq_q);

      // A bank takes a write at most every other cycle, a write waits one cycle at most, and
      // the one-entry queue never overflows
      if (wrote_q && u_dut.direct_write) assert (u_dut.write_tag[0] != wrote_bank_q);
      if (wrote_q) begin
        if (u_dut.flit_active_q && u_dut.flit_source_q != SourceReplay) begin
          assert (u_dut.flit_beat_q[0] != wrote_bank_q);
        end else begin
          assert (wrote_bank_q);
        end
      end
      for (int b = 0; b < 2; b++) begin
        if (u_dut.u_buf.queue_aged[b]) assert (u_dut.u_buf.bank_we_d[b]);
        if (u_dut.u_buf.bank_we_q[b]) begin
          assert (u_dut.u_buf.bank_en_q[b] && u_dut.u_buf.queue_valid_q[b][0]);
        end
      end
      assert (u_dut.u_buf.queue_overflow == '0);
      if (u_dut.u_buf.cache_valid_q == 2'b11) begin
        assert (u_dut.u_buf.cache_tag_q[0] != u_dut.u_buf.cache_tag_q[1]);
      end

      // With trailers at most every other cycle, every planned read gets its bank in time
      if (CheckLate && spaced_q) begin
        assert (!u_dut.late_flit && !u_dut.late_replay && !u_dut.late_oldest);
      end
      if (calm_q) assert (spaced_q);
      if (!CheckLate && calm_q && resume == (tx_enable && !enable_q)) assert (!held);
      assert (32'(replays_q) + 32'(replay_started) >= 32'(expiries_q) || replays_q == '1);
    end

    cover (rst_n && replay_due && u_dut.start_replay && oldest_seq != '0);
    cover (rst_n && seq_t'(next_now - oldest_seq) == Depth && u_dut.start_replay);
    cover (rst_n && ack_out_of_window && next_now != oldest_seq);
    cover (rst_n && wait_q == WaitMax);
    cover (rst_n && retrain_req && replay_escalate == 4'd1);
  end

endmodule
