// Transmit side of the replay engine: sequence numbers, replay buffer, ACK handling and stamping.
module agd_replay_tx
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    parameter int unsigned OutStages = 2,  // registers between tx_data and the distributor
    localparam int unsigned BeatBits = agd_beat_bits(Cfg),
    localparam int unsigned TimerBits = 16,
    localparam int unsigned EscalateBits = 4,
    localparam int unsigned LostBits = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [   TimerBits-1:0] replay_timeout,
    input logic [EscalateBits-1:0] replay_escalate,
    input logic                    poison,
    input logic                    poison_dropped,   // the distributor dropped the poisoned flit

    // LINK CONTROL
    input  logic                    tx_enable,
    input  logic                    link_active,
    input  logic                    flush,
    input  logic                    resume,
    input  logic [CfgEpochBits-1:0] cfg_epoch,
    input  logic                    seq_empty_req,
    output logic                    seq_empty_ack,

    // PACKER
    input  logic                         pk_valid,
    output logic                         pk_ready,
    input  logic          [BeatBits-1:0] pk_data,
    input  logic                         pk_last,
    input  agd_flit_hdr_t                pk_hdr,

    // CRC GENERATOR
    output logic                tx_valid,
    input  logic                tx_ready,
    output logic [BeatBits-1:0] tx_data,
    output logic                tx_last,
    output logic                tx_poison,
    output logic                tx_repeat,

    // DISTRIBUTOR LOOKAHEAD
    input logic [1:0] take_wait,   // cycles until the distributor takes its next beat
    input logic [2:0] beat_rows,   // cycles per beat at the applied width
    input logic [1:0] below_beats, // beats held in the stages below tx_data

    // STAMP INPUTS
    input  logic [      VcBits-1:0]                 credit_vc,
    input  logic [  CreditBits-1:0]                 credit_count,
    input  logic [      NumVcs-1:0][CreditBits-1:0] credit_counts,
    output logic                                    credit_stamped,
    input  logic                                    rx_ready,
    input  logic [MapEpochBits-1:0]                 rx_map_epoch,
    input  logic                                    marker_req,

    // LOCAL RECEIVER
    input logic [SeqBits-1:0] local_ack_seq,
    input logic               local_nak,
    input logic               far_valid,
    input logic [SeqBits-1:0] far_ack_seq,
    input logic               far_nak,

    // WINDOW
    output logic                    new_valid,     // pulse, first transmission of a new flit
    output logic [     SeqBits-1:0] new_seq,
    output logic [CfgEpochBits-1:0] new_epoch,
    output logic [     SeqBits-1:0] oldest_seq,
    output logic [     SeqBits-1:0] unacked_count,

    // STATUS
    output logic                retrain_req,
    output logic                all_acked,
    output logic                lost_flits,
    output logic [LostBits-1:0] lost_count,
    output logic                replay_started,
    output logic                ack_out_of_window
);

  localparam int unsigned FlitBeats = agd_flit_beats(Cfg);
  localparam int unsigned BeatIndexBits = $clog2(FlitBeats);
  localparam int unsigned EntryBits = $clog2(Cfg.ReplayDepth);
  localparam int unsigned TrailerLsb = BeatBits - SlotBits;
  localparam logic [BeatIndexBits-1:0] LastBeat = BeatIndexBits'(FlitBeats - 1);
  localparam logic [SeqBits-1:0] Depth = SeqBits'(Cfg.ReplayDepth);
  localparam int unsigned LeadBits = 5;
  localparam int unsigned TagBits = EntryBits + BeatIndexBits;
  localparam logic [LeadBits-1:0] DirectLead = LeadBits'(OutStages + 1);

  typedef enum logic [1:0] {
    SrcIdle,
    SrcNew,
    SrcEmpty,
    SrcReplay
  } source_e;

  // FLIT IN PROGRESS
  logic flit_active_q;
  source_e flit_source_q;
  logic [BeatIndexBits-1:0] flit_beat_q;
  logic [SeqBits-1:0] flit_seq_q;
  logic [CfgEpochBits-1:0] flit_epoch_q;
  logic flit_active_d;
  source_e flit_source_d;
  logic [BeatIndexBits-1:0] flit_beat_d;
  logic [SeqBits-1:0] flit_seq_d;
  logic [CfgEpochBits-1:0] flit_epoch_d;

  // WINDOW AND REPLAY POINTER
  logic [SeqBits-1:0] next_seq_q;
  logic [SeqBits-1:0] next_seq_d;
  logic [SeqBits-1:0] oldest_q;
  logic [SeqBits-1:0] oldest_d;
  logic [SeqBits-1:0] replay_seq_q;
  logic [SeqBits-1:0] replay_seq_d;
  logic replaying_q;
  logic replaying_d;
  logic [SeqBits-1:0] unacked_q;
  logic [SeqBits-1:0] unacked_d;
  logic [SeqBits-1:0] unacked;
  logic [SeqBits-1:0] ack_left;  // unacked once the staged ACK is applied
  logic [SeqBits-1:0] window_base;
  logic full;

  // FAR ACK STAGE
  logic ack_valid_q;
  logic [SeqBits-1:0] ack_seq_q;
  logic ack_nak_q;
  logic nak_seen_q;  // last in-window trailer was a NAK
  logic [SeqBits-1:0] nak_seen_seq_q;
  logic [SeqBits-1:0] ack_freed;
  logic ack_in_window;
  logic ack_apply;
  logic ack_progress;
  logic nak_act;
  logic [SeqBits-1:0] replay_offset;
  logic replay_skip;
  logic replay_restart;
  logic resume_replay;
  logic [SeqBits-1:0] replay_head;
  logic [SeqBits-1:0] resume_next;

  // TIMER AND ESCALATION
  logic [TimerBits-1:0] timer_q;
  logic [EscalateBits-1:0] escalate_q;
  logic timer_expired;

  // BEAT PIPELINE
  logic ram_valid_q;  // a replayed beat waits on the RAM output
  logic ram_last_q;
  logic out_valid_q;
  logic [BeatBits-1:0] out_data_q;
  logic out_last_q;
  logic out_poison_q;
  logic out_repeat_q;
  logic out_free;
  logic ram_to_out;
  logic ram_free;

  // BOUNDARY CHOICE
  source_e choice;
  logic direct_continue;
  logic replay_continue;
  logic decide;
  logic [2:0] queued;
  logic [LeadBits-1:0] lead;  // distributor cycles covered by the beats already below
  logic idle_due;
  logic replay_late;
  source_e start_source;
  logic start;
  logic start_direct;
  logic start_replay;
  logic start_sequenced;

  // DIRECT BEAT
  logic direct_go;
  source_e direct_source;
  logic [BeatIndexBits-1:0] direct_beat;
  logic direct_last;
  logic [SeqBits-1:0] direct_seq;
  logic [CfgEpochBits-1:0] direct_epoch;
  logic [BeatBits-1:0] direct_data;
  agd_trailer_t direct_trailer;
  logic direct_write;

  // REPLAY READ
  logic replay_go;
  logic [BeatIndexBits-1:0] replay_beat;
  logic [EntryBits-1:0] replay_entry;

  // REPLAY BUFFER
  logic [TagBits-1:0] write_tag;
  logic [TagBits-1:0] read_tag;
  logic [BeatBits-1:0] write_data;
  logic [BeatBits-1:0] ram_data;
  logic boundary_next;
  logic late_flit;  // the read planned for this cycle did not get its bank
  logic late_replay;
  logic late_oldest;
  logic first_late;

  // STAMPING
  logic [SlotBits-1:0] idle_slot;
  logic stamp_counts;
  logic stamp_now;
  logic stamp_new;
  logic marker_pending_q;
  logic poison_pending_q;
  logic poison_apply;
  logic poison_sent_q;  // poisoned flit on its way, far receiver not heard from
  logic poison_left_q;  // and the direction has left ACTIVE since
  logic [SeqBits-1:0] poison_seq_q;
  logic [SeqBits-1:0] poison_flit_seq;
  logic poison_nak;
  logic poison_freed;
  logic poison_report;
  logic poison_rearm;
  logic repeat_pending_q;  // the replayed copy of poison_seq_q goes out as a repeat
  logic repeat_apply;
  logic credit_stamped_q;

  // STATUS
  logic retrain_q;
  logic lost_q;
  logic [LostBits-1:0] lost_count_q;
  logic new_valid_q;
  logic replay_started_q;
  logic out_of_window_q;

  // WINDOW
  // The count is kept in its own register, loaded from the next-state values, so that full and
  // all_acked reach the bank enables without the subtract behind them.
  assign unacked = unacked_q;
  assign full = unacked_q == Depth;
  assign all_acked = unacked_q == '0;

  // FAR ACK AND NAK
  // An ACK of n frees every entry up to n, so n may lie from oldest-1 to the newest seq sent.
  assign ack_freed = ack_seq_q - oldest_q + SeqBits'(1);
  assign ack_in_window = ack_freed <= unacked;
  assign ack_apply = ack_valid_q && ack_in_window;
  assign ack_progress = ack_apply && ack_freed != '0;

  // The far receiver stamps its NAK on every trailer of an open episode, so only the first
  // trailer of a run with the same ack_seq starts a replay.
  assign nak_act = ack_apply && ack_nak_q && !(nak_seen_q && nak_seen_seq_q == ack_seq_q);

  assign oldest_d = flush ? '0 : ack_apply ? ack_seq_q + SeqBits'(1) : oldest_q;

  assign timer_expired = link_active && !all_acked && timer_q >= replay_timeout && !ack_progress;
  assign resume_replay = resume && !all_acked;
  assign replay_restart = nak_act || timer_expired || resume_replay;

  // A resume replays from the oldest entry at once, so no new flit can start in its cycle.
  assign replay_head = resume_replay ? oldest_q : replay_seq_q;
  assign resume_next = (oldest_d == oldest_q) ? oldest_q + SeqBits'(1) : oldest_d;

  // A replay pointer overtaken by an ACK moves on to the oldest entry left.
  assign replay_offset = replay_seq_q - oldest_q;
  assign replay_skip = ack_apply && replaying_q && replay_offset < ack_freed;

  // BEAT PIPELINE
  assign out_free = !out_valid_q || tx_ready;
  assign ram_to_out = ram_valid_q && out_free;
  assign ram_free = !ram_valid_q || ram_to_out;

  // BOUNDARY CHOICE
  always_comb begin
    if (replaying_q || resume_replay) begin
      choice = SrcReplay;
    end else if (pk_valid && !full) begin
      choice = SrcNew;
    end else if (seq_empty_req && !full) begin
      choice = SrcEmpty;
    end else begin
      choice = SrcIdle;
    end
  end

  // Direct beats (new, empty, idle) go straight to the output register. They wait until the
  // RAM stage has drained so that beats stay in order.
  assign direct_continue = flit_active_q && flit_source_q != SrcReplay && out_free &&
      !ram_valid_q && (flit_source_q != SrcNew || pk_valid);
  assign replay_continue = flit_active_q && flit_source_q == SrcReplay && ram_free && !late_flit;

  assign decide = tx_enable && !flush &&
      (!flit_active_q || (direct_continue && flit_beat_q == LastBeat));

  // An idle flit starts only once a later start would leave the distributor without a beat,
  // so a payload flit that turns up in the meantime takes that boundary. At x16 and x8 the
  // distributor drains a beat in 2 or 4 cycles, and an idle flit started early would delay
  // the next payload flit by a whole flit.
  assign queued = 3'(ram_valid_q) + 3'(out_valid_q) + 3'(below_beats);
  assign lead = LeadBits'(take_wait) + LeadBits'(queued) * LeadBits'(beat_rows);
  assign idle_due = lead <= DirectLead;

  // A replay can start in the cycle the last direct beat goes out, because its first read
  // takes a cycle. That beat is written to the odd bank while the even bank is read. A replay
  // that would reach the distributor one cycle too late, where a direct flit would not, lets an
  // idle flit go first.
  assign replay_late = lead == DirectLead;
  assign start_replay = decide && choice == SrcReplay && ram_free &&
      (flit_active_q || !replay_late) && !first_late;
  assign start_direct = decide && !flit_active_q && out_free && !ram_valid_q &&
      (choice == SrcReplay ? replay_late : choice != SrcIdle || idle_due);
  assign start_source = (choice == SrcReplay) ? SrcIdle : choice;
  assign start = start_replay || start_direct;
  assign start_sequenced = start_direct && (start_source == SrcNew || start_source == SrcEmpty);

  assign seq_empty_ack = start_sequenced && seq_empty_req;

  // DIRECT BEAT
  assign direct_go = !flush && (start_direct || direct_continue);
  assign direct_source = start_direct ? start_source : flit_source_q;
  assign direct_beat = start_direct ? '0 : flit_beat_q;
  assign direct_last = direct_beat == LastBeat;
  assign direct_seq = start_direct ? next_seq_q : flit_seq_q;
  assign direct_epoch = start_direct ? cfg_epoch : flit_epoch_q;
  assign direct_data = (direct_source == SrcNew) ? pk_data : '0;
  assign direct_write = direct_go && (direct_source == SrcNew || direct_source == SrcEmpty);

  assign pk_ready = !flush && ((start_direct && start_source == SrcNew) ||
      (flit_active_q && flit_source_q == SrcNew && out_free && !ram_valid_q));

  always_comb begin
    direct_trailer = '0;
    if (direct_source == SrcNew) begin
      direct_trailer.used_slots = pk_hdr.used_slots;
      direct_trailer.slot_vc = pk_hdr.slot_vc;
    end
    if (direct_source != SrcIdle) begin
      direct_trailer.seq = direct_seq;
    end
    direct_trailer.cfg_epoch = direct_epoch;
    direct_trailer.seq_empty = direct_source == SrcEmpty;
  end

  assign write_data = direct_last ? {direct_trailer, direct_data[TrailerLsb-1:0]} : direct_data;

  // REPLAY READ
  assign replay_go = !flush && (start_replay || replay_continue);
  assign replay_beat = start_replay ? '0 : flit_beat_q;
  assign replay_entry = start_replay ? replay_head[EntryBits-1:0] : flit_seq_q[EntryBits-1:0];

  // REPLAY BUFFER
  // A tag is the entry and beat. The beats the sequencer can read next cycle are planned from
  // the next-state values: the beat of a replayed flit in progress, and at a flit boundary the
  // first beat at the replay pointer and, for a resume, at the oldest entry. While transmission
  // is off the oldest entry goes first, because the next start will be a resume.
  assign write_tag = {direct_seq[EntryBits-1:0], direct_beat};
  assign read_tag = {replay_entry, replay_beat};
  assign boundary_next = !flit_active_d || (flit_source_d != SrcReplay && flit_beat_d == LastBeat);
  assign first_late = resume_replay ? late_oldest : late_replay;

  agd_replay_buf #(
      .Cfg(Cfg)
  ) u_buf (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_valid      (direct_write),
      .write_tag        (write_tag),
      .write_data       (write_data),
      .read_valid       (replay_go),
      .read_tag         (read_tag),
      .read_held        (ram_valid_q),
      .read_data        (ram_data),
      .plan_flit_valid  (flit_active_d && flit_source_d == SrcReplay),
      .plan_flit_tag    ({flit_seq_d[EntryBits-1:0], flit_beat_d}),
      .plan_replay_valid(replaying_d),
      .plan_replay_tag  ({replay_seq_d[EntryBits-1:0], BeatIndexBits'(0)}),
      .plan_oldest_valid(unacked_d != '0),
      .plan_oldest_tag  ({oldest_d[EntryBits-1:0], BeatIndexBits'(0)}),
      .plan_boundary    (boundary_next),
      .plan_oldest_first(!tx_enable),
      .late_flit        (late_flit),
      .late_replay      (late_replay),
      .late_oldest      (late_oldest)
  );

  // STAMPING
  function automatic logic [SlotBits-1:0] stamp(logic [SlotBits-1:0] slot);
    agd_trailer_t trailer;
    trailer = agd_trailer_t'(slot);
    trailer.ack_seq = local_ack_seq;
    trailer.nak = local_nak;
    trailer.credit_vc = credit_vc;
    trailer.credit_count = credit_count;
    trailer.rx_ready = rx_ready;
    trailer.rx_map_epoch = rx_map_epoch;
    trailer.marker_req = marker_pending_q || marker_req;
    trailer.reserved = '0;
    trailer.crc = '0;
    return trailer;
  endfunction

  function automatic logic [SeqBits-1:0] trailer_seq(logic [SlotBits-1:0] slot);
    // verilator lint_off UNUSEDSIGNAL
    // Only the seq of the trailer is wanted.
    agd_trailer_t trailer;
    // verilator lint_on UNUSEDSIGNAL
    trailer = agd_trailer_t'(slot);
    return trailer.seq;
  endfunction

  // Slot 0 of an idle flit takes the counts of the cycle in which its first beat is loaded, and
  // the trailer takes its own count with the last beat, some cycles later.
  assign idle_slot = SlotBits'(credit_counts);
  assign stamp_counts = direct_go && direct_source == SrcIdle && direct_beat == '0;

  assign stamp_now = !flush && ((ram_to_out && ram_last_q) || (direct_go && direct_last));
  // Only a new flit is poisoned, because the far receiver may already hold the seq of a copy.
  assign stamp_new = !ram_to_out && direct_source != SrcIdle;
  assign poison_apply = stamp_now && stamp_new && poison_pending_q;

  // POISON OUTCOME
  // The far receiver has failed the poisoned copy once it NAKs the seq before it, and has taken a
  // copy once an ACK frees it. Any retrain may have dropped the flit unchecked or lost the NAK, so
  // the replayed copy goes out as a repeat, which the far receiver counts only if it has not
  // counted the poison. A software retrain here is no exception, because the far receiver may
  // have left ACTIVE on its own before the flit reached it.
  assign poison_flit_seq = trailer_seq(
      ram_to_out ? ram_data[BeatBits-1-:SlotBits] : write_data[BeatBits-1-:SlotBits]
  );
  assign poison_nak = ack_valid_q && ack_nak_q && ack_seq_q == poison_seq_q - SeqBits'(1);
  assign poison_freed = ack_apply && poison_seq_q - oldest_q < ack_freed;
  assign poison_report = poison_nak || poison_freed;
  assign poison_rearm = resume && poison_sent_q && poison_left_q && !poison_report && !poison_apply;
  assign repeat_apply = stamp_now && ram_to_out && ram_last_q && !poison_apply && !poison_report &&
      (repeat_pending_q || poison_rearm) && poison_flit_seq == poison_seq_q;

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_last_q   <= 1'b0;
      out_poison_q <= 1'b0;
      out_repeat_q <= 1'b0;
    end else if (flush) begin
      out_valid_q  <= 1'b0;
      out_last_q   <= 1'b0;
      out_poison_q <= 1'b0;
      out_repeat_q <= 1'b0;
    end else if (ram_to_out) begin
      out_valid_q  <= 1'b1;
      out_last_q   <= ram_last_q;
      out_poison_q <= poison_apply;
      out_repeat_q <= repeat_apply;
    end else if (direct_go) begin
      out_valid_q  <= 1'b1;
      out_last_q   <= direct_last;
      out_poison_q <= poison_apply;
      out_repeat_q <= 1'b0;
    end else if (tx_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_to_out) begin
      out_data_q <= ram_data;
      if (ram_last_q) begin
        out_data_q[BeatBits-1-:SlotBits] <= stamp(ram_data[BeatBits-1-:SlotBits]);
      end
    end else if (direct_go) begin
      out_data_q <= write_data;
      if (stamp_counts) begin
        out_data_q[SlotBits-1:0] <= idle_slot;
      end
      if (direct_last) begin
        out_data_q[BeatBits-1-:SlotBits] <= stamp(write_data[BeatBits-1-:SlotBits]);
      end
    end
  end

  assign tx_valid  = out_valid_q;
  assign tx_data   = out_data_q;
  assign tx_last   = out_last_q;
  assign tx_poison = out_poison_q;
  assign tx_repeat = out_repeat_q;

  // RAM OUTPUT STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_valid_q <= 1'b0;
      ram_last_q  <= 1'b0;
    end else if (flush) begin
      ram_valid_q <= 1'b0;
      ram_last_q  <= 1'b0;
    end else if (replay_go) begin
      ram_valid_q <= 1'b1;
      ram_last_q  <= replay_beat == LastBeat;
    end else if (ram_to_out) begin
      ram_valid_q <= 1'b0;
    end
  end

  // FLIT SEQUENCER
  always_comb begin
    flit_active_d = flit_active_q;
    flit_source_d = flit_source_q;
    flit_beat_d   = flit_beat_q;
    flit_seq_d    = flit_seq_q;
    flit_epoch_d  = flit_epoch_q;
    if (flush) begin
      flit_active_d = 1'b0;
      flit_source_d = SrcIdle;
      flit_beat_d   = '0;
    end else if (start) begin
      flit_active_d = 1'b1;
      flit_source_d = start_replay ? SrcReplay : start_source;
      flit_beat_d   = BeatIndexBits'(1);
      flit_seq_d    = start_replay ? replay_head : next_seq_q;
      flit_epoch_d  = cfg_epoch;
    end else if (direct_continue || replay_continue) begin
      flit_beat_d = flit_beat_q + BeatIndexBits'(1);
      if (flit_beat_q == LastBeat) begin
        flit_active_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_active_q <= 1'b0;
      flit_source_q <= SrcIdle;
      flit_beat_q <= '0;
      flit_seq_q <= '0;
      flit_epoch_q <= '0;
    end else begin
      flit_active_q <= flit_active_d;
      flit_source_q <= flit_source_d;
      flit_beat_q <= flit_beat_d;
      flit_seq_q <= flit_seq_d;
      flit_epoch_q <= flit_epoch_d;
    end
  end

  // WINDOW AND REPLAY POINTER
  assign next_seq_d = flush ? '0 : start_sequenced ? next_seq_q + SeqBits'(1) : next_seq_q;

  assign ack_left = next_seq_q + ~ack_seq_q;
  assign window_base = ack_apply ? ack_left : unacked_q;
  assign unacked_d = flush ? '0 : start_sequenced ? window_base + SeqBits'(1) : window_base;

  always_comb begin
    replay_seq_d = replay_seq_q;
    replaying_d  = replaying_q;
    if (flush) begin
      replay_seq_d = '0;
      replaying_d  = 1'b0;
    end else if (start_replay && resume_replay) begin
      replay_seq_d = resume_next;
      replaying_d  = resume_next != next_seq_d;
    end else if (replay_restart || replay_skip) begin
      replay_seq_d = oldest_d;
      replaying_d  = oldest_d != next_seq_d;
    end else if (start_replay) begin
      replay_seq_d = replay_seq_q + SeqBits'(1);
      replaying_d  = replay_seq_q + SeqBits'(1) != next_seq_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= '0;
      oldest_q <= '0;
      unacked_q <= '0;
      replay_seq_q <= '0;
      replaying_q <= 1'b0;
    end else begin
      next_seq_q <= next_seq_d;
      oldest_q <= oldest_d;
      unacked_q <= unacked_d;
      replay_seq_q <= replay_seq_d;
      replaying_q <= replaying_d;
    end
  end

  // FAR ACK STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_q <= 1'b0;
      ack_seq_q <= '0;
      ack_nak_q <= 1'b0;
      nak_seen_q <= 1'b0;
      nak_seen_seq_q <= '0;
    end else begin
      ack_valid_q <= far_valid && !flush;
      ack_seq_q   <= far_ack_seq;
      ack_nak_q   <= far_nak;
      if (flush) begin
        nak_seen_q <= 1'b0;
      end else if (ack_apply) begin
        nak_seen_q <= ack_nak_q;
        nak_seen_seq_q <= ack_seq_q;
      end
    end
  end

  // TIMER AND ESCALATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
      escalate_q <= '0;
    end else begin
      if (flush || !link_active || all_acked || ack_progress || replay_restart) begin
        timer_q <= '0;
      end else begin
        timer_q <= timer_q + TimerBits'(1);
      end

      if (flush || !link_active || ack_progress) begin
        escalate_q <= '0;
      end else if (timer_expired && escalate_q != '1) begin
        escalate_q <= escalate_q + EscalateBits'(1);
      end
    end
  end

  // PENDING STAMP REQUESTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_pending_q <= 1'b0;
      poison_pending_q <= 1'b0;
      repeat_pending_q <= 1'b0;
    end else begin
      marker_pending_q <= !flush && (marker_pending_q || marker_req) && !stamp_now;
      poison_pending_q <= !flush && ((poison_pending_q && !poison_apply) || poison);
      repeat_pending_q <= !flush && !poison_apply && !repeat_apply && !poison_report &&
          !poison_dropped && (repeat_pending_q || poison_rearm);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_sent_q <= 1'b0;
      poison_left_q <= 1'b0;
      poison_seq_q  <= '0;
    end else if (flush) begin
      poison_sent_q <= 1'b0;
      poison_left_q <= 1'b0;
    end else if (poison_apply || repeat_apply) begin
      poison_sent_q <= 1'b1;
      poison_left_q <= 1'b0;
      poison_seq_q  <= poison_flit_seq;
    end else if (poison_report || poison_rearm || poison_dropped) begin
      poison_sent_q <= 1'b0;
      poison_left_q <= 1'b0;
    end else if (poison_sent_q && !tx_enable) begin
      poison_left_q <= 1'b1;
    end
  end

  // STATUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_stamped_q <= 1'b0;
      retrain_q <= 1'b0;
      lost_q <= 1'b0;
      lost_count_q <= '0;
      new_valid_q <= 1'b0;
      replay_started_q <= 1'b0;
      out_of_window_q <= 1'b0;
    end else begin
      credit_stamped_q <= stamp_now;
      retrain_q <= !flush && timer_expired && escalate_q >= replay_escalate;
      lost_q <= flush && !all_acked;
      lost_count_q <= flush ? LostBits'(unacked) : '0;
      new_valid_q <= !flush && start_sequenced;
      replay_started_q <= !flush && replay_restart && oldest_d != next_seq_d;
      out_of_window_q <= !flush && ack_valid_q && !ack_in_window;
    end
  end

  assign credit_stamped = credit_stamped_q;
  assign retrain_req = retrain_q;
  assign lost_flits = lost_q;
  assign lost_count = lost_count_q;

  // The flit sequencer holds the seq and epoch of the flit just started.
  assign new_valid = new_valid_q;
  assign new_seq = flit_seq_q;
  assign new_epoch = flit_epoch_q;
  assign oldest_seq = oldest_q;
  assign unacked_count = unacked;
  assign replay_started = replay_started_q;
  assign ack_out_of_window = out_of_window_q;

  logic unused_pk_hdr;
  assign unused_pk_hdr = ^{pk_hdr.seq_empty, pk_hdr.cfg_epoch};

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  initial begin
    assert (FlitBeats >= 2 && FlitBeats % 2 == 0);
    assert (Cfg.ReplayDepth == 2 ** EntryBits && Cfg.ReplayDepth <= 2 ** (SeqBits - 1));
    assert (Cfg.ReplayDepth < 2 ** LostBits);
  end

  // Freeing
  assert property (!flush && oldest_d != oldest_q |-> ack_apply);
  assert property (ack_apply |-> oldest_d == ack_seq_q + SeqBits'(1) || flush);
  assert property (unacked <= Depth);
  assert property (unacked_q == next_seq_q - oldest_q);
  assert property (replaying_q |-> replay_seq_q - oldest_q < unacked);
  assert property (start_replay |-> replay_head - oldest_q < unacked);

  a_ack_outside_ignored :
  assert property (ack_valid_q && !flush &&
      SeqBits'(ack_seq_q - oldest_q + 1'b1) > SeqBits'(next_seq_q - oldest_q) |=>
      $stable(
      oldest_q
  ) && ack_out_of_window);

  a_nak_replay_point :
  assert property (nak_act && !flush && !(start_replay && resume_replay) |=> replay_seq_q == $past(
      ack_seq_q
  ) + SeqBits'(1));

  // Sequencing
  assert property (start_sequenced |-> !replaying_q && !full);
  assert property (start_sequenced && !flush |=> next_seq_q == $past(next_seq_q) + SeqBits'(1));
  assert property (!start_sequenced && !flush |=> next_seq_q == $past(next_seq_q));
  assert property (direct_go && direct_last && direct_source != SrcIdle |->
      direct_seq == flit_seq_q && flit_seq_q - oldest_q < unacked);
  assert property (!(direct_write && replay_go && direct_beat[0] == replay_beat[0]));

  // Beat store
  assert property (stamp_counts |-> !direct_write && !direct_last);

  // A write stays within Depth of the oldest entry, so it never lands on an unacknowledged flit
  a_write_own_entry :
  assert property (direct_write && !all_acked |-> direct_seq - oldest_q < Depth);

  // Window outputs
  assert property (new_valid |-> tx_valid && flit_source_q inside {SrcNew, SrcEmpty});
  assert property (new_valid |-> new_seq == next_seq_q - SeqBits'(1));
  assert property (lost_flits |-> lost_count != '0);
  assert property (!lost_flits |-> lost_count == '0);

  // Handshakes
  assert property (tx_valid && !tx_ready && !flush |=> tx_valid);
  assert property (tx_valid && !tx_ready && !flush |=> $stable(
      {tx_data, tx_last, tx_poison, tx_repeat}
  ));
  assert property (tx_valid |-> !(tx_poison && tx_repeat));
  assert property (tx_valid && (tx_poison || tx_repeat) |-> tx_last);

  // A poison goes out only on a new flit, and a repeat only on the replayed copy of the kept seq
  assert property (poison_apply |-> !ram_to_out && direct_go && direct_source != SrcIdle);
  assert property (repeat_apply |-> ram_to_out && poison_flit_seq == poison_seq_q);

  // Only a report of the far receiver settles a kept seq, and a resume arms its repeat
  assert property (poison_sent_q && !flush && !poison_report && !poison_rearm && !poison_dropped
                   |=> poison_sent_q);
  assert property (poison_rearm && !repeat_apply && !flush |=> repeat_pending_q);

  // A dropped poisoned flit never reached the far receiver, so it leaves no kept seq
  assert property (poison_dropped && !poison_apply && !repeat_apply && !flush
                   |=> !poison_sent_q && !repeat_pending_q);

  assert property (tx_valid && tx_ready && !tx_last && !flush |=> tx_valid);
  assert property (pk_valid && !pk_ready && !flush |=> pk_valid);
  assert property (pk_valid && !pk_ready && !flush |=> $stable({pk_data, pk_last, pk_hdr}));
  assert property (pk_valid && pk_ready |-> pk_last == direct_last);
  assert property (flit_active_q && flit_source_q == SrcNew && !flush |-> pk_valid);
  assert property (!$isunknown({tx_ready, pk_valid, tx_enable, flush, resume, far_valid}));

  // Lookahead
  assert property (beat_rows inside {3'd1, 3'd2, 3'd4} && 3'(take_wait) < beat_rows);
  assert property (start_direct && start_source == SrcIdle |-> idle_due);

  // Timer and escalation
  a_timer_replays_oldest :
  assert property (timer_expired && !flush && !(start_replay && resume_replay) |=>
                   replaying_q && replay_seq_q == oldest_q);

  a_retrain_at_limit :
  assert property (retrain_req == $past(!flush && timer_expired && escalate_q >= replay_escalate));

  a_escalate_on_progress :
  assert property (ack_progress || flush || !link_active |=> escalate_q == '0);
`endif

endmodule
