module agd_m66_miter
  import agd_pkg::*;
#(
    localparam int unsigned PhysLanes = agd_phys_lanes(AgdDefaultCfg)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic            [                 15:0] paddr,
    input logic                                    psel,
    input logic                                    penable,
    input logic                                    pwrite,
    input logic            [                 31:0] pwdata,
    input logic            [                  3:0] pstrb,
    input logic                                    link_flush,
    input logic                                    sb_failed,
    input logic                                    sb_tx_ready,
    input logic                                    sb_tx_done,
    input logic                                    sb_cancel,
    input logic                                    sb_rx_valid,
    input agd_sb_msg_t                             sb_rx_msg,
    input agd_link_state_e                         tx_state,
    input agd_link_state_e                         rx_state,
    input logic                                    link_up,
    input logic                                    link_down,
    input logic            [                  3:0] down_cause,
    input agd_lane_map_t                           tx_map,
    input agd_lane_map_t                           rx_map,
    input logic            [        PhysLanes-1:0] lane_failed,
    input logic            [        PhysLanes-1:0] lane_marker_err,
    input logic            [        PhysLanes-1:0] lane_prbs_err,
    input logic            [        PhysLanes-1:0] lane_valid_drop,
    input logic                                    retrain_start,
    input logic                                    retrain_both,
    input logic            [                  3:0] retrain_cause,
    input logic            [        NumStacks-1:0] stack_enable,
    input logic                                    cfg_pending,
    input logic            [     CfgEpochBits-1:0] cfg_epoch,
    input logic            [          SeqBits-1:0] switch_seq,
    input logic                                    drain_timeout,
    input logic            [NumVcs-1:0][CreditBits-1:0] credit_advertised,
    input logic            [NumVcs-1:0][CreditBits-1:0] credit_limit,
    input logic            [           NumVcs-1:0] overrun,
    input logic            [           NumVcs-1:0] disabled_drop,
    input logic                                    crc_error,
    input logic                                    nak_sent,
    input logic                                    replay_started,
    input logic                                    duplicate,
    input logic                                    lost_flits,
    input logic            [                  7:0] lost_count,
    input logic                                    ack_out_of_window
);
  logic first_q = 1'b1;
  logic settled_q = 1'b0;  // a clock edge has passed since the reset was released

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    settled_q <= rst_n;
  end

  agd_status_gold u_gold (
      .*,
      .pready(),
      .prdata(),
      .pslverr(),
      .irq(),
      .ctrl(),
      .shadow_stack_enable(),
      .commit(),
      .sb_tx_valid(),
      .sb_tx_msg()
  );

  agd_status_gate u_gate (
      .*,
      .pready(),
      .prdata(),
      .pslverr(),
      .irq(),
      .ctrl(),
      .shadow_stack_enable(),
      .commit(),
      .sb_tx_valid(),
      .sb_tx_msg()
  );

  // The link manager resets its states to RESET on the same reset, so link_down is low during
  // the reset and in the first cycle after it. The link_down event is the only reader of
  // link_down_q, and the register file and the remote block are cut, so their outputs differ
  // freely between the copies and only the event is compared.
  always_comb begin
    if (first_q) assume (!rst_n);
    if (!rst_n || !settled_q) assume (!link_down);
    assert (u_gold.events.link_down == u_gate.events.link_down);
    if (rst_n && settled_q) assert (u_gold.link_down_q == u_gate.link_down_q);
  end
endmodule
