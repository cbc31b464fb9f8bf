module agd_m65_miter
  import agd_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input agd_ctrl_t   ctrl,
    input logic        link_flush,
    input logic        sb_failed,
    input logic        req_valid,
    input logic        req_write,
    input logic [15:0] req_addr,
    input logic [31:0] req_wdata,
    input logic        far_req_ready,
    input logic        far_rsp_valid,
    input logic [31:0] far_rsp_rdata,
    input logic        far_rsp_error,
    input logic        sb_tx_ready,
    input logic        sb_tx_done,
    input logic        sb_cancel,
    input logic        sb_rx_valid,
    input agd_sb_msg_t sb_rx_msg
);
  typedef struct packed {
    logic        req_ready;
    logic        rsp_valid;
    logic [31:0] rsp_rdata;
    logic        rsp_error;
    logic        timeout;
    logic        far_req_valid;
    logic        far_req_write;
    logic [15:0] far_req_addr;
    logic [31:0] far_req_wdata;
    logic        sb_tx_valid;
  } outputs_t;

  outputs_t gold, gate;
  agd_sb_msg_t msg_gold, msg_gate;

  // Fields of a message that the specification assigns: a register response has data, the error
  // flag and the access number, and every receiver drops its other payload bits.
  function automatic agd_sb_msg_t assigned(agd_sb_msg_t msg);
    if (msg.msg_type == SbRegResp) begin
      msg.payload[47:33] = '0;
      msg.payload[55:52] = '0;
    end
    return msg;
  endfunction

  agd_remote_gold u_gold (
      .clk, .rst_n, .ctrl, .link_flush, .sb_failed, .req_valid, .req_write, .req_addr,
      .req_wdata, .far_req_ready, .far_rsp_valid, .far_rsp_rdata, .far_rsp_error, .sb_tx_ready,
      .sb_tx_done, .sb_cancel, .sb_rx_valid, .sb_rx_msg,
      .req_ready(gold.req_ready), .rsp_valid(gold.rsp_valid), .rsp_rdata(gold.rsp_rdata),
      .rsp_error(gold.rsp_error), .timeout(gold.timeout), .far_req_valid(gold.far_req_valid),
      .far_req_write(gold.far_req_write), .far_req_addr(gold.far_req_addr),
      .far_req_wdata(gold.far_req_wdata), .sb_tx_valid(gold.sb_tx_valid), .sb_tx_msg(msg_gold)
  );

  agd_remote_gate u_gate (
      .clk, .rst_n, .ctrl, .link_flush, .sb_failed, .req_valid, .req_write, .req_addr,
      .req_wdata, .far_req_ready, .far_rsp_valid, .far_rsp_rdata, .far_rsp_error, .sb_tx_ready,
      .sb_tx_done, .sb_cancel, .sb_rx_valid, .sb_rx_msg,
      .req_ready(gate.req_ready), .rsp_valid(gate.rsp_valid), .rsp_rdata(gate.rsp_rdata),
      .rsp_error(gate.rsp_error), .timeout(gate.timeout), .far_req_valid(gate.far_req_valid),
      .far_req_write(gate.far_req_write), .far_req_addr(gate.far_req_addr),
      .far_req_wdata(gate.far_req_wdata), .sb_tx_valid(gate.sb_tx_valid), .sb_tx_msg(msg_gate)
  );

  always_comb begin
    assert (gold == gate);
    assert (assigned(msg_gold) == assigned(msg_gate));
    assert (assigned(u_gold.sb_msg_q) == assigned(u_gate.sb_msg_q));
    assert (u_gold.sb_valid_q == u_gate.sb_valid_q);
    assert (u_gold.sb_wait_q == u_gate.sb_wait_q);
    assert (u_gold.local_busy_q == u_gate.local_busy_q);
    assert (u_gold.local_send_q == u_gate.local_send_q);
    assert (u_gold.local_write_q == u_gate.local_write_q);
    assert (u_gold.local_addr_q == u_gate.local_addr_q);
    assert (u_gold.local_wdata_q == u_gate.local_wdata_q);
    assert (u_gold.local_access_q == u_gate.local_access_q);
    assert (u_gold.local_timer_q == u_gate.local_timer_q);
    assert (u_gold.rsp_valid_q == u_gate.rsp_valid_q);
    assert (u_gold.rsp_rdata_q == u_gate.rsp_rdata_q);
    assert (u_gold.rsp_error_q == u_gate.rsp_error_q);
    assert (u_gold.timeout_q == u_gate.timeout_q);
    assert (u_gold.far_busy_q == u_gate.far_busy_q);
    assert (u_gold.far_valid_q == u_gate.far_valid_q);
    assert (u_gold.far_wait_q == u_gate.far_wait_q);
    assert (u_gold.far_discard_q == u_gate.far_discard_q);
    assert (u_gold.far_write_q == u_gate.far_write_q);
    assert (u_gold.far_addr_q == u_gate.far_addr_q);
    assert (u_gold.far_wdata_q == u_gate.far_wdata_q);
    assert (u_gold.far_access_q == u_gate.far_access_q);
    assert (u_gold.resp_due_q == u_gate.resp_due_q);
    assert (u_gold.resp_data_q == u_gate.resp_data_q);
    assert (u_gold.resp_error_q == u_gate.resp_error_q);
  end
endmodule
