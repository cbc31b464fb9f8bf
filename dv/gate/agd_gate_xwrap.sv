// Small adapter netlist with its inputs held and its control outputs gathered.
// Yosys flattens this module to plain Verilog, so the Icarus testbench needs no package.
module agd_gate_xwrap
  import agd_pkg::*;
#(
    localparam agd_cfg_t Cfg = AgdSmallCfg,
    localparam int unsigned PhysLanes = agd_phys_lanes(Cfg),
    localparam int unsigned HandshakeBits = 20,
    localparam int unsigned ControlBits = 64
) (
    input logic clk,
    input logic rst_n,
    output logic [HandshakeBits-1:0] handshake,  // AXI4, stream and coherence handshakes
    output logic [ControlBits-1:0] control  // other control outputs, zero above the last
);

  localparam int unsigned UsedControlBits = 5 + NumStacks + 2 * PhysLanes;

  if (UsedControlBits > ControlBits) begin : g_too_wide
    $fatal(1, "control outputs do not fit in %0d bits", ControlBits);
  end

  logic                                       pready;
  logic                                       pslverr;
  logic                                       irq;
  agd_axi_rsp_t                               axi_sub_rsp;
  agd_axi_req_t                               axi_mgr_req;
  agd_coh_rsp_t                               coh_tx_rsp;
  agd_coh_req_t                               coh_rx_req;
  agd_str_rsp_t                               str_tx_rsp;
  agd_str_req_t                               str_rx_req;
  logic         [NumStacks-1:0]               quiesce_req;
  logic         [PhysLanes-1:0][WordBits-1:0] phy_tx_data;
  logic         [PhysLanes-1:0]               phy_tx_valid;
  logic         [PhysLanes-1:0]               phy_tx_lane_en;
  logic                                       phy_loopback;
  logic                                       sb_tx;

  // INPUTS HELD AT ZERO
  agd_adapter_small u_netlist (
      .clk           (clk),
      .rst_n         (rst_n),
      .paddr         ('0),
      .psel          (1'b0),
      .penable       (1'b0),
      .pwrite        (1'b0),
      .pwdata        ('0),
      .pstrb         ('0),
      .pprot         ('0),
      .pready        (pready),
      .prdata        (),
      .pslverr       (pslverr),
      .irq           (irq),
      .axi_sub_req   ('0),
      .axi_sub_rsp   (axi_sub_rsp),
      .axi_mgr_req   (axi_mgr_req),
      .axi_mgr_rsp   ('0),
      .coh_tx_req    ('0),
      .coh_tx_rsp    (coh_tx_rsp),
      .coh_rx_req    (coh_rx_req),
      .coh_rx_rsp    ('0),
      .str_tx_req    ('0),
      .str_tx_rsp    (str_tx_rsp),
      .str_rx_req    (str_rx_req),
      .str_rx_rsp    ('0),
      .quiesce_req   (quiesce_req),
      .quiesce_ack   ('0),
      .phy_tx_data   (phy_tx_data),
      .phy_tx_valid  (phy_tx_valid),
      .phy_tx_lane_en(phy_tx_lane_en),
      .phy_loopback  (phy_loopback),
      .phy_rx_data   ('0),
      .phy_rx_valid  ('0),
      .sb_tx         (sb_tx),
      .sb_rx         (1'b1),
      .die_id        ('0)
  );

  // OUTPUTS
  assign handshake = {
    axi_sub_rsp.aw_ready,
    axi_sub_rsp.w_ready,
    axi_sub_rsp.b_valid,
    axi_sub_rsp.ar_ready,
    axi_sub_rsp.r_valid,
    axi_mgr_req.aw_valid,
    axi_mgr_req.w_valid,
    axi_mgr_req.b_ready,
    axi_mgr_req.ar_valid,
    axi_mgr_req.r_ready,
    coh_tx_rsp.req_ready,
    coh_tx_rsp.snp_ready,
    coh_tx_rsp.rsp_ready,
    coh_tx_rsp.data_ready,
    coh_rx_req.req_valid,
    coh_rx_req.snp_valid,
    coh_rx_req.rsp_valid,
    coh_rx_req.data_valid,
    str_tx_rsp.tready,
    str_rx_req.tvalid
  };

  assign control = ControlBits'({
    pready, pslverr, irq, quiesce_req, phy_tx_valid, phy_tx_lane_en, phy_loopback, sb_tx
  });

endmodule
