// Self-checking testbench of the stream and coherence ports.
module agd_port_bench
  import agd_pkg::*;
();

  localparam int unsigned CohChannels = 4;
  localparam int unsigned DataSlots = AxiDataBits / SlotBits;
  localparam int unsigned RunCycles = 20000;
  localparam int unsigned FullRateStart = 2000;
  localparam int unsigned FullRateEnd = 2400;

  logic clk;
  logic rst_n;
  logic enable;
  logic quiesce_req;

  // STREAM PORT
  agd_str_req_t str_tx_req;
  agd_str_rsp_t str_tx_rsp;
  agd_str_req_t str_rx_req;
  agd_str_rsp_t str_rx_rsp;
  logic str_msg_valid;
  logic str_msg_ready;
  agd_msg_t str_msg;
  logic str_in_valid;
  logic str_in_ready;
  agd_msg_t str_in_msg;
  logic str_quiesce_req;
  logic str_quiesce_ack;
  logic str_quiesced;

  agd_str_port u_str_port (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (enable),
      .str_tx_req       (str_tx_req),
      .str_tx_rsp       (str_tx_rsp),
      .str_rx_req       (str_rx_req),
      .str_rx_rsp       (str_rx_rsp),
      .tx_msg_valid     (str_msg_valid),
      .tx_msg_ready     (str_msg_ready),
      .tx_msg           (str_msg),
      .rx_msg_valid     (str_in_valid),
      .rx_msg_ready     (str_in_ready),
      .rx_msg           (str_in_msg),
      .quiesce_req      (quiesce_req),
      .stack_quiesce_req(str_quiesce_req),
      .stack_quiesce_ack(str_quiesce_ack),
      .quiesced         (str_quiesced)
  );

  // COHERENCE PORT
  agd_coh_req_t coh_tx_req;
  agd_coh_rsp_t coh_tx_rsp;
  agd_coh_req_t coh_rx_req;
  agd_coh_rsp_t coh_rx_rsp;
  logic [CohChannels-1:0] coh_msg_valid;
  logic [CohChannels-1:0] coh_msg_ready;
  agd_msg_t [CohChannels-1:0] coh_msg;
  logic [CohChannels-1:0] coh_in_valid;
  logic [CohChannels-1:0] coh_in_ready;
  agd_msg_t [CohChannels-1:0] coh_in_msg;
  logic coh_quiesce_req;
  logic coh_quiesce_ack;
  logic coh_quiesced;

  agd_coh_port u_coh_port (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (enable),
      .coh_tx_req       (coh_tx_req),
      .coh_tx_rsp       (coh_tx_rsp),
      .coh_rx_req       (coh_rx_req),
      .coh_rx_rsp       (coh_rx_rsp),
      .tx_msg_valid     (coh_msg_valid),
      .tx_msg_ready     (coh_msg_ready),
      .tx_msg           (coh_msg),
      .rx_msg_valid     (coh_in_valid),
      .rx_msg_ready     (coh_in_ready),
      .rx_msg           (coh_in_msg),
      .quiesce_req      (quiesce_req),
      .stack_quiesce_req(coh_quiesce_req),
      .stack_quiesce_ack(coh_quiesce_ack),
      .quiesced         (coh_quiesced)
  );

  // RANDOM NUMBERS
  longint unsigned rng;

  function automatic int unsigned rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[47:16];
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand32() % 100) < percent;
  endfunction

  function automatic logic [SlotBits-1:0] rand_slot();
    return {rand32(), rand32(), rand32(), rand32()};
  endfunction

  // Interfaces: stream, then the four coherence channels, each way
  localparam int unsigned NumLinks = 1 + CohChannels;

  agd_msg_t tx_expected[NumLinks][$];
  agd_msg_t rx_expected[NumLinks][$];
  int unsigned tx_count[NumLinks];
  int unsigned rx_count[NumLinks];
  int unsigned full_rate_beats;
  int unsigned errors;
  int unsigned cycle;
  bit active;
  int unsigned seed;
  string test_name;
  bit stack_stopped;
  int unsigned ack_delay;
  int unsigned quiesced_seen;

  task automatic error(string text);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %0d: cycle %0d: %s", errors, cycle, text);
    end
  endtask

  // Expected message of a stream beat, from the stream message layout
  function automatic agd_msg_t stream_msg(agd_str_req_t beat);
    agd_msg_t message;
    message = '0;
    message[0][63:0] = beat.tkeep;
    message[0][95:64] = beat.tuser;
    message[0][96] = beat.tlast;
    for (int slot = 0; slot < DataSlots; slot++) begin
      message[1+slot] = beat.tdata[SlotBits*slot+:SlotBits];
    end
    return message;
  endfunction

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    quiesce_req = 1'b0;
    str_tx_req = '0;
    str_rx_rsp = '0;
    str_msg_ready = 1'b0;
    str_in_valid = 1'b0;
    str_in_msg = '0;
    str_quiesce_ack = 1'b0;
    coh_tx_req = '0;
    coh_rx_rsp = '0;
    coh_msg_ready = '0;
    coh_in_valid = '0;
    coh_in_msg = '0;
    coh_quiesce_ack = 1'b0;
    errors = 0;
    cycle = 0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    active = test_name == "ports";
    if (active) begin
      rng = 64'h2545_F491_4F6C_DD1D ^ (64'(seed) * 64'hBF58_476D_1CE4_E5B9);
      void'(rand32());
      run();
    end
  end

  always #1 if (active) clk = !clk;

  task automatic run();
    // From the second cycle of reset, when every flop has seen it
    @(posedge clk);
    repeat (4) begin
      @(posedge clk);
      if (str_tx_rsp.tready || str_in_ready || coh_tx_rsp != '0 || coh_in_ready != '0) begin
        error("a ready is high in reset");
      end
    end
    rst_n <= 1'b1;
    while (cycle < RunCycles) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    for (int link = 0; link < NumLinks; link++) begin
      if (tx_count[link] < 100 || rx_count[link] < 100) begin
        error($sformatf(
              "interface %0d moved only %0d and %0d messages", link, tx_count[link], rx_count[link]
              ));
      end
    end
    if (full_rate_beats < (FullRateEnd - FullRateStart) - 8) begin
      error($sformatf(
            "only %0d stream beats in %0d cycles at full rate",
            full_rate_beats,
            FullRateEnd - FullRateStart
            ));
    end
    if (quiesced_seen == 0) begin
      error("quiesced never seen");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  endtask

  // CYCLE MODEL
  bit prev_tx_hold[NumLinks];
  agd_msg_t prev_tx_msg[NumLinks];
  bit prev_rx_hold;
  agd_str_req_t prev_rx_beat;

  function automatic bit full_rate();
    return cycle >= FullRateStart && cycle < FullRateEnd;
  endfunction

  function automatic bit quiesce_phase();
    return cycle >= 8000 && cycle < 9000;
  endfunction

  always @(posedge clk) begin
    if (active && rst_n) begin
      cycle++;
      check_ready_rules();
      check_transmit();
      check_receive();
      check_quiesce();
      drive();
    end
  end

  task automatic check_ready_rules();
    if (str_tx_rsp.tready && !(enable && str_msg_ready)) begin
      error("TREADY high with the port disabled or the queue full");
    end
    for (int chan = 0; chan < CohChannels; chan++) begin
      logic ready;
      ready = (chan == 0) ? coh_tx_rsp.req_ready : (chan == 1) ? coh_tx_rsp.snp_ready :
          (chan == 2) ? coh_tx_rsp.rsp_ready : coh_tx_rsp.data_ready;
      if (ready && !(enable && coh_msg_ready[chan])) begin
        error($sformatf("coherence channel %0d ready with the port disabled or full", chan));
      end
    end
  endtask

  task automatic check_transmit();
    // Source handshakes queue the expected messages
    if (str_tx_req.tvalid && str_tx_rsp.tready) begin
      tx_expected[0].push_back(stream_msg(str_tx_req));
      if (full_rate()) begin
        full_rate_beats++;
      end
    end
    for (int chan = 0; chan < CohChannels; chan++) begin
      agd_msg_t message;
      message = '0;
      case (chan)
        0:
        if (coh_tx_req.req_valid && coh_tx_rsp.req_ready) begin
          message[0] = coh_tx_req.req;
          tx_expected[1+chan].push_back(message);
        end
        1:
        if (coh_tx_req.snp_valid && coh_tx_rsp.snp_ready) begin
          message[0] = coh_tx_req.snp;
          tx_expected[1+chan].push_back(message);
        end
        2:
        if (coh_tx_req.rsp_valid && coh_tx_rsp.rsp_ready) begin
          message[0] = coh_tx_req.rsp;
          tx_expected[1+chan].push_back(message);
        end
        default:
        if (coh_tx_req.data_valid && coh_tx_rsp.data_ready) begin
          message[0] = coh_tx_req.data_hdr;
          for (int slot = 0; slot < DataSlots; slot++) begin
            message[1+slot] = coh_tx_req.data[SlotBits*slot+:SlotBits];
          end
          tx_expected[1+chan].push_back(message);
        end
      endcase
    end

    // Messages to the packer, in order and held under backpressure
    for (int link = 0; link < NumLinks; link++) begin
      logic valid;
      logic ready;
      agd_msg_t message;
      valid   = (link == 0) ? str_msg_valid : coh_msg_valid[link-1];
      ready   = (link == 0) ? str_msg_ready : coh_msg_ready[link-1];
      message = (link == 0) ? str_msg : coh_msg[link-1];
      if (prev_tx_hold[link] && (!valid || message != prev_tx_msg[link])) begin
        error($sformatf("transmit message %0d changed before it was taken", link));
      end
      prev_tx_hold[link] = valid && !ready;
      prev_tx_msg[link]  = message;
      if (valid && ready) begin
        if (tx_expected[link].size() == 0) begin
          error($sformatf("transmit message %0d that no source sent", link));
        end else begin
          agd_msg_t expected;
          expected = tx_expected[link].pop_front();
          if (message != expected) begin
            error($sformatf("transmit message %0d does not match its source beat", link));
          end
        end
        tx_count[link]++;
      end
    end
  endtask

  task automatic check_receive();
    // Buffer handshakes queue the expected beats
    if (str_in_valid && str_in_ready) begin
      rx_expected[0].push_back(str_in_msg);
    end
    for (int chan = 0; chan < CohChannels; chan++) begin
      if (coh_in_valid[chan] && coh_in_ready[chan]) begin
        rx_expected[1+chan].push_back(coh_in_msg[chan]);
      end
    end

    if (prev_rx_hold && (!str_rx_req.tvalid || str_rx_req != prev_rx_beat)) begin
      error("stream beat changed before the sink took it");
    end
    prev_rx_hold = str_rx_req.tvalid && !str_rx_rsp.tready;
    prev_rx_beat = str_rx_req;

    if (str_rx_req.tvalid && str_rx_rsp.tready) begin
      if (rx_expected[0].size() == 0) begin
        error("stream beat that no message carried");
      end else begin
        agd_msg_t message;
        agd_str_req_t expected;
        message = rx_expected[0].pop_front();
        expected = '0;
        expected.tvalid = 1'b1;
        expected.tkeep = message[0][63:0];
        expected.tuser = message[0][95:64];
        expected.tlast = message[0][96];
        for (int slot = 0; slot < DataSlots; slot++) begin
          expected.tdata[SlotBits*slot+:SlotBits] = message[1+slot];
        end
        if (str_rx_req != expected) begin
          error("stream beat does not match its message");
        end
      end
      rx_count[0]++;
    end

    for (int chan = 0; chan < CohChannels; chan++) begin
      logic valid;
      logic ready;
      logic [SlotBits-1:0] header;
      valid = (chan == 0) ? coh_rx_req.req_valid : (chan == 1) ? coh_rx_req.snp_valid :
          (chan == 2) ? coh_rx_req.rsp_valid : coh_rx_req.data_valid;
      ready = (chan == 0) ? coh_rx_rsp.req_ready : (chan == 1) ? coh_rx_rsp.snp_ready :
          (chan == 2) ? coh_rx_rsp.rsp_ready : coh_rx_rsp.data_ready;
      header = (chan == 0) ? coh_rx_req.req : (chan == 1) ? coh_rx_req.snp :
          (chan == 2) ? coh_rx_req.rsp : coh_rx_req.data_hdr;
      if (valid && ready) begin
        if (rx_expected[1+chan].size() == 0) begin
          error($sformatf("coherence channel %0d delivered a message never received", chan));
        end else begin
          agd_msg_t message;
          message = rx_expected[1+chan].pop_front();
          if (header != message[0]) begin
            error($sformatf("coherence channel %0d header wrong", chan));
          end
          if (chan == 3) begin
            for (int slot = 0; slot < DataSlots; slot++) begin
              if (coh_rx_req.data[SlotBits*slot+:SlotBits] != message[1+slot]) begin
                error("coherence data wrong");
              end
            end
          end
        end
        rx_count[1+chan]++;
      end
    end
  endtask

  // The stacks stop sending once asked to quiesce and acknowledge after a while
  task automatic check_quiesce();
    if (str_quiesce_req != coh_quiesce_req) begin
      error("quiesce requests differ between the ports");
    end
    if ((str_quiesced && !str_quiesce_ack) || (coh_quiesced && !coh_quiesce_ack)) begin
      error("quiesced without the stack acknowledge");
    end
    if (str_quiesced && str_msg_valid) begin
      error("stream port quiesced while holding a beat");
    end
    if (coh_quiesced && (coh_msg_valid != '0)) begin
      error("coherence port quiesced while holding a message");
    end
    if (str_quiesced && coh_quiesced) begin
      quiesced_seen++;
    end
  endtask

  task automatic drive();
    bit stream_full;
    stream_full = full_rate();

    // Port enable drops now and then outside the full-rate window
    if (!stream_full && chance(1)) begin
      enable <= !enable;
    end else if (stream_full) begin
      enable <= 1'b1;
    end
    quiesce_req <= quiesce_phase();
    stack_stopped = str_quiesce_req;
    if (stack_stopped) begin
      if (ack_delay < 20) begin
        ack_delay++;
      end
    end else begin
      ack_delay = 0;
    end
    str_quiesce_ack <= stack_stopped && ack_delay >= 20 && !str_tx_req.tvalid;
    coh_quiesce_ack <= stack_stopped && ack_delay >= 20 &&
        !(coh_tx_req.req_valid || coh_tx_req.snp_valid || coh_tx_req.rsp_valid ||
          coh_tx_req.data_valid);

    // Stream source: holds a beat until TREADY
    if (!(str_tx_req.tvalid && !str_tx_rsp.tready)) begin
      if (!stack_stopped && (stream_full || chance(60))) begin
        str_tx_req.tvalid <= 1'b1;
        str_tx_req.tdata  <= {DataSlots{rand_slot()}};
        str_tx_req.tkeep  <= {rand32(), rand32()};
        str_tx_req.tuser  <= rand32();
        str_tx_req.tlast  <= 1'(rand32());
      end else begin
        str_tx_req.tvalid <= 1'b0;
      end
    end
    str_msg_ready <= stream_full || chance(70);

    // Coherence sources
    if (!(coh_tx_req.req_valid && !coh_tx_rsp.req_ready)) begin
      coh_tx_req.req_valid <= !stack_stopped && chance(50);
      coh_tx_req.req <= rand_slot();
    end
    if (!(coh_tx_req.snp_valid && !coh_tx_rsp.snp_ready)) begin
      coh_tx_req.snp_valid <= !stack_stopped && chance(50);
      coh_tx_req.snp <= rand_slot();
    end
    if (!(coh_tx_req.rsp_valid && !coh_tx_rsp.rsp_ready)) begin
      coh_tx_req.rsp_valid <= !stack_stopped && chance(50);
      coh_tx_req.rsp <= rand_slot();
    end
    if (!(coh_tx_req.data_valid && !coh_tx_rsp.data_ready)) begin
      coh_tx_req.data_valid <= !stack_stopped && chance(50);
      coh_tx_req.data_hdr <= rand_slot();
      coh_tx_req.data <= {DataSlots{rand_slot()}};
    end
    for (int chan = 0; chan < CohChannels; chan++) begin
      coh_msg_ready[chan] <= chance(70);
    end

    // Receive buffers: hold a message until taken; the far end is quiet while quiescing
    if (!(str_in_valid && !str_in_ready)) begin
      agd_msg_t message;
      for (int slot = 0; slot < MaxMsgSlots; slot++) begin
        message[slot] = rand_slot();
      end
      message[0][127:97] = '0;
      str_in_valid <= !quiesce_phase() && chance(60);
      str_in_msg   <= message;
    end
    for (int chan = 0; chan < CohChannels; chan++) begin
      if (!(coh_in_valid[chan] && !coh_in_ready[chan])) begin
        agd_msg_t message;
        message = '0;
        for (int slot = 0; slot < MaxMsgSlots; slot++) begin
          if (chan == 3 || slot == 0) begin
            message[slot] = rand_slot();
          end
        end
        coh_in_valid[chan] <= !quiesce_phase() && chance(50);
        coh_in_msg[chan]   <= message;
      end
    end
    str_rx_rsp.tready <= chance(70);
    coh_rx_rsp.req_ready <= chance(70);
    coh_rx_rsp.snp_ready <= chance(70);
    coh_rx_rsp.rsp_ready <= chance(70);
    coh_rx_rsp.data_ready <= chance(70);
  endtask

endmodule
