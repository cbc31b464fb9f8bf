// Two link managers with their sideband controllers; lanes and flit layer are modelled in C++.
module agd_link_mgr_tb
  import agd_pkg::*;
#(
    parameter bit Small = 1'b0,
    localparam agd_cfg_t Cfg = Small ? AgdSmallCfg : AgdDefaultCfg,
    localparam int unsigned PhysLanes = agd_phys_lanes(Cfg)
) (
    input logic       clk,
    input logic [1:0] rst_n,

    // Controls, one set per end
    input logic [1:0][MaxPhysLanes-1:0] lane_disable,
    input logic [1:0][             1:0] max_width,
    input logic [1:0]                   sw_retrain,
    input logic [1:0][            15:0] lane_err_threshold,
    input logic [1:0][            15:0] prbs_test_clocks,
    input logic [1:0][            15:0] sb_timeout,
    input logic [1:0][   DieIdBits-1:0] die_id,
    input logic [1:0]                   corrupt_param,       // flips the lane count in PARAM

    // Sideband wires
    output logic [1:0] sb_tx,
    input  logic [1:0] sb_rx,
    output logic [1:0] sb_failed,

    // Sideband traffic of the link manager, and a register client driven by the bench
    output logic [1:0]       lm_valid,
    output logic [1:0]       lm_ready,
    output logic [1:0][63:0] lm_msg,
    output logic [1:0]       lm_done,
    output logic [1:0]       sb_rx_valid,
    output logic [1:0][63:0] sb_rx_msg,
    output logic [1:0]       sb_cancel,
    input  logic [1:0]       reg_valid,
    input  logic [1:0][63:0] reg_msg,
    output logic [1:0]       reg_ready,
    output logic [1:0]       reg_done,

    // Distributor and deskew models
    input logic [1:0][             1:0] tx_mode_applied,
    input logic [1:0][MapEpochBits-1:0] tx_map_epoch_applied,
    input logic [1:0]                   marker_far_valid,
    input logic [1:0]                   marker_far_rx_ready,
    input logic [1:0][MapEpochBits-1:0] marker_far_rx_epoch,
    input logic [1:0]                   flit_far_valid,
    input logic [1:0]                   flit_far_rx_ready,
    input logic [1:0][MapEpochBits-1:0] flit_far_rx_epoch,
    input logic [1:0]                   aligned,
    input logic [1:0]                   overflow,
    input logic [1:0][MaxPhysLanes-1:0] overflow_lanes,
    input logic [1:0]                   misaligned,
    input logic [1:0][MaxPhysLanes-1:0] lane_marker_err,
    input logic [1:0][MaxPhysLanes-1:0] lane_prbs_err,
    input logic [1:0][MaxPhysLanes-1:0] lane_valid_drop,
    input logic [1:0][MaxPhysLanes-1:0] prbs_locked,
    input logic [1:0]                   replay_retrain_req,
    input logic [1:0][             3:0] replay_retrain_cause,
    input logic [1:0]                   crc_error,
    input logic [1:0]                   clear_failed,

    // Link manager outputs
    output logic [1:0][                      2:0] tx_state,
    output logic [1:0][                      1:0] tx_mode,
    output logic [1:0][$bits(agd_lane_map_t)-1:0] tx_map,
    output logic [1:0][                      2:0] rx_state,
    output logic [1:0][                      1:0] rx_mode,
    output logic [1:0][$bits(agd_lane_map_t)-1:0] rx_map,
    output logic [1:0]                            deskew_flush,
    output logic [1:0]                            rx_ready,
    output logic [1:0][         MapEpochBits-1:0] rx_map_epoch,
    output logic [1:0][         MaxPhysLanes-1:0] lane_en,
    output logic [1:0]                            phy_loopback,
    output logic [1:0]                            link_flush,
    output logic [1:0]                            replay_resume,
    output logic [1:0]                            tx_active,
    output logic [1:0]                            link_active,
    output logic [1:0]                            link_up,
    output logic [1:0]                            marker_req,
    output logic [1:0]                            link_down,
    output logic [1:0][                      3:0] down_cause,
    output logic [1:0][                      1:0] down_start,
    output logic [1:0][                      3:0] down_start_cause,
    output logic [1:0][                     15:0] retrain_count,
    output logic [1:0][         MaxPhysLanes-1:0] lane_failed,
    output logic [1:0][                      7:0] hello_count     // HELLOs acted on
);

  for (genvar e = 0; e < 2; e++) begin : g_end
    agd_ctrl_t ctrl;
    logic [SbClients-1:0] req_valid;
    logic [SbClients-1:0] req_ready;
    agd_sb_msg_t [SbClients-1:0] req_msg;
    logic [SbClients-1:0] req_done;
    logic rx_valid;
    agd_sb_msg_t rx_msg;
    logic lm_req_valid;
    agd_sb_msg_t lm_req_msg;
    agd_sb_param_t bad_param;
    agd_link_state_e tx_state_e;
    agd_link_state_e rx_state_e;
    agd_tx_mode_e tx_mode_e;
    agd_tx_mode_e tx_mode_next_e;
    agd_rx_mode_e rx_mode_e;
    agd_lane_map_t tx_map_s;
    agd_lane_map_t tx_map_next_s;
    agd_lane_map_t rx_map_s;

    always_comb begin
      ctrl = agd_ctrl_default(Cfg);
      ctrl.lane_disable = lane_disable[e];
      ctrl.max_width = agd_width_e'(max_width[e]);
      ctrl.sw_retrain = sw_retrain[e];
      ctrl.clear_failed = clear_failed[e];
      ctrl.lane_err_threshold = lane_err_threshold[e];
      ctrl.prbs_test_clocks = prbs_test_clocks[e];
      ctrl.sb_timeout = sb_timeout[e];
    end

    // Client 0 is the link manager, with a bench hook that corrupts its PARAM. Client 2 is driven
    // by the bench.
    always_comb begin
      bad_param = lm_req_msg.payload;
      bad_param.num_lanes = bad_param.num_lanes ^ 8'h01;
      req_valid = '0;
      req_valid[0] = lm_req_valid;
      req_valid[SbClientRegs] = reg_valid[e];
      req_msg = '0;
      req_msg[0] = lm_req_msg;
      req_msg[SbClientRegs] = reg_msg[e];
      if (corrupt_param[e] && lm_req_msg.msg_type == SbParam) req_msg[0].payload = bad_param;
    end

    assign lm_valid[e] = lm_req_valid;
    assign lm_ready[e] = req_ready[0];
    assign lm_msg[e] = req_msg[0];
    assign lm_done[e] = req_done[0];
    assign reg_ready[e] = req_ready[SbClientRegs];
    assign reg_done[e] = req_done[SbClientRegs];
    assign sb_rx_valid[e] = rx_valid;
    assign sb_rx_msg[e] = rx_msg;

    agd_sideband #(
        .Cfg(Cfg)
    ) u_sideband (
        .clk      (clk),
        .rst_n    (rst_n[e]),
        .ctrl     (ctrl),
        .sb_tx    (sb_tx[e]),
        .sb_rx    (sb_rx[e]),
        .req_valid(req_valid),
        .req_ready(req_ready),
        .req_msg  (req_msg),
        .req_done (req_done),
        .cancel   (sb_cancel[e]),
        .rx_valid (rx_valid),
        .rx_msg   (rx_msg),
        .failed   (sb_failed[e])
    );

    agd_link_mgr #(
        .Cfg(Cfg)
    ) u_link_mgr (
        .clk                 (clk),
        .rst_n               (rst_n[e]),
        .ctrl                (ctrl),
        .die_id              (die_id[e]),
        .sb_tx_valid         (lm_req_valid),
        .sb_tx_ready         (req_ready[0]),
        .sb_tx_msg           (lm_req_msg),
        .sb_tx_done          (req_done[0]),
        .sb_cancel           (sb_cancel[e]),
        .sb_rx_valid         (rx_valid),
        .sb_rx_msg           (rx_msg),
        .sb_failed           (sb_failed[e]),
        .tx_state            (tx_state_e),
        .tx_mode             (tx_mode_e),
        .tx_map              (tx_map_s),
        .tx_mode_next        (tx_mode_next_e),
        .tx_map_next         (tx_map_next_s),
        .tx_mode_applied     (agd_tx_mode_e'(tx_mode_applied[e])),
        .tx_map_epoch_applied(tx_map_epoch_applied[e]),
        .marker_far_valid    (marker_far_valid[e]),
        .marker_far_rx_ready (marker_far_rx_ready[e]),
        .marker_far_rx_epoch (marker_far_rx_epoch[e]),
        .flit_far_valid      (flit_far_valid[e]),
        .flit_far_rx_ready   (flit_far_rx_ready[e]),
        .flit_far_rx_epoch   (flit_far_rx_epoch[e]),
        .rx_state            (rx_state_e),
        .rx_mode             (rx_mode_e),
        .rx_map              (rx_map_s),
        .deskew_flush        (deskew_flush[e]),
        .rx_ready            (rx_ready[e]),
        .rx_map_epoch        (rx_map_epoch[e]),
        .aligned             (aligned[e]),
        .overflow            (overflow[e]),
        .overflow_lanes      (overflow_lanes[e][PhysLanes-1:0]),
        .misaligned          (misaligned[e]),
        .lane_marker_err     (lane_marker_err[e][PhysLanes-1:0]),
        .lane_prbs_err       (lane_prbs_err[e][PhysLanes-1:0]),
        .lane_valid_drop     (lane_valid_drop[e][PhysLanes-1:0]),
        .prbs_locked         (prbs_locked[e][PhysLanes-1:0]),
        .lane_en             (lane_en[e][PhysLanes-1:0]),
        .phy_loopback        (phy_loopback[e]),
        .replay_retrain_req  (replay_retrain_req[e]),
        .replay_retrain_cause(agd_retrain_cause_e'(replay_retrain_cause[e])),
        .crc_error           (crc_error[e]),
        .far_retrain_row     (1'b0),
        .far_retrain_row_cause(RetrainCrc),
        .tx_retrain_cause    (),
        .link_flush          (link_flush[e]),
        .replay_resume       (replay_resume[e]),
        .tx_active           (tx_active[e]),
        .link_active         (link_active[e]),
        .link_up             (link_up[e]),
        .marker_req          (marker_req[e]),
        .link_down           (link_down[e]),
        .down_cause          (down_cause[e]),
        .down_start          (down_start[e]),
        .down_start_cause    (down_start_cause[e]),
        .retrain_count       (retrain_count[e]),
        .retrain_start       (),
        .retrain_both        (),
        .retrain_cause       (),
        .lane_failed         (lane_failed[e][PhysLanes-1:0])
    );

    logic [7:0] hellos;

    always_ff @(posedge clk or negedge rst_n[e]) begin
      if (!rst_n[e]) hellos <= '0;
      else if (rx_valid && rx_msg.msg_type == SbHello) hellos <= hellos + 1'b1;
    end

    assign hello_count[e] = hellos;
    assign lane_en[e][MaxPhysLanes-1:PhysLanes] = '0;
    assign lane_failed[e][MaxPhysLanes-1:PhysLanes] = '0;
    assign tx_state[e] = tx_state_e;
    assign rx_state[e] = rx_state_e;
    assign tx_mode[e] = tx_mode_e;
    assign rx_mode[e] = rx_mode_e;
    assign tx_map[e] = tx_map_s;
    assign rx_map[e] = rx_map_s;

    // The next mode and map are what the transmit mode and map hold one clock later
    logic next_seen_q;
    agd_tx_mode_e mode_expected_q;
    agd_lane_map_t map_expected_q;

    always_ff @(posedge clk or negedge rst_n[e]) begin
      if (!rst_n[e]) begin
        next_seen_q <= 1'b0;
      end else begin
        next_seen_q <= 1'b1;
        mode_expected_q <= tx_mode_next_e;
        map_expected_q <= tx_map_next_s;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n[e]) next_seen_q |->
                     tx_mode_e == mode_expected_q && tx_map_s == map_expected_q);
  end

endmodule
