// Register file with its status, event and control structs flattened for the C++ bench.
module agd_regs_tb
  import agd_pkg::*;
#(
    parameter bit Small = 1'b0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [            15:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [            31:0] pwdata,
    input  logic [             3:0] pstrb,
    output logic                    pready,
    output logic [            31:0] prdata,
    output logic                    pslverr,
    output logic                    irq,
    output logic                    remote_req_valid,
    input  logic                    remote_req_ready,
    output logic                    remote_req_write,
    output logic [            15:0] remote_req_addr,
    output logic [            31:0] remote_req_wdata,
    input  logic                    remote_rsp_valid,
    input  logic [            31:0] remote_rsp_rdata,
    input  logic                    remote_rsp_error,
    input  logic                    far_req_valid,
    output logic                    far_req_ready,
    input  logic                    far_req_write,
    input  logic [            15:0] far_req_addr,
    input  logic [            31:0] far_req_wdata,
    output logic                    far_rsp_valid,
    output logic [            31:0] far_rsp_rdata,
    output logic                    far_rsp_error,
    // controls
    output logic [            15:0] replay_timeout,
    output logic [             3:0] replay_escalate,
    output logic [             3:0] crc_fail_retrain,
    output logic [            15:0] prbs_test_clocks,
    output logic [            15:0] lane_err_threshold,
    output logic [            31:0] wrr_weight,
    output logic [             3:0] fast_cap,
    output logic [            15:0] sb_timeout,
    output logic [             3:0] sb_retry_max,
    output logic [             1:0] max_width,
    output logic [MaxPhysLanes-1:0] lane_disable,
    output logic                    sw_retrain,
    output logic                    poison,
    output logic                    clear_failed,
    output logic                    loopback,
    output logic [   NumStacks-1:0] shadow_stack_enable,
    output logic                    commit,
    // status
    input  logic [             2:0] tx_state,
    input  logic [             2:0] rx_state,
    input  logic                    link_up,
    input  logic [             3:0] down_cause,
    input  logic [MaxPhysLanes-1:0] tx_mask,
    input  logic [             1:0] tx_width,
    input  logic [             3:0] tx_epoch,
    input  logic [MaxPhysLanes-1:0] rx_mask,
    input  logic [             1:0] rx_width,
    input  logic [             3:0] rx_epoch,
    input  logic [   NumStacks-1:0] stack_enable,
    input  logic                    cfg_pending,
    input  logic [             1:0] cfg_epoch,
    input  logic [             9:0] switch_seq,
    input  logic [MaxPhysLanes-1:0] lane_failed,
    input  logic [   NumVcs*12-1:0] credit_advertised,
    input  logic [   NumVcs*12-1:0] credit_limit,
    // events
    input  logic                    crc_error,
    input  logic                    nak_sent,
    input  logic                    replay_started,
    input  logic                    duplicate,
    input  logic                    retrain,
    input  logic                    retrain_both,
    input  logic                    lost_flits,
    input  logic [             7:0] lost_count,
    input  logic                    ack_out_of_window,
    input  logic [      NumVcs-1:0] overrun,
    input  logic [      NumVcs-1:0] disabled_drop,
    input  logic [             1:0] link_down,
    input  logic [             3:0] link_down_cause,
    input  logic                    drain_timeout,
    input  logic [MaxPhysLanes-1:0] lane_failed_event,
    input  logic                    remote_timeout,
    input  logic [MaxPhysLanes-1:0] lane_error
);

  localparam agd_cfg_t Cfg = Small ? AgdSmallCfg : AgdDefaultCfg;

  agd_ctrl_t   ctrl;
  agd_status_t status;
  agd_event_t  events;

  always_comb begin
    status = '0;
    status.tx_state = agd_link_state_e'(tx_state);
    status.rx_state = agd_link_state_e'(rx_state);
    status.link_up = link_up;
    status.down_cause = down_cause;
    status.tx_map.mask = tx_mask;
    status.tx_map.width = agd_width_e'(tx_width);
    status.tx_map.epoch = tx_epoch;
    status.rx_map.mask = rx_mask;
    status.rx_map.width = agd_width_e'(rx_width);
    status.rx_map.epoch = rx_epoch;
    status.stack_enable = stack_enable;
    status.cfg_pending = cfg_pending;
    status.cfg_epoch = cfg_epoch;
    status.switch_seq = switch_seq;
    status.lane_failed = lane_failed;
    status.credit_advertised = credit_advertised;
    status.credit_limit = credit_limit;
  end

  always_comb begin
    events = '0;
    events.crc_error = crc_error;
    events.nak_sent = nak_sent;
    events.replay_started = replay_started;
    events.duplicate = duplicate;
    events.retrain = retrain;
    events.retrain_both = retrain_both;
    events.lost_flits = lost_flits;
    events.lost_count = lost_count;
    events.ack_out_of_window = ack_out_of_window;
    events.overrun = overrun;
    events.disabled_drop = disabled_drop;
    events.link_down = link_down;
    events.down_cause = link_down_cause;
    events.drain_timeout = drain_timeout;
    events.lane_failed = lane_failed_event;
    events.remote_timeout = remote_timeout;
    events.lane_error = lane_error;
  end

  assign replay_timeout     = ctrl.replay_timeout;
  assign replay_escalate    = ctrl.replay_escalate;
  assign crc_fail_retrain   = ctrl.crc_fail_retrain;
  assign prbs_test_clocks   = ctrl.prbs_test_clocks;
  assign lane_err_threshold = ctrl.lane_err_threshold;
  assign wrr_weight         = ctrl.wrr_weight;
  assign fast_cap           = ctrl.fast_cap;
  assign sb_timeout         = ctrl.sb_timeout;
  assign sb_retry_max       = ctrl.sb_retry_max;
  assign max_width          = ctrl.max_width;
  assign lane_disable       = ctrl.lane_disable;
  assign sw_retrain         = ctrl.sw_retrain;
  assign poison             = ctrl.poison;
  assign clear_failed       = ctrl.clear_failed;
  assign loopback           = ctrl.loopback;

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

endmodule
