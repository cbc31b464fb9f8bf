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

  // FLIT ROUTING
  logic                                               route_valid;
  logic [BeatSlots-1:0][ SlotBits-1:0]                beat_slots;
  logic [   NumVcs-1:0][BeatSlots-1:0][BeatSlots-1:0] beat_rank;
  logic [   NumVcs-1:0][BeatSlots-1:0]                beat_above;
  logic                                               clear_partial;
  logic                                               land_stale;
  logic                                               land_drop;

  agd_unpacker_route #(
      .Cfg(Cfg)
  ) u_route (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .in_last      (in_last),
      .in_flit_done (in_flit_done),
      .in_accept    (in_accept),
      .route_valid  (route_valid),
      .beat_slots   (beat_slots),
      .beat_rank    (beat_rank),
      .beat_above   (beat_above),
      .clear_partial(clear_partial),
      .land_stale   (land_stale)
  );

  // AXI messages of a flit routed across a flush are dropped as they land.
  assign land_drop = flush || land_stale;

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
        .beat_rank (beat_rank[vc]),
        .beat_above(beat_above[vc]),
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

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc_assert
    if (agd_vc_stack(VcBits'(vc)) == StackAxi) begin : g_axi
      a_msg_stable :
      assert property (msg_valid[vc] && !msg_ready[vc] && !flush |=> msg_valid[vc] && $stable(
          msg[vc]
      ));

      a_flush_empties :
      assert property (flush |=> !msg_valid[vc] && free_entries[vc] == 16'(Cfg.RxBufDepth));

      a_stale_dropped :
      assert property (land_stale |-> free_entries[vc] == 16'(Cfg.RxBufDepth) && !freed[vc]);
    end else begin : g_other
      a_msg_stable :
      assert property (msg_valid[vc] && !msg_ready[vc] |=> msg_valid[vc] && $stable(msg[vc]));
    end

    a_drop_is_one_kind :
    assert property (!(overrun[vc] && disabled_drop[vc]));
  end

  a_freed_is_pop :
  assert property (freed == (msg_valid & msg_ready));

  a_b_is_b :
  assert property (b_valid |-> b_hdr[0]);

  a_b_not_at_flush :
  assert property (flush |-> !b_valid);
`endif

endmodule
