// Die-to-die adapter top level.
module agd_adapter
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    parameter type axi_req_t = agd_axi_req_t,
    parameter type axi_rsp_t = agd_axi_rsp_t,
    parameter type coh_req_t = agd_coh_req_t,
    parameter type coh_rsp_t = agd_coh_rsp_t,
    parameter type str_req_t = agd_str_req_t,
    parameter type str_rsp_t = agd_str_rsp_t,
    localparam int unsigned PhysLanes = agd_phys_lanes(Cfg)
) (
    input logic clk,
    input logic rst_n,

    // APB4 subordinate
    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,
    output logic        irq,

    // AXI4 local subordinate and remote manager
    input  axi_req_t axi_sub_req,
    output axi_rsp_t axi_sub_rsp,
    output axi_req_t axi_mgr_req,
    input  axi_rsp_t axi_mgr_rsp,

    // Coherence
    input  coh_req_t coh_tx_req,
    output coh_rsp_t coh_tx_rsp,
    output coh_req_t coh_rx_req,
    input  coh_rsp_t coh_rx_rsp,

    // AXI4-Stream
    input  str_req_t str_tx_req,
    output str_rsp_t str_tx_rsp,
    output str_req_t str_rx_req,
    input  str_rsp_t str_rx_rsp,

    // Quiesce handshake per stack
    output logic [NumStacks-1:0] quiesce_req,
    input  logic [NumStacks-1:0] quiesce_ack,

    // PHY
    output logic [PhysLanes-1:0][WordBits-1:0] phy_tx_data,
    output logic [PhysLanes-1:0]               phy_tx_valid,
    output logic [PhysLanes-1:0]               phy_tx_lane_en,
    output logic                               phy_loopback,
    input  logic [PhysLanes-1:0][WordBits-1:0] phy_rx_data,
    input  logic [PhysLanes-1:0]               phy_rx_valid,

    // Sideband and strap
    output logic                 sb_tx,
    input  logic                 sb_rx,
    input  logic [DieIdBits-1:0] die_id
);

  localparam int unsigned BeatBits = agd_beat_bits(Cfg);

  // RESET AND CONTROL
  logic                      rst_sync_n;
  agd_ctrl_t                 ctrl;
  logic      [NumStacks-1:0] shadow_stack_enable;
  logic                      commit;

  agd_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(rst_sync_n)
  );

  // LINK STATUS
  logic                          link_up;
  logic                          link_flush;
  logic                          deskew_flush;
  logic     [   NumVcs-1:0]      credit_held;
  logic                          tx_active;
  logic                          link_active;
  logic                          replay_resume;
  logic                          link_down;
  logic     [NumStacks-1:0]      tx_stack_enable;
  logic     [NumStacks-1:0]      rx_stack_enable;
  logic     [NumStacks-1:0]      quiesce;
  logic     [NumStacks-1:0]      stack_quiesced;

  // PORT TO PACKER
  logic     [   NumVcs-1:0]      tx_msg_valid;
  logic     [   NumVcs-1:0]      tx_msg_ready;
  agd_msg_t [   NumVcs-1:0]      tx_msg;
  logic     [   NumVcs-1:0]      rx_msg_valid;
  logic     [   NumVcs-1:0]      rx_msg_ready;
  agd_msg_t [   NumVcs-1:0]      rx_msg;

  // Credits and bridge status
  logic     [   NumVcs-1:0][4:0] credit_avail;
  logic     [   NumVcs-1:0][3:0] credit_take;
  logic                          rx_b_valid;
  logic     [ SlotBits-1:0]      rx_b_hdr;
  logic                          axi_sub_idle;
  logic                          axi_mgr_idle;
  // verilator lint_off UNUSEDSIGNAL
  // The manager holds back new requests itself until it has drained.
  logic                          axi_mgr_drained;
  // verilator lint_on UNUSEDSIGNAL

  agd_str_port #(
      .Cfg      (Cfg),
      .str_req_t(str_req_t),
      .str_rsp_t(str_rsp_t)
  ) u_str_port (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .enable           (link_up & tx_stack_enable[StackStream] & credit_held[VcStream]),
      .str_tx_req       (str_tx_req),
      .str_tx_rsp       (str_tx_rsp),
      .str_rx_req       (str_rx_req),
      .str_rx_rsp       (str_rx_rsp),
      .tx_msg_valid     (tx_msg_valid[VcStream]),
      .tx_msg_ready     (tx_msg_ready[VcStream]),
      .tx_msg           (tx_msg[VcStream]),
      .rx_msg_valid     (rx_msg_valid[VcStream]),
      .rx_msg_ready     (rx_msg_ready[VcStream]),
      .rx_msg           (rx_msg[VcStream]),
      .quiesce_req      (quiesce[StackStream]),
      .stack_quiesce_req(quiesce_req[StackStream]),
      .stack_quiesce_ack(quiesce_ack[StackStream]),
      .quiesced         (stack_quiesced[StackStream])
  );

  agd_coh_port #(
      .Cfg      (Cfg),
      .coh_req_t(coh_req_t),
      .coh_rsp_t(coh_rsp_t)
  ) u_coh_port (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .enable           (link_up & tx_stack_enable[StackCoh] & (&credit_held[VcCohData:VcCohReq])),
      .coh_tx_req       (coh_tx_req),
      .coh_tx_rsp       (coh_tx_rsp),
      .coh_rx_req       (coh_rx_req),
      .coh_rx_rsp       (coh_rx_rsp),
      .tx_msg_valid     (tx_msg_valid[VcCohData:VcCohReq]),
      .tx_msg_ready     (tx_msg_ready[VcCohData:VcCohReq]),
      .tx_msg           (tx_msg[VcCohData:VcCohReq]),
      .rx_msg_valid     (rx_msg_valid[VcCohData:VcCohReq]),
      .rx_msg_ready     (rx_msg_ready[VcCohData:VcCohReq]),
      .rx_msg           (rx_msg[VcCohData:VcCohReq]),
      .quiesce_req      (quiesce[StackCoh]),
      .stack_quiesce_req(quiesce_req[StackCoh]),
      .stack_quiesce_ack(quiesce_ack[StackCoh]),
      .quiesced         (stack_quiesced[StackCoh])
  );

  // AXI4 BRIDGE
  agd_axi_sub #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_axi_sub (
      .clk(clk),
      .rst_n(rst_sync_n),
      .enable           (link_up & tx_stack_enable[StackAxi] & rx_stack_enable[StackAxi] &
                         (&credit_held[VcAxiRsp:VcAxiReq])),
      .link_down(link_down),
      .link_flush(link_flush),
      .axi_req(axi_sub_req),
      .axi_rsp(axi_sub_rsp),
      .tx_req_valid(tx_msg_valid[VcAxiReq]),
      .tx_req_ready(tx_msg_ready[VcAxiReq]),
      .tx_req_msg(tx_msg[VcAxiReq]),
      .tx_wr_valid(tx_msg_valid[VcAxiWr]),
      .tx_wr_ready(tx_msg_ready[VcAxiWr]),
      .tx_wr_msg(tx_msg[VcAxiWr]),
      .rx_rsp_valid(rx_msg_valid[VcAxiRsp]),
      .rx_rsp_ready(rx_msg_ready[VcAxiRsp]),
      .rx_rsp_msg(rx_msg[VcAxiRsp]),
      .rx_b_valid(rx_b_valid),
      .rx_b_hdr(rx_b_hdr),
      .quiesce_req(quiesce[StackAxi]),
      .stack_quiesce_req(quiesce_req[StackAxi]),
      .stack_quiesce_ack(quiesce_ack[StackAxi]),
      .quiesced(stack_quiesced[StackAxi]),
      .idle(axi_sub_idle)
  );

  agd_axi_mgr #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_axi_mgr (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .link_flush      (link_flush),
      .axi_req         (axi_mgr_req),
      .axi_rsp         (axi_mgr_rsp),
      .rx_req_valid    (rx_msg_valid[VcAxiReq]),
      .rx_req_ready    (rx_msg_ready[VcAxiReq]),
      .rx_req_msg      (rx_msg[VcAxiReq]),
      .rx_wr_valid     (rx_msg_valid[VcAxiWr]),
      .rx_wr_ready     (rx_msg_ready[VcAxiWr]),
      .rx_wr_msg       (rx_msg[VcAxiWr]),
      .tx_rsp_valid    (tx_msg_valid[VcAxiRsp]),
      .tx_rsp_ready    (tx_msg_ready[VcAxiRsp]),
      .tx_rsp_msg      (tx_msg[VcAxiRsp]),
      .rsp_credit_avail(credit_avail[VcAxiRsp]),
      .rsp_credit_take (credit_take[VcAxiRsp]),
      .idle            (axi_mgr_idle),
      .drained         (axi_mgr_drained)
  );

  // PACKER
  logic [NumVcs-1:0] queue_empty;
  logic pk_valid;
  logic pk_ready;
  logic [BeatBits-1:0] pk_data;
  logic pk_last;
  agd_flit_hdr_t pk_hdr;

  agd_packer #(
      .Cfg(Cfg)
  ) u_packer (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .ctrl        (ctrl),
      .flush       (link_flush),
      .msg_valid   (tx_msg_valid),
      .msg_ready   (tx_msg_ready),
      .msg         (tx_msg),
      .credit_avail(credit_avail),
      .credit_take (credit_take),
      .out_valid   (pk_valid),
      .out_ready   (pk_ready),
      .out_data    (pk_data),
      .out_last    (pk_last),
      .out_hdr     (pk_hdr),
      .queue_empty (queue_empty)
  );

  // REPLAY ENGINE
  logic tx_valid;
  logic tx_ready;
  logic [BeatBits-1:0] tx_data;
  logic tx_last;
  logic tx_poison;
  logic tx_repeat;
  logic poison_retry;
  logic [VcBits-1:0] adv_vc;
  logic [CreditBits-1:0] adv_count;
  logic [NumVcs-1:0][CreditBits-1:0] adv_counts;
  logic adv_taken;
  logic rx_ready;
  logic [MapEpochBits-1:0] rx_map_epoch;
  logic marker_req;
  logic crc_valid;
  logic [BeatBits-1:0] crc_data;
  logic crc_last;
  logic crc_ok;
  logic crc_poison;
  logic crc_repeat;
  logic crc_cut;
  logic rx_flit_done;
  logic rx_accept;
  logic far_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The far ACK and NAK are used inside the replay engine. The reconfiguration controller takes
  // the epoch of accepted flits only, through rx_accept_epoch.
  agd_stamp_t far_stamp;
  logic [CfgEpochBits-1:0] far_cfg_epoch;
  logic far_seq_empty;
  // verilator lint_on UNUSEDSIGNAL
  logic far_counts_valid;
  logic [NumVcs-1:0][CreditBits-1:0] far_counts;
  logic [SeqBits-1:0] rx_accept_seq;
  logic [CfgEpochBits-1:0] rx_accept_epoch;
  logic tx_new_valid;
  logic [SeqBits-1:0] tx_new_seq;
  logic [CfgEpochBits-1:0] tx_new_epoch;
  logic [SeqBits-1:0] tx_oldest_seq;
  logic [SeqBits-1:0] tx_unacked;
  logic [7:0] lost_count;
  logic replay_retrain_req;
  agd_retrain_cause_e replay_retrain_cause;
  logic all_acked;
  logic lost_flits;
  logic ev_crc_error;
  logic ev_nak_sent;
  logic ev_duplicate;
  logic ev_replay_started;
  logic ev_ack_out_of_window;
  logic [CfgEpochBits-1:0] tx_cfg_epoch;
  logic seq_empty_req;
  logic seq_empty_ack;
  logic [1:0] take_wait;
  logic [2:0] beat_rows;
  logic [1:0] crc_held_beats;

  agd_replay #(
      .Cfg(Cfg)
  ) u_replay (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .ctrl             (ctrl),
      .poison_retry     (poison_retry),
      .tx_enable        (tx_active),
      .link_active      (link_active),
      .flush            (link_flush),
      .resume           (replay_resume),
      .cfg_epoch        (tx_cfg_epoch),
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
      .tx_repeat        (tx_repeat),
      .take_wait        (take_wait),
      .beat_rows        (beat_rows),
      .below_beats      (crc_held_beats),
      .credit_vc        (adv_vc),
      .credit_count     (adv_count),
      .credit_counts    (adv_counts),
      .credit_stamped   (adv_taken),
      .rx_ready         (rx_ready),
      .rx_map_epoch     (rx_map_epoch),
      .marker_req       (marker_req),
      .rx_valid         (crc_valid),
      .rx_data          (crc_data),
      .rx_last          (crc_last),
      .rx_crc_ok        (crc_ok),
      .rx_crc_poison    (crc_poison),
      .rx_crc_repeat    (crc_repeat),
      .rx_cut           (crc_cut),
      .rx_flit_done     (rx_flit_done),
      .rx_accept        (rx_accept),
      .far_valid        (far_valid),
      .far_stamp        (far_stamp),
      .far_cfg_epoch    (far_cfg_epoch),
      .far_seq_empty    (far_seq_empty),
      .rx_accept_seq    (rx_accept_seq),
      .rx_accept_epoch  (rx_accept_epoch),
      .far_counts_valid (far_counts_valid),
      .far_counts       (far_counts),
      .tx_new_valid     (tx_new_valid),
      .tx_new_seq       (tx_new_seq),
      .tx_new_epoch     (tx_new_epoch),
      .tx_oldest_seq    (tx_oldest_seq),
      .tx_unacked       (tx_unacked),
      .retrain_req      (replay_retrain_req),
      .retrain_cause    (replay_retrain_cause),
      .all_acked        (all_acked),
      .lost_flits       (lost_flits),
      .lost_count       (lost_count),
      .crc_error        (ev_crc_error),
      .nak_sent         (ev_nak_sent),
      .duplicate        (ev_duplicate),
      .replay_started   (ev_replay_started),
      .ack_out_of_window(ev_ack_out_of_window)
  );

  // CRC
  logic ld_valid;
  logic ld_ready;
  logic [BeatBits-1:0] ld_data;
  logic ld_last;
  logic ld_poison;

  agd_crc_gen #(
      .Cfg(Cfg)
  ) u_crc_gen (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .flush     (link_flush),
      .in_valid  (tx_valid),
      .in_ready  (tx_ready),
      .in_data   (tx_data),
      .in_last   (tx_last),
      .in_poison (tx_poison),
      .in_repeat (tx_repeat),
      .out_valid (ld_valid),
      .out_ready (ld_ready),
      .out_data  (ld_data),
      .out_last  (ld_last),
      .out_poison(ld_poison),
      .held_beats(crc_held_beats)
  );

  logic dsk_valid;
  logic [BeatBits-1:0] dsk_data;
  logic dsk_last;
  logic dsk_cut;

  agd_crc_chk #(
      .Cfg(Cfg)
  ) u_crc_chk (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .flush         (deskew_flush | link_flush),
      .in_valid      (dsk_valid),
      .in_data       (dsk_data),
      .in_last       (dsk_last),
      .in_cut        (dsk_cut),
      .out_valid     (crc_valid),
      .out_data      (crc_data),
      .out_last      (crc_last),
      .out_crc_ok    (crc_ok),
      .out_crc_poison(crc_poison),
      .out_crc_repeat(crc_repeat),
      .out_cut       (crc_cut)
  );

  // LANE DISTRIBUTOR
  agd_tx_mode_e tx_mode;
  agd_tx_mode_e tx_mode_next;
  agd_tx_mode_e tx_mode_applied;
  agd_lane_map_t tx_map;
  agd_lane_map_t tx_map_next;
  logic [MapEpochBits-1:0] tx_map_epoch_applied;
  logic [PhysLanes-1:0] lane_en;
  agd_retrain_cause_e tx_retrain_cause;

  agd_lane_dist #(
      .Cfg(Cfg)
  ) u_lane_dist (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .mode             (tx_mode),
      .map              (tx_map),
      .mode_next        (tx_mode_next),
      .map_next         (tx_map_next),
      .mode_applied     (tx_mode_applied),
      .map_epoch_applied(tx_map_epoch_applied),
      .lane_en          (lane_en),
      .rx_ready         (rx_ready),
      .rx_map_epoch     (rx_map_epoch),
      .marker_req       (far_valid & far_stamp.marker_req),
      .retrain_cause    (tx_retrain_cause),
      .flush            (link_flush),
      .in_valid         (ld_valid),
      .in_ready         (ld_ready),
      .in_data          (ld_data),
      .in_last          (ld_last),
      .take_wait        (take_wait),
      .beat_rows        (beat_rows),
      .phy_tx_data      (phy_tx_data),
      .phy_tx_valid     (phy_tx_valid),
      .phy_tx_lane_en   (phy_tx_lane_en)
  );

  // POISON RETRY
  // The distributor drops every beat offered outside ACTIVE. A poisoned flit dropped there never
  // reached the far receiver, so the request goes back to the replay engine for the next flit.
  assign poison_retry = ld_valid && ld_last && ld_poison && !link_flush &&
      tx_mode_applied != TxActive;

  // DESKEW AND CONCENTRATOR
  agd_rx_mode_e rx_mode;
  agd_lane_map_t rx_map;
  logic aligned;
  logic overflow;
  logic [PhysLanes-1:0] overflow_lanes;
  logic misaligned;
  logic marker_seen;
  logic marker_far_rx_ready;
  logic [MapEpochBits-1:0] marker_far_rx_epoch;
  logic [PhysLanes-1:0] lane_marker_err;
  logic [PhysLanes-1:0] lane_prbs_err;
  logic [PhysLanes-1:0] lane_valid_drop;
  logic [PhysLanes-1:0] prbs_locked;
  logic far_retrain_row;
  agd_retrain_cause_e far_retrain_row_cause;

  agd_deskew #(
      .Cfg(Cfg)
  ) u_deskew (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .mode             (rx_mode),
      .map              (rx_map),
      .flush            (deskew_flush),
      .phy_rx_data      (phy_rx_data),
      .phy_rx_valid     (phy_rx_valid),
      .out_valid        (dsk_valid),
      .out_data         (dsk_data),
      .out_last         (dsk_last),
      .out_cut          (dsk_cut),
      .aligned          (aligned),
      .overflow         (overflow),
      .overflow_lanes   (overflow_lanes),
      .misaligned       (misaligned),
      .marker_seen      (marker_seen),
      .far_rx_ready     (marker_far_rx_ready),
      .far_rx_epoch     (marker_far_rx_epoch),
      .far_retrain      (far_retrain_row),
      .far_retrain_cause(far_retrain_row_cause),
      .lane_marker_err  (lane_marker_err),
      .lane_prbs_err    (lane_prbs_err),
      .lane_valid_drop  (lane_valid_drop),
      .prbs_locked      (prbs_locked)
  );

  // UNPACKER AND CREDITS
  logic [NumVcs-1:0] freed;
  logic [NumVcs-1:0][15:0] free_entries;
  logic [NumVcs-1:0] overrun;
  logic [NumVcs-1:0] disabled_drop;
  logic [NumVcs-1:0] credit_returned;
  logic [NumVcs-1:0][CreditBits-1:0] credit_limit;
  // verilator lint_off UNUSEDSIGNAL
  // No register counts over-grants. The credit unit drops them, and a far end that follows the
  // credit rules never sends one.
  logic tx_overgrant;
  // verilator lint_on UNUSEDSIGNAL

  agd_unpacker #(
      .Cfg(Cfg)
  ) u_unpacker (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .stack_enable (rx_stack_enable),
      .flush        (link_flush),
      .in_valid     (crc_valid),
      .in_data      (crc_data),
      .in_last      (crc_last),
      .in_flit_done (rx_flit_done),
      .in_accept    (rx_accept),
      .msg_valid    (rx_msg_valid),
      .msg_ready    (rx_msg_ready),
      .msg          (rx_msg),
      .freed        (freed),
      .free_entries (free_entries),
      .overrun      (overrun),
      .disabled_drop(disabled_drop),
      .b_valid      (rx_b_valid),
      .b_hdr        (rx_b_hdr)
  );

  agd_credit #(
      .Cfg(Cfg)
  ) u_credit (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .flush           (link_flush),
      .freed           (freed),
      .free_entries    (free_entries),
      .adv_vc          (adv_vc),
      .adv_count       (adv_count),
      .adv_taken       (adv_taken),
      .adv_counts      (adv_counts),
      .far_valid       (far_valid),
      .far_vc          (far_stamp.credit_vc),
      .far_count       (far_stamp.credit_count),
      .far_counts_valid(far_counts_valid),
      .far_counts      (far_counts),
      .take            (credit_take),
      .avail           (credit_avail),
      .returned        (credit_returned),
      .limit_held      (credit_held),
      .limit           (credit_limit),
      .tx_overgrant    (tx_overgrant)
  );

  // LINK MANAGER AND SIDEBAND
  logic [SbClients-1:0] sb_req_valid;
  logic [SbClients-1:0] sb_req_ready;
  agd_sb_msg_t [SbClients-1:0] sb_req_msg;
  logic [SbClients-1:0] sb_req_done;
  logic sb_cancel;
  logic sb_rx_valid;
  agd_sb_msg_t sb_rx_msg;
  logic sb_failed;
  agd_link_state_e tx_state;
  agd_link_state_e rx_state;
  logic [3:0] down_cause;
  logic [1:0] down_start;
  logic [3:0] down_start_cause;
  // verilator lint_off UNUSEDSIGNAL
  // The register file counts retrains from the retrain_start events.
  logic [15:0] retrain_count;
  // verilator lint_on UNUSEDSIGNAL
  logic retrain_start;
  logic retrain_both;
  logic [3:0] retrain_cause;
  logic [PhysLanes-1:0] lane_failed;

  agd_link_mgr #(
      .Cfg(Cfg)
  ) u_link_mgr (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ctrl                 (ctrl),
      .die_id               (die_id),
      .sb_tx_valid          (sb_req_valid[SbClientLink]),
      .sb_tx_ready          (sb_req_ready[SbClientLink]),
      .sb_tx_msg            (sb_req_msg[SbClientLink]),
      .sb_tx_done           (sb_req_done[SbClientLink]),
      .sb_cancel            (sb_cancel),
      .sb_rx_valid          (sb_rx_valid),
      .sb_rx_msg            (sb_rx_msg),
      .sb_failed            (sb_failed),
      .tx_state             (tx_state),
      .tx_mode              (tx_mode),
      .tx_map               (tx_map),
      .tx_mode_next         (tx_mode_next),
      .tx_map_next          (tx_map_next),
      .tx_mode_applied      (tx_mode_applied),
      .tx_map_epoch_applied (tx_map_epoch_applied),
      .marker_far_valid     (marker_seen),
      .marker_far_rx_ready  (marker_far_rx_ready),
      .marker_far_rx_epoch  (marker_far_rx_epoch),
      .flit_far_valid       (far_valid),
      .flit_far_rx_ready    (far_stamp.rx_ready),
      .flit_far_rx_epoch    (far_stamp.rx_map_epoch),
      .rx_state             (rx_state),
      .rx_mode              (rx_mode),
      .rx_map               (rx_map),
      .deskew_flush         (deskew_flush),
      .rx_ready             (rx_ready),
      .rx_map_epoch         (rx_map_epoch),
      .aligned              (aligned),
      .overflow             (overflow),
      .overflow_lanes       (overflow_lanes),
      .misaligned           (misaligned),
      .lane_marker_err      (lane_marker_err),
      .lane_prbs_err        (lane_prbs_err),
      .lane_valid_drop      (lane_valid_drop),
      .prbs_locked          (prbs_locked),
      .lane_en              (lane_en),
      .phy_loopback         (phy_loopback),
      .replay_retrain_req   (replay_retrain_req),
      .replay_retrain_cause (replay_retrain_cause),
      .crc_error            (ev_crc_error),
      .far_retrain_row      (far_retrain_row),
      .far_retrain_row_cause(far_retrain_row_cause),
      .tx_retrain_cause     (tx_retrain_cause),
      .link_flush           (link_flush),
      .replay_resume        (replay_resume),
      .tx_active            (tx_active),
      .link_active          (link_active),
      .link_up              (link_up),
      .marker_req           (marker_req),
      .link_down            (link_down),
      .down_cause           (down_cause),
      .down_start           (down_start),
      .down_start_cause     (down_start_cause),
      .retrain_count        (retrain_count),
      .retrain_start        (retrain_start),
      .retrain_both         (retrain_both),
      .retrain_cause        (retrain_cause),
      .lane_failed          (lane_failed)
  );

  agd_sideband #(
      .Cfg(Cfg)
  ) u_sideband (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .ctrl     (ctrl),
      .sb_tx    (sb_tx),
      .sb_rx    (sb_rx),
      .req_valid(sb_req_valid),
      .req_ready(sb_req_ready),
      .req_msg  (sb_req_msg),
      .req_done (sb_req_done),
      .cancel   (sb_cancel),
      .rx_valid (sb_rx_valid),
      .rx_msg   (sb_rx_msg),
      .failed   (sb_failed)
  );

  // RECONFIGURATION
  logic cfg_pending;
  logic [CfgEpochBits-1:0] cfg_epoch_status;
  logic [SeqBits-1:0] switch_seq;
  logic drain_timeout;

  agd_reconfig #(
      .Cfg(Cfg)
  ) u_reconfig (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .die_id             (die_id),
      .link_flush         (link_flush),
      .link_up            (link_up),
      .tx_active          (tx_active),
      .shadow_stack_enable(shadow_stack_enable),
      .commit             (commit),
      .tx_stack_enable    (tx_stack_enable),
      .rx_stack_enable    (rx_stack_enable),
      .cfg_pending        (cfg_pending),
      .cfg_epoch_status   (cfg_epoch_status),
      .switch_seq         (switch_seq),
      .drain_timeout      (drain_timeout),
      .drain_limit        (ctrl.drain_timeout),
      .sb_tx_valid        (sb_req_valid[SbClientConfig]),
      .sb_tx_ready        (sb_req_ready[SbClientConfig]),
      .sb_tx_msg          (sb_req_msg[SbClientConfig]),
      .sb_tx_done         (sb_req_done[SbClientConfig]),
      .sb_cancel          (sb_cancel),
      .sb_rx_valid        (sb_rx_valid),
      .sb_rx_msg          (sb_rx_msg),
      .tx_cfg_epoch       (tx_cfg_epoch),
      .seq_empty_req      (seq_empty_req),
      .seq_empty_ack      (seq_empty_ack),
      .tx_new_valid       (tx_new_valid),
      .tx_new_seq         (tx_new_seq),
      .tx_new_epoch       (tx_new_epoch),
      .tx_oldest_seq      (tx_oldest_seq),
      .tx_unacked         (tx_unacked),
      .rx_accept          (rx_accept),
      .rx_accept_seq      (rx_accept_seq),
      .rx_accept_epoch    (rx_accept_epoch),
      .quiesce            (quiesce),
      .quiesced           (stack_quiesced),
      .queue_empty        (queue_empty),
      .credit_returned    (credit_returned),
      .axi_idle           (axi_sub_idle & axi_mgr_idle)
  );

  // CONTROL AND STATUS
  agd_status #(
      .Cfg(Cfg)
  ) u_status (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .paddr              (paddr),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pready             (pready),
      .prdata             (prdata),
      .pslverr            (pslverr),
      .irq                (irq),
      .ctrl               (ctrl),
      .shadow_stack_enable(shadow_stack_enable),
      .commit             (commit),
      .link_flush         (link_flush),
      .sb_failed          (sb_failed),
      .sb_tx_valid        (sb_req_valid[SbClientRegs]),
      .sb_tx_ready        (sb_req_ready[SbClientRegs]),
      .sb_tx_msg          (sb_req_msg[SbClientRegs]),
      .sb_tx_done         (sb_req_done[SbClientRegs]),
      .sb_cancel          (sb_cancel),
      .sb_rx_valid        (sb_rx_valid),
      .sb_rx_msg          (sb_rx_msg),
      .tx_state           (tx_state),
      .rx_state           (rx_state),
      .link_up            (link_up),
      .down_cause         (down_cause),
      .down_start         (down_start),
      .down_start_cause   (down_start_cause),
      .tx_map             (tx_map),
      .rx_map             (rx_map),
      .lane_failed        (lane_failed),
      .lane_marker_err    (lane_marker_err),
      .lane_prbs_err      (lane_prbs_err),
      .lane_valid_drop    (lane_valid_drop),
      .retrain_start      (retrain_start),
      .retrain_both       (retrain_both),
      .retrain_cause      (retrain_cause),
      .stack_enable       (tx_stack_enable),
      .cfg_pending        (cfg_pending),
      .cfg_epoch          (cfg_epoch_status),
      .switch_seq         (switch_seq),
      .drain_timeout      (drain_timeout),
      .credit_advertised  (adv_counts),
      .credit_limit       (credit_limit),
      .overrun            (overrun),
      .disabled_drop      (disabled_drop),
      .crc_error          (ev_crc_error),
      .nak_sent           (ev_nak_sent),
      .replay_started     (ev_replay_started),
      .duplicate          (ev_duplicate),
      .lost_flits         (lost_flits),
      .lost_count         (lost_count),
      .ack_out_of_window  (ev_ack_out_of_window)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_sync_n);

  // The first sampled cycle is skipped. An internal reset net that starts at 0 from random
  // initial state shows no falling edge, so its flops clear only at the first clock edge.
  // verilator lint_off PROCASSINIT
  // A checker flop with a start value, in simulation only; the design never reads it.
  logic sampled_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) sampled_q <= 1'b1;

  // Nothing is accepted or offered while in reset
  a_quiet_in_reset :
  assert property (disable iff (!sampled_q) !rst_sync_n |->
      !str_tx_rsp.tready && !str_rx_req.tvalid &&
      !coh_tx_rsp.req_ready && !coh_tx_rsp.snp_ready && !coh_tx_rsp.rsp_ready &&
      !coh_tx_rsp.data_ready &&
      !coh_rx_req.req_valid && !coh_rx_req.snp_valid && !coh_rx_req.rsp_valid &&
      !coh_rx_req.data_valid &&
      !axi_sub_rsp.aw_ready && !axi_sub_rsp.w_ready && !axi_sub_rsp.ar_ready &&
      !axi_sub_rsp.b_valid && !axi_sub_rsp.r_valid &&
      !axi_mgr_req.aw_valid && !axi_mgr_req.w_valid && !axi_mgr_req.ar_valid &&
      !axi_mgr_req.b_ready && !axi_mgr_req.r_ready &&
      !pready && !irq && quiesce_req == '0 && phy_tx_valid == '0 && sb_tx);

  // Stream
  assert property (str_tx_req.tvalid && !str_tx_rsp.tready |=> str_tx_req.tvalid && $stable(
      str_tx_req
  ));
  assert property (str_rx_req.tvalid && !str_rx_rsp.tready |=> str_rx_req.tvalid && $stable(
      str_rx_req
  ));
  assert property (str_tx_rsp.tready |-> link_up && tx_stack_enable[StackStream] &&
                   credit_held[VcStream]);

  // Coherence, one handshake per VC
  assert property (coh_tx_req.req_valid && !coh_tx_rsp.req_ready |=>
                   coh_tx_req.req_valid && $stable(
      coh_tx_req.req
  ));
  assert property (coh_tx_req.snp_valid && !coh_tx_rsp.snp_ready |=>
                   coh_tx_req.snp_valid && $stable(
      coh_tx_req.snp
  ));
  assert property (coh_tx_req.rsp_valid && !coh_tx_rsp.rsp_ready |=>
                   coh_tx_req.rsp_valid && $stable(
      coh_tx_req.rsp
  ));
  assert property (coh_tx_req.data_valid && !coh_tx_rsp.data_ready |=>
                   coh_tx_req.data_valid && $stable(
      {coh_tx_req.data_hdr, coh_tx_req.data}
  ));
  assert property (coh_rx_req.req_valid && !coh_rx_rsp.req_ready |=>
                   coh_rx_req.req_valid && $stable(
      coh_rx_req.req
  ));
  assert property (coh_rx_req.snp_valid && !coh_rx_rsp.snp_ready |=>
                   coh_rx_req.snp_valid && $stable(
      coh_rx_req.snp
  ));
  assert property (coh_rx_req.rsp_valid && !coh_rx_rsp.rsp_ready |=>
                   coh_rx_req.rsp_valid && $stable(
      coh_rx_req.rsp
  ));
  assert property (coh_rx_req.data_valid && !coh_rx_rsp.data_ready |=>
                   coh_rx_req.data_valid && $stable(
      {coh_rx_req.data_hdr, coh_rx_req.data}
  ));
  assert property (coh_tx_rsp != '0 |-> link_up && tx_stack_enable[StackCoh] &&
                   (&credit_held[VcCohData:VcCohReq]));

  // AXI4 subordinate
  assert property (axi_sub_req.aw_valid && !axi_sub_rsp.aw_ready |=>
                   axi_sub_req.aw_valid && $stable(
      axi_sub_req.aw
  ));
  assert property (axi_sub_req.w_valid && !axi_sub_rsp.w_ready |=> axi_sub_req.w_valid && $stable(
      axi_sub_req.w
  ));
  assert property (axi_sub_req.ar_valid && !axi_sub_rsp.ar_ready |=>
                   axi_sub_req.ar_valid && $stable(
      axi_sub_req.ar
  ));
  assert property (axi_sub_rsp.b_valid && !axi_sub_req.b_ready |=> axi_sub_rsp.b_valid && $stable(
      axi_sub_rsp.b
  ));
  assert property (axi_sub_rsp.r_valid && !axi_sub_req.r_ready |=> axi_sub_rsp.r_valid && $stable(
      axi_sub_rsp.r
  ));

  // AXI4 manager
  assert property (axi_mgr_req.aw_valid && !axi_mgr_rsp.aw_ready |=>
                   axi_mgr_req.aw_valid && $stable(
      axi_mgr_req.aw
  ));
  assert property (axi_mgr_req.w_valid && !axi_mgr_rsp.w_ready |=> axi_mgr_req.w_valid && $stable(
      axi_mgr_req.w
  ));
  assert property (axi_mgr_req.ar_valid && !axi_mgr_rsp.ar_ready |=>
                   axi_mgr_req.ar_valid && $stable(
      axi_mgr_req.ar
  ));
  assert property (axi_mgr_rsp.b_valid && !axi_mgr_req.b_ready |=> axi_mgr_rsp.b_valid && $stable(
      axi_mgr_rsp.b
  ));
  assert property (axi_mgr_rsp.r_valid && !axi_mgr_req.r_ready |=> axi_mgr_rsp.r_valid && $stable(
      axi_mgr_rsp.r
  ));

  // APB4 setup, access and wait states
  assert property (penable |-> psel);
  assert property (psel && !penable |=> psel && penable);
  assert property (psel && penable && !pready |=> psel && penable && $stable(
      {paddr, pwrite, pwdata, pstrb, pprot}
  ));
  assert property (psel && penable && pready |=> !penable);
  assert property (psel && !penable |=> $stable({paddr, pwrite, pwdata, pstrb, pprot}));
  assert property (psel && penable |-> !$isunknown({pready, pslverr}));

  // Credits
  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_credit_assert
    assert property (5'(credit_take[vc]) <= credit_avail[vc]);
    assert property (credit_take[vc] != '0 |-> credit_held[vc]);
    assert property (free_entries[vc] <= 16'(Cfg.RxBufDepth));
  end
  assert property (link_flush |=> credit_held == '0);
  assert property (!tx_overgrant);

  // Replay window
  assert property (tx_unacked <= SeqBits'(Cfg.ReplayDepth));
  assert property (all_acked == (tx_unacked == '0));
  assert property (tx_new_valid |-> $past(tx_active) && tx_unacked != '0);
  assert property (lost_flits |-> $past(link_flush) && lost_count == 8'($past(tx_unacked)));
  assert property (rx_accept |-> rx_flit_done && far_valid);
  assert property (replay_resume |-> tx_active);

  // A poison retry is a beat the distributor takes and drops
  assert property (poison_retry |-> ld_ready);
`endif

endmodule
