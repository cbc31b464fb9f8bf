// One end of the gate-level link: the small adapter netlist with flat stream and coherence ports.
// Yosys flattens this module to plain Verilog, so the Icarus testbench needs no package.
// APB and AXI4 are held idle.
module agd_gate_end
  import agd_pkg::*;
#(
    localparam agd_cfg_t Cfg = AgdSmallCfg,
    localparam int unsigned PhysLanes = agd_phys_lanes(Cfg),
    localparam int unsigned CohVcs = 4,
    localparam int unsigned KeepBits = AxiDataBits / 8
) (
    input logic clk,
    input logic rst_n,
    input logic [DieIdBits-1:0] die_id,
    output logic [7:0] phys_lanes,  // checked against the testbench

    // Stream in
    input  logic [   AxiDataBits-1:0] str_tx_tdata,
    input  logic [      KeepBits-1:0] str_tx_tkeep,
    input  logic                      str_tx_tlast,
    input  logic [StreamUserBits-1:0] str_tx_tuser,
    input  logic                      str_tx_tvalid,
    output logic                      str_tx_tready,

    // Stream out
    output logic [   AxiDataBits-1:0] str_rx_tdata,
    output logic [      KeepBits-1:0] str_rx_tkeep,
    output logic                      str_rx_tlast,
    output logic [StreamUserBits-1:0] str_rx_tuser,
    output logic                      str_rx_tvalid,
    input  logic                      str_rx_tready,

    // Coherence, VC order request, snoop, response, data
    input  logic [CohVcs*CohHdrBits-1:0] coh_tx_hdr,
    input  logic [      AxiDataBits-1:0] coh_tx_data,
    input  logic [           CohVcs-1:0] coh_tx_valid,
    output logic [           CohVcs-1:0] coh_tx_ready,
    output logic [CohVcs*CohHdrBits-1:0] coh_rx_hdr,
    output logic [      AxiDataBits-1:0] coh_rx_data,
    output logic [           CohVcs-1:0] coh_rx_valid,
    input  logic [           CohVcs-1:0] coh_rx_ready,

    // Quiesce
    output logic [NumStacks-1:0] quiesce_req,
    input  logic [NumStacks-1:0] quiesce_ack,

    // PHY and sideband
    output logic [PhysLanes*WordBits-1:0] phy_tx_data,
    output logic [         PhysLanes-1:0] phy_tx_valid,
    output logic [         PhysLanes-1:0] phy_tx_lane_en,
    output logic                          phy_loopback,
    input  logic [PhysLanes*WordBits-1:0] phy_rx_data,
    input  logic [         PhysLanes-1:0] phy_rx_valid,
    output logic                          sb_tx,
    input  logic                          sb_rx
);

  agd_axi_req_t axi_mgr_req;
  agd_axi_rsp_t axi_sub_rsp;
  agd_coh_req_t coh_tx_req;
  agd_coh_rsp_t coh_tx_rsp;
  agd_coh_req_t coh_rx_req;
  agd_coh_rsp_t coh_rx_rsp;
  agd_str_req_t str_tx_req;
  agd_str_rsp_t str_tx_rsp;
  agd_str_req_t str_rx_req;
  agd_str_rsp_t str_rx_rsp;

  assign phys_lanes = 8'(PhysLanes);

  // STREAM
  assign str_tx_req.tdata = str_tx_tdata;
  assign str_tx_req.tkeep = str_tx_tkeep;
  assign str_tx_req.tlast = str_tx_tlast;
  assign str_tx_req.tuser = str_tx_tuser;
  assign str_tx_req.tvalid = str_tx_tvalid;
  assign str_tx_tready = str_tx_rsp.tready;

  assign str_rx_tdata = str_rx_req.tdata;
  assign str_rx_tkeep = str_rx_req.tkeep;
  assign str_rx_tlast = str_rx_req.tlast;
  assign str_rx_tuser = str_rx_req.tuser;
  assign str_rx_tvalid = str_rx_req.tvalid;
  assign str_rx_rsp.tready = str_rx_tready;

  // COHERENCE
  assign coh_tx_req.req = coh_tx_hdr[0*CohHdrBits+:CohHdrBits];
  assign coh_tx_req.snp = coh_tx_hdr[1*CohHdrBits+:CohHdrBits];
  assign coh_tx_req.rsp = coh_tx_hdr[2*CohHdrBits+:CohHdrBits];
  assign coh_tx_req.data_hdr = coh_tx_hdr[3*CohHdrBits+:CohHdrBits];
  assign coh_tx_req.data = coh_tx_data;
  assign coh_tx_req.req_valid = coh_tx_valid[0];
  assign coh_tx_req.snp_valid = coh_tx_valid[1];
  assign coh_tx_req.rsp_valid = coh_tx_valid[2];
  assign coh_tx_req.data_valid = coh_tx_valid[3];
  assign coh_tx_ready = {
    coh_tx_rsp.data_ready, coh_tx_rsp.rsp_ready, coh_tx_rsp.snp_ready, coh_tx_rsp.req_ready
  };

  assign coh_rx_hdr = {coh_rx_req.data_hdr, coh_rx_req.rsp, coh_rx_req.snp, coh_rx_req.req};
  assign coh_rx_data = coh_rx_req.data;
  assign coh_rx_valid = {
    coh_rx_req.data_valid, coh_rx_req.rsp_valid, coh_rx_req.snp_valid, coh_rx_req.req_valid
  };
  assign coh_rx_rsp.req_ready = coh_rx_ready[0];
  assign coh_rx_rsp.snp_ready = coh_rx_ready[1];
  assign coh_rx_rsp.rsp_ready = coh_rx_ready[2];
  assign coh_rx_rsp.data_ready = coh_rx_ready[3];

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
      .pready        (),
      .prdata        (),
      .pslverr       (),
      .irq           (),
      .axi_sub_req   ('0),
      .axi_sub_rsp   (axi_sub_rsp),
      .axi_mgr_req   (axi_mgr_req),
      .axi_mgr_rsp   ('0),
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
