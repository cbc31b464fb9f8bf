// Flit data harness for agd_replay_tx and its replay buffer.
module agd_replay_data_fv
  import agd_pkg::*;
#(
    parameter int unsigned NumLanes = 32,
    parameter int unsigned ReplayDepth = 4,
    parameter int unsigned DataBits = 8,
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
    localparam int unsigned BeatBits = agd_beat_bits(Cfg),
    localparam int unsigned BeatIndexBits = $clog2(agd_flit_beats(Cfg))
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
    input logic          [    DataBits-1:0]                 pk_word,
    input logic                                             pk_last,
    input agd_flit_hdr_t                                    pk_hdr,
    input logic                                             tx_ready,
    input logic          [             1:0]                 take_wait,
    input logic          [             2:0]                 beat_rows,
    input logic          [             1:0]                 below_beats,
    input logic          [      VcBits-1:0]                 credit_vc,
    input logic          [  CreditBits-1:0]                 credit_count,
    input logic                                             rx_ready,
    input logic          [MapEpochBits-1:0]                 rx_map_epoch,
    input logic                                             marker_req,
    input logic          [     SeqBits-1:0]                 local_ack_seq,
    input logic                                             local_nak,
    input logic                                             far_valid,
    input logic          [     SeqBits-1:0]                 far_ack_seq,
    input logic                                             far_nak,
    input logic          [     SeqBits-1:0]                 check_seq,
    input logic          [BeatIndexBits-1:0]                 check_beat
);

  typedef logic [SeqBits-1:0] seq_t;
  typedef logic [BeatBits-1:0] beat_t;

  localparam int unsigned EntryBits = $clog2(ReplayDepth);
  localparam int unsigned TagBits = EntryBits + BeatIndexBits;
  localparam int unsigned BankAddrBits = TagBits - 1;
  localparam int unsigned TrailerLsb = BeatBits - SlotBits;
  localparam seq_t Depth = seq_t'(ReplayDepth);
  localparam logic [BeatIndexBits-1:0] LastBeat = '1;
  localparam logic [1:0] SourceIdle = 2'd0;  // SrcIdle of agd_replay_tx
  localparam logic [1:0] SourceNew = 2'd1;
  localparam logic [1:0] SourceReplay = 2'd3;

  // Bits compared: the packer word and the trailer fields fixed when the flit is written. The
  // harness ties the rest of the packer beat to 0, and the rest of the trailer is stamped at
  // every transmission.
  localparam agd_trailer_t Kept = '{
      seq_empty: 1'b1,
      cfg_epoch: '1,
      seq: '1,
      slot_vc: '1,
      used_slots: '1,
      default: '0
  };

  logic                    seq_empty_ack;
  logic                    pk_ready;
  logic                    tx_valid;
  beat_t                   tx_data;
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
      .pk_data          (BeatBits'(pk_word)),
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
      .credit_counts    ('0),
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

  // CHOSEN BEAT
  seq_t                     seq_q;
  logic [BeatIndexBits-1:0] beat_q;
  logic [      TagBits-1:0] tag;
  logic                     bank;
  logic [ BankAddrBits-1:0] bank_addr;
  logic                     in_window;

  always_ff @(posedge clk) begin
    seq_q  <= check_seq;
    beat_q <= check_beat;
  end

  assign tag       = {check_seq[EntryBits-1:0], check_beat};
  assign bank      = tag[0];
  assign bank_addr = BankAddrBits'(tag >> 1);
  assign in_window = seq_t'(check_seq - oldest_seq) < unacked_count;

  // WRITTEN DATA
  // The last write to the tag of the chosen beat, kept while it was a write of that beat.
  logic  write_own;
  logic  write_other;
  logic  written_q;
  beat_t written_data_q;

  assign write_own = u_dut.direct_write && u_dut.direct_seq == check_seq &&
      u_dut.direct_beat == check_beat;
  assign write_other = u_dut.direct_write && u_dut.write_tag == tag && !write_own;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= 1'b0;
    end else if (write_own) begin
      written_q <= 1'b1;
    end else if (write_other) begin
      written_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_own) written_data_q <= u_dut.write_data;
  end

  // BEAT TAGS
  // Seq and beat index of the beat on the RAM output and of the beat in the output register.
  seq_t                     ram_seq_q;
  logic [BeatIndexBits-1:0] ram_beat_q;
  seq_t                     out_seq_q;
  logic [BeatIndexBits-1:0] out_beat_q;
  logic                     out_sequenced_q;
  logic                     out_replayed_q;

  always_ff @(posedge clk) begin
    if (u_dut.replay_go) begin
      ram_seq_q  <= u_dut.start_replay ? u_dut.replay_head : u_dut.flit_seq_q;
      ram_beat_q <= u_dut.replay_beat;
    end
    if (u_dut.ram_to_out) begin
      out_seq_q       <= ram_seq_q;
      out_beat_q      <= ram_beat_q;
      out_sequenced_q <= 1'b1;
      out_replayed_q  <= 1'b1;
    end else if (u_dut.direct_go) begin
      out_seq_q       <= u_dut.direct_seq;
      out_beat_q      <= u_dut.direct_beat;
      out_sequenced_q <= u_dut.direct_source != SourceIdle;
      out_replayed_q  <= 1'b0;
    end
  end

  // PORT BEAT COUNT
  logic [BeatIndexBits-1:0] port_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_beat_q <= '0;
    end else if (flush) begin
      port_beat_q <= '0;
    end else if (tx_valid && tx_ready) begin
      port_beat_q <= port_beat_q + 1'b1;
    end
  end

  // TRAILER SPACING
  // spaced_q holds while no two far trailers have come in consecutive cycles since reset, as
  // the receiver guarantees with one trailer per flit of at least 2 beats.
  logic far_valid_q;
  logic spaced_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_valid_q <= 1'b0;
      spaced_q    <= 1'b1;
    end else begin
      far_valid_q <= far_valid;
      spaced_q    <= spaced_q && !(far_valid && far_valid_q);
    end
  end

  // PROPERTIES
  beat_t keep;
  logic  out_chosen;
  logic  ram_chosen;
  logic  queued;
  logic  writing;
  beat_t bank_word;

  assign keep = {Kept, (TrailerLsb - DataBits)'(0), {DataBits{1'b1}}};
  assign out_chosen = u_dut.out_valid_q && out_sequenced_q && out_seq_q == check_seq &&
      out_beat_q == check_beat;
  assign ram_chosen = u_dut.ram_valid_q && ram_seq_q == check_seq && ram_beat_q == check_beat;
  assign queued = u_dut.u_buf.queue_valid_q[bank][0] && u_dut.u_buf.queue_tag_q[bank][0] == tag;
  assign writing = u_dut.flit_active_q && u_dut.flit_source_q != SourceReplay &&
      u_dut.flit_source_q != SourceIdle && u_dut.flit_seq_q == check_seq &&
      u_dut.flit_beat_q <= check_beat;
  assign bank_word = bank ? u_dut.u_buf.g_bank[1].u_ram.g_flops.mem[bank_addr] :
      u_dut.u_buf.g_bank[0].u_ram.g_flops.mem[bank_addr];

  always_comb begin
    if (first_q) assume (!rst_n);
    if (!first_q) assume (check_seq == seq_q && check_beat == beat_q);
    assume (beat_rows == 3'd1 || beat_rows == 3'd2 || beat_rows == 3'd4);
    assume (3'(take_wait) < beat_rows);


    if (rst_n) begin
      // Every beat of the chosen seq and index leaves with the data written for it
      if (tx_valid && out_chosen) begin
        assert (written_q && (tx_data & keep) == (written_data_q & keep));
      end

      // No entry is written while another unacknowledged seq holds it
      if (u_dut.direct_write && u_dut.write_tag == tag && in_window) begin
        assert (u_dut.direct_seq == check_seq);
      end

      // Writes stay within Depth of the oldest entry
      if (u_dut.direct_write && !all_acked) begin
        assert (seq_t'(u_dut.direct_seq - oldest_seq) < Depth);
      end

      // New flits carry the packer data
      if (u_dut.direct_write && u_dut.direct_source == SourceNew) begin
        assert (u_dut.write_data[TrailerLsb-1:0] == TrailerLsb'(pk_word));
      end

      // With trailers at most every other cycle, every planned read gets its bank in time
      if (spaced_q) begin
        assert (!u_dut.late_flit && !u_dut.late_replay && !u_dut.late_oldest);
      end

      // Beats leave in flit order
      if (tx_valid) assert (out_beat_q == port_beat_q && tx_last == (port_beat_q == LastBeat));
    end

    // Storage and pipeline state
    if (rst_n) begin
      assert (u_dut.unacked_q == seq_t'(u_dut.next_seq_q - u_dut.oldest_q));
      assert (u_dut.unacked_q <= Depth);
      if (u_dut.replaying_q) begin
        assert (seq_t'(u_dut.replay_seq_q - u_dut.oldest_q) < u_dut.unacked_q);
      end
      assert (u_dut.flit_active_q == (u_dut.flit_beat_q != '0));
      if (u_dut.flit_active_q && u_dut.flit_source_q != SourceReplay &&
          u_dut.flit_source_q != SourceIdle) begin
        assert (u_dut.flit_seq_q == seq_t'(u_dut.next_seq_q - 1'b1));
      end
      assert (u_dut.u_buf.queue_overflow == '0);
      if (u_dut.ram_valid_q) begin
        assert (u_dut.ram_last_q == (ram_beat_q == LastBeat));
        assert (u_dut.flit_active_q ? u_dut.flit_source_q == SourceReplay &&
                u_dut.flit_beat_q == ram_beat_q + 1'b1 : ram_beat_q == LastBeat);
      end
      if (tx_valid) begin
        assert (u_dut.out_last_q == (out_beat_q == LastBeat));
        if (u_dut.ram_valid_q) begin
          assert (ram_beat_q == out_beat_q + 1'b1);
        end else if (u_dut.flit_active_q) begin
          assert (u_dut.flit_beat_q == out_beat_q + 1'b1);
        end else begin
          assert (out_beat_q == LastBeat);
        end
      end else begin
        assert (port_beat_q == (u_dut.ram_valid_q ? ram_beat_q : u_dut.flit_beat_q));
      end
      for (int b = 0; b < 2; b++) begin
        if (u_dut.u_buf.bank_we_q[b]) begin
          assert (u_dut.u_buf.bank_en_q[b] && u_dut.u_buf.queue_valid_q[b][0] &&
                  u_dut.u_buf.bank_tag_q[b] == u_dut.u_buf.queue_tag_q[b][0]);
        end
        assert (u_dut.u_buf.bank_addr_q[b] == BankAddrBits'(u_dut.u_buf.bank_tag_q[b] >> 1));
        if (u_dut.u_buf.bank_en_q[b]) assert (u_dut.u_buf.bank_tag_q[b][0] == b[0]);
        if (u_dut.u_buf.landed_q[b]) assert (u_dut.u_buf.landed_tag_q[b][0] == b[0]);
        if (u_dut.u_buf.queue_valid_q[b][0]) assert (u_dut.u_buf.queue_tag_q[b][0][0] == b[0]);
      end

      if (in_window && !writing) assert (written_q);
      if (u_dut.flit_active_q && u_dut.flit_source_q == SourceReplay &&
          u_dut.flit_seq_q == check_seq) begin
        assert (written_q);
      end
      if (ram_chosen) assert (written_q && (u_dut.ram_data & keep) == (written_data_q & keep));
      if (u_dut.u_buf.from_bank_q) assert (u_dut.ram_valid_q);
      if (u_dut.replay_go) begin
        assert (u_dut.u_buf.source_queue || u_dut.u_buf.source_landed || u_dut.u_buf.source_cache ||
                u_dut.u_buf.source_bank);
      end
      if (u_dut.ram_valid_q && u_dut.u_buf.from_bank_q) begin
        assert (u_dut.u_buf.landed_q[u_dut.u_buf.from_bank_sel_q] &&
                u_dut.u_buf.landed_tag_q[u_dut.u_buf.from_bank_sel_q] ==
                {ram_seq_q[EntryBits-1:0], ram_beat_q});
      end

      if (written_q) begin
        if (queued) assert ((u_dut.u_buf.queue_data_q[bank][0] & keep) == (written_data_q & keep));
        if (!queued) assert ((bank_word & keep) == (written_data_q & keep));
        if (u_dut.u_buf.landed_q[bank] && u_dut.u_buf.landed_tag_q[bank] == tag && !queued) begin
          assert ((u_dut.u_buf.bank_rdata[bank] & keep) == (written_data_q & keep));
        end
        for (int entry = 0; entry < 2; entry++) begin
          if (u_dut.u_buf.cache_valid_q[entry] && u_dut.u_buf.cache_tag_q[entry] == tag) begin
            assert ((u_dut.u_buf.cache_data_q[entry] & keep) == (written_data_q & keep));
          end
        end
      end
    end

    cover (rst_n && tx_valid && out_chosen && out_replayed_q);
    cover (rst_n && u_dut.u_buf.queue_aged != '0 && u_dut.u_buf.want_late_d != '0);
    cover (rst_n && u_dut.late_replay && u_dut.decide && u_dut.choice == SourceReplay &&
           !u_dut.resume_replay);
  end

endmodule
