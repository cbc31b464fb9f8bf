// Adapter netlist of the small configuration under the name of the RTL top.
// The link testbench instantiates agd_adapter, so this module takes its place in the gate
// build and the testbench runs the synthesized netlist unchanged.
module agd_adapter
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdSmallCfg,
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

  // The netlist exists at the small configuration only.
  if (Cfg != AgdSmallCfg) begin : g_wrong_cfg
    $fatal(1, "the gate-level bench runs the netlist of AgdSmallCfg only");
  end

  agd_adapter_small u_netlist (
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
