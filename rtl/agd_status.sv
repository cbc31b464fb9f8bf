// Control and status: register file, remote register access and the status and event collection.
module agd_status
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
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
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,
    output logic        irq,

    // CONTROL
    output agd_ctrl_t                 ctrl,
    output logic      [NumStacks-1:0] shadow_stack_enable,
    output logic                      commit,               // pulse

    // SIDEBAND CLIENT FOR REMOTE ACCESS
    input  logic        link_flush,
    input  logic        sb_failed,
    output logic        sb_tx_valid,
    input  logic        sb_tx_ready,
    output agd_sb_msg_t sb_tx_msg,
    input  logic        sb_tx_done,
    input  logic        sb_cancel,
    input  logic        sb_rx_valid,
    input  agd_sb_msg_t sb_rx_msg,

    // LINK STATUS
    input agd_link_state_e                 tx_state,
    input agd_link_state_e                 rx_state,
    input logic                            link_up,
    input logic            [          3:0] down_cause,
    input logic            [          1:0] down_start,
    input logic            [          3:0] down_start_cause,
    input agd_lane_map_t                   tx_map,
    input agd_lane_map_t                   rx_map,
    input logic            [PhysLanes-1:0] lane_failed,
    input logic            [PhysLanes-1:0] lane_marker_err,
    input logic            [PhysLanes-1:0] lane_prbs_err,
    input logic            [PhysLanes-1:0] lane_valid_drop,
    input logic                            retrain_start,
    input logic                            retrain_both,
    input logic            [          3:0] retrain_cause,

    // CONFIGURATION AND CREDIT STATUS
    input logic [   NumStacks-1:0]                 stack_enable,
    input logic                                    cfg_pending,
    input logic [CfgEpochBits-1:0]                 cfg_epoch,
    input logic [     SeqBits-1:0]                 switch_seq,
    input logic                                    drain_timeout,
    input logic [      NumVcs-1:0][CreditBits-1:0] credit_advertised,
    input logic [      NumVcs-1:0][CreditBits-1:0] credit_limit,
    input logic [      NumVcs-1:0]                 overrun,
    input logic [      NumVcs-1:0]                 disabled_drop,

    // REPLAY EVENTS
    input logic       crc_error,
    input logic       nak_sent,
    input logic       replay_started,
    input logic       duplicate,
    input logic       lost_flits,
    input logic [7:0] lost_count,
    input logic       ack_out_of_window
);

  agd_status_t status;
  agd_event_t events;

  // REMOTE REGISTER ACCESS
  logic remote_req_valid;
  logic remote_req_ready;
  logic remote_req_write;
  logic [15:0] remote_req_addr;
  logic [31:0] remote_req_wdata;
  logic remote_rsp_valid;
  logic [31:0] remote_rsp_rdata;
  logic remote_rsp_error;
  logic remote_timeout;
  logic far_req_valid;
  logic far_req_ready;
  logic far_req_write;
  logic [15:0] far_req_addr;
  logic [31:0] far_req_wdata;
  logic far_rsp_valid;
  logic [31:0] far_rsp_rdata;
  logic far_rsp_error;

  agd_remote #(
      .Cfg(Cfg)
  ) u_remote (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl),
      .link_flush   (link_flush),
      .sb_failed    (sb_failed),
      .req_valid    (remote_req_valid),
      .req_ready    (remote_req_ready),
      .req_write    (remote_req_write),
      .req_addr     (remote_req_addr),
      .req_wdata    (remote_req_wdata),
      .rsp_valid    (remote_rsp_valid),
      .rsp_rdata    (remote_rsp_rdata),
      .rsp_error    (remote_rsp_error),
      .timeout      (remote_timeout),
      .far_req_valid(far_req_valid),
      .far_req_ready(far_req_ready),
      .far_req_write(far_req_write),
      .far_req_addr (far_req_addr),
      .far_req_wdata(far_req_wdata),
      .far_rsp_valid(far_rsp_valid),
      .far_rsp_rdata(far_rsp_rdata),
      .far_rsp_error(far_rsp_error),
      .sb_tx_valid  (sb_tx_valid),
      .sb_tx_ready  (sb_tx_ready),
      .sb_tx_msg    (sb_tx_msg),
      .sb_tx_done   (sb_tx_done),
      .sb_cancel    (sb_cancel),
      .sb_rx_valid  (sb_rx_valid),
      .sb_rx_msg    (sb_rx_msg)
  );

  // STATUS AND EVENTS
  // Lanes newly marked failed become one-cycle events.
  logic [PhysLanes-1:0] lane_failed_q;
  logic [PhysLanes-1:0] lane_failed_new;
  logic [PhysLanes-1:0] lane_error;
  logic [PhysLanes-1:0] prbs_counted;

  assign lane_failed_new = lane_failed & ~lane_failed_q;

  // A receiver in RETRAIN already checks PRBS on its map lanes, but the far transmitter keeps
  // sending flits until the retrain request reaches it. Checker errors there are not PRBS
  // errors, so a map lane counts them only from TRAIN on.
  assign prbs_counted = rx_state == LinkRetrain ? ~rx_map.mask[PhysLanes-1:0] : '1;
  assign lane_error = lane_marker_err | (lane_prbs_err & prbs_counted) | lane_valid_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_failed_q <= '0;
    end else begin
      lane_failed_q <= lane_failed;
    end
  end

  always_comb begin
    status = '0;
    status.tx_state = tx_state;
    status.rx_state = rx_state;
    status.link_up = link_up;
    status.down_cause = down_cause;
    status.tx_map = tx_map;
    status.rx_map = rx_map;
    status.stack_enable = stack_enable;
    status.cfg_pending = cfg_pending;
    status.cfg_epoch = cfg_epoch;
    status.switch_seq = switch_seq;
    status.lane_failed = MaxPhysLanes'(lane_failed);
    status.credit_advertised = credit_advertised;
    status.credit_limit = credit_limit;

    events = '0;
    events.crc_error = crc_error;
    events.nak_sent = nak_sent;
    events.replay_started = replay_started;
    events.duplicate = duplicate;
    events.retrain = retrain_start;
    events.retrain_both = retrain_both;
    events.retrain_cause = retrain_cause;
    events.lost_flits = lost_flits;
    events.lost_count = lost_count;
    events.ack_out_of_window = ack_out_of_window;
    events.overrun = overrun;
    events.disabled_drop = disabled_drop;
    events.link_down = down_start;
    events.down_cause = down_start_cause;
    events.drain_timeout = drain_timeout;
    events.lane_failed = MaxPhysLanes'(lane_failed_new);
    events.remote_timeout = remote_timeout;
    events.lane_error = MaxPhysLanes'(lane_error);
  end

  // REGISTER FILE
  agd_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .paddr              (paddr),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pready             (pready),
      .prdata             (prdata),
      .pslverr            (pslverr),
      .irq                (irq),
      .remote_req_valid   (remote_req_valid),
      .remote_req_ready   (remote_req_ready),
      .remote_req_write   (remote_req_write),
      .remote_req_addr    (remote_req_addr),
      .remote_req_wdata   (remote_req_wdata),
      .remote_rsp_valid   (remote_rsp_valid),
      .remote_rsp_rdata   (remote_rsp_rdata),
      .remote_rsp_error   (remote_rsp_error),
      .far_req_valid      (far_req_valid),
      .far_req_ready      (far_req_ready),
      .far_req_write      (far_req_write),
      .far_req_addr       (far_req_addr),
      .far_req_wdata      (far_req_wdata),
      .far_rsp_valid      (far_rsp_valid),
      .far_rsp_rdata      (far_rsp_rdata),
      .far_rsp_error      (far_rsp_error),
      .ctrl               (ctrl),
      .shadow_stack_enable(shadow_stack_enable),
      .commit             (commit),
      .status             (status),
      .events             (events)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (retrain_both |-> retrain_start);
  assert property (!$isunknown(
      {
        crc_error,
        nak_sent,
        replay_started,
        duplicate,
        lost_flits,
        retrain_start,
        drain_timeout,
        down_start
      }
  ));
`endif

endmodule
