// Remote register access: APB window accesses to the far adapter over the sideband, both ways.
module agd_remote
  import agd_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The message formats are the same in every configuration.
    parameter agd_cfg_t Cfg = AgdDefaultCfg
    // verilator lint_on UNUSEDPARAM
) (
    input logic      clk,
    input logic      rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the sideband timeout is read here.
    input agd_ctrl_t ctrl,
    // verilator lint_on UNUSEDSIGNAL
    input logic      link_flush,
    input logic      sb_failed,

    // Local requests from the register file
    input  logic        req_valid,
    output logic        req_ready,
    input  logic        req_write,
    input  logic [15:0] req_addr,
    input  logic [31:0] req_wdata,
    output logic        rsp_valid,
    output logic [31:0] rsp_rdata,
    output logic        rsp_error,
    output logic        timeout,

    // Far requests to the register file
    output logic        far_req_valid,
    input  logic        far_req_ready,
    output logic        far_req_write,
    output logic [15:0] far_req_addr,
    output logic [31:0] far_req_wdata,
    input  logic        far_rsp_valid,
    input  logic [31:0] far_rsp_rdata,
    input  logic        far_rsp_error,

    // Sideband client 2
    output logic        sb_tx_valid,
    input  logic        sb_tx_ready,
    output agd_sb_msg_t sb_tx_msg,
    input  logic        sb_tx_done,
    input  logic        sb_cancel,
    input  logic        sb_rx_valid,
    input  agd_sb_msg_t sb_rx_msg
);

  localparam int unsigned AccessBits = 4;
  localparam int unsigned AccessLsb = 48;  // access number, payload bits 51:48 of all three
  localparam int unsigned SbTimerBits = $bits(ctrl.sb_timeout);
  localparam int unsigned TimerBits = SbTimerBits + 2;

  typedef logic [AccessBits-1:0] access_t;

  // RECEIVED MESSAGES
  agd_sb_reg_t      rx_reg;
  agd_sb_reg_resp_t rx_resp;
  access_t          rx_access;
  logic             rx_request;
  logic             rx_response;

  assign rx_reg = agd_sb_reg_t'(sb_rx_msg.payload);
  assign rx_resp = agd_sb_reg_resp_t'(sb_rx_msg.payload);
  assign rx_access = sb_rx_msg.payload[AccessLsb+:AccessBits];
  assign rx_request = sb_rx_valid && sb_rx_msg.msg_type inside {SbRegRead, SbRegWrite};
  assign rx_response = sb_rx_valid && sb_rx_msg.msg_type == SbRegResp;

  // SIDEBAND CLIENT STATE
  logic                             sb_valid_q;
  logic                             sb_wait_q;
  agd_sb_msg_t                      sb_msg_q;
  logic                             sb_free;
  logic                             sb_replace;  // due response swapped in for a request not taken
  logic                             sb_raise_response;
  logic                             sb_raise_request;
  agd_sb_reg_t                      tx_reg;
  agd_sb_reg_resp_t                 tx_resp;
  agd_sb_msg_t                      request_msg;
  agd_sb_msg_t                      response_msg;

  // LOCAL ACCESS
  logic                             local_busy_q;
  logic                             local_send_q;  // request message not yet raised
  logic                             local_write_q;
  logic             [         15:0] local_addr_q;
  logic             [         31:0] local_wdata_q;
  access_t                          local_access_q;
  logic             [TimerBits-1:0] local_timer_q;
  logic                             rsp_valid_q;
  logic             [         31:0] rsp_rdata_q;
  logic                             rsp_error_q;
  logic                             timeout_q;

  logic                             local_take;
  logic                             local_refuse;
  logic                             local_answer;
  logic                             local_expired;
  logic                             local_abort;
  logic                             local_end;
  logic             [TimerBits-1:0] local_limit;

  // Ready whenever idle, so that the access is taken in the cycle APB hands it over. A failed
  // sideband ends it in the next cycle, with no busy cycle between.
  assign req_ready = !local_busy_q;
  assign local_take = req_valid && req_ready;
  assign local_refuse = local_take && sb_failed;
  assign local_limit = {ctrl.sb_timeout, 2'b00};
  assign local_answer = local_busy_q && !local_send_q && rx_response && rx_access == local_access_q;
  assign local_expired = local_busy_q && local_timer_q >= local_limit;
  assign local_abort = local_busy_q && (sb_failed || sb_cancel);
  assign local_end = local_answer || local_expired || local_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_busy_q <= 1'b0;
      local_send_q <= 1'b0;
      local_write_q <= 1'b0;
      local_addr_q <= '0;
      local_wdata_q <= '0;
      local_access_q <= '0;
      local_timer_q <= '0;
      rsp_valid_q <= 1'b0;
      rsp_rdata_q <= '0;
      rsp_error_q <= 1'b0;
      timeout_q <= 1'b0;
    end else begin
      rsp_valid_q <= 1'b0;
      timeout_q   <= 1'b0;

      if (local_take) begin
        local_busy_q   <= !sb_failed;
        local_send_q   <= !sb_failed;
        local_write_q  <= req_write;
        local_addr_q   <= req_addr;
        local_wdata_q  <= req_wdata;
        local_access_q <= local_access_q + AccessBits'(1);
        local_timer_q  <= TimerBits'(1);
      end else if (local_busy_q) begin
        local_timer_q <= local_timer_q + TimerBits'(1);
      end

      if (local_send_q && sb_raise_request) begin
        local_send_q <= 1'b0;
      end
      if (sb_replace && local_busy_q) begin
        local_send_q <= 1'b1;
      end

      // An answer in the cycle of a cancel or failure still ends the access with PSLVERR.
      if (local_end) begin
        local_busy_q <= 1'b0;
        local_send_q <= 1'b0;
        rsp_valid_q  <= 1'b1;
        rsp_rdata_q  <= (local_answer && !local_abort) ? rx_resp.data : '0;
        rsp_error_q  <= local_abort || !local_answer || rx_resp.error;
        timeout_q    <= local_expired && !local_answer && !local_abort;
      end

      if (local_refuse) begin
        rsp_valid_q <= 1'b1;
        rsp_rdata_q <= '0;
        rsp_error_q <= 1'b1;
      end
    end
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp_rdata = rsp_rdata_q;
  assign rsp_error = rsp_error_q;
  assign timeout   = timeout_q;

  // FAR ACCESS
  // One far request is served at a time. The response of a request caught by a link reset is
  // not sent, but the register file access still completes its handshake.
  logic           far_busy_q;
  logic           far_valid_q;
  logic           far_wait_q;
  logic           far_discard_q;
  logic           far_write_q;
  logic    [15:0] far_addr_q;
  logic    [31:0] far_wdata_q;
  access_t        far_access_q;
  logic           resp_due_q;
  logic    [31:0] resp_data_q;
  logic           resp_error_q;
  logic           far_take;
  logic           far_reset;

  assign far_take  = rx_request && !far_busy_q && !far_reset;
  assign far_reset = sb_cancel || link_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_busy_q <= 1'b0;
      far_valid_q <= 1'b0;
      far_wait_q <= 1'b0;
      far_discard_q <= 1'b0;
      far_write_q <= 1'b0;
      far_addr_q <= '0;
      far_wdata_q <= '0;
      far_access_q <= '0;
      resp_due_q <= 1'b0;
      resp_data_q <= '0;
      resp_error_q <= 1'b0;
    end else begin
      if (far_take) begin
        far_busy_q <= 1'b1;
        far_valid_q <= 1'b1;
        far_discard_q <= 1'b0;
        far_write_q <= sb_rx_msg.msg_type == SbRegWrite;
        far_addr_q <= rx_reg.addr;
        far_wdata_q <= rx_reg.data;
        far_access_q <= rx_access;
      end

      if (far_valid_q && far_req_ready) begin
        far_valid_q <= 1'b0;
        far_wait_q  <= 1'b1;
      end

      if (far_wait_q && far_rsp_valid) begin
        far_wait_q <= 1'b0;
        if (far_discard_q || far_reset) begin
          far_busy_q <= 1'b0;
        end else begin
          resp_due_q   <= 1'b1;
          resp_data_q  <= far_rsp_rdata;
          resp_error_q <= far_rsp_error;
        end
      end

      if (resp_due_q && sb_raise_response) begin
        resp_due_q <= 1'b0;
        far_busy_q <= 1'b0;
      end

      if (far_reset) begin
        if (resp_due_q) begin
          resp_due_q <= 1'b0;
          far_busy_q <= 1'b0;
        end
        if (far_valid_q || (far_wait_q && !far_rsp_valid)) begin
          far_discard_q <= 1'b1;
        end
      end
    end
  end

  assign far_req_valid = far_valid_q;
  assign far_req_write = far_write_q;
  assign far_req_addr = far_addr_q;
  assign far_req_wdata = far_wdata_q;

  // SIDEBAND CLIENT
  // Responses go ahead of own requests. A request still offered when a response falls due is
  // replaced by the response in that same cycle, also if the sideband takes it then, and is
  // offered again later if its access still waits. A request whose access has ended stays
  // offered until it is taken or replaced, since the handshake allows no withdrawal outside a
  // cancel.

  assign sb_free = !sb_valid_q && !sb_wait_q && !far_reset;
  assign sb_replace = sb_valid_q && resp_due_q && sb_msg_q.msg_type != SbRegResp && !far_reset;
  assign sb_raise_response = resp_due_q && (sb_free || sb_replace);
  assign sb_raise_request = sb_free && !resp_due_q && local_send_q && !local_end && !sb_failed;

  always_comb begin
    tx_reg = '0;
    tx_reg.addr = local_addr_q;
    tx_reg.data = local_write_q ? local_wdata_q : '0;
    request_msg = '0;
    request_msg.msg_type = local_write_q ? SbRegWrite : SbRegRead;
    request_msg.payload = SbPayloadBits'(tx_reg);
    request_msg.payload[AccessLsb+:AccessBits] = local_access_q;

    tx_resp = '0;
    tx_resp.data = resp_data_q;
    tx_resp.error = resp_error_q;
    response_msg = '0;
    response_msg.msg_type = SbRegResp;
    response_msg.payload = SbPayloadBits'(tx_resp);
    response_msg.payload[AccessLsb+:AccessBits] = far_access_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_valid_q <= 1'b0;
      sb_wait_q  <= 1'b0;
      sb_msg_q   <= '0;
    end else if (far_reset) begin
      // A request not yet taken may be withdrawn in the cancel cycle.
      sb_valid_q <= 1'b0;
      sb_wait_q  <= 1'b0;
    end else begin
      if (sb_valid_q && sb_tx_ready) begin
        sb_valid_q <= 1'b0;
        sb_wait_q  <= 1'b1;
      end
      if (sb_tx_done) begin
        sb_wait_q <= 1'b0;
      end
      if (sb_raise_response) begin
        sb_valid_q <= sb_free || !sb_tx_ready;
        sb_msg_q   <= response_msg;
      end else if (sb_raise_request) begin
        sb_valid_q <= 1'b1;
        sb_msg_q   <= request_msg;
      end
    end
  end

  assign sb_tx_valid = sb_valid_q;
  assign sb_tx_msg   = sb_replace ? response_msg : sb_msg_q;

  // The sideband filters duplicates by tag, and the access number is sliced from the payload.
  logic unused_rx;
  assign unused_rx = ^{sb_rx_msg.tag, rx_reg.reserved, rx_resp.reserved};

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Sideband client handshake, where only a due response may replace a waiting request
  assert property (sb_tx_valid && !sb_tx_ready && !sb_cancel |=> sb_tx_valid && ($stable(
      sb_tx_msg
  ) || $past(
      sb_tx_msg.msg_type
  ) != SbRegResp && sb_tx_msg.msg_type == SbRegResp));
  assert property (sb_tx_valid |-> sb_tx_msg.msg_type inside {SbRegRead, SbRegWrite, SbRegResp});
  assert property (sb_tx_done |-> !sb_tx_valid);

  // Responses ahead of own requests
  a_response_first :
  assert property (sb_tx_valid && resp_due_q && !far_reset |-> sb_tx_msg.msg_type == SbRegResp);

  a_replace_taken :
  assert property (sb_replace && sb_tx_ready |=> sb_wait_q && !sb_tx_valid && !resp_due_q);

  a_replace_held :
  assert property (sb_replace && !sb_tx_ready |=> sb_tx_valid && sb_msg_q.msg_type == SbRegResp &&
                   !resp_due_q);

  a_replaced_request_kept :
  assert property (sb_replace && local_busy_q && !local_end |=> local_busy_q && local_send_q);

  // Register file handshakes
  assert property (far_req_valid && !far_req_ready |=> far_req_valid && $stable(
      {far_req_write, far_req_addr, far_req_wdata}
  ));
  assert property (far_rsp_valid |-> far_wait_q);
  assert property (req_valid && !req_ready |=> req_valid);

  // One access in flight each way, and every local access ends exactly once
  assert property (local_take && !sb_failed |=> local_busy_q);
  assert property (local_refuse |=> rsp_valid && rsp_error && !local_busy_q);
  assert property (rsp_valid |-> !local_busy_q);
  assert property (far_valid_q || far_wait_q || resp_due_q |-> far_busy_q);
  assert property (timeout |-> rsp_valid && rsp_error);

  // The timer counts the cycles since the take, so the timeout falls 4 x sb_timeout after it
  assert property (local_take && !sb_failed |=> local_timer_q == TimerBits'(1));
  assert property (local_busy_q && !local_end |=> local_timer_q == $past(
      local_timer_q
  ) + TimerBits'(1));
  assert property (!$isunknown({req_valid, sb_rx_valid, far_rsp_valid, sb_cancel, sb_failed}));
`endif

endmodule
