// Self-checking packer testbench at one configuration.
module agd_packer_bench
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    parameter string Suffix = ""
) ();

  localparam int unsigned BeatBits = agd_beat_bits(Cfg);
  localparam int unsigned BeatSlots = agd_beat_slots(Cfg);
  localparam int unsigned FlitBeats = agd_flit_beats(Cfg);
  localparam int unsigned MaxVcsPerBeat = 5;
  localparam int unsigned SaturatedSlots = 15;
  localparam int unsigned CreditMax = 16;
  // Stream port in to packer output is budgeted at four cycles, one of them in the port
  localparam int unsigned PackerLatency = 3;

  // DUT
  logic clk;
  logic rst_n;
  agd_ctrl_t ctrl;
  logic flush;
  logic [NumVcs-1:0] msg_valid;
  logic [NumVcs-1:0] msg_ready;
  agd_msg_t [NumVcs-1:0] msg;
  logic [NumVcs-1:0][4:0] credit_avail;
  logic [NumVcs-1:0][3:0] credit_take;
  logic out_valid;
  logic out_ready;
  logic [BeatBits-1:0] out_data;
  logic out_last;
  agd_flit_hdr_t out_hdr;
  logic [NumVcs-1:0] queue_empty;

  agd_packer #(
      .Cfg(Cfg)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctrl        (ctrl),
      .flush       (flush),
      .msg_valid   (msg_valid),
      .msg_ready   (msg_ready),
      .msg         (msg),
      .credit_avail(credit_avail),
      .credit_take (credit_take),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_data    (out_data),
      .out_last    (out_last),
      .out_hdr     (out_hdr),
      .queue_empty (queue_empty)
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

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + rand32() % (high - low + 1);
  endfunction

  // TEST KNOBS
  string test_name;
  string base_name;
  bit active;
  int unsigned seed;
  int unsigned msgs_per_vc;  // 0: sources never stop
  int unsigned run_cycles;
  int unsigned warmup_cycles;
  int unsigned gap_percent[NumVcs];
  int unsigned ready_percent;
  int unsigned b_percent;
  bit credit_scarce;
  int unsigned grant_percent;
  int unsigned flush_period;  // 0: no flush
  bit check_saturation;
  bit check_shares;
  bit check_fast_served;
  bit check_latency;
  bit check_rate;  // messages per cycle of the one enabled VC
  bit check_end_beats;  // a lone VC must end a message in nearly every beat
  bit check_split;
  int unsigned rate_vc;
  int unsigned reset_period;  // 0: no reset after the first
  bit rsp_credit_none;  // VC 2 is never granted a credit
  int unsigned cap_period;  // 0: fixed fast-path cap
  bit [NumVcs-1:0] vc_enabled;
  bit check_hand_over;  // flits of a lone stream against the 8-beat start and close rules

  // Fast-path slots a flit may hold at a cap setting, where a cap of 0 counts as 1
  function automatic int unsigned cap_slots(logic [3:0] cap);
    return (cap == '0) ? 1 : int'(cap);
  endfunction

  // Message length by the format rules
  function automatic int unsigned ref_len(int unsigned vc, agd_msg_t message);
    case (vc)
      0, 3, 4, 5: return 1;
      2: return message[0][0] ? 1 : 5;
      default: return 5;
    endcase
  endfunction

  // HAND-OVER MODEL
  // Flits of VC 7 alone by the arbitration rules for 8-beat flits: two slots a beat and one in
  // the last, a lone message held while the offered flit is at one of its first five beats,
  // and the flit being filled closed when the offered flit's last beat is accepted.
  localparam int unsigned HoldBeats = 5;
  localparam int unsigned StreamSlots = 5;

  int unsigned model_waiting[$];  // slots left to pack per message
  bit model_offer_valid;
  int unsigned model_offer_beat;
  int unsigned model_offer_used;
  int unsigned model_work_used;
  int unsigned model_work_beat;
  bit model_closed;
  int unsigned held_cycles;
  int unsigned forced_closes;

  task automatic hand_over_step();
    bit accepted;
    bit last_taken;
    bit crossbar_free;
    bit close;

    // Offered flit against the model
    if (out_valid != model_offer_valid) begin
      error($sformatf("out_valid %0d, model %0d", out_valid, model_offer_valid));
    end else if (out_valid) begin
      if (beat_index != model_offer_beat) begin
        error($sformatf("beat %0d offered, model beat %0d", beat_index, model_offer_beat));
      end
      if (beat_index == 0 && int'(out_hdr.used_slots) != model_offer_used) begin
        error($sformatf("flit with %0d slots, model %0d", out_hdr.used_slots, model_offer_used));
      end
    end

    if (msg_valid[VcStream] && msg_ready[VcStream]) begin
      model_waiting.push_back(StreamSlots);
    end
    accepted = model_offer_valid && out_ready;
    last_taken = accepted && model_offer_beat == FlitBeats - 1;
    crossbar_free = !model_offer_valid || last_taken;

    // Beat fill
    close = 0;
    if (!model_closed) begin
      if (model_work_used == 0 && model_offer_valid && model_offer_beat < HoldBeats &&
          model_waiting.size() <= 1) begin
        held_cycles += int'(model_waiting.size() == 1);
      end else begin
        int unsigned room;
        int unsigned legal;
        int unsigned take;
        int unsigned left;
        room  = (model_work_beat == FlitBeats - 1) ? BeatSlots - 1 : BeatSlots;
        legal = 0;
        if (model_waiting.size() != 0) begin
          legal = model_waiting[0] + ((model_waiting.size() > 1) ? StreamSlots - 1 : 0);
        end
        take = (legal < room) ? legal : room;
        left = take;
        while (left != 0) begin
          int unsigned part;
          part = (left < model_waiting[0]) ? left : model_waiting[0];
          model_waiting[0] -= part;
          left -= part;
          if (model_waiting[0] == 0) begin
            void'(model_waiting.pop_front());
          end
        end
        model_work_used += take;
        if (model_work_used != 0 && (take < room || model_work_beat == FlitBeats - 1 ||
                                     last_taken)) begin
          close = 1;
          forced_closes += int'(take == room && model_work_beat != FlitBeats - 1);
        end else if (take == room) begin
          model_work_beat++;
        end
      end
    end

    // Crossbar
    if (last_taken) begin
      model_offer_valid = 0;
    end else if (accepted) begin
      model_offer_beat++;
    end
    if ((model_closed || close) && crossbar_free) begin
      model_offer_valid = 1;
      model_offer_beat = 0;
      model_offer_used = model_work_used;
      model_work_used = 0;
      model_work_beat = 0;
      model_closed = 0;
    end else if (close) begin
      model_closed = 1;
    end
  endtask

  // MODEL STATE
  agd_msg_t sent[NumVcs][$];
  int unsigned made[NumVcs];
  int unsigned delivered[NumVcs];
  int unsigned released[NumVcs];
  int unsigned lost[NumVcs];
  int unsigned emptied[NumVcs];  // queued AXI messages dropped by a flush
  int unsigned slot_pos[NumVcs];
  int unsigned flit_next[NumVcs];
  int unsigned flit_pos[NumVcs];
  int unsigned adv[NumVcs];
  int unsigned consumed[NumVcs];
  int unsigned starts_seen[NumVcs];
  int unsigned flit_starts[NumVcs];
  int unsigned credit_delay[NumVcs];
  int unsigned share_slots[NumVcs];
  int unsigned flit_fast;
  int unsigned cap_peak[3];  // highest cap since each of the last two flits and now
  int unsigned cap_cut_flits;
  int unsigned beat_index;
  agd_flit_hdr_t flit_hdr;
  int unsigned errors;
  int unsigned flits;
  int unsigned short_flits;
  int unsigned beats;
  int unsigned end_beats;
  int unsigned split_messages;
  int unsigned rate_msgs;
  int unsigned rate_cycles;
  int unsigned rate_start;
  int unsigned idle_cycles;
  int unsigned cycle;
  int unsigned flushes;
  int unsigned last_flush_cycle;
  int unsigned push_cycle;
  bit latency_pending;
  int unsigned latency_max;
  int unsigned resets;  // the first is the reset at the start
  int unsigned reset_requests;
  int unsigned reset_left;
  bit prev_stall;
  logic [BeatBits-1:0] prev_data;
  logic prev_last;
  agd_flit_hdr_t prev_hdr;
  bit prev_flush;

  task automatic error(string text);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %0d: cycle %0d: %s", errors, cycle, text);
    end
  endtask

  // SETUP
  task automatic configure();
    msgs_per_vc = 400;
    run_cycles = 0;
    warmup_cycles = 0;
    ready_percent = 70;
    b_percent = 30;
    credit_scarce = 0;
    grant_percent = 20;
    flush_period = 0;
    check_saturation = 0;
    check_shares = 0;
    check_fast_served = 0;
    check_latency = 0;
    check_rate = 0;
    check_end_beats = 0;
    check_split = 1;
    rate_vc = 0;
    reset_period = 0;
    rsp_credit_none = 0;
    cap_period = 0;
    vc_enabled = '1;
    check_hand_over = 0;
    ctrl = agd_ctrl_default(Cfg);
    for (int vc = 0; vc < NumVcs; vc++) begin
      gap_percent[vc] = pick(0, 80);
    end
    case (base_name)
      "random": begin
        ready_percent = pick(40, 100);
        for (int vc = 0; vc < NumVcs; vc++) begin
          ctrl.wrr_weight[vc] = 4'(pick(0, 8));
        end
        ctrl.fast_cap = 4'(pick(1, 8));
      end
      "fast_cap": begin
        // The cap drops below the fast-path count of a flit being filled
        ready_percent = 100;
        cap_period = 7;
        gap_percent[VcCohSnp] = 0;
        gap_percent[VcCohRsp] = 0;
      end
      "reset": begin
        ready_percent = pick(50, 100);
        reset_period  = 700;
      end
      "credit": begin
        credit_scarce = 1;
        grant_percent = 8;
      end
      "flush": begin
        msgs_per_vc   = 600;
        flush_period  = 250;
        credit_scarce = 1;
        grant_percent = 40;
      end
      "b_free": begin
        // B responses need no credit, so VC 2 drains with none while the others are scarce
        b_percent = 100;
        rsp_credit_none = 1;
        credit_scarce = 1;
        grant_percent = 20;
      end
      "lone": begin
        // VC 2 alone, with one- and five-slot messages, splits messages across flits at
        // either beat width without help from other VCs
        vc_enabled = '0;
        vc_enabled[VcAxiRsp] = 1'b1;
        gap_percent[VcAxiRsp] = 0;
        ready_percent = 100;
      end
      "lone_stream", "lone_data", "lone_flush": begin
        // One saturated five-slot VC with a beat taken every cycle, as at x32
        rate_vc = (base_name == "lone_data") ? int'(VcCohData) : int'(VcStream);
        vc_enabled = '0;
        vc_enabled[rate_vc] = 1'b1;
        gap_percent[rate_vc] = 0;
        ready_percent = 100;
        if (base_name == "lone_flush") begin
          // Flushes and resets land between the registered requests of a short last beat or an
          // arrival and the beat that uses them. At 2 beats per flit a lone VC ends a message in
          // every beat only with the fill, and the small build's lone VC never splits a message.
          msgs_per_vc = 1500;
          flush_period = 40;
          reset_period = 600;
          check_end_beats = FlitBeats == 2;
          check_split = FlitBeats == 2;
        end else begin
          msgs_per_vc = 0;
          run_cycles = 6000;
          warmup_cycles = 200;
          check_rate = 1;
        end
      end
      "hand_over": begin
        // Stream messages a few cycles apart, as the stream port sends single beats
        vc_enabled = '0;
        vc_enabled[VcStream] = 1'b1;
        msgs_per_vc = 500;
        ready_percent = (seed == 1) ? 100 : 80;
        check_hand_over = 1;
        if (FlitBeats != 8) begin
          $display("hand_over runs at 8-beat flits only");
          errors++;
        end
      end
      "latency": begin
        // One message at a time into an idle packer
        msgs_per_vc = 60;
        ready_percent = 100;
        b_percent = 50;
        check_latency = 1;
      end
      "saturate", "saturate_mixed", "wrr", "fast_cap_zero": begin
        msgs_per_vc = 0;
        run_cycles = 20000;
        warmup_cycles = 200;
        ready_percent = 100;
        b_percent = (base_name == "saturate_mixed") ? 30 : 0;
        check_saturation = 1;
        check_shares = 1;
        for (int vc = 0; vc < NumVcs; vc++) begin
          gap_percent[vc] = 0;
        end
        if (base_name == "wrr") begin
          ctrl.wrr_weight[VcAxiReq] = 4'd1;
          ctrl.wrr_weight[VcAxiWr] = 4'd2;
          ctrl.wrr_weight[VcAxiRsp] = 4'd3;
          ctrl.wrr_weight[VcCohReq] = 4'd1;
          ctrl.wrr_weight[VcCohData] = 4'd4;
          ctrl.wrr_weight[VcStream] = 4'd5;
          ctrl.fast_cap = 4'd3;
        end
        if (base_name == "fast_cap_zero") begin
          // A cap of 0 counts as 1, so every saturated flit carries one snoop or response
          ctrl.fast_cap = '0;
          check_fast_served = 1;
        end
        if (base_name == "saturate_mixed") begin
          check_shares  = 0;
          check_latency = 0;
          reset_period  = 0;
        end
      end
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase
  endtask

  function automatic agd_msg_t make_msg(int unsigned vc, int unsigned index);
    agd_msg_t message;
    for (int slot = 0; slot < MaxMsgSlots; slot++) begin
      message[slot] = {rand32(), rand32(), 8'(vc), 16'(index), 8'(slot), rand32()};
    end
    if (vc == int'(VcAxiRsp)) begin
      message[0][0] = chance(b_percent);
    end
    return message;
  endfunction

  // Slots per WRR turn with every VC backlogged: the weight (at most 5 in these tests), or
  // one slot for a one-slot VC, which can end only one message per beat. Only VC 2 without
  // B responses is a five-slot VC here.
  function automatic real turn_slots(int unsigned vc);
    if (ref_len(vc, '0) == 1) begin
      return 1.0;
    end
    return (ctrl.wrr_weight[vc] == '0) ? 1.0 : real'(ctrl.wrr_weight[vc]);
  endfunction

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    flush = 1'b0;
    msg_valid = '0;
    msg = '0;
    credit_avail = '0;
    out_ready = 1'b0;
    ctrl = agd_ctrl_default(Cfg);
    errors = 0;
    cap_cut_flits = 0;
    rate_msgs = 0;
    rate_cycles = 0;
    rate_start = 0;
    cycle = 0;
    resets = 0;
    reset_requests = 0;
    reset_left = 0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (Suffix == "") begin
      active = test_name != "ports" && (test_name.len() < 6 || test_name.substr(
                                        test_name.len() - 6, test_name.len() - 1) != "_small");
      base_name = test_name;
    end else begin
      active = test_name.len() > 6 &&
          test_name.substr(test_name.len() - 6, test_name.len() - 1) == "_small";
      base_name = active ? test_name.substr(0, test_name.len() - 7) : "";
    end
    if (active) begin
      rng = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'hBF58_476D_1CE4_E5B9);
      void'(rand32());
      configure();
      cap_peak = '{3{cap_slots(ctrl.fast_cap)}};
      run();
    end
  end

  always #1 if (active) clk = !clk;

  // MAIN SEQUENCE
  task automatic run();
    int unsigned limit;
    wait (resets == 1);
    limit = (msgs_per_vc == 0) ? run_cycles : 200000;
    while (cycle < limit) begin
      @(posedge clk);
      if (msgs_per_vc != 0 && all_delivered()) begin
        break;
      end
      if (reset_period != 0 && resets < 4 && cycle == resets * reset_period) begin
        reset_requests++;
        wait (resets == reset_requests + 1);
      end
    end
    repeat (4) @(posedge clk);
    finish_checks();
    $display("flits %0d short %0d split messages %0d flushes %0d idle cycles %0d", flits,
             short_flits, split_messages, flushes, idle_cycles);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  endtask

  // A reset drops every queued message and flit. The sources offer new messages in the first
  // cycle after it, and those must wait for msg_ready.
  task automatic reset_step();
    // From the second cycle of a reset, when every flop has seen it
    if (reset_left < 4 && (msg_ready != '0 || out_valid || credit_take != '0)) begin
      error("packer ready, valid or taking credit in reset");
    end
    rst_n <= 1'b0;
    msg_valid <= '0;
    flush <= 1'b0;
    out_ready <= 1'b0;
    credit_avail <= '0;
    reset_left--;
    if (reset_left == 0) begin
      for (int vc = 0; vc < NumVcs; vc++) begin
        sent[vc].delete();
        made[vc] = 0;
        delivered[vc] = 0;
        released[vc] = 0;
        lost[vc] = 0;
        emptied[vc] = 0;
        slot_pos[vc] = 0;
        adv[vc] = 0;
        consumed[vc] = 0;
        starts_seen[vc] = 0;
        credit_delay[vc] = pick(0, 10);
        if (resets != 0 && vc_enabled[vc] && chance(50)) begin
          msg[vc] <= make_msg(vc, 1);
          msg_valid[vc] <= 1'b1;
        end
      end
      beat_index = 0;
      prev_stall = 0;
      prev_flush = 0;
      rst_n <= 1'b1;
      out_ready <= 1'b1;
      resets++;
    end
  endtask

  function automatic bit all_delivered();
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (vc_enabled[vc] && (made[vc] < msgs_per_vc || delivered[vc] < msgs_per_vc)) begin
        return 0;
      end
    end
    return 1;
  endfunction

  task automatic finish_checks();
    if (msgs_per_vc != 0) begin
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (vc_enabled[vc] && delivered[vc] != msgs_per_vc) begin
          error($sformatf("VC %0d delivered %0d of %0d messages", vc, delivered[vc], msgs_per_vc));
        end
        if (lost[vc] != 0) begin
          $display("VC %0d lost %0d messages in flits cut by a flush", vc, lost[vc]);
        end
        if (emptied[vc] != 0) begin
          $display("VC %0d had %0d queued messages emptied by a flush", vc, emptied[vc]);
        end
        if (!queue_empty[vc]) begin
          error($sformatf("VC %0d queue not empty at the end", vc));
        end
        if (starts_seen[vc] != consumed[vc]) begin
          error(
              $sformatf(
              "VC %0d took %0d credits for %0d messages started", vc, consumed[vc], starts_seen[vc]
              ));
        end
      end
      if (split_messages == 0 && check_split && !check_latency) begin
        error("no message was split across flits");
      end
      if (flush_period != 0 && flushes == 0) begin
        error("no flush happened");
      end
      if (flush_period != 0 && vc_enabled[VcAxiReq] &&
          emptied[VcAxiReq] + emptied[VcAxiWr] + emptied[VcAxiRsp] == 0) begin
        error("no flush found an AXI message queued");
      end
      if (cap_period != 0 && cap_cut_flits == 0) begin
        error("no flit held more fast-path slots than the cap at its end");
      end
      if (rsp_credit_none && delivered[VcAxiRsp] == 0) begin
        error("no B response left without credit");
      end
      if (reset_period != 0 && resets != 4) begin
        error($sformatf("%0d resets in traffic instead of 3", resets - 1));
      end
    end
    if (check_end_beats) begin
      $display("%0d of %0d beats end a message", end_beats, beats);
      if (end_beats * 10 < beats * 9) begin
        error($sformatf("only %0d of %0d beats end a message", end_beats, beats));
      end
    end
    if (check_hand_over) begin
      $display("%0d cycles with a lone message held, %0d flits closed at the hand-over",
               held_cycles, forced_closes);
      if (held_cycles == 0 || forced_closes == 0) begin
        error("the start hold or the hand-over close never happened");
      end
    end
    if (check_saturation && flits < 1000) begin
      error($sformatf("only %0d flits in the saturated run", flits));
    end
    if (check_shares) begin
      check_wrr_shares();
    end
    if (check_fast_served) begin
      check_fast_vcs();
    end
    if (check_rate) begin
      check_lone_rate();
    end
    if (check_latency) begin
      $display("longest packer latency %0d cycles", latency_max);
      if (latency_max == 0) begin
        error("no latency measured");
      end
    end
  endtask

  // A lone five-slot VC is bounded by its port (one message per cycle), by the message slots of
  // a flit and by one message end per beat, at one beat per cycle.
  function automatic real lone_rate_expected();
    real per_flit;
    per_flit = real'(MsgSlots) / 5.0;
    if (per_flit > real'(FlitBeats)) begin
      per_flit = real'(FlitBeats);
    end
    return (per_flit / real'(FlitBeats) < 1.0) ? per_flit / real'(FlitBeats) : 1.0;
  endfunction

  task automatic check_lone_rate();
    real expected;
    real measured;
    expected = lone_rate_expected();
    measured = real'(rate_msgs) / real'(rate_cycles);
    $display("VC %0d rate %0.4f messages per cycle, expected %0.4f", rate_vc, measured, expected);
    if (rate_cycles == 0 || measured < expected * 0.98) begin
      error($sformatf("VC %0d rate %0.4f below %0.4f", rate_vc, measured, expected));
    end
  endtask

  task automatic check_wrr_shares();
    real expected_total;
    real measured_total;
    expected_total = 0.0;
    measured_total = 0.0;
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (vc != int'(VcCohSnp) && vc != int'(VcCohRsp)) begin
        expected_total += turn_slots(vc);
        measured_total += real'(share_slots[vc]);
      end
    end
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (vc != int'(VcCohSnp) && vc != int'(VcCohRsp)) begin
        real expected;
        real measured;
        expected = turn_slots(vc) / expected_total;
        measured = real'(share_slots[vc]) / measured_total;
        $display("VC %0d share %0.4f expected %0.4f", vc, measured, expected);
        if (measured < expected * 0.95 || measured > expected * 1.05) begin
          error($sformatf("VC %0d WRR share %0.4f outside 5%% of %0.4f", vc, measured, expected));
        end
      end
    end
  endtask

  // Neither fast-path VC may starve at the lowest cap
  task automatic check_fast_vcs();
    $display("fast-path slots: %0d snoop, %0d response", share_slots[VcCohSnp],
             share_slots[VcCohRsp]);
    if (share_slots[VcCohSnp] == 0 || share_slots[VcCohRsp] == 0) begin
      error("a fast-path VC got no slot in the saturated run");
    end
  endtask

  // CYCLE MODEL
  always @(posedge clk) begin
    if (active) begin
      if (reset_left == 0 && resets < reset_requests + 1) begin
        reset_left = 4;
      end
      if (reset_left != 0) begin
        reset_step();
      end else begin
        cycle++;
        if (cap_period != 0 && cycle % cap_period == 0) begin
          ctrl.fast_cap = (ctrl.fast_cap > 4'd3) ? 4'(pick(1, 3)) : 4'(pick(6, 8));
        end
        for (int window = 0; window < 3; window++) begin
          if (cap_slots(ctrl.fast_cap) > cap_peak[window]) begin
            cap_peak[window] = cap_slots(ctrl.fast_cap);
          end
        end
        check_outputs();
        account_credit();
        if (check_hand_over) begin
          hand_over_step();
        end
        accept_messages();
        if (out_valid && out_ready) begin
          take_beat();
        end
        if (flush) begin
          apply_flush();
        end
        drive_next();
      end
    end
  end

  task automatic check_outputs();
    // Beats held under backpressure
    if (prev_stall && !prev_flush) begin
      if (!out_valid || out_data != prev_data || out_last != prev_last || out_hdr != prev_hdr) begin
        error("flit beat changed while out_ready was low");
      end
    end
    prev_stall = out_valid && !out_ready;
    prev_flush = flush;
    prev_data  = out_data;
    prev_last  = out_last;
    prev_hdr   = out_hdr;

    for (int vc = 0; vc < NumVcs; vc++) begin
      if (queue_empty[vc] != (made[vc] == released[vc])) begin
        error($sformatf(
              "queue_empty[%0d] is %0d with %0d made and %0d released",
              vc,
              queue_empty[vc],
              made[vc],
              released[vc]
              ));
      end
    end

    if (check_saturation && cycle > warmup_cycles) begin
      if (!out_valid) begin
        idle_cycles++;
        error("no flit offered in a saturated cycle");
      end
    end
  endtask

  task automatic account_credit();
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (5'(credit_take[vc]) > credit_avail[vc]) begin
        error($sformatf(
              "VC %0d took %0d credits with %0d available", vc, credit_take[vc], credit_avail[vc]));
      end
      consumed[vc] += int'(credit_take[vc]);
      if (consumed[vc] > adv[vc]) begin
        error($sformatf("VC %0d consumed %0d credits of %0d advertised", vc, consumed[vc], adv[vc]
              ));
      end
    end
  endtask

  task automatic accept_messages();
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (msg_valid[vc] && msg_ready[vc]) begin
        sent[vc].push_back(msg[vc]);
        made[vc]++;
        push_cycle = cycle;
        latency_pending = check_latency;
        msg_valid[vc] <= 1'b0;
      end
    end
  endtask

  task automatic take_beat();
    int unsigned vcs_in_beat;
    bit [NumVcs-1:0] beat_vcs;
    bit [NumVcs-1:0] beat_ends;
    if (beat_index == 0 && latency_pending) begin
      latency_pending = 0;
      if (cycle - push_cycle > latency_max) begin
        latency_max = cycle - push_cycle;
      end
      if (cycle - push_cycle > PackerLatency) begin
        error($sformatf(
              "message reached the output %0d cycles after it was taken", cycle - push_cycle));
      end
    end
    if (beat_index == 0) begin
      flit_hdr  = out_hdr;
      flit_fast = 0;
      for (int vc = 0; vc < NumVcs; vc++) begin
        flit_next[vc] = delivered[vc];
        flit_pos[vc] = slot_pos[vc];
        flit_starts[vc] = 0;
      end
      if (out_hdr.used_slots == '0) begin
        error("flit offered with no slot used");
      end
      for (int slot = 0; slot < MsgSlots; slot++) begin
        if (slot >= int'(out_hdr.used_slots) && out_hdr.slot_vc[slot] != '0) begin
          error($sformatf("unused slot %0d names VC %0d", slot, out_hdr.slot_vc[slot]));
        end
      end
      if (out_hdr.seq_empty != 1'b0 || out_hdr.cfg_epoch != '0) begin
        error("packer drove seq_empty or cfg_epoch");
      end
    end else if (out_hdr != flit_hdr) begin
      error("flit header changed between beats");
    end
    if (out_last != (beat_index == FlitBeats - 1)) begin
      error($sformatf("out_last %0d on beat %0d", out_last, beat_index));
    end

    beat_vcs  = '0;
    beat_ends = '0;
    for (int pos = 0; pos < BeatSlots; pos++) begin
      int unsigned slot;
      logic [SlotBits-1:0] data;
      slot = beat_index * BeatSlots + pos;
      data = out_data[SlotBits*pos+:SlotBits];
      if (slot >= int'(flit_hdr.used_slots)) begin
        if (data != '0) begin
          error($sformatf("unused slot %0d carries data", slot));
        end
      end else begin
        int unsigned vc;
        vc = int'(flit_hdr.slot_vc[slot]);
        beat_vcs[vc] = 1'b1;
        if (vc == int'(VcCohSnp) || vc == int'(VcCohRsp)) begin
          flit_fast++;
        end
        if (flit_next[vc] >= sent[vc].size()) begin
          error($sformatf("slot %0d of VC %0d carries a message never sent", slot, vc));
        end else begin
          agd_msg_t expected;
          expected = sent[vc][flit_next[vc]];
          // A B response starts without a credit
          if (flit_pos[vc] == 0 && !(vc == int'(VcAxiRsp) && expected[0][0])) begin
            flit_starts[vc]++;
          end
          if (data != expected[flit_pos[vc]]) begin
            error($sformatf("VC %0d message %0d slot %0d wrong", vc, flit_next[vc], flit_pos[vc]));
          end
          flit_pos[vc]++;
          if (flit_pos[vc] == ref_len(vc, expected)) begin
            if (beat_ends[vc]) begin
              error($sformatf("two messages of VC %0d end in one beat", vc));
            end
            beat_ends[vc] = 1'b1;
            released[vc]++;
            flit_pos[vc] = 0;
            flit_next[vc]++;
          end
        end
      end
    end
    beats++;
    end_beats += int'(beat_ends != '0);
    vcs_in_beat = $countones(beat_vcs);
    if (vcs_in_beat > MaxVcsPerBeat) begin
      error($sformatf("%0d VCs in one beat", vcs_in_beat));
    end
    if (slot_of_trailer_nonzero()) begin
      error("trailer slot carries data");
    end

    // Credit is checked on beats as they go, whether or not the flit completes
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (starts_seen[vc] + flit_starts[vc] > consumed[vc]) begin
        error($sformatf(
              "VC %0d started %0d messages with %0d credits taken",
              vc,
              starts_seen[vc] + flit_starts[vc],
              consumed[vc]
              ));
      end
    end

    if (beat_index == FlitBeats - 1) begin
      commit_flit();
      beat_index = 0;
    end else begin
      beat_index++;
    end
  endtask

  function automatic bit slot_of_trailer_nonzero();
    if (beat_index != FlitBeats - 1) begin
      return 0;
    end
    return out_data[BeatBits-1-:SlotBits] != '0;
  endfunction

  task automatic commit_flit();
    if (check_rate && cycle > warmup_cycles) begin
      if (rate_start == 0) begin
        rate_start = cycle;
      end else begin
        rate_msgs += flit_next[rate_vc] - delivered[rate_vc];
        rate_cycles = cycle - rate_start;
      end
    end
    // A cap lowered while the flit fills stops further fast-path slots but keeps those taken,
    // so the bound is the highest cap since the fill could have started.
    if (flit_fast > cap_peak[0]) begin
      error($sformatf("%0d fast-path slots in a flit, cap at most %0d", flit_fast, cap_peak[0]));
    end
    if (flit_fast > cap_slots(ctrl.fast_cap)) begin
      cap_cut_flits++;
    end
    cap_peak[0] = cap_peak[1];
    cap_peak[1] = cap_peak[2];
    cap_peak[2] = cap_slots(ctrl.fast_cap);
    for (int vc = 0; vc < NumVcs; vc++) begin
      delivered[vc] = flit_next[vc];
      slot_pos[vc]  = flit_pos[vc];
      starts_seen[vc] += flit_starts[vc];
      if (flit_pos[vc] != 0) begin
        split_messages++;
      end
    end
    flits++;
    if (flit_hdr.used_slots != 4'(SaturatedSlots)) begin
      short_flits++;
    end
    if (check_saturation && cycle > warmup_cycles) begin
      if (flit_hdr.used_slots != 4'(SaturatedSlots)) begin
        error($sformatf("saturated flit with %0d slots", flit_hdr.used_slots));
      end
      if (base_name != "saturate_mixed" && flit_fast != cap_slots(ctrl.fast_cap)) begin
        error($sformatf("saturated flit with %0d fast-path slots, cap %0d", flit_fast, ctrl.fast_cap
              ));
      end
      for (int slot = 0; slot < int'(flit_hdr.used_slots); slot++) begin
        share_slots[flit_hdr.slot_vc[slot]]++;
      end
    end
  endtask

  // A flush drops the flit in progress and any partly received message. Messages that ended
  // in beats of that flit already taken have left their queues and are lost with the flit,
  // as the unacknowledged flits of the replay buffer are. Every other unfinished message
  // must come again from its first slot, except on the AXI VCs 0 to 2, whose queues are
  // emptied, the message taken in the flush cycle included.
  task automatic apply_flush();
    flushes++;
    last_flush_cycle = cycle;
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (beat_index != 0) begin
        lost[vc] += flit_next[vc] - delivered[vc];
        delivered[vc] = flit_next[vc];
      end
      if (agd_vc_stack(VcBits'(vc)) == StackAxi) begin
        emptied[vc] += made[vc] - delivered[vc];
        delivered[vc] = made[vc];
        released[vc]  = made[vc];
      end
      slot_pos[vc] = 0;
      adv[vc] = 0;
      consumed[vc] = 0;
      starts_seen[vc] = 0;
      credit_delay[vc] = pick(2, 40);
    end
    beat_index = 0;
  endtask

  // One message on a random VC once everything before it has left
  task automatic drive_single();
    bit quiet;
    int unsigned vc;
    quiet = !out_valid && msg_valid == '0 && !latency_pending;
    for (int index = 0; index < NumVcs; index++) begin
      quiet = quiet && made[index] == released[index];
    end
    vc = pick(0, NumVcs - 1);
    if (quiet && made[vc] < msgs_per_vc && chance(20)) begin
      msg[vc] <= make_msg(vc, made[vc] + 1);
      msg_valid[vc] <= 1'b1;
    end
    for (int index = 0; index < NumVcs; index++) begin
      adv[index] = consumed[index] + CreditMax + 8;
      credit_avail[index] <= 5'(CreditMax);
    end
    flush <= 1'b0;
    out_ready <= 1'b1;
  endtask

  // Stream messages one at a time, mostly a few cycles apart
  int unsigned push_wait;

  task automatic drive_hand_over();
    if (push_wait != 0) begin
      push_wait--;
    end else if (!(msg_valid[VcStream] && !msg_ready[VcStream]) && made[VcStream] < msgs_per_vc)
        begin
      msg[VcStream] <= make_msg(int'(VcStream), made[VcStream] + 1);
      msg_valid[VcStream] <= 1'b1;
      push_wait = chance(25) ? pick(12, 30) : pick(1, 9);
    end
    for (int vc = 0; vc < NumVcs; vc++) begin
      adv[vc] = consumed[vc] + CreditMax + 8;
      credit_avail[vc] <= 5'(CreditMax);
    end
    flush <= 1'b0;
    out_ready <= chance(ready_percent);
  endtask

  task automatic drive_next();
    if (check_latency) begin
      drive_single();
      return;
    end
    if (check_hand_over) begin
      drive_hand_over();
      return;
    end

    // Sources
    for (int vc = 0; vc < NumVcs; vc++) begin
      bit holding;
      holding = msg_valid[vc] && !msg_ready[vc];
      if (!holding && vc_enabled[vc] && (msgs_per_vc == 0 || made[vc] < msgs_per_vc) && !chance(
              gap_percent[vc]
          )) begin
        msg[vc] <= make_msg(vc, made[vc] + 1);
        msg_valid[vc] <= 1'b1;
      end
    end

    // Credit grants, as the credit unit would report them
    for (int vc = 0; vc < NumVcs; vc++) begin
      int unsigned gap;
      if (credit_delay[vc] != 0) begin
        credit_delay[vc]--;
      end else if (rsp_credit_none && vc == int'(VcAxiRsp)) begin
        adv[vc] = consumed[vc];
      end else if (!credit_scarce) begin
        adv[vc] = consumed[vc] + CreditMax + 8;
      end else if (chance(grant_percent)) begin
        adv[vc] += pick(1, 3);
      end
      gap = adv[vc] - consumed[vc];
      credit_avail[vc] <= 5'((gap > CreditMax) ? CreditMax : gap);
    end

    // Backpressure and flush; out_ready stays low in a flush cycle as the replay engine does
    if (flush_period != 0 && cycle > 50 && rand32() % flush_period == 0 &&
        cycle - last_flush_cycle > 20) begin
      flush <= 1'b1;
      out_ready <= 1'b0;
    end else begin
      flush <= 1'b0;
      out_ready <= chance(ready_percent);
    end
  endtask

endmodule
