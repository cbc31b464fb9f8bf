// Adapter top in the small configuration, for layout.
module agd_adapter_small
  import agd_pkg::*;
#(
    localparam agd_cfg_t Cfg = AgdSmallCfg,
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
    input  agd_axi_req_t axi_sub_req,
    output agd_axi_rsp_t axi_sub_rsp,
    output agd_axi_req_t axi_mgr_req,
    input  agd_axi_rsp_t axi_mgr_rsp,

    // Coherence
    input  agd_coh_req_t coh_tx_req,
    output agd_coh_rsp_t coh_tx_rsp,
    output agd_coh_req_t coh_rx_req,
    input  agd_coh_rsp_t coh_rx_rsp,

    // AXI4-Stream
    input  agd_str_req_t str_tx_req,
    output agd_str_rsp_t str_tx_rsp,
    output agd_str_req_t str_rx_req,
    input  agd_str_rsp_t str_rx_rsp,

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

  agd_adapter #(
      .Cfg(Cfg)
  ) u_adapter (
      .clk           (clk),
      .rst_n         (rst_n),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .irq           (irq),
      .axi_sub_req   (axi_sub_req),
      .axi_sub_rsp   (axi_sub_rsp),
      .axi_mgr_req   (axi_mgr_req),
      .axi_mgr_rsp   (axi_mgr_rsp),
      .coh_tx_req    (coh_tx_req),
      .coh_tx_rsp    (coh_tx_rsp),
      .coh_rx_req    (coh_rx_req),
      .coh_rx_rsp    (coh_rx_rsp),
      .str_tx_req    (str_tx_req),
      .str_tx_rsp    (str_tx_rsp),
      .str_rx_req    (str_rx_req),
      .str_rx_rsp    (str_rx_rsp),
      .quiesce_req   (quiesce_req),
      .quiesce_ack   (quiesce_ack),
      .phy_tx_data   (phy_tx_data),
      .phy_tx_valid  (phy_tx_valid),
      .phy_tx_lane_en(phy_tx_lane_en),
      .phy_loopback  (phy_loopback),
      .phy_rx_data   (phy_rx_data),
      .phy_rx_valid  (phy_rx_valid),
      .sb_tx         (sb_tx),
      .sb_rx         (sb_rx),
      .die_id        (die_id)
  );

endmodule
