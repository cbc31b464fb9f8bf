// Alignment bench top: distributor and deskew side by side, lanes joined in C++.
module agd_align_tb
  import agd_pkg::*;
#(
    parameter bit Small = 1'b0,
    localparam agd_cfg_t Cfg = Small ? AgdSmallCfg : AgdDefaultCfg,
    localparam int unsigned PhysLanes = agd_phys_lanes(Cfg),
    localparam int unsigned BeatBits = agd_beat_bits(Cfg)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // distributor
    input  logic [             1:0] tx_mode,
    input  logic [MaxPhysLanes-1:0] tx_mask,
    input  logic [             1:0] tx_width,
    input  logic [MapEpochBits-1:0] tx_epoch,
    output logic [             1:0] tx_mode_applied,
    output logic [MapEpochBits-1:0] tx_epoch_applied,
    input  logic [   PhysLanes-1:0] lane_en,
    input  logic                    rx_ready,
    input  logic [MapEpochBits-1:0] rx_map_epoch,
    input  logic                    marker_req,
    input  logic                    tx_flush,
    input  logic                    in_valid,
    output logic                    in_ready,
    input  logic [    BeatBits-1:0] in_data,
    input  logic                    in_last,
    output logic [PhysLanes*32-1:0] phy_tx_data,
    output logic [   PhysLanes-1:0] phy_tx_valid,
    output logic [   PhysLanes-1:0] phy_tx_lane_en,
    // deskew
    input  logic [             1:0] rx_mode,
    input  logic [MaxPhysLanes-1:0] rx_mask,
    input  logic [             1:0] rx_width,
    input  logic [MapEpochBits-1:0] rx_epoch,
    input  logic                    rx_flush,
    input  logic [PhysLanes*32-1:0] phy_rx_data,
    input  logic [   PhysLanes-1:0] phy_rx_valid,
    output logic                    out_valid,
    output logic [    BeatBits-1:0] out_data,
    output logic                    out_last,
    output logic                    aligned,
    output logic                    overflow,
    output logic [   PhysLanes-1:0] overflow_lanes,
    output logic                    misaligned,
    output logic                    marker_seen,
    output logic                    far_rx_ready,
    output logic [MapEpochBits-1:0] far_rx_epoch,
    output logic [   PhysLanes-1:0] lane_marker_err,
    output logic [   PhysLanes-1:0] lane_prbs_err,
    output logic [   PhysLanes-1:0] lane_valid_drop,
    output logic [   PhysLanes-1:0] prbs_locked
);

  agd_tx_mode_e                        mode_applied;
  agd_tx_mode_e                        tx_mode_q;
  agd_lane_map_t                       tx_map;
  agd_lane_map_t                       tx_map_q;
  agd_lane_map_t                       rx_map;
  logic          [PhysLanes-1:0][31:0] tx_words;

  assign tx_map = '{mask: tx_mask, width: agd_width_e'(tx_width), epoch: tx_epoch};
  assign rx_map = '{mask: rx_mask, width: agd_width_e'(rx_width), epoch: rx_epoch};
  assign tx_mode_applied = mode_applied;

  // The distributor takes the mode and map of the next cycle as well, so the bench drives them
  // into a register, as the link manager does. They reach the distributor a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_mode_q <= TxOff;
      tx_map_q  <= '0;
    end else begin
      tx_mode_q <= agd_tx_mode_e'(tx_mode);
      tx_map_q  <= tx_map;
    end
  end
  assign phy_tx_data = tx_words;

  agd_lane_dist #(
      .Cfg(Cfg)
  ) u_lane_dist (
      .clk              (clk),
      .rst_n            (rst_n),
      .mode             (tx_mode_q),
      .map              (tx_map_q),
      .mode_next        (agd_tx_mode_e'(tx_mode)),
      .map_next         (tx_map),
      .mode_applied     (mode_applied),
      .map_epoch_applied(tx_epoch_applied),
      .lane_en          (lane_en),
      .rx_ready         (rx_ready),
      .rx_map_epoch     (rx_map_epoch),
      .marker_req       (marker_req),
      .retrain_cause    (RetrainSoftware),
      .flush            (tx_flush),
      .in_valid         (in_valid),
      .in_ready         (in_ready),
      .in_data          (in_data),
      .in_last          (in_last),
      .take_wait        (),
      .beat_rows        (),
      .phy_tx_data      (tx_words),
      .phy_tx_valid     (phy_tx_valid),
      .phy_tx_lane_en   (phy_tx_lane_en)
  );

  agd_deskew #(
      .Cfg(Cfg)
  ) u_deskew (
      .clk            (clk),
      .rst_n          (rst_n),
      .mode           (agd_rx_mode_e'(rx_mode)),
      .map            (rx_map),
      .flush          (rx_flush),
      .phy_rx_data    (phy_rx_data),
      .phy_rx_valid   (phy_rx_valid),
      .out_valid      (out_valid),
      .out_data       (out_data),
      .out_last       (out_last),
      .out_cut        (),
      .aligned        (aligned),
      .overflow       (overflow),
      .overflow_lanes (overflow_lanes),
      .misaligned     (misaligned),
      .marker_seen    (marker_seen),
      .far_rx_ready   (far_rx_ready),
      .far_rx_epoch   (far_rx_epoch),
      .far_retrain    (),
      .far_retrain_cause(),
      .lane_marker_err(lane_marker_err),
      .lane_prbs_err  (lane_prbs_err),
      .lane_valid_drop(lane_valid_drop),
      .prbs_locked    (prbs_locked)
  );

endmodule
