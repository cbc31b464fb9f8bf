// Sideband controller: one serial wire each way with CRC-8 frames, ACK and retransmit.
module agd_sideband
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the sideband timeout and retry limit are read here.
    input  agd_ctrl_t                   ctrl,
    // verilator lint_on UNUSEDSIGNAL
    output logic                        sb_tx,
    input  logic                        sb_rx,
    input  logic        [SbClients-1:0] req_valid,
    output logic        [SbClients-1:0] req_ready,
    input  agd_sb_msg_t [SbClients-1:0] req_msg,
    output logic        [SbClients-1:0] req_done,
    // Pulse, drops the message in flight unless it is HELLO or PARAM
    input  logic                        cancel,
    output logic                        rx_valid,
    output agd_sb_msg_t                 rx_msg,
    output logic                        failed
);

  localparam int unsigned FrameMsgBits = $bits(agd_sb_msg_t);
  localparam int unsigned CrcBits = 8;
  localparam int unsigned FrameBits = FrameMsgBits + CrcBits + 2;  // start, message, CRC, stop
  localparam int unsigned FrameSlotBits = FrameBits + 1;  // one idle bit after the stop bit
  localparam int unsigned BitClocks = Cfg.SbBitClocks;
  localparam int unsigned HalfBit = BitClocks / 2;
  localparam int unsigned QuietClocks = FrameSlotBits * BitClocks;
  localparam int unsigned InStepClocks = FrameBits * BitClocks;
  localparam int unsigned BitCountBits = $clog2(BitClocks);
  localparam int unsigned SlotCountBits = $clog2(FrameSlotBits);
  localparam int unsigned QuietBits = $clog2(QuietClocks + 1);
  localparam int unsigned ClientBits = $clog2(SbClients);
  localparam int unsigned TimerBits = $bits(ctrl.sb_timeout) + 1;
  localparam int unsigned RetryBits = $bits(ctrl.sb_retry_max);

  // Longest hold of the far ACK of a HELLO sent out of step: its frame in progress, then a quiet run
  localparam int unsigned LateClocks = QuietClocks + 1;

  // Receive bit positions within a frame
  localparam int unsigned RxTypeLastBit = $bits(agd_sb_type_e);
  localparam int unsigned RxJustResetBit = SbTagBits + $bits(agd_sb_type_e) + 1;
  localparam int unsigned RxFirstCrcBit = FrameMsgBits + 1;
  localparam int unsigned RxStopBit = FrameBits - 1;

  // CLIENT ARBITER
  logic [SbClients-1:0] grant;
  logic [ClientBits-1:0] grant_index;
  logic accept;

  logic own_valid;
  logic [ClientBits-1:0] own_client;
  agd_sb_msg_t own_msg;
  logic own_send_pending;
  logic own_sent;
  logic own_waiting;
  logic [TimerBits-1:0] own_timer;
  logic [RetryBits-1:0] own_retries;
  logic [SbTagBits-1:0] next_tag;
  logic own_expired;
  logic own_acked;
  logic own_hello;
  logic own_late;  // HELLO sent out of step, its ACK may be held
  logic [TimerBits-1:0] own_timeout;
  logic own_cancel;
  logic hello_gate;  // closed from reset until our HELLO is acknowledged

  always_comb begin
    grant = '0;
    grant_index = '0;
    for (int c = SbClients - 1; c >= 0; c--) begin
      if (req_valid[c]) begin
        grant = '0;
        grant[c] = 1'b1;
        grant_index = ClientBits'(c);
      end
    end
  end

  // Nothing is taken in a cancel cycle, so a client may withdraw a request that was waiting.
  assign req_ready = (own_valid || failed || cancel) ? '0 : grant;
  assign accept = |(req_valid & req_ready);

  // FRAME CHOICE
  logic ack_owed;
  logic [SbTagBits-1:0] ack_tag;
  logic ack_hello;
  logic quiet_wait;  // next frame waits for a quiet run of sb_tx
  logic quiet_done;
  logic [QuietBits-1:0] quiet_count;
  logic rx_in_step;  // wire seen idle for a whole frame since reset
  logic hello_out_of_step;
  logic rx_reset_hello;  // far frame so far reads HELLO with just_reset

  logic tx_busy;
  logic [BitCountBits-1:0] tx_clock_count;
  logic [SlotCountBits-1:0] tx_bits_left;
  logic [FrameSlotBits-2:0] tx_shift;
  logic tx_own_frame;
  logic tx_kill;  // cancelled own frame, its stop bit goes out as 1
  logic tx_cut;
  logic tx_bit_end;
  logic tx_slot_end;
  logic tx_free;
  logic own_due;
  logic send_ack;
  logic send_own;
  logic start_frame;
  agd_sb_msg_t ack_msg;
  agd_sb_ack_t ack_payload;
  agd_sb_msg_t frame_msg;
  agd_sb_msg_t own_frame_msg;
  agd_sb_hello_t own_frame_hello;
  logic [CrcBits-1:0] frame_crc;

  assign tx_bit_end = tx_clock_count == BitCountBits'(BitClocks - 1);
  assign tx_slot_end = tx_busy && tx_bit_end && tx_bits_left == '0;
  assign tx_free = (!tx_busy || tx_slot_end) && (quiet_done || !quiet_wait);

  // An owed ACK takes the next slot ahead of any message. Two ends sending at once then
  // cannot deadlock, each waiting for an ACK that sits behind its own frame. Our own message also
  // waits while a far HELLO with just_reset arrives. The link reset that follows cancels it unless
  // it is HELLO or PARAM, and a frame of it started now would hold up the ACK of the HELLO.
  assign own_due = own_valid && own_send_pending;
  assign send_ack = tx_free && ack_owed;
  assign send_own = tx_free && !ack_owed && own_due && !own_cancel && !rx_reset_hello;
  assign start_frame = send_ack || send_own;

  always_comb begin
    ack_payload = '0;
    ack_payload.acked_tag = ack_tag;
    ack_payload.acked_hello = ack_hello;
    ack_msg = '0;
    ack_msg.msg_type = SbAck;
    ack_msg.payload = ack_payload;
  end

  // A HELLO tells the far end whether this receiver is in step yet, in every transmission.
  always_comb begin
    own_frame_hello = own_msg.payload;
    own_frame_hello.out_of_step = !rx_in_step;
    own_frame_msg = own_msg;
    if (own_hello) begin
      own_frame_msg.payload = own_frame_hello;
    end
  end

  assign frame_msg = send_ack ? ack_msg : own_frame_msg;
  assign frame_crc = agd_crc8(frame_msg, FrameMsgBits);

  // A cancelled frame already on the line is finished with a 1 stop bit, so the far receiver drops
  // it. Once the stop bit has started, the frame is left as it is.
  assign tx_cut = tx_busy && tx_own_frame && tx_bits_left > SlotCountBits'(1) &&
                  (tx_kill || own_cancel);

  // TRANSMIT SHIFTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_tx <= 1'b1;
      tx_busy <= 1'b0;
      tx_clock_count <= '0;
      tx_bits_left <= '0;
      tx_shift <= '1;
      tx_own_frame <= 1'b0;
      tx_kill <= 1'b0;
    end else begin
      if (tx_cut) begin
        tx_kill <= 1'b1;
      end
      if (start_frame) begin
        sb_tx <= 1'b0;
        tx_busy <= 1'b1;
        tx_clock_count <= '0;
        tx_bits_left <= SlotCountBits'(FrameSlotBits - 1);
        tx_shift <= {2'b10, frame_crc, frame_msg};
        tx_own_frame <= send_own;
        tx_kill <= 1'b0;
      end else if (tx_busy) begin
        tx_clock_count <= tx_clock_count + 1'b1;
        if (tx_bit_end) begin
          tx_clock_count <= '0;
          if (tx_bits_left == '0) begin
            tx_busy <= 1'b0;
            tx_kill <= 1'b0;
          end else begin
            sb_tx <= tx_shift[0] || (tx_cut && tx_bits_left == SlotCountBits'(2));
            tx_shift <= {1'b1, tx_shift[FrameSlotBits-2:1]};
            tx_bits_left <= tx_bits_left - 1'b1;
          end
        end
      end
    end
  end

  // QUIET RUN
  // The first frame after reset waits one slot so that a far receiver caught in a frame we cut
  // short has finished it. After a HELLO from a receiver out of step, the next frame waits for the
  // same run of ones, so that receiver is in step before the answer starts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_count <= '0;
      quiet_done  <= 1'b0;
    end else if (!sb_tx) begin
      quiet_count <= '0;
      quiet_done  <= 1'b0;
    end else if (!quiet_done) begin
      quiet_count <= quiet_count + 1'b1;
      quiet_done  <= quiet_count == QuietBits'(QuietClocks - 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_wait <= 1'b1;
    end else if (hello_out_of_step) begin
      quiet_wait <= 1'b1;
    end else if (start_frame) begin
      quiet_wait <= 1'b0;
    end
  end

  // OWN MESSAGE
  assign own_cancel = cancel && own_valid && !(own_msg.msg_type inside {SbHello, SbParam});
  assign own_waiting = own_valid && own_sent && !own_send_pending && !(tx_busy && tx_own_frame);
  assign own_timeout = own_late ? TimerBits'(ctrl.sb_timeout) + TimerBits'(LateClocks) :
                                  TimerBits'(ctrl.sb_timeout);
  assign own_expired = own_waiting && own_timer >= own_timeout;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_valid <= 1'b0;
      own_client <= '0;
      own_msg <= '0;
      own_send_pending <= 1'b0;
      own_sent <= 1'b0;
      own_timer <= '0;
      own_late <= 1'b0;
      own_retries <= '0;
      next_tag <= '0;
      failed <= 1'b0;
      req_done <= '0;
    end else begin
      req_done <= '0;

      if (accept) begin
        own_valid <= 1'b1;
        own_client <= grant_index;
        own_msg <= req_msg[grant_index];
        own_msg.tag <= next_tag;
        own_send_pending <= 1'b1;
        own_sent <= 1'b0;
        own_retries <= '0;
        next_tag <= next_tag + 1'b1;
      end

      if (send_own) begin
        own_send_pending <= 1'b0;
        own_sent <= 1'b1;
        own_late <= own_hello && !rx_in_step;
      end

      if (!own_waiting) begin
        own_timer <= '0;
      end else begin
        own_timer <= own_timer + 1'b1;
      end

      if (own_acked) begin
        own_valid <= 1'b0;
        own_send_pending <= 1'b0;
        req_done[own_client] <= 1'b1;
      end else if (own_cancel) begin
        own_valid <= 1'b0;
        own_send_pending <= 1'b0;
        req_done[own_client] <= 1'b1;
      end else if (own_expired) begin
        // The limit may have been lowered below the count in flight, so it is not an equality.
        if (own_retries >= ctrl.sb_retry_max) begin
          own_valid <= 1'b0;
          failed <= 1'b1;
        end else begin
          own_retries <= own_retries + 1'b1;
          own_send_pending <= 1'b1;
        end
      end
    end
  end

  // RECEIVE SAMPLER
  logic rx_line;
  logic rx_prev;
  logic [QuietBits-1:0] rx_idle_count;
  logic rx_busy;
  logic [BitCountBits-1:0] rx_count;
  logic [SlotCountBits-1:0] rx_index;
  logic [FrameMsgBits-1:0] rx_shift;
  logic [CrcBits-1:0] rx_crc;
  logic [CrcBits-1:0] rx_crc_calc;
  logic rx_sample;
  logic frame_good;
  agd_sb_msg_t frame_rx_msg;

  // The synchronizer resets low, so its reset value never counts toward the idle run below.
  agd_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_rx_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (sb_rx),
      .out_data(rx_line)
  );

  assign rx_sample = rx_busy && rx_count == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_prev <= 1'b0;
      rx_busy <= 1'b0;
      rx_count <= '0;
      rx_index <= '0;
      frame_good <= 1'b0;
    end else begin
      rx_prev <= rx_line;
      frame_good <= 1'b0;

      if (!rx_busy) begin
        if (rx_in_step && rx_prev && !rx_line) begin
          rx_busy  <= 1'b1;
          rx_count <= BitCountBits'(HalfBit - 1);
          rx_index <= '0;
        end
      end else if (rx_count != '0) begin
        rx_count <= rx_count - 1'b1;
      end else begin
        rx_count <= BitCountBits'(BitClocks - 1);
        rx_index <= rx_index + 1'b1;
        if (rx_index == '0 && rx_line) begin
          rx_busy <= 1'b0;
        end
        if (rx_index == SlotCountBits'(RxStopBit)) begin
          rx_busy <= 1'b0;
          frame_good <= !rx_line && rx_crc == rx_crc_calc;
        end
      end
    end
  end

  // FAR HELLO
  // Raised once the type bits read HELLO, dropped at a clear just_reset bit. It stays up through
  // the cycle that reports a good frame, so the ACK it owes is set before own messages may go.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_reset_hello <= 1'b0;
    end else if (!rx_busy) begin
      rx_reset_hello <= 1'b0;
    end else if (rx_sample && rx_index == SlotCountBits'(RxTypeLastBit)) begin
      rx_reset_hello <= {rx_line, rx_shift[FrameMsgBits-1-:RxTypeLastBit-1]} == SbHello;
    end else if (rx_sample && rx_index == SlotCountBits'(RxJustResetBit) && !rx_line) begin
      rx_reset_hello <= 1'b0;
    end
  end

  // A reset can land inside a far frame, and a falling edge in its tail would misframe every frame
  // sent after it at the minimum spacing. No run of ones inside a frame is as long as a frame, so
  // the hunt for a start bit waits until the wire has been high that long.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_idle_count <= '0;
      rx_in_step <= 1'b0;
    end else if (!rx_in_step) begin
      if (rx_line) begin
        rx_idle_count <= rx_idle_count + 1'b1;
        rx_in_step <= rx_idle_count == QuietBits'(InStepClocks - 1);
      end else begin
        rx_idle_count <= '0;
      end
    end
  end

  // Message and CRC bits arrive bit 0 first.
  always_ff @(posedge clk) begin
    if (rx_sample && rx_index != '0 && rx_index < SlotCountBits'(RxFirstCrcBit)) begin
      rx_shift <= {rx_line, rx_shift[FrameMsgBits-1:1]};
    end
    if (rx_sample && rx_index >= SlotCountBits'(RxFirstCrcBit) &&
        rx_index < SlotCountBits'(RxStopBit)) begin
      rx_crc <= {rx_line, rx_crc[CrcBits-1:1]};
    end
    rx_crc_calc <= agd_crc8(rx_shift, FrameMsgBits);
  end

  assign frame_rx_msg = rx_shift;

  // RECEIVE DISPATCH
  logic rx_tag_valid;
  logic [SbTagBits-1:0] rx_last_tag;
  logic frame_is_ack;
  logic frame_known;
  logic frame_hello;
  logic frame_duplicate;
  logic frame_taken;
  logic ack_in;
  logic [SbTagBits-1:0] ack_in_tag;
  logic ack_in_hello;
  // verilator lint_off UNUSEDSIGNAL
  // An ACK payload holds nothing but the tag and the HELLO flag, and only one HELLO bit is read.
  agd_sb_ack_t frame_ack;
  agd_sb_hello_t frame_hello_payload;
  // verilator lint_on UNUSEDSIGNAL

  assign frame_is_ack = frame_rx_msg.msg_type == SbAck;
  assign frame_known = frame_rx_msg.msg_type inside {SbHello, SbParam, SbRetrain, SbMap,
                                                     SbCfgPropose, SbCfgAccept, SbRegRead,
                                                     SbRegWrite, SbRegResp};
  assign frame_hello = frame_rx_msg.msg_type == SbHello;
  assign frame_hello_payload = frame_rx_msg.payload;
  assign hello_out_of_step = frame_good && frame_hello && frame_hello_payload.out_of_step;
  assign frame_duplicate = !frame_hello && rx_tag_valid && frame_rx_msg.tag == rx_last_tag;
  assign frame_ack = frame_rx_msg.payload;

  // Until our HELLO is acknowledged, any other frame may have been sent before our reset. It is
  // dropped without an ACK so that the far end does not take it as delivered.
  assign frame_taken = !hello_gate || (frame_is_ack ? frame_ack.acked_hello : frame_hello);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid <= 1'b0;
      rx_msg <= '0;
      rx_tag_valid <= 1'b0;
      rx_last_tag <= '0;
      ack_owed <= 1'b0;
      ack_tag <= '0;
      ack_hello <= 1'b0;
      ack_in <= 1'b0;
      ack_in_tag <= '0;
      ack_in_hello <= 1'b0;
    end else begin
      rx_valid <= 1'b0;
      ack_in   <= 1'b0;

      if (send_ack) begin
        ack_owed <= 1'b0;
      end

      if (frame_good && frame_taken && frame_is_ack) begin
        ack_in <= 1'b1;
        ack_in_tag <= frame_ack.acked_tag;
        ack_in_hello <= frame_ack.acked_hello;
      end

      if (frame_good && frame_taken && frame_known) begin
        ack_owed  <= 1'b1;
        ack_tag   <= frame_rx_msg.tag;
        ack_hello <= frame_hello;
        if (!frame_duplicate) begin
          rx_valid <= 1'b1;
          rx_msg   <= frame_rx_msg;
        end
        if (frame_hello) begin
          rx_tag_valid <= 1'b0;
        end else begin
          rx_tag_valid <= 1'b1;
          rx_last_tag  <= frame_rx_msg.tag;
        end
      end
    end
  end

  // Tags restart at 0 after a reset, so an old ACK can carry the tag of a new HELLO. The HELLO
  // flag must match as well.
  assign own_hello = own_msg.msg_type == SbHello;
  assign own_acked = ack_in && own_valid && own_sent && ack_in_tag == own_msg.tag &&
                     ack_in_hello == own_hello;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hello_gate <= 1'b1;
    end else if (own_acked && own_hello) begin
      hello_gate <= 1'b0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  initial begin
    assert (BitClocks >= 4)
    else $fatal(1, "agd_sideband needs at least 4 clocks per bit");
  end

  // Client handshakes. A register response due at the remote client may take the place of its
  // waiting register request, so that responses go ahead of requests.
  for (genvar c = 0; c < SbClients; c++) begin : g_client_assert
    assert property (req_valid[c] && !req_ready[c] && !cancel |=> req_valid[c] && ($stable(
        req_msg[c]
    ) || $past(
        req_msg[c].msg_type
    ) inside {SbRegRead, SbRegWrite} && req_msg[c].msg_type == SbRegResp));
    assert property (req_valid[c] |-> req_msg[c].msg_type inside {SbHello, SbParam, SbRetrain,
                                                                   SbMap, SbCfgPropose,
                                                                   SbCfgAccept, SbRegRead,
                                                                   SbRegWrite, SbRegResp});
  end
  assert property ($onehot0(req_ready));
  assert property ($onehot0(req_done));
  assert property (accept |-> !own_valid && !failed);
  assert property (|req_done |-> !own_valid);

  // Frame timing
  assert property (!start_frame && !(tx_busy && tx_bit_end) |=> $stable(sb_tx));
  assert property (start_frame |=> !sb_tx && tx_busy);
  assert property (!tx_busy |-> sb_tx);
  assert property (tx_busy && tx_bits_left == '0 |-> sb_tx);
  assert property (tx_busy && tx_bits_left == SlotCountBits'(1) |-> sb_tx == tx_kill);
  assert property (start_frame |-> quiet_done || !quiet_wait);
  assert property (own_waiting && own_late |-> own_hello);
  assert property (rx_busy |-> rx_in_step);
  assert property (rx_in_step |=> rx_in_step);
  assert property (rx_busy && rx_count != '0 |=> rx_busy);

  // ACK never blocked: an owed ACK starts within one slot once the line may be used
  int unsigned ack_wait;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ack_wait <= 0;
    else if (!ack_owed || send_ack || (quiet_wait && !quiet_done)) ack_wait <= 0;
    else ack_wait <= ack_wait + 1;
  end
  assert property (ack_wait <= QuietClocks);

  assert property (failed |=> failed);
  assert property (rx_valid |-> rx_msg.msg_type != SbAck);

  // Cancel
  assert property (cancel |-> req_ready == '0);
  assert property (own_cancel |=> !own_valid && |req_done);
  assert property (own_valid && own_msg.msg_type inside {SbHello, SbParam} |-> !own_cancel);
  assert property (tx_kill |-> tx_busy && tx_own_frame);

  // HELLO gate
  assert property (accept && hello_gate |-> req_msg[grant_index].msg_type == SbHello);
  assert property (hello_gate && frame_good && !frame_hello |=> !rx_valid);
  assert property (send_ack && hello_gate |-> ack_hello);
  assert property (!hello_gate |=> !hello_gate);

  // Exactly once
  a_fail_at_limit :
  assert property (own_expired && own_retries >= ctrl.sb_retry_max && !own_acked && !own_cancel
                   |=> failed && !own_valid);

  a_resend_below_limit :
  assert property (own_expired && own_retries < ctrl.sb_retry_max && !own_acked && !own_cancel
                   |=> own_valid && own_send_pending && !failed);

  a_new_frame_delivered :
  assert property (frame_good && frame_taken && frame_known && !frame_duplicate |=>
                   rx_valid && rx_msg == $past(
      frame_rx_msg
  ));

  a_duplicate_dropped :
  assert property (frame_good && frame_taken && frame_duplicate |=> !rx_valid);

  // At most 2 ** RetryBits transmissions of one message
  int unsigned own_sends;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_sends <= 0;
    else if (accept) own_sends <= 0;
    else if (send_own) own_sends <= own_sends + 1;
  end

  a_send_limit :
  assert property (own_sends <= 2 ** RetryBits);

  // Quiet run
  int unsigned tx_high_run;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tx_high_run <= 0;
    else if (!sb_tx) tx_high_run <= 0;
    else if (tx_high_run <= QuietClocks) tx_high_run <= tx_high_run + 1;
  end

  a_quiet_before_frame :
  assert property (start_frame && quiet_wait |=> !sb_tx && tx_high_run > QuietClocks);

  a_frame_after_quiet :
  assert property ((!tx_busy || tx_slot_end) &&
                   (ack_owed || own_due && !own_cancel && !rx_reset_hello) &&
                   (!quiet_wait || sb_tx && tx_high_run >= QuietClocks) |-> start_frame);

  // HELLO state as sent
  // verilator lint_off UNUSEDSIGNAL
  agd_sb_msg_t   tx_shift_msg;
  agd_sb_hello_t tx_shift_hello;
  // verilator lint_on UNUSEDSIGNAL
  assign tx_shift_msg   = tx_shift[FrameMsgBits-1:0];
  assign tx_shift_hello = tx_shift_msg.payload;

  a_hello_out_of_step :
  assert property (send_own && own_hello |=> tx_shift_msg.msg_type == SbHello &&
                   tx_shift_hello.out_of_step == !$past(
      rx_in_step
  ));

  // Far HELLO with just_reset
  a_hold_for_reset_hello :
  assert property (rx_reset_hello |-> !send_own);

  a_reset_hello_acked_first :
  assert property (rx_reset_hello && frame_good && frame_taken |=> ack_owed);

  a_late_from_frame :
  assert property (send_own |=> own_late == (tx_shift_msg.msg_type == SbHello &&
                                             tx_shift_hello.out_of_step));

  // Far frame age, 0 in the cycle its start bit is first low at sb_rx. The sampler finds the edge
  // at age 2, behind the synchronizer, and reads bit k at age k * BitClocks + HalfBit + 2.
  localparam int unsigned RxReadDelay = HalfBit + 2;
  localparam int unsigned HoldFirst = RxTypeLastBit * BitClocks + RxReadDelay + 1;
  localparam int unsigned HoldLastClear = RxJustResetBit * BitClocks + RxReadDelay;
  localparam int unsigned HoldLast = RxStopBit * BitClocks + RxReadDelay + 1;

  int unsigned rx_age;
  logic rx_type_hello;
  logic rx_just_reset;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rx_age <= HoldLast + 1;
    else if (!rx_busy && rx_in_step && rx_prev && !rx_line) rx_age <= 3;
    else if (rx_age <= HoldLast) rx_age <= rx_age + 1;
  end
  always_ff @(posedge clk) begin
    if (rx_age == HoldFirst - 1) begin
      rx_type_hello <= rx_busy && {rx_line, rx_shift[FrameMsgBits-1-:RxTypeLastBit-1]} == SbHello;
    end
    if (rx_age == HoldLastClear) rx_just_reset <= rx_line;
  end

  a_hold_within_frame :
  assert property (rx_reset_hello |-> rx_age >= HoldFirst && rx_age <= HoldLast);

  a_hold_while_hello :
  assert property (rx_age >= HoldFirst && rx_age <= HoldLast |->
                   rx_reset_hello == (rx_type_hello && (rx_age <= HoldLastClear || rx_just_reset)));

  // Own frame within one slot once no owed ACK, quiet run or far HELLO keeps it
  int unsigned own_wait;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_wait <= 0;
    else if (!own_due || own_cancel || ack_owed || rx_reset_hello || (quiet_wait && !quiet_done) ||
             send_own)
      own_wait <= 0;
    else own_wait <= own_wait + 1;
  end

  a_own_within_slot :
  assert property (own_wait < QuietClocks);
`endif

endmodule
