// APB4 register file with the far-end access port and the remote window.
module agd_regs
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic        [         15:0] paddr,
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic        [         31:0] pwdata,
    input  logic        [          3:0] pstrb,
    output logic                        pready,
    output logic        [         31:0] prdata,
    output logic                        pslverr,
    output logic                        irq,
    output logic                        remote_req_valid,
    input  logic                        remote_req_ready,
    output logic                        remote_req_write,
    output logic        [         15:0] remote_req_addr,      // far byte address
    output logic        [         31:0] remote_req_wdata,
    input  logic                        remote_rsp_valid,
    input  logic        [         31:0] remote_rsp_rdata,
    input  logic                        remote_rsp_error,
    input  logic                        far_req_valid,
    output logic                        far_req_ready,
    input  logic                        far_req_write,
    input  logic        [         15:0] far_req_addr,
    input  logic        [         31:0] far_req_wdata,
    output logic                        far_rsp_valid,
    output logic        [         31:0] far_rsp_rdata,
    output logic                        far_rsp_error,
    output agd_ctrl_t                   ctrl,
    output logic        [NumStacks-1:0] shadow_stack_enable,
    output logic                        commit,               // pulse
    input  agd_status_t                 status,
    input  agd_event_t                  events
);

  localparam int unsigned PhysLanes = agd_phys_lanes(Cfg);
  localparam int unsigned NumCounters = 8;
  localparam int unsigned CountBits = 32;
  localparam int unsigned LaneCountBits = 16;
  localparam int unsigned LogEntries = 16;
  localparam int unsigned LogPointerBits = $clog2(LogEntries);
  localparam int unsigned IrqBits = 8;
  localparam int unsigned DrainBits = 24;
  localparam int unsigned AddrBits = 16;

  localparam logic [WordBits-1:0] IdValue = 32'h4144_0001;
  localparam logic [AddrBits-1:0] RemoteBase = 16'h0800;
  localparam logic [MaxPhysLanes-1:0] LaneExists = MaxPhysLanes'((41'd1 << PhysLanes) - 1);

  // REGISTER INDEX
  localparam int unsigned RegId = 0;
  localparam int unsigned RegCtrl = 1;
  localparam int unsigned RegCmd = 2;
  localparam int unsigned RegStatus = 3;
  localparam int unsigned RegIrqStatus = 4;
  localparam int unsigned RegIrqEnable = 5;
  localparam int unsigned RegReplayCfg = 6;
  localparam int unsigned RegTrainCfg = 7;
  localparam int unsigned RegWrr = 8;
  localparam int unsigned RegFastCap = 9;
  localparam int unsigned RegSbCfg = 10;
  localparam int unsigned RegLaneDisableLo = 11;
  localparam int unsigned RegLaneDisableHi = 12;
  localparam int unsigned RegLaneFailedLo = 13;
  localparam int unsigned RegLaneFailedHi = 14;
  localparam int unsigned RegTxMapLo = 15;
  localparam int unsigned RegTxMapHi = 16;
  localparam int unsigned RegRxMapLo = 17;
  localparam int unsigned RegRxMapHi = 18;
  localparam int unsigned RegCounters = 19;
  localparam int unsigned RegCredits = RegCounters + NumCounters;
  localparam int unsigned RegLog = RegCredits + NumVcs;
  localparam int unsigned RegLogPtr = RegLog + 2 * LogEntries;
  localparam int unsigned RegShadowCtrl = RegLogPtr + 1;
  localparam int unsigned RegCommit = RegShadowCtrl + 1;
  localparam int unsigned RegCfgStatus = RegCommit + 1;
  localparam int unsigned RegDrainCfg = RegCfgStatus + 1;
  localparam int unsigned RegLaneErrors = RegDrainCfg + 1;
  localparam int unsigned NumRegs = RegLaneErrors + PhysLanes;

  typedef logic [NumRegs-1:0] reg_mask_t;
  typedef logic [WordBits-1:0] word_t;

  function automatic logic [AddrBits-1:0] reg_address(int unsigned index);
    if (index <= RegLaneFailedHi) return AddrBits'(4 * index);
    if (index <= RegRxMapHi) return AddrBits'(16'h040 + 4 * (index - RegTxMapLo));
    if (index < RegCredits) return AddrBits'(16'h060 + 4 * (index - RegCounters));
    if (index < RegLog) return AddrBits'(16'h080 + 4 * (index - RegCredits));
    if (index < RegLogPtr) return AddrBits'(16'h200 + 4 * (index - RegLog));
    if (index == RegLogPtr) return 16'h280;
    if (index < RegLaneErrors) return AddrBits'(16'h300 + 4 * (index - RegShadowCtrl));
    return AddrBits'(16'h100 + 4 * (index - RegLaneErrors));
  endfunction

  function automatic reg_mask_t writable_regs();
    reg_mask_t mask;
    mask = '0;
    for (int unsigned index = RegCtrl; index <= RegLaneDisableHi; index++) mask[index] = 1'b1;
    mask[RegStatus] = 1'b0;
    mask[RegShadowCtrl] = 1'b1;
    mask[RegCommit] = 1'b1;
    mask[RegDrainCfg] = 1'b1;
    return mask;
  endfunction

  localparam reg_mask_t Writable = writable_regs();

  function automatic word_t merge(word_t old, word_t data, logic [3:0] strobe);
    word_t result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  // REQUEST SELECT
  // APB goes first, so an APB write and a far write offered together are ordered APB first.
  logic                 apb_busy_q;
  logic                 apb_start;
  logic                 far_open_q;
  logic                 far_take;
  logic                 in_far;
  logic                 in_write;
  // verilator lint_off UNUSEDSIGNAL
  // Bits 1:0 of the byte address are ignored.
  logic  [AddrBits-1:0] in_addr;
  // verilator lint_on UNUSEDSIGNAL
  word_t                in_wdata;
  logic  [         3:0] in_strb;

  assign apb_start     = psel && penable && !apb_busy_q;
  assign far_req_ready = far_open_q && !apb_start;
  assign far_take      = far_req_valid && far_req_ready;

  assign in_far        = !apb_start;
  assign in_write      = apb_start ? pwrite : far_req_write;
  assign in_addr       = apb_start ? paddr : far_req_addr;
  assign in_wdata      = apb_start ? pwdata : far_req_wdata;
  assign in_strb       = apb_start ? (pwrite ? pstrb : 4'h0) : 4'hF;

  // ADDRESS DECODE
  reg_mask_t in_sel;
  logic      in_remote;
  logic      in_error;

  always_comb begin
    for (int unsigned index = 0; index < NumRegs; index++) begin
      in_sel[index] = in_addr[AddrBits-1:2] == reg_address(index) [AddrBits-1:2];
    end
  end

  assign in_remote = in_addr[AddrBits-1:11] == RemoteBase[AddrBits-1:11];

  always_comb begin
    if (in_remote) begin
      in_error = in_far || (in_write && in_strb != 4'hF);
    end else begin
      in_error = in_sel == '0 || (in_write && (in_sel & Writable) == '0);
    end
  end

  // TAKEN REQUEST
  logic            req_valid_q;
  logic            req_far_q;
  logic            req_write_q;
  logic            req_remote_q;
  logic            req_error_q;
  reg_mask_t       req_sel_q;
  word_t           req_wdata_q;
  logic      [3:0] req_strb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_busy_q   <= 1'b0;
      far_open_q   <= 1'b0;
      req_valid_q  <= 1'b0;
      req_far_q    <= 1'b0;
      req_write_q  <= 1'b0;
      req_remote_q <= 1'b0;
      req_error_q  <= 1'b0;
      req_sel_q    <= '0;
    end else begin
      far_open_q  <= 1'b1;
      req_valid_q <= apb_start || far_take;
      if (apb_start) begin
        apb_busy_q <= 1'b1;
      end else if (pready) begin
        apb_busy_q <= 1'b0;
      end
      if (apb_start || far_take) begin
        req_far_q    <= in_far;
        req_write_q  <= in_write;
        req_remote_q <= in_remote;
        req_error_q  <= in_error;
        req_sel_q    <= in_sel;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apb_start || far_take) begin
      req_wdata_q <= in_wdata;
      req_strb_q  <= in_strb;
    end
  end

  // ACCESS
  logic      access;
  reg_mask_t write_sel;
  logic      read;

  assign access    = req_valid_q && !req_error_q && !req_remote_q;
  assign write_sel = (access && req_write_q) ? req_sel_q : '0;
  assign read      = access && !req_write_q;

  // STATUS SAMPLE
  // Status is sampled for timing only. These flops load in reset as well and need no reset.
  agd_status_t status_q;
  agd_event_t  events_q;

  always_ff @(posedge clk) begin
    status_q <= status;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q <= events;
    end
  end

  // CONTROL REGISTERS
  agd_ctrl_t                 ctrl_q;
  logic      [NumStacks-1:0] shadow_q;
  logic                      commit_q;
  word_t     [  NumRegs-1:0] word;
  word_t                     selected;
  word_t                     written;

  // Byte strobes merge into the value the register reads, the same for every register.
  always_comb begin
    selected = '0;
    for (int unsigned index = 0; index < NumRegs; index++) begin
      if (req_sel_q[index]) begin
        selected = selected | word[index];
      end
    end
  end

  assign written = merge(selected, req_wdata_q, req_strb_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q   <= agd_ctrl_default(Cfg);
      shadow_q <= '1;
      commit_q <= 1'b0;
    end else begin
      ctrl_q.sw_retrain <= write_sel[RegCmd] && req_strb_q[0] && req_wdata_q[0];
      ctrl_q.poison <= write_sel[RegCmd] && req_strb_q[0] && req_wdata_q[1];
      ctrl_q.clear_failed <= write_sel[RegCmd] && req_strb_q[0] && req_wdata_q[2];
      commit_q <= write_sel[RegCommit] && req_strb_q[0] && req_wdata_q[0];

      if (write_sel[RegCtrl]) begin
        ctrl_q.loopback <= written[8];
        if (written[5:4] != 2'd3) begin
          ctrl_q.max_width <= agd_width_e'(written[5:4]);
        end
      end
      if (write_sel[RegReplayCfg]) begin
        ctrl_q.replay_timeout   <= written[15:0];
        ctrl_q.replay_escalate  <= written[19:16];
        ctrl_q.crc_fail_retrain <= written[23:20];
      end
      if (write_sel[RegTrainCfg]) begin
        ctrl_q.prbs_test_clocks   <= written[15:0];
        ctrl_q.lane_err_threshold <= written[31:16];
      end
      if (write_sel[RegWrr]) begin
        ctrl_q.wrr_weight <= written;
      end
      if (write_sel[RegFastCap]) begin
        ctrl_q.fast_cap <= written[3:0];
      end
      if (write_sel[RegSbCfg]) begin
        ctrl_q.sb_timeout   <= written[15:0];
        ctrl_q.sb_retry_max <= written[19:16];
      end
      if (write_sel[RegLaneDisableLo]) begin
        ctrl_q.lane_disable[31:0] <= written & LaneExists[31:0];
      end
      if (write_sel[RegLaneDisableHi]) begin
        ctrl_q.lane_disable[MaxPhysLanes-1:32] <=
            written[MaxPhysLanes-33:0] & LaneExists[MaxPhysLanes-1:32];
      end
      if (write_sel[RegShadowCtrl]) begin
        shadow_q <= written[NumStacks-1:0];
      end
      if (write_sel[RegDrainCfg]) begin
        ctrl_q.drain_timeout <= written[DrainBits-1:0];
      end
    end
  end

  assign ctrl                = ctrl_q;
  assign shadow_stack_enable = shadow_q;
  assign commit              = commit_q;

  // INTERRUPTS
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_status_next;
  logic [IrqBits-1:0] irq_enable_q;
  logic [IrqBits-1:0] irq_enable_next;
  logic               irq_q;

  assign irq_set = {
    events_q.remote_timeout,
    |events_q.lane_failed[PhysLanes-1:0],
    events_q.drain_timeout,
    events_q.lost_flits,
    |events_q.disabled_drop,
    |events_q.overrun,
    events_q.retrain,
    |events_q.link_down
  };

  // An event in the cycle of a clearing write wins to avoid losing the interrupt.
  always_comb begin
    irq_status_next = irq_status_q;
    irq_enable_next = irq_enable_q;
    if (write_sel[RegIrqStatus]) begin
      irq_status_next = irq_status_q & ~(req_wdata_q[IrqBits-1:0] &{IrqBits{req_strb_q[0]}});
    end
    irq_status_next = irq_status_next | irq_set;
    if (write_sel[RegIrqEnable]) begin
      irq_enable_next = written[IrqBits-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_q        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = irq_q;

  // COUNTERS
  logic [NumCounters-1:0][    CountBits-1:0] counts;
  logic [  PhysLanes-1:0][LaneCountBits-1:0] lane_counts;

  agd_regs_count #(
      .Cfg          (Cfg),
      .NumCounters  (NumCounters),
      .CountBits    (CountBits),
      .LaneCountBits(LaneCountBits)
  ) u_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .events     (events_q),
      .clear      (read ? req_sel_q[RegCounters+:NumCounters] : '0),
      .lane_clear (read ? req_sel_q[RegLaneErrors+:PhysLanes] : '0),
      .counts     (counts),
      .lane_counts(lane_counts)
  );

  // ERROR LOG
  word_t [  2*LogEntries-1:0] log_words;
  logic  [LogPointerBits-1:0] log_next;
  logic                       log_wrapped;

  agd_regs_log #(
      .Cfg       (Cfg),
      .LogEntries(LogEntries)
  ) u_log (
      .clk    (clk),
      .rst_n  (rst_n),
      .events (events_q),
      .words  (log_words),
      .next   (log_next),
      .wrapped(log_wrapped)
  );

  // READ VALUES
  always_comb begin
    word = '0;
    word[RegId] = IdValue;
    word[RegCtrl] = {23'd0, ctrl_q.loopback, 2'd0, ctrl_q.max_width, 1'b0, status_q.stack_enable};
    word[RegStatus] = {
      2'd0,
      status_q.cfg_epoch,
      status_q.rx_map.epoch,
      status_q.tx_map.epoch,
      status_q.rx_map.width,
      status_q.tx_map.width,
      status_q.down_cause,
      3'd0,
      status_q.link_up,
      1'b0,
      status_q.rx_state,
      1'b0,
      status_q.tx_state
    };
    word[RegIrqStatus] = WordBits'(irq_status_q);
    word[RegIrqEnable] = WordBits'(irq_enable_q);
    word[RegReplayCfg] = {
      8'd0, ctrl_q.crc_fail_retrain, ctrl_q.replay_escalate, ctrl_q.replay_timeout
    };
    word[RegTrainCfg] = {ctrl_q.lane_err_threshold, ctrl_q.prbs_test_clocks};
    word[RegWrr] = ctrl_q.wrr_weight;
    word[RegFastCap] = WordBits'(ctrl_q.fast_cap);
    word[RegSbCfg] = {12'd0, ctrl_q.sb_retry_max, ctrl_q.sb_timeout};
    word[RegLaneDisableLo] = ctrl_q.lane_disable[31:0];
    word[RegLaneDisableHi] = WordBits'(ctrl_q.lane_disable[MaxPhysLanes-1:32]);
    word[RegLaneFailedLo] = status_q.lane_failed[31:0];
    word[RegLaneFailedHi] = WordBits'(status_q.lane_failed[MaxPhysLanes-1:32]);
    word[RegTxMapLo] = status_q.tx_map.mask[31:0];
    word[RegTxMapHi] = {
      8'd0, status_q.tx_map.epoch, 2'd0, status_q.tx_map.width, 8'd0, status_q.tx_map.mask[39:32]
    };
    word[RegRxMapLo] = status_q.rx_map.mask[31:0];
    word[RegRxMapHi] = {
      8'd0, status_q.rx_map.epoch, 2'd0, status_q.rx_map.width, 8'd0, status_q.rx_map.mask[39:32]
    };
    for (int k = 0; k < NumCounters; k++) begin
      word[RegCounters+k] = counts[k];
    end
    for (int vc = 0; vc < NumVcs; vc++) begin
      word[RegCredits+vc] = {4'd0, status_q.credit_limit[vc], 4'd0, status_q.credit_advertised[vc]};
    end
    for (int i = 0; i < 2 * LogEntries; i++) begin
      word[RegLog+i] = log_words[i];
    end
    word[RegLogPtr] = {23'd0, log_wrapped, 4'd0, log_next};
    word[RegShadowCtrl] = WordBits'(shadow_q);
    word[RegCfgStatus] = {
      6'd0, status_q.switch_seq, 10'd0, status_q.cfg_epoch, 3'd0, status_q.cfg_pending
    };
    word[RegDrainCfg] = WordBits'(ctrl_q.drain_timeout);
    for (int p = 0; p < PhysLanes; p++) begin
      word[RegLaneErrors+p] = WordBits'(lane_counts[p]);
    end
  end

  // REMOTE WINDOW
  // The access goes to the remote controller in the cycle APB is taken, straight from the bus.
  // It is held here only while the controller is not ready.
  logic                 remote_valid_q;
  logic                 remote_wait_q;
  logic                 remote_write_q;
  logic                 remote_start;
  logic                 remote_done;
  logic  [AddrBits-1:0] remote_addr_q;
  logic  [AddrBits-1:0] start_addr;
  word_t                remote_wdata_q;

  assign remote_start = apb_start && in_remote && !in_error;
  assign remote_done  = remote_wait_q && remote_rsp_valid;
  assign start_addr   = {5'd0, paddr[10:2], 2'd0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remote_valid_q <= 1'b0;
      remote_wait_q  <= 1'b0;
      remote_write_q <= 1'b0;
    end else begin
      if (remote_start) begin
        remote_valid_q <= !remote_req_ready;
        remote_wait_q  <= 1'b1;
        remote_write_q <= pwrite;
      end else begin
        if (remote_req_ready) begin
          remote_valid_q <= 1'b0;
        end
        if (remote_rsp_valid) begin
          remote_wait_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (remote_start) begin
      remote_addr_q  <= start_addr;
      remote_wdata_q <= pwdata;
    end
  end

  assign remote_req_valid = remote_start || remote_valid_q;
  assign remote_req_write = remote_start ? pwrite : remote_write_q;
  assign remote_req_addr  = remote_start ? start_addr : remote_addr_q;
  assign remote_req_wdata = remote_start ? pwdata : remote_wdata_q;

  // RESPONSES
  logic  local_done;
  logic  rsp_error;
  word_t rsp_data;
  logic  pready_q;
  logic  pslverr_q;
  word_t prdata_q;
  logic  far_valid_q;
  logic  far_error_q;
  word_t far_rdata_q;

  assign local_done = req_valid_q && !(req_remote_q && !req_error_q);
  assign rsp_error  = req_error_q;
  assign rsp_data   = (req_error_q || req_write_q) ? '0 : selected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
      prdata_q    <= '0;
      far_valid_q <= 1'b0;
      far_error_q <= 1'b0;
      far_rdata_q <= '0;
    end else begin
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
      prdata_q    <= '0;
      far_valid_q <= 1'b0;
      far_error_q <= 1'b0;
      far_rdata_q <= '0;
      if (local_done && req_far_q) begin
        far_valid_q <= 1'b1;
        far_error_q <= rsp_error;
        far_rdata_q <= rsp_data;
      end
      if (local_done && !req_far_q) begin
        pready_q  <= 1'b1;
        pslverr_q <= rsp_error;
        prdata_q  <= rsp_data;
      end
      if (remote_done) begin
        pready_q  <= 1'b1;
        pslverr_q <= remote_rsp_error;
        prdata_q  <= (remote_rsp_error || remote_write_q) ? '0 : remote_rsp_rdata;
      end
    end
  end

  assign pready        = pready_q;
  assign pslverr       = pslverr_q;
  assign prdata        = prdata_q;
  assign far_rsp_valid = far_valid_q;
  assign far_rsp_error = far_error_q;
  assign far_rsp_rdata = far_rdata_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  initial begin
    assert (PhysLanes <= MaxPhysLanes)
    else $fatal(1, "more physical lanes than the lane masks carry");
  end

  // APB
  a_apb_held :
  assert property (apb_busy_q |-> psel && penable);

  a_pready_in_access :
  assert property (pready |-> psel && penable && apb_busy_q);

  a_one_apb_response :
  assert property (pready |=> !pready);

  a_apb_quiet :
  assert property (!pready |-> !pslverr && prdata == '0);

  // Remote window
  a_remote_req_held :
  assert property (remote_req_valid && !remote_req_ready |=> remote_req_valid && $stable(
      {remote_req_write, remote_req_addr, remote_req_wdata}
  ));

  a_remote_rsp_expected :
  assert property (remote_rsp_valid |-> remote_wait_q);

  a_remote_one_at_a_time :
  assert property (remote_start |-> !remote_wait_q && !remote_valid_q);

  a_remote_from_apb :
  assert property (remote_start |=> req_valid_q && req_remote_q && !req_far_q && !req_error_q);

  // Far port
  a_far_after_apb :
  assert property (apb_start |-> !far_req_ready);

  a_far_answered :
  assert property (far_take |=> ##1 far_rsp_valid);

  a_decode_onehot :
  assert property (req_valid_q |-> $onehot0(req_sel_q));

  a_irq_level :
  assert property (irq == |(irq_status_q & irq_enable_q));

  a_outputs_known :
  assert property (!$isunknown(
      {pready, pslverr, irq, far_req_ready, far_rsp_valid, remote_req_valid, commit, ctrl}
  ));
`endif

endmodule
