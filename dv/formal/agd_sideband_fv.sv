// Exactly-once harness for agd_sideband, with received frames cut to free inputs.
module agd_sideband_fv
  import agd_pkg::*;
#(
    localparam agd_cfg_t Cfg = '{
        NumLanes: 32,
        NumSpares: 2,
        ReplayDepth: 128,
        RxBufDepth: 256,
        TxQueueDepth: 4,
        DeskewDepth: 16,
        SkewMax: 8,
        MarkerRows: 4096,
        AlignMarkerRows: 32,
        SbBitClocks: 8,
        BRespDepth: 64,
        AxiTags: 64
    },
    localparam int unsigned ClientBits = $clog2(SbClients)
) (
    input logic                        clk,
    input logic                        rst_n,
    input agd_ctrl_t                   ctrl,
    input logic                        sb_rx,
    input logic        [SbClients-1:0] req_valid,
    input agd_sb_msg_t [SbClients-1:0] req_msg,
    input logic                        cancel
);

  typedef logic [SbTagBits-1:0] tag_t;

  logic                        sb_tx;
  logic        [SbClients-1:0] req_ready;
  logic        [SbClients-1:0] req_done;
  logic                        rx_valid;
  agd_sb_msg_t                 rx_msg;
  logic                        failed;
  logic                        first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  // DESIGN
  agd_sideband #(
      .Cfg(Cfg)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctrl     (ctrl),
      .sb_tx    (sb_tx),
      .sb_rx    (sb_rx),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_msg  (req_msg),
      .req_done (req_done),
      .cancel   (cancel),
      .rx_valid (rx_valid),
      .rx_msg   (rx_msg),
      .failed   (failed)
  );

  // RECEIVED FRAMES
  // frame_good and the message register are cut in the script, so a checked frame may carry
  // any message in any cycle.
  agd_sb_msg_t frame;
  agd_sb_ack_t frame_ack;
  logic        frame_in;

  assign frame     = u_dut.frame_rx_msg;
  assign frame_ack = frame.payload;
  assign frame_in  = u_dut.frame_good && u_dut.frame_taken;

  // SENDER MODEL
  // One message is open from its acceptance until it is done or the sideband has failed. Each
  // accepted message takes the next tag, and it counts its transmissions.
  logic                  accept;
  logic                  open_q;
  logic [ClientBits-1:0] client_q;
  tag_t                  tag_q;
  tag_t                  next_tag_q;
  logic                  hello_q;
  logic                  closable_q;
  logic [           4:0] sends_q;
  logic                  ack_seen_q;
  logic                  ack_match;
  logic                  failed_q;
  logic                  failing;
  logic                  expiry;
  logic                  over_limit;
  logic                  fail_due_q;
  logic                  resend_due_q;

  assign failing = failed && !failed_q;

  // Retry limit, read at each expiry. ctrl is free, so the limit may change in any cycle.
  assign expiry = u_dut.own_expired && !u_dut.own_acked && !u_dut.own_cancel;
  assign over_limit = 32'(sends_q) >= 32'(ctrl.sb_retry_max) + 1;

  logic ack_q;
  tag_t ack_tag_q;
  logic ack_hello_q;
  logic matched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q     <= 1'b0;
      fail_due_q   <= 1'b0;
      resend_due_q <= 1'b0;
      ack_q        <= 1'b0;
      ack_tag_q    <= '0;
      ack_hello_q  <= 1'b0;
      matched_q    <= 1'b0;
    end else begin
      failed_q     <= failed;
      fail_due_q   <= expiry && over_limit;
      resend_due_q <= expiry && !over_limit;
      ack_q        <= frame_in && frame.msg_type == SbAck;
      ack_tag_q    <= frame_ack.acked_tag;
      ack_hello_q  <= frame_ack.acked_hello;
      matched_q    <= ack_match && !accept;
    end
  end

  assign accept = (req_valid & req_ready) != '0;
  assign ack_match = frame_in && frame.msg_type == SbAck && frame_ack.acked_tag == tag_q &&
      frame_ack.acked_hello == hello_q && (sends_q != '0 || u_dut.send_own);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      client_q   <= '0;
      tag_q      <= '0;
      next_tag_q <= '0;
      hello_q    <= 1'b0;
      closable_q <= 1'b0;
      sends_q    <= '0;
      ack_seen_q <= 1'b0;
    end else begin
      if (accept) begin
        open_q     <= 1'b1;
        client_q   <= u_dut.grant_index;
        tag_q      <= next_tag_q;
        next_tag_q <= next_tag_q + 1'b1;
        hello_q    <= req_msg[u_dut.grant_index].msg_type == SbHello;
        closable_q <= !(req_msg[u_dut.grant_index].msg_type inside {SbHello, SbParam});
        sends_q    <= '0;
        ack_seen_q <= 1'b0;
      end else begin
        if (req_done != '0 || failing) open_q <= 1'b0;
        if (u_dut.send_own) sends_q <= sends_q + 1'b1;
        if (ack_match) ack_seen_q <= 1'b1;
      end
    end
  end

  // RECEIVER MODEL
  // The last tag taken, forgotten on HELLO. Frames of an unknown type are dropped.
  logic last_valid_q;
  tag_t last_tag_q;
  logic known;

  assign known = frame.msg_type inside {SbHello, SbParam, SbRetrain, SbMap, SbCfgPropose,
                                        SbCfgAccept, SbRegRead, SbRegWrite, SbRegResp};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_tag_q   <= '0;
    end else if (frame_in && known) begin
      last_valid_q <= frame.msg_type != SbHello;
      last_tag_q   <= frame.tag;
    end
  end

  logic new_frame_q;
  logic known_frame_q;
  tag_t new_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_frame_q   <= 1'b0;
      known_frame_q <= 1'b0;
      new_tag_q     <= '0;
    end else begin
      known_frame_q <= frame_in && known;
      new_frame_q <= frame_in && known &&
          (frame.msg_type == SbHello || !last_valid_q || frame.tag != last_tag_q);
      new_tag_q <= frame.tag;
    end
  end

  // SENT FRAMES
  // The message of a frame is still whole in the shift register while its start bit is on sb_tx.
  agd_sb_msg_t   sent_msg;
  agd_sb_hello_t sent_hello;
  agd_sb_hello_t frame_hello;
  logic          start_q;
  logic          start_own_q;
  logic          start_hello_q;
  logic          start_in_step_q;
  logic          start_quiet_q;

  assign sent_msg    = u_dut.tx_shift[$bits(agd_sb_msg_t)-1:0];
  assign sent_hello  = sent_msg.payload;
  assign frame_hello = frame.payload;

  // FAR HELLO MODEL
  // Cycle s is the first with the far start bit low at sb_rx, and bit k of the frame is centred on
  // s + 8k + 4. The harness counts cycles from s, so far_age is 3 in the cycle the receiver turns
  // busy. The last type bit (bit 4) and just_reset (bit 9) are taken from sb_rx at their centres.
  // The other three type bits exist only in the cut shift register, so they are read there.
  localparam int unsigned TypeRead = 38;
  localparam int unsigned JustResetRead = 78;
  localparam int unsigned HoldFirst = 39;  // own start bits held from s + 40
  localparam int unsigned HoldLastClear = 78;  // to s + 79 with just_reset clear
  localparam int unsigned HoldLast = 591;  // to s + 592 otherwise
  localparam int unsigned OwnWaitMax = 600;  // one slot

  logic [3:0] sb_rx_q;  // newest in bit 0
  logic       far_busy_q;
  logic       far_start;
  logic [9:0] far_age_q;
  logic [9:0] far_age;
  logic       far_type_hello_q;
  logic       far_just_reset_q;
  logic       hold;

  assign far_start = u_dut.rx_busy && !far_busy_q;
  assign far_age = far_start ? 10'd3 : far_age_q;
  assign hold = far_type_hello_q && 32'(far_age) >= HoldFirst && 32'(far_age) <= HoldLast &&
      (32'(far_age) <= HoldLastClear || far_just_reset_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_rx_q          <= '0;
      far_busy_q       <= 1'b0;
      far_age_q        <= '1;
      far_type_hello_q <= 1'b0;
      far_just_reset_q <= 1'b0;
    end else begin
      sb_rx_q    <= {sb_rx_q[2:0], sb_rx};
      far_busy_q <= u_dut.rx_busy;
      far_age_q  <= far_age == '1 ? far_age : far_age + 1'b1;
      if (32'(far_age) == TypeRead) begin
        far_type_hello_q <= u_dut.rx_busy && {sb_rx_q[1], u_dut.rx_shift[63:61]} == SbHello;
      end else if (!u_dut.rx_busy) begin
        far_type_hello_q <= 1'b0;
      end
      if (32'(far_age) == JustResetRead) far_just_reset_q <= sb_rx_q[1];
    end
  end

  // QUIET RUN MODEL
  // Cycles of sb_tx high in a row, held once they reach the run. A run is due from reset and from
  // each good HELLO with out_of_step set, until the next frame starts.
  localparam int unsigned QuietRun = 601;
  localparam int unsigned LateClocks = 601;

  logic [9:0] high_run_q;
  logic [9:0] high_run;  // with this cycle
  logic       quiet_due_q;
  logic       far_out_of_step;
  logic       frame_due;

  assign high_run = !sb_tx ? '0 : 32'(high_run_q) >= QuietRun ? high_run_q : high_run_q + 1'b1;
  assign far_out_of_step = u_dut.frame_good && frame.msg_type == SbHello && frame_hello.out_of_step;
  assign frame_due = (!u_dut.tx_busy || u_dut.tx_slot_end) &&
      (u_dut.ack_owed || u_dut.own_valid && u_dut.own_send_pending && !u_dut.own_cancel && !hold);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_run_q      <= '0;
      quiet_due_q     <= 1'b1;
      start_q         <= 1'b0;
      start_own_q     <= 1'b0;
      start_hello_q   <= 1'b0;
      start_in_step_q <= 1'b0;
      start_quiet_q   <= 1'b0;
    end else begin
      high_run_q      <= high_run;
      start_q         <= u_dut.start_frame;
      start_own_q     <= u_dut.send_own;
      start_hello_q   <= hello_q;
      start_in_step_q <= u_dut.rx_in_step;
      start_quiet_q   <= quiet_due_q;
      if (far_out_of_step) quiet_due_q <= 1'b1;
      else if (u_dut.start_frame) quiet_due_q <= 1'b0;
    end
  end

  // TIMER MODEL
  // Cycles the own message has waited since its frame, and whether that frame was a HELLO sent
  // out of step
  logic [16:0] wait_q;
  logic        late_q;
  logic [31:0] timeout;

  assign timeout = 32'(ctrl.sb_timeout) + (late_q ? LateClocks : 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
      late_q <= 1'b0;
    end else begin
      wait_q <= u_dut.own_waiting ? wait_q + 1'b1 : '0;
      if (start_q && start_own_q) late_q <= sent_msg.msg_type == SbHello && sent_hello.out_of_step;
    end
  end

  // OWN FRAME WAIT
  // Cycles in a row in which the own message is due and only a frame on the line keeps it
  logic       own_ready;
  logic [9:0] own_wait_q;

  assign own_ready = u_dut.own_valid && u_dut.own_send_pending && !u_dut.own_cancel &&
      !u_dut.ack_owed && !hold && (!quiet_due_q || 32'(high_run) >= QuietRun);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_wait_q <= '0;
    else own_wait_q <= own_ready && !u_dut.send_own ? own_wait_q + 1'b1 : '0;
  end

  // PROPERTIES
  always_comb begin
    if (first_q) assume (!rst_n);
    for (int c = 0; c < SbClients; c++) begin
      if (req_valid[c]) begin
        assume (req_msg[c].msg_type inside {SbHello, SbParam, SbRetrain, SbMap, SbCfgPropose,
                                            SbCfgAccept, SbRegRead, SbRegWrite, SbRegResp});
      end
    end

    if (rst_n) begin
      // One message at a time, each finished exactly once
      if (open_q && req_done == '0) assert (req_ready == '0);
      if (req_done != '0) assert (open_q && req_done == SbClients'(1) << client_q);
      if (failing) assert (open_q);

      // Done by its own ACK, or by a cancel where one is allowed
      if (req_done != '0) assert (ack_seen_q || closable_q);

      // An expiry with sb_retry_max retransmissions made fails the sideband, any earlier one
      // sends again, and the count never wraps
      assert (failing == fail_due_q);
      if (resend_due_q) assert (u_dut.own_valid && u_dut.own_send_pending);
      assert (32'(sends_q) <= 16);

      // Every new message received is delivered once, and a repeat of its tag is not
      assert (rx_valid == new_frame_q);
      if (rx_valid) assert (rx_msg.tag == new_tag_q);
      if (known_frame_q) assert (u_dut.ack_owed && u_dut.ack_tag == new_tag_q);
    end

    // Model against design state, so that induction closes at a small depth
    if (rst_n) begin
      assert (u_dut.next_tag == next_tag_q);
      if (u_dut.own_valid) begin
        assert (open_q);
        assert (u_dut.own_client == client_q);
        assert (32'(client_q) < SbClients);
        assert (u_dut.own_msg.tag == tag_q);
        assert (u_dut.own_hello == hello_q);
        assert (32'(sends_q) == 32'(u_dut.own_retries) + 32'(!u_dut.own_send_pending));
        assert (u_dut.own_sent == (sends_q != '0));
        assert (closable_q == !(u_dut.own_msg.msg_type inside {SbHello, SbParam}));
      end
      if (open_q && !u_dut.own_valid) assert (req_done != '0 || failing);
      if (failed_q) assert (failed && !open_q && !u_dut.own_valid);
      assert (u_dut.ack_in == ack_q);
      if (ack_q) assert (u_dut.ack_in_tag == ack_tag_q && u_dut.ack_in_hello == ack_hello_q);
      if (ack_q && ack_tag_q == tag_q && ack_hello_q == hello_q && u_dut.own_valid &&
          u_dut.own_sent) begin
        assert (matched_q);
      end
      if (matched_q) assert (ack_seen_q);
      assert (u_dut.rx_tag_valid == last_valid_q);
      if (last_valid_q) assert (u_dut.rx_last_tag == last_tag_q);
      assert (u_dut.quiet_wait == quiet_due_q);
      assert (u_dut.quiet_done == (32'(high_run_q) >= QuietRun - 1));
      if (!u_dut.quiet_done) assert (32'(u_dut.quiet_count) == 32'(high_run_q));
      assert (u_dut.own_timer == wait_q);
      if (u_dut.own_valid && u_dut.own_sent && !start_own_q) assert (u_dut.own_late == late_q);
      if (u_dut.tx_kill) assert (u_dut.tx_busy && u_dut.tx_own_frame);
      if (u_dut.tx_busy) assert (32'(u_dut.tx_bits_left) <= 74 && 32'(u_dut.tx_clock_count) < 8);

      // Own wait within the part of the slot gone by
      if (u_dut.tx_busy) begin
        assert (32'(own_wait_q) + 8 * 32'(u_dut.tx_bits_left) <= 592 + 32'(u_dut.tx_clock_count));
      end else begin
        assert (own_wait_q == '0);
      end

      // Receiver against the sb_rx history and the far frame age
      assert (u_dut.u_rx_sync.stage_q[0] == sb_rx_q[0]);
      assert (u_dut.rx_line == sb_rx_q[1] && u_dut.rx_prev == sb_rx_q[2]);
      if (u_dut.rx_busy) begin
        assert (32'(far_age) == 6 + 8 * 32'(u_dut.rx_index) - 32'(u_dut.rx_count));
        assert (32'(u_dut.rx_index) <= 73);
      end
      if (32'(far_age) <= TypeRead || !u_dut.rx_busy && 32'(far_age) != HoldLast) begin
        assert (!far_type_hello_q);
      end

      // The stop bit is 0 unless a cancel cut the frame, and nothing is received before the
      // receiver is in step
      if (u_dut.tx_busy && u_dut.tx_bits_left >= 2) begin
        assert (u_dut.tx_shift[u_dut.tx_bits_left-2] == 1'b0);
      end
      if (u_dut.tx_busy && u_dut.tx_bits_left == 1) assert (sb_tx == u_dut.tx_kill);
      if (u_dut.rx_busy) assert (u_dut.rx_in_step);

      // A frame held for a quiet run starts after 601 cycles of sb_tx high and not later
      if (start_q && start_quiet_q) assert (!sb_tx && 32'(high_run_q) >= QuietRun);
      if (frame_due && (!quiet_due_q || 32'(high_run) >= QuietRun)) assert (u_dut.start_frame);

      // Far HELLO hold. The receiver turns busy 3 cycles after a falling edge of sb_rx. Once the
      // type reads HELLO no own frame starts for cycles s + 39 to s + 591, or to s + 78 with
      // just_reset clear, so no own start bit is on sb_tx from s + 40 to s + 592 or s + 79.
      if (far_start) assert (!sb_rx_q[2] && sb_rx_q[3]);
      assert (u_dut.rx_reset_hello == hold);
      if (u_dut.rx_reset_hello) assert (32'(far_age) >= HoldFirst && 32'(far_age) <= HoldLast);
      if (hold) assert (!u_dut.send_own);
      if (u_dut.ack_owed) assert (!u_dut.send_own);

      // A due own message kept by nothing but the frame on the line starts within one slot
      assert (32'(own_wait_q) < OwnWaitMax);

      // An own HELLO tells whether the receiver was in step as it started
      if (start_q && start_own_q && start_hello_q) begin
        assert (sent_msg.msg_type == SbHello && sent_msg.tag == tag_q);
        assert (sent_hello.out_of_step == !start_in_step_q);
      end

      // The timeout, 601 clocks longer after a HELLO sent out of step
      if (u_dut.own_waiting) assert (u_dut.own_expired == (32'(wait_q) >= timeout));
    end

    cover (rst_n && rx_valid && last_valid_q);
    cover (rst_n && frame_in && !new_frame_q && u_dut.frame_duplicate);

    // Far HELLO hold raised, dropped at a clear just_reset bit, and keeping a due own message
    cover (rst_n && u_dut.rx_reset_hello);
    cover (rst_n && u_dut.rx_busy && far_type_hello_q && !far_just_reset_q &&
           32'(far_age) == HoldLastClear + 1 && !u_dut.rx_reset_hello);
    cover (rst_n && u_dut.rx_reset_hello && u_dut.own_valid && u_dut.own_send_pending &&
           !u_dut.own_cancel && !u_dut.ack_owed);
  end

endmodule
