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

    // AXI4 handshakes, also watched during reset
    input  logic [4:0] axi_valid_in[Ends],  // sub AW, W, AR, then mgr B, R
    output logic [4:0] axi_ready   [Ends],  // sub AW, W, AR, then mgr B, R
    output logic [4:0] axi_valid   [Ends],  // sub B, R, then mgr AW, W, AR
    input  logic [4:0] axi_ready_in[Ends],  // sub B, R, then mgr AW, W, AR

    // AXI4 subordinate in, address channels AW then AR
    input logic [  AxiIdBits-1:0] axi_sub_ax_id    [Ends][2],
    input logic [AxiAddrBits-1:0] axi_sub_ax_addr  [Ends][2],
    input logic [            7:0] axi_sub_ax_len   [Ends][2],
    input logic [            2:0] axi_sub_ax_size  [Ends][2],
    input logic [            1:0] axi_sub_ax_burst [Ends][2],
    input logic                   axi_sub_ax_lock  [Ends][2],
    input logic [            3:0] axi_sub_ax_cache [Ends][2],
    input logic [            2:0] axi_sub_ax_prot  [Ends][2],
    input logic [            3:0] axi_sub_ax_qos   [Ends][2],
    input logic [            3:0] axi_sub_ax_region[Ends][2],
    input logic [AxiUserBits-1:0] axi_sub_ax_user  [Ends][2],

    input logic [  AxiDataBits-1:0] axi_sub_w_data[Ends],
    input logic [AxiDataBits/8-1:0] axi_sub_w_strb[Ends],
    input logic                     axi_sub_w_last[Ends],

    // AXI4 subordinate out
    output logic [  AxiIdBits-1:0] axi_sub_b_id  [Ends],
    output logic [            1:0] axi_sub_b_resp[Ends],
    output logic [  AxiIdBits-1:0] axi_sub_r_id  [Ends],
    output logic [AxiDataBits-1:0] axi_sub_r_data[Ends],
    output logic [            1:0] axi_sub_r_resp[Ends],
    output logic                   axi_sub_r_last[Ends],

    // AXI4 manager out, address channels AW then AR
    output logic [  AxiIdBits-1:0] axi_mgr_ax_id    [Ends][2],
    output logic [AxiAddrBits-1:0] axi_mgr_ax_addr  [Ends][2],
    output logic [            7:0] axi_mgr_ax_len   [Ends][2],
    output logic [            2:0] axi_mgr_ax_size  [Ends][2],
    output logic [            1:0] axi_mgr_ax_burst [Ends][2],
    output logic                   axi_mgr_ax_lock  [Ends][2],
    output logic [            3:0] axi_mgr_ax_cache [Ends][2],
    output logic [            2:0] axi_mgr_ax_prot  [Ends][2],
    output logic [            3:0] axi_mgr_ax_qos   [Ends][2],
    output logic [            3:0] axi_mgr_ax_region[Ends][2],
    output logic [AxiUserBits-1:0] axi_mgr_ax_user  [Ends][2],

    output logic [  AxiDataBits-1:0] axi_mgr_w_data[Ends],
    output logic [AxiDataBits/8-1:0] axi_mgr_w_strb[Ends],
    output logic                     axi_mgr_w_last[Ends],

    // AXI4 manager in
    input logic [  AxiIdBits-1:0] axi_mgr_b_id  [Ends],
    input logic [            1:0] axi_mgr_b_resp[Ends],
    input logic [  AxiIdBits-1:0] axi_mgr_r_id  [Ends],
    input logic [AxiDataBits-1:0] axi_mgr_r_data[Ends],
    input logic [            1:0] axi_mgr_r_resp[Ends],
    input logic                   axi_mgr_r_last[Ends],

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

    // AXI4 STRUCTS
    agd_axi_ax_t sub_ax[2];
    agd_axi_ax_t mgr_ax[2];

    for (genvar c = 0; c < 2; c++) begin : g_ax
      assign sub_ax[c].id = axi_sub_ax_id[e][c];
      assign sub_ax[c].addr = axi_sub_ax_addr[e][c];
      assign sub_ax[c].len = axi_sub_ax_len[e][c];
      assign sub_ax[c].size = axi_sub_ax_size[e][c];
      assign sub_ax[c].burst = axi_sub_ax_burst[e][c];
      assign sub_ax[c].lock = axi_sub_ax_lock[e][c];
      assign sub_ax[c].cache = axi_sub_ax_cache[e][c];
      assign sub_ax[c].prot = axi_sub_ax_prot[e][c];
      assign sub_ax[c].qos = axi_sub_ax_qos[e][c];
      assign sub_ax[c].region = axi_sub_ax_region[e][c];
      assign sub_ax[c].user = axi_sub_ax_user[e][c];

      assign axi_mgr_ax_id[e][c] = mgr_ax[c].id;
      assign axi_mgr_ax_addr[e][c] = mgr_ax[c].addr;
      assign axi_mgr_ax_len[e][c] = mgr_ax[c].len;
      assign axi_mgr_ax_size[e][c] = mgr_ax[c].size;
      assign axi_mgr_ax_burst[e][c] = mgr_ax[c].burst;
      assign axi_mgr_ax_lock[e][c] = mgr_ax[c].lock;
      assign axi_mgr_ax_cache[e][c] = mgr_ax[c].cache;
      assign axi_mgr_ax_prot[e][c] = mgr_ax[c].prot;
      assign axi_mgr_ax_qos[e][c] = mgr_ax[c].qos;
      assign axi_mgr_ax_region[e][c] = mgr_ax[c].region;
      assign axi_mgr_ax_user[e][c] = mgr_ax[c].user;
    end

    assign axi_sub_req.aw = sub_ax[0];
    assign axi_sub_req.aw_valid = axi_valid_in[e][0];
    assign axi_sub_req.w.data = axi_sub_w_data[e];
    assign axi_sub_req.w.strb = axi_sub_w_strb[e];
    assign axi_sub_req.w.last = axi_sub_w_last[e];
    assign axi_sub_req.w_valid = axi_valid_in[e][1];
    assign axi_sub_req.ar = sub_ax[1];
    assign axi_sub_req.ar_valid = axi_valid_in[e][2];
    assign axi_sub_req.b_ready = axi_ready_in[e][0];
    assign axi_sub_req.r_ready = axi_ready_in[e][1];

    assign axi_sub_b_id[e] = axi_sub_rsp.b.id;
    assign axi_sub_b_resp[e] = axi_sub_rsp.b.resp;
    assign axi_sub_r_id[e] = axi_sub_rsp.r.id;
    assign axi_sub_r_data[e] = axi_sub_rsp.r.data;
    assign axi_sub_r_resp[e] = axi_sub_rsp.r.resp;
    assign axi_sub_r_last[e] = axi_sub_rsp.r.last;

    assign mgr_ax[0] = axi_mgr_req.aw;
    assign mgr_ax[1] = axi_mgr_req.ar;
    assign axi_mgr_w_data[e] = axi_mgr_req.w.data;
    assign axi_mgr_w_strb[e] = axi_mgr_req.w.strb;
    assign axi_mgr_w_last[e] = axi_mgr_req.w.last;

    assign axi_mgr_rsp.aw_ready = axi_ready_in[e][2];
    assign axi_mgr_rsp.w_ready = axi_ready_in[e][3];
    assign axi_mgr_rsp.ar_ready = axi_ready_in[e][4];
    assign axi_mgr_rsp.b.id = axi_mgr_b_id[e];
    assign axi_mgr_rsp.b.resp = axi_mgr_b_resp[e];
    assign axi_mgr_rsp.b_valid = axi_valid_in[e][3];
    assign axi_mgr_rsp.r.id = axi_mgr_r_id[e];
    assign axi_mgr_rsp.r.data = axi_mgr_r_data[e];
    assign axi_mgr_rsp.r.resp = axi_mgr_r_resp[e];
    assign axi_mgr_rsp.r.last = axi_mgr_r_last[e];
    assign axi_mgr_rsp.r_valid = axi_valid_in[e][4];

    // PORT STRUCTS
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
