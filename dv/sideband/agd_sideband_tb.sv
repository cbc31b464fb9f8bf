// Two sideband controllers with their wires brought out to the C++ channel model.
module agd_sideband_tb
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg
) (
    input logic        clk_a,
    input logic        clk_b,
    input logic        rst_a_n,
    input logic        rst_b_n,
    input logic [15:0] sb_timeout,
    input logic [ 3:0] sb_retry_max,

    input  logic        [SbClients-1:0] a_req_valid,
    output logic        [SbClients-1:0] a_req_ready,
    input  agd_sb_msg_t [SbClients-1:0] a_req_msg,
    output logic        [SbClients-1:0] a_req_done,
    input  logic                        a_cancel,
    output logic                        a_rx_valid,
    output agd_sb_msg_t                 a_rx_msg,
    output logic                        a_failed,
    output logic                        a_sb_tx,
    input  logic                        a_sb_rx,

    input  logic        [SbClients-1:0] b_req_valid,
    output logic        [SbClients-1:0] b_req_ready,
    input  agd_sb_msg_t [SbClients-1:0] b_req_msg,
    output logic        [SbClients-1:0] b_req_done,
    input  logic                        b_cancel,
    output logic                        b_rx_valid,
    output agd_sb_msg_t                 b_rx_msg,
    output logic                        b_failed,
    output logic                        b_sb_tx,
    input  logic                        b_sb_rx
);

  agd_ctrl_t ctrl;

  always_comb begin
    ctrl = agd_ctrl_default(Cfg);
    ctrl.sb_timeout = sb_timeout;
    ctrl.sb_retry_max = sb_retry_max;
  end

  agd_sideband #(
      .Cfg(Cfg)
  ) u_a (
      .clk      (clk_a),
      .rst_n    (rst_a_n),
      .ctrl     (ctrl),
      .sb_tx    (a_sb_tx),
      .sb_rx    (a_sb_rx),
      .req_valid(a_req_valid),
      .req_ready(a_req_ready),
      .req_msg  (a_req_msg),
      .req_done (a_req_done),
      .cancel   (a_cancel),
      .rx_valid (a_rx_valid),
      .rx_msg   (a_rx_msg),
      .failed   (a_failed)
  );

  agd_sideband #(
      .Cfg(Cfg)
  ) u_b (
      .clk      (clk_b),
      .rst_n    (rst_b_n),
      .ctrl     (ctrl),
      .sb_tx    (b_sb_tx),
      .sb_rx    (b_sb_rx),
      .req_valid(b_req_valid),
      .req_ready(b_req_ready),
      .req_msg  (b_req_msg),
      .req_done (b_req_done),
      .cancel   (b_cancel),
      .rx_valid (b_rx_valid),
      .rx_msg   (b_rx_msg),
      .failed   (b_failed)
  );

endmodule
