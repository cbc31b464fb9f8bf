// Two ends, each a sideband controller with the reconfiguration and remote access clients.
module agd_reconfig_tb
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [ 1:0][DieIdBits-1:0] die_id,
    input logic [15:0]                sb_timeout,
    input logic [ 3:0]                sb_retry_max,
    input logic [ 1:0]                wire_cut,
    input logic [ 1:0][         23:0] drain_limit,

    // Link manager client, cancel and link state
    input  logic        [1:0] link_req_valid,
    output logic        [1:0] link_req_ready,
    input  agd_sb_msg_t [1:0] link_req_msg,
    output logic        [1:0] link_req_done,
    input  logic        [1:0] cancel,
    input  logic        [1:0] link_flush,
    input  logic        [1:0] link_up,
    input  logic        [1:0] tx_active,
    output logic        [1:0] sb_failed,

    // Reconfiguration
    input  logic [1:0][   NumStacks-1:0] shadow_stack_enable,
    input  logic [1:0]                   commit,
    output logic [1:0][   NumStacks-1:0] tx_stack_enable,
    output logic [1:0][   NumStacks-1:0] rx_stack_enable,
    output logic [1:0]                   cfg_pending,
    output logic [1:0][CfgEpochBits-1:0] cfg_epoch_status,
    output logic [1:0][     SeqBits-1:0] switch_seq,
    output logic [1:0]                   drain_timeout,
    output logic [1:0][CfgEpochBits-1:0] tx_cfg_epoch,
    output logic [1:0]                   seq_empty_req,
    input  logic [1:0]                   seq_empty_ack,
    input  logic [1:0]                   tx_new_valid,
    input  logic [1:0][     SeqBits-1:0] tx_new_seq,
    input  logic [1:0][CfgEpochBits-1:0] tx_new_epoch,
    input  logic [1:0][     SeqBits-1:0] tx_oldest_seq,
    input  logic [1:0][     SeqBits-1:0] tx_unacked,
    input  logic [1:0]                   rx_accept,
    input  logic [1:0][     SeqBits-1:0] rx_accept_seq,
    input  logic [1:0][CfgEpochBits-1:0] rx_accept_epoch,
    output logic [1:0][   NumStacks-1:0] quiesce,
    input  logic [1:0][   NumStacks-1:0] quiesced,
    input  logic [1:0][      NumVcs-1:0] queue_empty,
    input  logic [1:0][      NumVcs-1:0] credit_returned,
    input  logic [1:0]                   axi_idle,

    // Remote access
    input  logic [1:0]       req_valid,
    output logic [1:0]       req_ready,
    input  logic [1:0]       req_write,
    input  logic [1:0][15:0] req_addr,
    input  logic [1:0][31:0] req_wdata,
    output logic [1:0]       rsp_valid,
    output logic [1:0][31:0] rsp_rdata,
    output logic [1:0]       rsp_error,
    output logic [1:0]       remote_timeout,
    output logic [1:0]       far_req_valid,
    input  logic [1:0]       far_req_ready,
    output logic [1:0]       far_req_write,
    output logic [1:0][15:0] far_req_addr,
    output logic [1:0][31:0] far_req_wdata,
    input  logic [1:0]       far_rsp_valid,
    input  logic [1:0][31:0] far_rsp_rdata,
    input  logic [1:0]       far_rsp_error,

    // Observed sideband traffic
    output logic        [1:0] sb_rx_valid,
    output agd_sb_msg_t [1:0] sb_rx_msg,
    output logic        [1:0] cfg_offer
);

  agd_ctrl_t ctrl;

  always_comb begin
    ctrl = agd_ctrl_default(Cfg);
    ctrl.sb_timeout = sb_timeout;
    ctrl.sb_retry_max = sb_retry_max;
  end

  logic [1:0] sb_tx;

  for (genvar e = 0; e < 2; e++) begin : g_end
    logic        [SbClients-1:0] client_valid;
    logic        [SbClients-1:0] client_ready;
    agd_sb_msg_t [SbClients-1:0] client_msg;
    logic        [SbClients-1:0] client_done;

    assign client_valid[SbClientLink] = link_req_valid[e];
    assign client_msg[SbClientLink] = link_req_msg[e];
    assign link_req_ready[e] = client_ready[SbClientLink];
    assign link_req_done[e] = client_done[SbClientLink];
    assign cfg_offer[e] = client_valid[SbClientConfig];

    agd_sideband #(
        .Cfg(Cfg)
    ) u_sideband (
        .clk      (clk),
        .rst_n    (rst_n),
        .ctrl     (ctrl),
        .sb_tx    (sb_tx[e]),
        .sb_rx    (sb_tx[1-e] | wire_cut[1-e]),
        .req_valid(client_valid),
        .req_ready(client_ready),
        .req_msg  (client_msg),
        .req_done (client_done),
        .cancel   (cancel[e]),
        .rx_valid (sb_rx_valid[e]),
        .rx_msg   (sb_rx_msg[e]),
        .failed   (sb_failed[e])
    );

    agd_reconfig #(
        .Cfg(Cfg)
    ) u_reconfig (
        .clk                (clk),
        .rst_n              (rst_n),
        .die_id             (die_id[e]),
        .link_flush         (link_flush[e]),
        .link_up            (link_up[e]),
        .tx_active          (tx_active[e]),
        .shadow_stack_enable(shadow_stack_enable[e]),
        .commit             (commit[e]),
        .tx_stack_enable    (tx_stack_enable[e]),
        .rx_stack_enable    (rx_stack_enable[e]),
        .cfg_pending        (cfg_pending[e]),
        .cfg_epoch_status   (cfg_epoch_status[e]),
        .switch_seq         (switch_seq[e]),
        .drain_timeout      (drain_timeout[e]),
        .drain_limit        (drain_limit[e]),
        .sb_tx_valid        (client_valid[SbClientConfig]),
        .sb_tx_ready        (client_ready[SbClientConfig]),
        .sb_tx_msg          (client_msg[SbClientConfig]),
        .sb_tx_done         (client_done[SbClientConfig]),
        .sb_cancel          (cancel[e]),
        .sb_rx_valid        (sb_rx_valid[e]),
        .sb_rx_msg          (sb_rx_msg[e]),
        .tx_cfg_epoch       (tx_cfg_epoch[e]),
        .seq_empty_req      (seq_empty_req[e]),
        .seq_empty_ack      (seq_empty_ack[e]),
        .tx_new_valid       (tx_new_valid[e]),
        .tx_new_seq         (tx_new_seq[e]),
        .tx_new_epoch       (tx_new_epoch[e]),
        .tx_oldest_seq      (tx_oldest_seq[e]),
        .tx_unacked         (tx_unacked[e]),
        .rx_accept          (rx_accept[e]),
        .rx_accept_seq      (rx_accept_seq[e]),
        .rx_accept_epoch    (rx_accept_epoch[e]),
        .quiesce            (quiesce[e]),
        .quiesced           (quiesced[e]),
        .queue_empty        (queue_empty[e]),
        .credit_returned    (credit_returned[e]),
        .axi_idle           (axi_idle[e])
    );

    agd_remote #(
        .Cfg(Cfg)
    ) u_remote (
        .clk          (clk),
        .rst_n        (rst_n),
        .ctrl         (ctrl),
        .link_flush   (link_flush[e]),
        .sb_failed    (sb_failed[e]),
        .req_valid    (req_valid[e]),
        .req_ready    (req_ready[e]),
        .req_write    (req_write[e]),
        .req_addr     (req_addr[e]),
        .req_wdata    (req_wdata[e]),
        .rsp_valid    (rsp_valid[e]),
        .rsp_rdata    (rsp_rdata[e]),
        .rsp_error    (rsp_error[e]),
        .timeout      (remote_timeout[e]),
        .far_req_valid(far_req_valid[e]),
        .far_req_ready(far_req_ready[e]),
        .far_req_write(far_req_write[e]),
        .far_req_addr (far_req_addr[e]),
        .far_req_wdata(far_req_wdata[e]),
        .far_rsp_valid(far_rsp_valid[e]),
        .far_rsp_rdata(far_rsp_rdata[e]),
        .far_rsp_error(far_rsp_error[e]),
        .sb_tx_valid  (client_valid[SbClientRegs]),
        .sb_tx_ready  (client_ready[SbClientRegs]),
        .sb_tx_msg    (client_msg[SbClientRegs]),
        .sb_tx_done   (client_done[SbClientRegs]),
        .sb_cancel    (cancel[e]),
        .sb_rx_valid  (sb_rx_valid[e]),
        .sb_rx_msg    (sb_rx_msg[e])
    );
  end

endmodule
