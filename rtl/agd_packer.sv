// Flit packer: per-VC transmit queues, slot allocation and the slot crossbar.
module agd_packer
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    localparam int unsigned BeatBits = agd_beat_bits(Cfg)
) (
    input logic      clk,
    input logic      rst_n,
    input agd_ctrl_t ctrl,
    input logic      flush,

    // Messages from the ports
    input  logic     [NumVcs-1:0] msg_valid,
    output logic     [NumVcs-1:0] msg_ready,
    input  agd_msg_t [NumVcs-1:0] msg,

    // Credit
    input  logic [NumVcs-1:0][4:0] credit_avail,
    output logic [NumVcs-1:0][3:0] credit_take,

    // Flit beats
    output logic                         out_valid,
    input  logic                         out_ready,
    output logic          [BeatBits-1:0] out_data,
    output logic                         out_last,
    output agd_flit_hdr_t                out_hdr,

    output logic [NumVcs-1:0] queue_empty
);

  localparam int unsigned Depth = Cfg.TxQueueDepth;
  localparam int unsigned EntryBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned PtrBits = EntryBits + 1;
  localparam int unsigned BeatSlots = agd_beat_slots(Cfg);

  logic [NumVcs-1:0] push;
  logic [NumVcs-1:0][2:0] push_len;
  logic [NumVcs-1:0] push_free;
  logic [NumVcs-1:0][PtrBits-1:0] wr_ptr;
  logic [NumVcs-1:0][PtrBits-1:0] rd_ptr;
  logic [NumVcs-1:0][Depth-1:0][2:0] entry_len;
  logic [NumVcs-1:0][Depth-1:0] entry_free;
  logic [NumVcs-1:0] release_msg;
  logic [BeatSlots-1:0] rd_second;
  logic [BeatSlots-1:0][2:0] rd_slot;
  logic [NumVcs-1:0][BeatSlots-1:0][SlotBits-1:0] rd_data;

  // Only the arbitration fields of the controls matter here
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl.replay_timeout, ctrl.replay_escalate, ctrl.crc_fail_retrain,
                         ctrl.prbs_test_clocks, ctrl.lane_err_threshold, ctrl.sb_timeout,
                         ctrl.sb_retry_max, ctrl.max_width, ctrl.clear_failed, ctrl.drain_timeout,
                         ctrl.lane_disable, ctrl.sw_retrain, ctrl.poison, ctrl.loopback};

  // QUEUES
  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_queue
    agd_packer_queue #(
        .Cfg(Cfg),
        .Vc (vc)
    ) u_queue (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (flush),
        .in_valid   (msg_valid[vc]),
        .in_ready   (msg_ready[vc]),
        .in_msg     (msg[vc]),
        .in_push    (push[vc]),
        .in_len     (push_len[vc]),
        .in_free    (push_free[vc]),
        .wr_ptr     (wr_ptr[vc]),
        .rd_ptr     (rd_ptr[vc]),
        .entry_len  (entry_len[vc]),
        .entry_free (entry_free[vc]),
        .release_msg(release_msg[vc]),
        .rd_second  (rd_second),
        .rd_slot    (rd_slot),
        .rd_data    (rd_data[vc])
    );

    assign queue_empty[vc] = wr_ptr[vc] == rd_ptr[vc];
  end

  // ALLOCATOR
  logic plan_valid;
  logic plan_ready;
  logic [3:0] plan_used;
  logic [MsgSlots-1:0][VcBits-1:0] plan_vc;
  logic [MsgSlots-1:0] plan_second;
  logic [MsgSlots-1:0][2:0] plan_slot;
  logic [agd_flit_beats(Cfg)-1:0][NumVcs-1:0] plan_ends;

  // START HOLD
  // While the replay engine takes the beats of the offered flit slower than one a cycle (x16
  // and x8), the next flit is started only once the last beat is offered. Messages that arrive
  // in the meantime then share that flit rather than each closing a flit of their own.
  // An 8-beat flit instead holds while more beats are left than a 5-slot message needs, and
  // the allocator applies it to a lone message only.
  localparam int unsigned FlitBeats = agd_flit_beats(Cfg);
  localparam int unsigned BeatIdxBits = (FlitBeats > 1) ? $clog2(FlitBeats) : 1;
  localparam int unsigned LateBeats = (MaxMsgSlots + BeatSlots - 1) / BeatSlots;
  localparam bit PacedHold = FlitBeats <= 2;

  logic paced_q;
  logic start_hold;
  logic [BeatIdxBits-1:0] out_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      paced_q <= 1'b0;
    end else begin
      paced_q <= out_valid && !out_ready && !flush;
    end
  end

  assign start_hold = PacedHold ? paced_q && out_valid && !out_last :
      out_valid && out_beat < BeatIdxBits'(FlitBeats - LateBeats);

  agd_packer_alloc #(
      .Cfg(Cfg)
  ) u_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .wrr_weight  (ctrl.wrr_weight),
      .fast_cap    (ctrl.fast_cap),
      .flush       (flush),
      .start_hold  (start_hold),
      .xbar_busy   (out_valid),
      .push        (push),
      .push_len    (push_len),
      .push_free   (push_free),
      .wr_ptr      (wr_ptr),
      .rd_ptr      (rd_ptr),
      .entry_len   (entry_len),
      .entry_free  (entry_free),
      .credit_avail(credit_avail),
      .credit_take (credit_take),
      .plan_valid  (plan_valid),
      .plan_ready  (plan_ready),
      .plan_used   (plan_used),
      .plan_vc     (plan_vc),
      .plan_second (plan_second),
      .plan_slot   (plan_slot),
      .plan_ends   (plan_ends)
  );

  // CROSSBAR
  agd_packer_xbar #(
      .Cfg(Cfg)
  ) u_xbar (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .plan_valid (plan_valid),
      .plan_ready (plan_ready),
      .plan_used  (plan_used),
      .plan_vc    (plan_vc),
      .plan_second(plan_second),
      .plan_slot  (plan_slot),
      .plan_ends  (plan_ends),
      .rd_second  (rd_second),
      .rd_slot    (rd_slot),
      .rd_data    (rd_data),
      .release_msg(release_msg),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   (out_data),
      .out_last   (out_last),
      .out_hdr    (out_hdr),
      .out_beat   (out_beat)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc_assert
    a_msg_held :
    assert property (msg_valid[vc] && !msg_ready[vc] |=> (agd_vc_stack(
        VcBits'(vc)
    ) == StackAxi && flush) || (msg_valid[vc] && $stable(
        msg[vc]
    )));

    a_no_start_without_credit :
    assert property (5'(credit_take[vc]) <= credit_avail[vc]);

    a_controls_known :
    assert property (!$isunknown({out_valid, msg_ready[vc], credit_take[vc], queue_empty[vc]}));
  end
`endif

endmodule
