// Receive side of the flit layer, from accepted flits to the per-VC message ports.
module agd_unpacker
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    localparam int unsigned BeatBits = agd_beat_bits(Cfg)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic     [NumStacks-1:0]       stack_enable,
    input  logic                           flush,
    input  logic                           in_valid,
    input  logic     [ BeatBits-1:0]       in_data,
    input  logic                           in_last,
    input  logic                           in_flit_done,
    input  logic                           in_accept,
    output logic     [   NumVcs-1:0]       msg_valid,
    input  logic     [   NumVcs-1:0]       msg_ready,
    output agd_msg_t [   NumVcs-1:0]       msg,
    output logic     [   NumVcs-1:0]       freed,
    output logic     [   NumVcs-1:0][15:0] free_entries,
    output logic     [   NumVcs-1:0]       overrun,
    output logic     [   NumVcs-1:0]       disabled_drop,
    output logic                           b_valid,
    output logic     [ SlotBits-1:0]       b_hdr
);

  localparam int unsigned BeatSlots = agd_beat_slots(Cfg);
  localparam int unsigned FlitBeats = agd_flit_beats(Cfg);
  localparam int unsigned BeatIndexBits = $clog2(FlitBeats);
  localparam logic [BeatIndexBits-1:0] LastBeat = BeatIndexBits'(FlitBeats - 1);

  typedef logic [BeatSlots-1:0][SlotBits-1:0] beat_slots_t;
  typedef logic [FlitBeats-1:0][BeatSlots-1:0] flit_hits_t;
  typedef logic [FlitBeats-1:0][BeatSlots-1:0][BeatSlots-1:0] flit_ranks_t;

  // FLIT HOLD
  // One copy of the flit is enough. Beat b of the next flit is written at the earliest in the
  // cycle that routes beat b of this one, and the flop still holds the old beat in that cycle.
  beat_slots_t  [    FlitBeats-1:0] flit_q;
  logic         [BeatIndexBits-1:0] in_beat_q;
  flit_ranks_t  [       NumVcs-1:0] slot_rank_q;
  flit_hits_t   [       NumVcs-1:0] beat_above_q;
  logic                             framed_q;  // last beat came at the last index
  agd_trailer_t                     trailer;
  flit_hits_t   [       NumVcs-1:0] slot_hit;
  flit_ranks_t  [       NumVcs-1:0] slot_rank;
  flit_hits_t   [       NumVcs-1:0] beat_above;

  assign trailer = agd_trailer_t'(in_data[BeatBits-1-:SlotBits]);

  // Only the slot fields of the trailer matter here.
  logic unused_trailer;
  assign unused_trailer = ^{trailer.crc, trailer.reserved, trailer.seq_empty, trailer.marker_req,
                            trailer.rx_map_epoch, trailer.rx_ready, trailer.cfg_epoch,
                            trailer.credit_count, trailer.credit_vc, trailer.nak, trailer.ack_seq,
                            trailer.seq};

  // SLOT DECODE
  // Ranks (one-hot) and counts (thermometer) are taken from the trailer as it arrives, so that
  // routing starts from flops.
  always_comb begin
    for (int vc = 0; vc < NumVcs; vc++) begin
      for (int b = 0; b < FlitBeats; b++) begin
        for (int s = 0; s < BeatSlots; s++) begin
          int g;
          g = b * BeatSlots + s;
          slot_hit[vc][b][s] = (g < MsgSlots) && (4'(g) < trailer.used_slots) &&
                               (trailer.slot_vc[g%MsgSlots] == VcBits'(vc));
        end
        for (int s = 0; s < BeatSlots; s++) begin
          int below;
          below = $countones(slot_hit[vc][b] & BeatSlots'((1 << s) - 1));
          for (int k = 0; k < BeatSlots; k++) begin
            slot_rank[vc][b][s][k] = slot_hit[vc][b][s] && (below == k);
          end
        end
        for (int k = 0; k < BeatSlots; k++) begin
          beat_above[vc][b][k] = $countones(slot_hit[vc][b]) > k;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      flit_q[in_beat_q] <= beat_slots_t'(in_data);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat_q    <= '0;
      slot_rank_q  <= '0;
      beat_above_q <= '0;
      framed_q     <= 1'b0;
    end else begin
      if (flush) begin
        in_beat_q <= '0;
      end else if (in_valid) begin
        in_beat_q <= in_last ? '0 : in_beat_q + 1'b1;
      end
      if (in_valid && in_last) begin
        framed_q     <= in_beat_q == LastBeat;
        slot_rank_q  <= slot_rank;
        beat_above_q <= beat_above;
      end
    end
  end

  // ROUTING SEQUENCE
  logic                            start;
  logic                            route_valid;
  logic                            route_last;
  logic        [BeatIndexBits-1:0] route_beat;
  logic                            busy_q;
  logic        [BeatIndexBits-1:0] next_beat_q;
  logic                            flush_pending_q;
  logic                            clear_partial;
  beat_slots_t                     beat_slots;

  // A flush in the middle of a flit leaves its remaining beats at the wrong index, so such a
  // flit is never routed even if a verdict accepts it.
  assign start         = in_flit_done && in_accept && framed_q;
  assign route_valid   = start || busy_q;
  assign route_beat    = busy_q ? next_beat_q : '0;
  assign route_last    = route_valid && (route_beat == LastBeat);
  assign beat_slots    = flit_q[route_beat];

  // A flush lets the flit being routed finish, because it was accepted, then drops what it
  // leaves partly assembled.
  assign clear_partial = (flush || flush_pending_q) && (!route_valid || route_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      next_beat_q <= '0;
      flush_pending_q <= 1'b0;
    end else begin
      if (route_valid) begin
        busy_q <= route_beat != LastBeat;
        next_beat_q <= route_beat + 1'b1;
      end
      if (clear_partial) begin
        flush_pending_q <= 1'b0;
      end else if (flush) begin
        flush_pending_q <= 1'b1;
      end
    end
  end

  // AXI SESSION END
  // Messages of a flit still being routed at a flush belong to the old session. The AXI VCs
  // drop them as they land, one cycle after their last beat is routed.
  logic route_stale;
  logic route_stale_q;
  logic land_stale_q;
  logic land_drop;

  assign route_stale = flush || route_stale_q;
  assign land_drop   = flush || land_stale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_stale_q <= 1'b0;
      land_stale_q  <= 1'b0;
    end else begin
      route_stale_q <= route_stale && route_valid && !route_last;
      land_stale_q  <= route_stale && route_valid;
    end
  end

  // PER-VC ASSEMBLY AND BUFFERS
  logic [NumVcs-1:0] b_land;
  logic [NumVcs-1:0][SlotBits-1:0] b_land_hdr;

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
    localparam logic [VcBits-1:0] Vc = VcBits'(vc);
    localparam int unsigned EntrySlots = int'(agd_msg_len(Vc, '0));
    localparam int unsigned EntryBits = EntrySlots * SlotBits;

    logic                 done_valid;
    logic [EntryBits-1:0] done_data;
    logic                 enabled;
    logic                 disabled_drop_q;
    logic [EntryBits-1:0] entry_data;
    logic                 is_axi;
    logic                 is_b;
    logic                 keep;

    agd_unpacker_asm #(
        .Cfg(Cfg),
        .Vc (Vc)
    ) u_asm (
        .clk       (clk),
        .rst_n     (rst_n),
        .beat_valid(route_valid),
        .beat_rank (slot_rank_q[vc][route_beat]),
        .beat_above(beat_above_q[vc][route_beat]),
        .beat_slots(beat_slots),
        .clear     (clear_partial),
        .msg_valid (done_valid),
        .msg_data  (done_data)
    );

    assign enabled = stack_enable[agd_vc_stack(Vc)];

    // A B response bypasses the receive buffer. AXI messages of the old session are dropped
    // silently, and a message for a disabled stack is dropped and logged either way.
    assign is_axi = agd_vc_stack(Vc) == StackAxi;
    assign is_b = (Vc == VcAxiRsp) && done_data[0];
    assign keep = done_valid && enabled && !(is_axi && land_drop);
    assign b_land[vc] = keep && is_b;
    assign b_land_hdr[vc] = done_data[SlotBits-1:0];

    agd_unpacker_rxbuf #(
        .Width(EntryBits),
        .Depth(Cfg.RxBufDepth)
    ) u_rxbuf (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear       (is_axi && flush),
        .wr_valid    (keep && !is_b),
        .wr_data     (done_data),
        .msg_valid   (msg_valid[vc]),
        .msg_ready   (msg_ready[vc]),
        .msg_data    (entry_data),
        .freed       (freed[vc]),
        .overrun     (overrun[vc]),
        .free_entries(free_entries[vc])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        disabled_drop_q <= 1'b0;
      end else begin
        disabled_drop_q <= done_valid && !enabled;
      end
    end

    assign disabled_drop[vc] = disabled_drop_q;
    assign msg[vc] = agd_msg_t'(entry_data);
  end

  assign b_valid = b_land[VcAxiRsp];
  assign b_hdr   = b_land_hdr[VcAxiRsp];

  // Only VC 2 carries B responses.
  logic unused_b_land;
  assign unused_b_land = ^{b_land & ~(NumVcs'(1) << VcAxiRsp), b_land_hdr};

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  initial begin
    assert (FlitBeats >= 2 && (1 << BeatIndexBits) == FlitBeats)
    else $error("a flit must take a power of two beats, at least two");
  end

  a_verdict_after_last :
  assert property (in_flit_done |-> $past(in_valid && in_last));

  a_accept_with_verdict :
  assert property (in_accept |-> in_flit_done);

  a_one_flit_routed :
  assert property (!(start && busy_q));

  a_freed_is_pop :
  assert property (freed == (msg_valid & msg_ready));

  a_b_is_b :
  assert property (b_valid |-> b_hdr[0]);

  a_b_not_at_flush :
  assert property (flush |-> !b_valid);

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc_assert
    if (agd_vc_stack(VcBits'(vc)) == StackAxi) begin : g_axi
      a_msg_stable :
      assert property (msg_valid[vc] && !msg_ready[vc] && !flush |=> msg_valid[vc] && $stable(
          msg[vc]
      ));

      a_flush_empties :
      assert property (flush |=> !msg_valid[vc] && free_entries[vc] == 16'(Cfg.RxBufDepth));

      a_stale_dropped :
      assert property (land_stale_q |-> free_entries[vc] == 16'(Cfg.RxBufDepth) && !freed[vc]);
    end else begin : g_other
      a_msg_stable :
      assert property (msg_valid[vc] && !msg_ready[vc] |=> msg_valid[vc] && $stable(msg[vc]));
    end

    a_drop_is_one_kind :
    assert property (!(overrun[vc] && disabled_drop[vc]));
  end
`endif

endmodule
