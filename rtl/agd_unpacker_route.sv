// Flit hold, slot decode and beat routing of the unpacker.
module agd_unpacker_route
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    localparam int unsigned BeatBits = agd_beat_bits(Cfg),
    localparam int unsigned BeatSlots = agd_beat_slots(Cfg)
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               flush,
    input  logic                                               in_valid,
    input  logic [ BeatBits-1:0]                               in_data,
    input  logic                                               in_last,
    input  logic                                               in_flit_done,
    input  logic                                               in_accept,
    output logic                                               route_valid,
    output logic [BeatSlots-1:0][ SlotBits-1:0]                beat_slots,
    output logic [   NumVcs-1:0][BeatSlots-1:0][BeatSlots-1:0] beat_rank,
    output logic [   NumVcs-1:0][BeatSlots-1:0]                beat_above,
    output logic                                               clear_partial,
    output logic                                               land_stale
);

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
  flit_hits_t   [       NumVcs-1:0] slot_above;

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
          slot_above[vc][b][k] = $countones(slot_hit[vc][b]) > k;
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
        beat_above_q <= slot_above;
      end
    end
  end

  // ROUTING SEQUENCE
  logic                     start;
  logic                     route_last;
  logic [BeatIndexBits-1:0] route_beat;
  logic                     busy_q;
  logic [BeatIndexBits-1:0] next_beat_q;
  logic                     flush_pending_q;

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

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
    assign beat_rank[vc]  = slot_rank_q[vc][route_beat];
    assign beat_above[vc] = beat_above_q[vc][route_beat];
  end

  // AXI SESSION END
  // Messages of a flit still being routed at a flush belong to the old session. The AXI VCs
  // drop them as they land, one cycle after their last beat is routed.
  logic route_stale;
  logic route_stale_q;
  logic land_stale_q;

  assign route_stale = flush || route_stale_q;
  assign land_stale  = land_stale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_stale_q <= 1'b0;
      land_stale_q  <= 1'b0;
    end else begin
      route_stale_q <= route_stale && route_valid && !route_last;
      land_stale_q  <= route_stale && route_valid;
    end
  end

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
`endif

endmodule
