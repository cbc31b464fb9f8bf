// Two adapters back to back with their pins brought out to the C++ bench.
module agd_link_tb
  import agd_pkg::*;
#(
    parameter bit Small = 1'b0,  // AgdSmallCfg, the layout build
    parameter agd_cfg_t Cfg = Small ? AgdSmallCfg : AgdDefaultCfg,
    localparam int unsigned PhysLanes = agd_phys_lanes(Cfg),
    localparam int unsigned Ends = 2,
    localparam int unsigned CohVcs = 4
) (
    input logic clk,
    input logic rst_n[Ends],

    // Configuration as built, checked against the C++ side
    output logic [ 7:0] cfg_num_lanes,
    output logic [ 7:0] cfg_num_spares,
    output logic [15:0] cfg_rx_buf_depth,

    // APB4
    input  logic [15:0] paddr  [Ends],
    input  logic        psel   [Ends],
    input  logic        penable[Ends],
    input  logic        pwrite [Ends],
    input  logic [31:0] pwdata [Ends],
    input  logic [ 3:0] pstrb  [Ends],
    output logic        pready [Ends],
    output logic [31:0] prdata [Ends],
    output logic        pslverr[Ends],
    output logic        irq    [Ends],

    // AXI4-Stream in
    input  logic [   AxiDataBits-1:0] str_tx_tdata [Ends],
    input  logic [ AxiDataBits/8-1:0] str_tx_tkeep [Ends],
    input  logic [StreamUserBits-1:0] str_tx_tuser [Ends],
    input  logic                      str_tx_tlast [Ends],
    input  logic                      str_tx_tvalid[Ends],
    output logic                      str_tx_tready[Ends],

    // AXI4-Stream out
    output logic [   AxiDataBits-1:0] str_rx_tdata [Ends],
    output logic [ AxiDataBits/8-1:0] str_rx_tkeep [Ends],
    output logic [StreamUserBits-1:0] str_rx_tuser [Ends],
    output logic                      str_rx_tlast [Ends],
    output logic                      str_rx_tvalid[Ends],
    input  logic                      str_rx_tready[Ends],

    // Coherence, VC order request, snoop, response, data
    input  logic [ CohHdrBits-1:0] coh_tx_hdr  [Ends][CohVcs],
    input  logic [AxiDataBits-1:0] coh_tx_data [Ends],
    input  logic [     CohVcs-1:0] coh_tx_valid[Ends],
    output logic [     CohVcs-1:0] coh_tx_ready[Ends],
    output logic [ CohHdrBits-1:0] coh_rx_hdr  [Ends][CohVcs],
    output logic [AxiDataBits-1:0] coh_rx_data [Ends],
    output logic [     CohVcs-1:0] coh_rx_valid[Ends],
    input  logic [     CohVcs-1:0] coh_rx_ready[Ends],

    // AXI4 handshakes, watched during reset
    output logic [4:0] axi_ready[Ends],  // sub AW, W, AR, then mgr B, R
    output logic [4:0] axi_valid[Ends],  // sub B, R, then mgr AW, W, AR

    // Quiesce
    output logic [NumStacks-1:0] quiesce_req[Ends],
    input  logic [NumStacks-1:0] quiesce_ack[Ends],

    // PHY
    output logic [ WordBits-1:0] phy_tx_data   [Ends][PhysLanes],
    output logic [PhysLanes-1:0] phy_tx_valid  [Ends],
    output logic [PhysLanes-1:0] phy_tx_lane_en[Ends],
    output logic                 phy_loopback  [Ends],
    input  logic [ WordBits-1:0] phy_rx_data   [Ends][PhysLanes],
    input  logic [PhysLanes-1:0] phy_rx_valid  [Ends],

    // Sideband
    output logic sb_tx[Ends],
    input  logic sb_rx[Ends]
);

  assign cfg_num_lanes = 8'(Cfg.NumLanes);
  assign cfg_num_spares = 8'(Cfg.NumSpares);
  assign cfg_rx_buf_depth = 16'(Cfg.RxBufDepth);

  for (genvar e = 0; e < Ends; e++) begin : g_end
    agd_axi_req_t axi_sub_req;
    agd_axi_rsp_t axi_sub_rsp;
    agd_axi_req_t axi_mgr_req;
    agd_axi_rsp_t axi_mgr_rsp;
    agd_coh_req_t coh_tx_req;
    agd_coh_rsp_t coh_tx_rsp;
    agd_coh_req_t coh_rx_req;
    agd_coh_rsp_t coh_rx_rsp;
    agd_str_req_t str_tx_req;
    agd_str_rsp_t str_tx_rsp;
    agd_str_req_t str_rx_req;
    agd_str_rsp_t str_rx_rsp;
    logic [PhysLanes-1:0][WordBits-1:0] tx_data;
    logic [PhysLanes-1:0][WordBits-1:0] rx_data;

    // PORT STRUCTS
    assign axi_sub_req = '0;
    assign axi_mgr_rsp = '0;
    assign axi_ready[e] = {
      axi_mgr_req.r_ready,
      axi_mgr_req.b_ready,
      axi_sub_rsp.ar_ready,
      axi_sub_rsp.w_ready,
      axi_sub_rsp.aw_ready
    };
    assign axi_valid[e] = {
      axi_mgr_req.ar_valid,
      axi_mgr_req.w_valid,
      axi_mgr_req.aw_valid,
      axi_sub_rsp.r_valid,
      axi_sub_rsp.b_valid
    };

    assign str_tx_req.tdata = str_tx_tdata[e];
    assign str_tx_req.tkeep = str_tx_tkeep[e];
    assign str_tx_req.tuser = str_tx_tuser[e];
    assign str_tx_req.tlast = str_tx_tlast[e];
    assign str_tx_req.tvalid = str_tx_tvalid[e];
    assign str_tx_tready[e] = str_tx_rsp.tready;

    assign str_rx_tdata[e] = str_rx_req.tdata;
    assign str_rx_tkeep[e] = str_rx_req.tkeep;
    assign str_rx_tuser[e] = str_rx_req.tuser;
    assign str_rx_tlast[e] = str_rx_req.tlast;
    assign str_rx_tvalid[e] = str_rx_req.tvalid;
    assign str_rx_rsp.tready = str_rx_tready[e];

    assign coh_tx_req.req = coh_tx_hdr[e][0];
    assign coh_tx_req.snp = coh_tx_hdr[e][1];
    assign coh_tx_req.rsp = coh_tx_hdr[e][2];
    assign coh_tx_req.data_hdr = coh_tx_hdr[e][3];
    assign coh_tx_req.data = coh_tx_data[e];
    assign coh_tx_req.req_valid = coh_tx_valid[e][0];
    assign coh_tx_req.snp_valid = coh_tx_valid[e][1];
    assign coh_tx_req.rsp_valid = coh_tx_valid[e][2];
    assign coh_tx_req.data_valid = coh_tx_valid[e][3];
    assign coh_tx_ready[e] = {
      coh_tx_rsp.data_ready, coh_tx_rsp.rsp_ready, coh_tx_rsp.snp_ready, coh_tx_rsp.req_ready
    };

    assign coh_rx_hdr[e][0] = coh_rx_req.req;
    assign coh_rx_hdr[e][1] = coh_rx_req.snp;
    assign coh_rx_hdr[e][2] = coh_rx_req.rsp;
    assign coh_rx_hdr[e][3] = coh_rx_req.data_hdr;
    assign coh_rx_data[e] = coh_rx_req.data;
    assign coh_rx_valid[e] = {
      coh_rx_req.data_valid, coh_rx_req.rsp_valid, coh_rx_req.snp_valid, coh_rx_req.req_valid
    };
    assign coh_rx_rsp.req_ready = coh_rx_ready[e][0];
    assign coh_rx_rsp.snp_ready = coh_rx_ready[e][1];
    assign coh_rx_rsp.rsp_ready = coh_rx_ready[e][2];
    assign coh_rx_rsp.data_ready = coh_rx_ready[e][3];

    // LANES
    for (genvar l = 0; l < PhysLanes; l++) begin : g_lane
      assign phy_tx_data[e][l] = tx_data[l];
      assign rx_data[l] = phy_rx_data[e][l];
    end

    agd_adapter #(
        .Cfg(Cfg)
    ) u_adapter (
        .clk           (clk),
        .rst_n         (rst_n[e]),
        .paddr         (paddr[e]),
        .psel          (psel[e]),
        .penable       (penable[e]),
        .pwrite        (pwrite[e]),
        .pwdata        (pwdata[e]),
        .pstrb         (pstrb[e]),
        .pprot         (3'b000),
        .pready        (pready[e]),
        .prdata        (prdata[e]),
        .pslverr       (pslverr[e]),
        .irq           (irq[e]),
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
        .quiesce_req   (quiesce_req[e]),
        .quiesce_ack   (quiesce_ack[e]),
        .phy_tx_data   (tx_data),
        .phy_tx_valid  (phy_tx_valid[e]),
        .phy_tx_lane_en(phy_tx_lane_en[e]),
        .phy_loopback  (phy_loopback[e]),
        .phy_rx_data   (rx_data),
        .phy_rx_valid  (phy_rx_valid[e]),
        .sb_tx         (sb_tx[e]),
        .sb_rx         (sb_rx[e]),
        .die_id        (DieIdBits'(e))
    );
  end

endmodule
