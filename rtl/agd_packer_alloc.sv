// Packer slot allocator: fills one beat of the working flit per cycle.
module agd_packer_alloc
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    localparam int unsigned Depth = Cfg.TxQueueDepth,
    localparam int unsigned EntryBits = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned PtrBits = EntryBits + 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NumVcs-1:0][3:0] wrr_weight,
    input logic [       3:0]      fast_cap,
    input logic                   flush,
    input logic                   start_hold,
    input logic                   xbar_busy,

    // Queue state
    input logic [NumVcs-1:0]                   push,
    input logic [NumVcs-1:0][        2:0]      push_len,
    input logic [NumVcs-1:0]                   push_free,
    input logic [NumVcs-1:0][PtrBits-1:0]      wr_ptr,
    input logic [NumVcs-1:0][PtrBits-1:0]      rd_ptr,
    input logic [NumVcs-1:0][  Depth-1:0][2:0] entry_len,
    input logic [NumVcs-1:0][  Depth-1:0]      entry_free,

    // Credit
    input  logic [NumVcs-1:0][4:0] credit_avail,
    output logic [NumVcs-1:0][3:0] credit_take,

    // Closed flit to the crossbar
    output logic                                       plan_valid,
    input  logic                                       plan_ready,
    output logic [                    3:0]             plan_used,
    output logic [           MsgSlots-1:0][VcBits-1:0] plan_vc,
    output logic [           MsgSlots-1:0]             plan_second,
    output logic [           MsgSlots-1:0][       2:0] plan_slot,
    output logic [agd_flit_beats(Cfg)-1:0][NumVcs-1:0] plan_ends
);

  localparam int unsigned BeatSlots = agd_beat_slots(Cfg);
  localparam int unsigned FlitBeats = agd_flit_beats(Cfg);
  localparam int unsigned BeatIdxBits = (FlitBeats > 1) ? $clog2(FlitBeats) : 1;
  localparam int unsigned RingSize = 6;
  localparam int unsigned RingBits = 3;
  localparam int unsigned NumCands = 9;  // two fast, six ring, one fill
  localparam int unsigned RingCands = 8;  // candidates before the fill
  localparam int unsigned FillCand = 8;
  localparam int unsigned MaxBeatVcs = 5;
  localparam int unsigned TabBits = $clog2(BeatSlots + 1);
  // At two slots per beat the fill is short enough to start from the legal takes of this
  // cycle, which saves a cycle for a five-slot message that spans three beats.
  localparam bit LegalBypass = BeatSlots <= 2;
  // A last beat of one message slot can start no message, so the short form only matters above.
  localparam bit LastBeatShort = BeatSlots > 2;
  // A 2-beat flit waits on the pacing of the offered flit or on a lone message. An 8-beat flit
  // needs most cycles of the offered flit to fill, so it waits on a lone message only while
  // start_hold reports too many beats left, and it closes at the hand-over instead.
  localparam bit StartWait = FlitBeats <= 2;
  localparam bit LateStart = !StartWait;

  typedef logic [3:0] take_t;

  // Weighted round-robin ring: every VC except the fast-path VCs 4 and 5
  function automatic logic [VcBits-1:0] ring_vc(logic [RingBits-1:0] index);
    case (index)
      3'd0: return VcAxiReq;
      3'd1: return VcAxiWr;
      3'd2: return VcAxiRsp;
      3'd3: return VcCohReq;
      3'd4: return VcCohData;
      default: return VcStream;
    endcase
  endfunction

  function automatic take_t min_take(take_t a, take_t b);
    return (a < b) ? a : b;
  endfunction

  // Slots a VC may take in one beat: the rest of its head message and, with a credit for it,
  // all but the last slot of the next one, so that at most one message ends in the beat. A
  // credit-free message (a B response) starts without one. The short form starts the next
  // message with one slot at most.
  function automatic take_t legal_take(logic [PtrBits-1:0] count, logic [2:0] done,
                                       logic [2:0] head_len, logic [2:0] next_len, logic head_free,
                                       logic next_free, logic [4:0] credit, logic short_next);
    take_t rest;
    take_t next_part;
    logic  head_needs;
    head_needs = done == '0 && !head_free;
    rest = take_t'(head_len - done);
    next_part = take_t'(next_len) - take_t'(1);
    if (short_next && next_part > take_t'(1)) begin
      next_part = take_t'(1);
    end
    if (count == '0 || (head_needs && credit == '0)) begin
      return '0;
    end
    if (count >= PtrBits'(2) && credit >= 5'(head_needs) + 5'(!next_free)) begin
      return rest + next_part;
    end
    return rest;
  endfunction

  // THERMOMETER COUNTS
  // Slot counts within a beat are thermometers, bit k set when the count exceeds k, saturating
  // at ThermBits. A saturating add is then two gate levels, a minimum is an AND and a range
  // check is one bit, which keeps the beat fill short. Saturating one above the beat is exact
  // wherever a count is compared with the cap.
  localparam int unsigned ThermBits = BeatSlots + 1;

  typedef logic [ThermBits-1:0] therm_t;
  typedef logic [ThermBits:0] count_hot_t;  // one-hot count, 0 to ThermBits

  function automatic therm_t to_therm(take_t value);
    therm_t therm;
    for (int k = 0; k < int'(ThermBits); k++) begin
      therm[k] = value > take_t'(k);
    end
    return therm;
  endfunction

  function automatic therm_t therm_add(therm_t a, therm_t b);
    therm_t sum;
    for (int k = 0; k < int'(ThermBits); k++) begin
      sum[k] = a[k] | b[k];
      for (int i = 1; i <= k; i++) begin
        sum[k] = sum[k] | (a[i-1] & b[k-i]);
      end
    end
    return sum;
  endfunction

  function automatic count_hot_t therm_hot(therm_t therm);
    count_hot_t hot;
    hot[0] = !therm[0];
    for (int k = 1; k < int'(ThermBits); k++) begin
      hot[k] = therm[k-1] && !therm[k];
    end
    hot[ThermBits] = therm[ThermBits-1];
    return hot;
  endfunction

  function automatic take_t hot_value(count_hot_t hot);
    take_t value;
    value = '0;
    for (int k = 1; k <= int'(ThermBits); k++) begin
      value = value | (hot[k] ? take_t'(k) : '0);
    end
    return value;
  endfunction

  // Requests of one VC for the next beat, from its legal take and its weight
  typedef struct packed {
    therm_t legal;
    therm_t ask;    // legal take within the weight
    therm_t extra;  // legal take beyond the weight
  } request_t;

  function automatic request_t make_request(take_t legal, take_t weight);
    request_t request;
    request.legal = to_therm(legal);
    request.ask   = to_therm(min_take(legal, weight));
    request.extra = to_therm((legal > weight) ? legal - weight : '0);
    return request;
  endfunction

  // Bypass takes are thermometers of every take a VC can have, because the slots beyond a
  // weight above the beat are not known from a saturated count.
  localparam int unsigned WideBits = 2 * MaxMsgSlots - 1;

  typedef logic [WideBits-1:0] wide_t;

  function automatic wide_t to_wide(take_t value);
    wide_t wide;
    for (int k = 0; k < int'(WideBits); k++) begin
      wide[k] = value > take_t'(k);
    end
    return wide;
  endfunction

  // Head rest plus the message after it, len - 1 slots
  function automatic wide_t wide_add_next(wide_t rest, logic [2:0] len);
    wide_t sum;
    sum = '0;
    for (int part = 0; part < int'(MaxMsgSlots); part++) begin
      if (len == 3'(part + 1)) begin
        sum = (rest << part) | wide_t'((1 << part) - 1);
      end
    end
    return sum;
  endfunction

  function automatic request_t wide_request(wide_t legal, take_t weight);
    request_t request;
    request.legal = legal[ThermBits-1:0];
    request.ask   = legal[ThermBits-1:0] & to_therm(weight);
    request.extra = '0;
    for (int k = 0; k < int'(ThermBits); k++) begin
      for (int value = 0; value + k < int'(WideBits); value++) begin
        request.extra[k] = request.extra[k] | (weight == take_t'(value) && legal[value+k]);
      end
    end
    return request;
  endfunction

  // CONTROLS
  // Weights and the fast-path cap are registered so that the register file's output timing
  // does not add to the fill path. A weight of 0 is held as 1, and so is a cap of 0, because
  // VCs 4 and 5 have no place in the ring and would never be served.
  localparam agd_ctrl_t CtrlReset = agd_ctrl_default(Cfg);

  take_t [NumVcs-1:0] weight_next;
  take_t [NumVcs-1:0] weight_q;
  take_t fast_cap_next;
  take_t fast_cap_q;

  always_comb begin
    for (int vc = 0; vc < int'(NumVcs); vc++) begin
      weight_next[vc] = (wrr_weight[vc] == '0) ? take_t'(1) : wrr_weight[vc];
    end
    fast_cap_next = (fast_cap == '0) ? take_t'(1) : fast_cap;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_q   <= CtrlReset.wrr_weight;
      fast_cap_q <= CtrlReset.fast_cap;
    end else begin
      weight_q   <= weight_next;
      fast_cap_q <= fast_cap_next;
    end
  end

  // REGISTERED STATE
  logic [NumVcs-1:0][PtrBits-1:0] alloc_ptr_q;
  logic [NumVcs-1:0][2:0] head_done_q;
  request_t [NumVcs-1:0] request_q;
  request_t [NumVcs-1:0] short_q;  // requests of a short last beat
  logic [NumVcs-1:0] arrive_ok_q;
  logic [NumVcs-1:0][1:0] left_q;  // messages left after the beat: one or more, two or more
  request_t [NumVcs-1:0] arrive_q;  // requests with a message pushed in the beat cycle
  request_t [NumVcs-1:0] arrive_short_q;
  logic [NumVcs-1:0][3:0] take_q;
  take_t [NumVcs-1:0] rest_q;  // rest of the head, bypass only
  take_t [NumVcs-1:0] pair_q;  // rest of the head and the next message but one slot
  logic [NumVcs-1:0] head_needs_q;  // the head starts in the beat and needs a credit
  logic [NumVcs-1:0] next_needs_q;
  logic [RingSize-1:0] holder_q;  // one-hot ring index
  take_t quota_q;
  take_t fast_used_q;
  logic fast_first_q;  // 1: VC 5 goes before VC 4
  logic flush_hold_q;

  logic [BeatIdxBits-1:0] beat_q;
  logic closed_q;
  logic [3:0] used_q;
  logic [MsgSlots-1:0][VcBits-1:0] vc_q;
  logic [MsgSlots-1:0] second_q;  // the slot belongs to the message after the head
  logic [MsgSlots-1:0][2:0] slot_q;
  logic [FlitBeats-1:0][NumVcs-1:0] ends_q;

  // PER-VC TABLES
  // Indexed by the slots k taken in this beat: the head position, the messages ended, the
  // credited messages started, and the requests of the next beat. All come from registered
  // state and the push of this cycle, in parallel with the beat fill.
  logic [NumVcs-1:0][BeatSlots:0] ends_tab;
  logic [NumVcs-1:0][BeatSlots:0][2:0] done_tab;
  logic [NumVcs-1:0][BeatSlots:0][1:0] starts_tab;
  take_t [NumVcs-1:0][BeatSlots:0] legal_tab;
  request_t [NumVcs-1:0][BeatSlots:0] request_tab;
  request_t [NumVcs-1:0][BeatSlots:0] short_tab;
  logic [NumVcs-1:0][BeatSlots:0] arrive_ok_tab;
  logic [NumVcs-1:0][BeatSlots:0][1:0] left_tab;
  request_t [NumVcs-1:0][BeatSlots:0] arrive_tab;
  request_t [NumVcs-1:0][BeatSlots:0] arrive_short_tab;
  take_t [NumVcs-1:0] second_end_tab;
  take_t [NumVcs-1:0][BeatSlots:0] rest_tab;
  take_t [NumVcs-1:0][BeatSlots:0] pair_tab;
  logic [NumVcs-1:0][BeatSlots:0] head_needs_tab;
  logic [NumVcs-1:0][BeatSlots:0] next_needs_tab;

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_table
    always_comb begin
      logic [PtrBits-1:0] stored;
      logic [PtrBits-1:0] count;
      logic [2:0] len[3];
      logic free[3];
      logic [4:0] budget;
      take_t first_end;
      take_t second_end;
      logic [2:0] full_len;

      full_len = agd_msg_len(VcBits'(vc), '0);
      stored = wr_ptr[vc] - alloc_ptr_q[vc];
      count = stored + PtrBits'(push[vc]);
      for (int ahead = 0; ahead < 3; ahead++) begin
        logic [EntryBits-1:0] entry;
        entry = EntryBits'(alloc_ptr_q[vc] + PtrBits'(ahead));
        len[ahead] = (push[vc] && stored == PtrBits'(ahead)) ? push_len[vc] : entry_len[vc][entry];
        free[ahead] = (push[vc] && stored == PtrBits'(ahead)) ? push_free[vc] :
            entry_free[vc][entry];
      end

      budget = (credit_avail[vc] > 5'(take_q[vc])) ? credit_avail[vc] - 5'(take_q[vc]) : '0;
      if (flush_hold_q) begin
        budget = '0;
      end

      first_end = take_t'(len[0] - head_done_q[vc]);
      second_end = first_end + take_t'(len[1]);
      second_end_tab[vc] = second_end;

      for (int k = 0; k <= int'(BeatSlots); k++) begin
        logic ended;
        logic [1:0] starts;
        logic [4:0] credit_left;
        logic [2:0] done;
        logic [2:0] head_len;
        logic head_free;
        logic [2:0] next_len;
        logic next_free;
        logic [PtrBits-1:0] left;
        take_t rest;

        ended = take_t'(k) >= first_end;
        done = ended ? 3'(take_t'(k) - first_end) : head_done_q[vc] + 3'(k);
        starts = 2'(k > 0 && head_done_q[vc] == '0 && !free[0]) +
            2'(take_t'(k) > first_end && !free[1]) + 2'(take_t'(k) > second_end && !free[2]);
        credit_left = (budget > 5'(starts)) ? budget - 5'(starts) : '0;

        ends_tab[vc][k] = ended;
        done_tab[vc][k] = done;
        starts_tab[vc][k] = starts;
        head_len = ended ? len[1] : len[0];
        head_free = ended ? free[1] : free[0];
        next_len = ended ? len[2] : len[1];
        next_free = ended ? free[2] : free[1];
        left = count - PtrBits'(ended);
        legal_tab[vc][k] =
            legal_take(left, done, head_len, next_len, head_free, next_free, credit_left, 1'b0);
        request_tab[vc][k] = make_request(legal_tab[vc][k], weight_next[vc]);
        short_tab[vc][k] = make_request(
          legal_take(
            left, done, head_len, next_len, head_free, next_free, credit_left, 1'b1
          ),
          weight_next[vc]
        );

        // Requests if a full-length message arrives in the cycle of the beat, behind a head
        // that is alone in the queue
        arrive_ok_tab[vc][k] = full_len > 3'd1 && left == PtrBits'(1);
        left_tab[vc][k] = {left >= PtrBits'(2), left != '0};
        arrive_tab[vc][k] = make_request(
          legal_take(
            PtrBits'(2), done, head_len, full_len, head_free, 1'b0, credit_left, 1'b0
          ),
          weight_next[vc]
        );
        arrive_short_tab[vc][k] = make_request(
          legal_take(
            PtrBits'(2), done, head_len, full_len, head_free, 1'b0, credit_left, 1'b1
          ),
          weight_next[vc]
        );

        // Takes of the next beat before its credit and push are known
        rest = take_t'(head_len - done);
        rest_tab[vc][k] = rest;
        pair_tab[vc][k] = rest + take_t'(next_len) - take_t'(1);
        head_needs_tab[vc][k] = done == '0 && !head_free;
        next_needs_tab[vc][k] = !next_free;
      end
    end
  end

  // Requests of this beat
  // In the last beat of a flit, a VC that is alone in asking for more than one slot starts its
  // next message with one slot at most. The next flit then begins with four or five slots of
  // that message, enough to fill its first beat, which a lone VC could not do otherwise.
  // A message pushed in this cycle behind a lone head counts as queued, because a four-entry
  // queue holds the next message one cycle too late for the registered requests at full rate.
  request_t [NumVcs-1:0] request_now;
  logic [NumVcs-1:0] arrived;
  logic short_last;

  always_comb begin
    logic one_multi;
    logic two_multi;
    one_multi = 1'b0;
    two_multi = 1'b0;
    for (int vc = 0; vc < int'(NumVcs); vc++) begin
      logic multi;
      arrived[vc] = arrive_ok_q[vc] && push[vc] && !push_free[vc];
      multi = request_q[vc].legal[1] || (arrived[vc] && arrive_q[vc].legal[1]);
      two_multi = two_multi | (one_multi & multi);
      one_multi = one_multi | multi;
    end
    short_last = LastBeatShort && beat_q == BeatIdxBits'(FlitBeats - 1) && !two_multi;
  end

  // At most one message waits over all queues, so a flit started now would close after it
  logic lone_single;

  always_comb begin
    logic some;
    logic two;
    some = 1'b0;
    two  = 1'b0;
    for (int vc = 0; vc < int'(NumVcs); vc++) begin
      two  = two | left_q[vc][1] | (some & left_q[vc][0]);
      some = some | left_q[vc][0];
    end
    lone_single = !two && arrived == '0;
  end

  // Bypass requests
  // The legal take of the cycle is picked from registered takes by the queue count, the push
  // and the credit, so the queue pointers and entries stay off the fill path. A message that
  // is pushed joins the take in the same cycle.
  request_t [NumVcs-1:0] bypass_request;

  always_comb begin
    for (int vc = 0; vc < int'(NumVcs); vc++) begin
      logic credit_one;
      logic credit_two;
      logic next_ok;
      logic pair_ok;
      request_t pushed;
      request_t joined;
      request_t rest_request;
      request_t pair_request;

      credit_one = !flush_hold_q && credit_avail[vc] > 5'(take_q[vc]);
      credit_two = !flush_hold_q && credit_avail[vc] > 5'(take_q[vc]) + 5'd1;
      next_ok = (head_needs_q[vc] && !push_free[vc]) ? credit_two :
          (head_needs_q[vc] || !push_free[vc]) ? credit_one : 1'b1;
      pair_ok = (head_needs_q[vc] && next_needs_q[vc]) ? credit_two :
          (head_needs_q[vc] || next_needs_q[vc]) ? credit_one : 1'b1;
      pushed = wide_request(to_wide(take_t'(push_len[vc])), weight_q[vc]);
      joined = wide_request(wide_add_next(to_wide(rest_q[vc]), push_len[vc]), weight_q[vc]);
      rest_request = make_request(rest_q[vc], weight_q[vc]);
      pair_request = make_request(pair_q[vc], weight_q[vc]);

      if (!left_q[vc][0]) begin
        bypass_request[vc] = (push[vc] && (push_free[vc] || credit_one)) ? pushed : '0;
      end else if (head_needs_q[vc] && !credit_one) begin
        bypass_request[vc] = '0;
      end else if (!left_q[vc][1]) begin
        bypass_request[vc] = (push[vc] && next_ok) ? joined : rest_request;
      end else begin
        bypass_request[vc] = pair_ok ? pair_request : rest_request;
      end
    end
  end

  always_comb begin
    for (int vc = 0; vc < int'(NumVcs); vc++) begin
      if (LegalBypass) begin
        request_now[vc] = bypass_request[vc];
      end else begin
        case ({
          arrived[vc], short_last
        })
          2'b00:   request_now[vc] = request_q[vc];
          2'b01:   request_now[vc] = short_q[vc];
          2'b10:   request_now[vc] = arrive_q[vc];
          default: request_now[vc] = arrive_short_q[vc];
        endcase
      end
    end
  end

  // CANDIDATES
  // Two fast-path candidates, then the six ring positions from the turn holder on, then the
  // fill. A ring position reaches its VC through the one-hot holder in one AND-OR level.
  logic step;
  logic cap_short;  // last beat, whose last slot is the trailer
  therm_t cap_mask;
  logic [NumCands-1:0][VcBits-1:0] cand_vc;
  logic [1:0][VcBits-1:0] fast_vc;
  logic [RingSize-1:0][VcBits-1:0] ring_cand_vc;
  logic [VcBits-1:0] fill_vc;
  therm_t [RingCands-1:0] cand_take;
  therm_t [RingSize-1:0] ring_extra;
  logic [RingCands-1:0][BeatSlots:0] cand_ends;
  logic [RingCands-1:0][BeatSlots:0][2:0] cand_done;
  take_t [RingSize-1:0] ring_weight;
  take_t fast_left;

  // A flush overrides every register the fill writes, so the fill does not wait for it.
  logic start_wait;
  logic hand_over;

  assign start_wait = used_q == '0 && (StartWait ? start_hold || (xbar_busy && lone_single) :
      start_hold && lone_single);
  assign hand_over = LateStart && xbar_busy && plan_ready;
  assign step = !closed_q && !flush_hold_q && !start_wait;
  assign cap_short = beat_q == BeatIdxBits'(FlitBeats - 1);
  assign cap_mask = cap_short ? therm_t'((1 << (BeatSlots - 1)) - 1) : therm_t'((1 << BeatSlots) - 1);
  assign fast_left = (fast_cap_q > fast_used_q) ? fast_cap_q - fast_used_q : '0;
  assign fast_vc[0] = fast_first_q ? VcCohRsp : VcCohSnp;
  assign fast_vc[1] = fast_first_q ? VcCohSnp : VcCohRsp;
  assign cand_vc = {fill_vc, ring_cand_vc, fast_vc};

  always_comb begin
    therm_t holder_legal;
    therm_t quota_therm;
    logic [ThermBits-1:0] quota_hot;
    logic fast_take;

    // Fast path, one slot each
    fast_take = step && request_now[fast_vc[0]].legal[0] && fast_left != '0;
    cand_take[0] = therm_t'(fast_take);
    cand_take[1] = therm_t'(step && request_now[fast_vc[1]].legal[0] &&
                            fast_left > take_t'(fast_take));
    for (int cand = 0; cand < 2; cand++) begin
      cand_ends[cand] = ends_tab[fast_vc[cand]];
      cand_done[cand] = done_tab[fast_vc[cand]];
    end

    // Ring positions
    for (int pos = 0; pos < int'(RingSize); pos++) begin
      ring_cand_vc[pos] = '0;
      cand_take[2+pos]  = '0;
      cand_ends[2+pos]  = '0;
      cand_done[2+pos]  = '0;
      ring_extra[pos]   = '0;
      ring_weight[pos]  = '0;
      for (int holder = 0; holder < int'(RingSize); holder++) begin
        logic [VcBits-1:0] vc;
        vc = ring_vc(RingBits'((holder + pos) % RingSize));
        if (holder_q[holder]) begin
          ring_cand_vc[pos] = ring_cand_vc[pos] | vc;
          cand_take[2+pos]  = cand_take[2+pos] | request_now[vc].ask;
          cand_ends[2+pos]  = cand_ends[2+pos] | ends_tab[vc];
          cand_done[2+pos]  = cand_done[2+pos] | done_tab[vc];
          ring_extra[pos]   = ring_extra[pos] | request_now[vc].extra;
          ring_weight[pos]  = ring_weight[pos] | weight_q[vc];
        end
      end
    end

    // The holder asks for the rest of its quota instead of its weight.
    holder_legal = '0;
    for (int holder = 0; holder < int'(RingSize); holder++) begin
      if (holder_q[holder]) begin
        holder_legal = holder_legal | request_now[ring_vc(RingBits'(holder))].legal;
      end
    end
    quota_therm = to_therm(quota_q);
    for (int quota = 0; quota < int'(ThermBits); quota++) begin
      quota_hot[quota] = quota_q == take_t'(quota);
    end
    cand_take[2]  = holder_legal & quota_therm;
    ring_extra[0] = '0;
    for (int k = 0; k < int'(ThermBits); k++) begin
      for (int quota = 0; quota + k < int'(ThermBits); quota++) begin
        ring_extra[0][k] = ring_extra[0][k] | (quota_hot[quota] & holder_legal[quota+k]);
      end
    end

    for (int cand = 0; cand < int'(RingCands); cand++) begin
      cand_take[cand] = step ? cand_take[cand] : '0;
    end
  end

  // BEAT FILL
  // Five VCs per beat: the candidates after the fifth with slots are held back. Those can
  // only be the last three, so the prefix sums run on every take and the held-back ones are
  // dropped after it.
  logic [RingCands-1:0] cand_allowed;
  therm_t [RingCands-1:0] cand_sum;  // running total up to this candidate, before the cap
  therm_t [RingCands-1:0] cand_start;
  therm_t [RingCands-1:0] cand_end;
  therm_t pass_total;
  logic [RingSize-1:0] fill_pick;
  therm_t fill_end;
  count_hot_t fill_take_hot;
  logic [NumCands-1:0][BeatSlots-1:0] owner;

  always_comb begin
    therm_t [RingCands-1:0] prefix;
    therm_t [RingCands-1:0] kept;
    therm_t running;
    logic [2:0] rank;
    logic picked;
    therm_t fill_extra;

    rank = '0;
    for (int cand = 0; cand < int'(RingCands); cand++) begin
      cand_allowed[cand] = rank < 3'(MaxBeatVcs);
      rank = rank + 3'(cand_take[cand][0]);
    end

    prefix = cand_take;
    for (int span = 1; span < int'(RingCands); span = span * 2) begin
      therm_t [RingCands-1:0] level;
      level = prefix;
      for (int cand = span; cand < int'(RingCands); cand++) begin
        level[cand] = therm_add(prefix[cand], prefix[cand-span]);
      end
      prefix = level;
    end

    running = '0;
    for (int cand = 0; cand < int'(RingCands); cand++) begin
      cand_start[cand] = running & cap_mask;
      if (cand_allowed[cand]) begin
        running = prefix[cand];
      end
      kept[cand] = running;
      cand_end[cand] = running & cap_mask;
    end
    cand_sum = kept;
    pass_total = cand_end[RingCands-1];

    // Fill: the first ring VC in the beat that could take more than its quota gets the room
    // left, so that a beat is only short when no VC in it can legally take more.
    picked = 1'b0;
    fill_extra = '0;
    fill_take_hot = '0;
    for (int pos = 0; pos < int'(RingSize); pos++) begin
      fill_pick[pos] = !picked && cand_allowed[2+pos] && ring_extra[pos][0] && step;
      picked = picked || fill_pick[pos];
      if (fill_pick[pos]) begin
        fill_extra = ring_extra[pos];
        fill_take_hot = therm_hot(cand_take[2+pos]);
      end
    end
    fill_end = therm_add(pass_total, fill_extra) & cap_mask;

    for (int pos = 0; pos < int'(BeatSlots); pos++) begin
      for (int cand = 0; cand < int'(RingCands); cand++) begin
        owner[cand][pos] = cand_end[cand][pos] && !cand_start[cand][pos];
      end
      owner[FillCand][pos] = fill_end[pos] && !pass_total[pos];
    end
  end

  always_comb begin
    fill_vc = '0;
    for (int pos = 0; pos < int'(RingSize); pos++) begin
      fill_vc = fill_vc | (fill_pick[pos] ? ring_cand_vc[pos] : '0);
    end
  end

  logic beat_full;
  logic closing;
  logic [3:0] used_next;

  assign beat_full = cap_short ? fill_end[BeatSlots-2] : fill_end[BeatSlots-1];
  assign used_next = used_q + hot_value(therm_hot(fill_end));
  assign closing = step && (used_q != '0 || fill_end[0]) && (!beat_full || cap_short || hand_over);

  // GRANTS
  // One-hot slot counts per VC. A VC's fill piece continues its own candidate's piece.
  count_hot_t [NumCands-1:0] cand_grant;
  count_hot_t [  NumVcs-1:0] vc_grant;

  always_comb begin
    count_hot_t start_hot;
    count_hot_t end_hot;
    count_hot_t own_grant;
    for (int cand = 0; cand < int'(NumCands); cand++) begin
      start_hot = therm_hot((cand == FillCand) ? pass_total : cand_start[cand]);
      end_hot = therm_hot((cand == FillCand) ? fill_end : cand_end[cand]);
      cand_grant[cand] = '0;
      for (int k = 0; k <= int'(ThermBits); k++) begin
        for (int start = 0; start + k <= int'(ThermBits); start++) begin
          cand_grant[cand][k] = cand_grant[cand][k] | (start_hot[start] & end_hot[start+k]);
        end
      end
    end

    for (int vc = 0; vc < int'(NumVcs); vc++) begin
      own_grant = '0;
      for (int cand = 0; cand < int'(RingCands); cand++) begin
        if (cand_vc[cand] == VcBits'(vc)) begin
          own_grant = own_grant | cand_grant[cand];
        end
      end
      if (cand_vc[FillCand] == VcBits'(vc) && fill_pick != '0) begin
        vc_grant[vc] = '0;
        for (int k = 0; k <= int'(ThermBits); k++) begin
          for (int own = 0; own <= k; own++) begin
            vc_grant[vc][k] = vc_grant[vc][k] | (own_grant[own] & cand_grant[FillCand][k-own]);
          end
        end
      end else begin
        vc_grant[vc] = own_grant;
      end
    end
  end

  // SLOT SOURCES OF THIS BEAT
  // Slot k of a candidate's piece sits at position start + k, so the table index of a
  // position is a one-hot shift of the piece's start.
  logic [BeatSlots-1:0][VcBits-1:0] beat_vc;
  logic [BeatSlots-1:0] beat_second;
  logic [BeatSlots-1:0][2:0] beat_slot;

  always_comb begin
    logic [NumCands-1:0][BeatSlots:0] piece_ends;
    logic [NumCands-1:0][BeatSlots:0][2:0] piece_done;
    count_hot_t [NumCands-1:0] piece_start;  // position of table index 0

    for (int cand = 0; cand < int'(RingCands); cand++) begin
      piece_ends[cand]  = cand_ends[cand];
      piece_done[cand]  = cand_done[cand];
      piece_start[cand] = therm_hot(cand_start[cand]);
    end
    piece_ends[FillCand] = '0;
    piece_done[FillCand] = '0;
    for (int pos = 0; pos < int'(RingSize); pos++) begin
      piece_ends[FillCand] = piece_ends[FillCand] | (fill_pick[pos] ? cand_ends[2+pos] : '0);
      piece_done[FillCand] = piece_done[FillCand] | (fill_pick[pos] ? cand_done[2+pos] : '0);
    end

    // The fill piece starts at the pass total with table index take.
    piece_start[FillCand] = '0;
    for (int start = 0; start <= int'(ThermBits); start++) begin
      for (int take = 0; take <= start; take++) begin
        piece_start[FillCand][start-take] = piece_start[FillCand][start-take] |
            (therm_hot(pass_total) [start] & fill_take_hot[take]);
      end
    end

    for (int pos = 0; pos < int'(BeatSlots); pos++) begin
      beat_vc[pos] = '0;
      beat_second[pos] = 1'b0;
      beat_slot[pos] = '0;
      for (int cand = 0; cand < int'(NumCands); cand++) begin
        if (owner[cand][pos]) begin
          beat_vc[pos] = beat_vc[pos] | cand_vc[cand];
        end
        for (int index = 0; index <= pos; index++) begin
          if (owner[cand][pos] && piece_start[cand][pos-index]) begin
            beat_second[pos] = beat_second[pos] | piece_ends[cand][index];
            beat_slot[pos]   = beat_slot[pos] | piece_done[cand][index];
          end
        end
      end
    end
  end

  // TURN UPDATE
  // The first ring VC that got less than it asked for holds the turn with the rest of its
  // quota. If every VC got what it asked for, the turn passes to the VC after the last one
  // served, so a VC that can take no more in a beat ends its turn early.
  logic [RingSize-1:0] holder_next;
  take_t quota_next;

  always_comb begin
    logic [RingSize-1:0] cut;
    logic [RingSize-1:0] served;
    logic [RingSize-1:0] first_cut;
    logic [RingSize:0] after_served;  // one-hot: last served position plus one
    logic found;
    take_t base;

    // A held-back candidate with slots is cut, and so is one whose piece runs past the cap.
    for (int pos = 0; pos < int'(RingSize); pos++) begin
      cut[pos] = cand_take[2+pos][0] && (!cand_allowed[2+pos] ||
          (cap_short ? cand_sum[2+pos][BeatSlots-1] : cand_sum[2+pos][BeatSlots]));
      served[pos] = cand_end[2+pos] != cand_start[2+pos];
    end

    base  = '0;
    found = 1'b0;
    for (int pos = 0; pos < int'(RingSize); pos++) begin
      first_cut[pos] = cut[pos] && !found;
      found = found || cut[pos];
    end
    found = 1'b0;
    after_served = '0;
    for (int pos = int'(RingSize) - 1; pos >= 0; pos--) begin
      after_served[pos+1] = served[pos] && !found;
      found = found || served[pos];
    end

    holder_next = holder_q;
    quota_next  = quota_q;
    if (cut != '0) begin
      holder_next = '0;
      quota_next  = '0;
      for (int pos = 0; pos < int'(RingSize); pos++) begin
        base = (pos == 0) ? quota_q : ring_weight[pos];
        for (int holder = 0; holder < int'(RingSize); holder++) begin
          holder_next[(holder+pos)%RingSize] = holder_next[(holder+pos)%RingSize] |
              (first_cut[pos] & holder_q[holder]);
        end
        for (int k = 0; k <= int'(ThermBits); k++) begin
          quota_next = quota_next | ((first_cut[pos] && cand_grant[2+pos][k]) ?
              base - take_t'(k) : '0);
        end
      end
    end else if (served != '0) begin
      holder_next = '0;
      quota_next  = '0;
      for (int pos = 1; pos <= int'(RingSize); pos++) begin
        for (int holder = 0; holder < int'(RingSize); holder++) begin
          holder_next[(holder+pos)%RingSize] = holder_next[(holder+pos)%RingSize] |
              (after_served[pos] & holder_q[holder]);
        end
        quota_next = quota_next | (after_served[pos] ? ring_weight[pos%RingSize] : '0);
      end
    end
  end

  // STATE
  logic [1:0] fast_served;

  assign fast_served[0] = !cand_grant[0][0];
  assign fast_served[1] = !cand_grant[1][0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q    <= '0;
      head_done_q    <= '0;
      request_q      <= '0;
      short_q        <= '0;
      arrive_ok_q    <= '0;
      left_q         <= '0;
      arrive_q       <= '0;
      arrive_short_q <= '0;
      take_q         <= '0;
      rest_q         <= '0;
      pair_q         <= '0;
      head_needs_q   <= '0;
      next_needs_q   <= '0;
      holder_q       <= RingSize'(1);
      quota_q        <= take_t'(1);
      fast_used_q    <= '0;
      fast_first_q   <= 1'b0;
      flush_hold_q   <= 1'b0;
    end else begin
      flush_hold_q <= flush;
      if (flush) begin
        for (int vc = 0; vc < int'(NumVcs); vc++) begin
          alloc_ptr_q[vc] <= (agd_vc_stack(VcBits'(vc)) == StackAxi) ?
              wr_ptr[vc] + PtrBits'(push[vc]) : rd_ptr[vc];
        end
        head_done_q    <= '0;
        request_q      <= '0;
        short_q        <= '0;
        arrive_ok_q    <= '0;
        left_q         <= '0;
        arrive_q       <= '0;
        arrive_short_q <= '0;
        take_q         <= '0;
        rest_q         <= '0;
        pair_q         <= '0;
        head_needs_q   <= '0;
        next_needs_q   <= '0;
        fast_used_q    <= '0;
      end else begin
        for (int vc = 0; vc < int'(NumVcs); vc++) begin
          logic [PtrBits-1:0] ptr_step;
          logic [2:0] done;
          request_t request;
          request_t short_request;
          logic arrive_ok;
          logic [1:0] left;
          request_t arrive_request;
          request_t arrive_short_request;
          logic [3:0] starts;
          take_t rest;
          take_t pair;
          logic head_needs;
          logic next_needs;
          ptr_step = '0;
          done = '0;
          request = '0;
          short_request = '0;
          arrive_ok = 1'b0;
          left = '0;
          arrive_request = '0;
          arrive_short_request = '0;
          starts = '0;
          rest = '0;
          pair = '0;
          head_needs = 1'b0;
          next_needs = 1'b0;
          for (int k = 0; k <= int'(BeatSlots); k++) begin
            if (vc_grant[vc][k]) begin
              ptr_step = ptr_step | PtrBits'(ends_tab[vc][k]);
              done = done | done_tab[vc][k];
              request = request | request_tab[vc][k];
              short_request = short_request | short_tab[vc][k];
              arrive_ok = arrive_ok | arrive_ok_tab[vc][k];
              left = left | left_tab[vc][k];
              arrive_request = arrive_request | arrive_tab[vc][k];
              arrive_short_request = arrive_short_request | arrive_short_tab[vc][k];
              starts = starts | 4'(starts_tab[vc][k]);
              rest = rest | rest_tab[vc][k];
              pair = pair | pair_tab[vc][k];
              head_needs = head_needs | head_needs_tab[vc][k];
              next_needs = next_needs | next_needs_tab[vc][k];
            end
          end
          alloc_ptr_q[vc]    <= alloc_ptr_q[vc] + ptr_step;
          head_done_q[vc]    <= done;
          request_q[vc]      <= request;
          short_q[vc]        <= short_request;
          arrive_ok_q[vc]    <= arrive_ok;
          left_q[vc]         <= left;
          arrive_q[vc]       <= arrive_request;
          arrive_short_q[vc] <= arrive_short_request;
          take_q[vc]         <= starts;
          rest_q[vc]         <= rest;
          pair_q[vc]         <= pair;
          head_needs_q[vc]   <= head_needs;
          next_needs_q[vc]   <= next_needs;
        end
        if (step) begin
          holder_q <= holder_next;
          quota_q <= quota_next;
          fast_used_q <= closing ? '0 : fast_used_q + take_t'(fast_served[0]) +
              take_t'(fast_served[1]);
          if (fast_served[0] && !fast_served[1]) begin
            fast_first_q <= !fast_first_q;
          end
        end
      end
    end
  end

  assign credit_take = flush ? '0 : take_q;

  // WORKING FLIT
  // A flit that closes goes straight to the crossbar when it is free, else it waits here
  // and the fill stops until it has left.
  logic [3:0] merged_used;
  logic [MsgSlots-1:0][VcBits-1:0] merged_vc;
  logic [MsgSlots-1:0] merged_second;
  logic [MsgSlots-1:0][2:0] merged_slot;
  logic [FlitBeats-1:0][NumVcs-1:0] merged_ends;

  always_comb begin
    merged_used = used_q;
    merged_vc = vc_q;
    merged_second = second_q;
    merged_slot = slot_q;
    merged_ends = ends_q;
    if (step) begin
      merged_used = used_next;
      for (int slot = 0; slot < int'(MsgSlots); slot++) begin
        if (slot / int'(BeatSlots) == int'(beat_q)) begin
          merged_vc[slot] = beat_vc[slot%BeatSlots];
          merged_second[slot] = beat_second[slot%BeatSlots];
          merged_slot[slot] = beat_slot[slot%BeatSlots];
        end
      end
      for (int vc = 0; vc < int'(NumVcs); vc++) begin
        merged_ends[beat_q][vc] = (vc_grant[vc][BeatSlots:0] & ends_tab[vc]) != '0;
      end
    end
  end

  assign plan_valid = closed_q || closing;
  assign plan_used = merged_used;
  assign plan_vc = merged_vc;
  assign plan_second = merged_second;
  assign plan_slot = merged_slot;
  assign plan_ends = merged_ends;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q   <= '0;
      closed_q <= 1'b0;
      used_q   <= '0;
      vc_q     <= '0;
      second_q <= '0;
      slot_q   <= '0;
      ends_q   <= '0;
    end else if (flush || (plan_valid && plan_ready)) begin
      beat_q   <= '0;
      closed_q <= 1'b0;
      used_q   <= '0;
      vc_q     <= '0;
      second_q <= '0;
      slot_q   <= '0;
      ends_q   <= '0;
    end else if (step) begin
      closed_q <= closing;
      used_q   <= merged_used;
      vc_q     <= merged_vc;
      second_q <= merged_second;
      slot_q   <= merged_slot;
      ends_q   <= merged_ends;
      if (beat_full && !closing) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  take_t [NumVcs-1:0] vc_grant_count;
  take_t [NumVcs-1:0] legal_now;
  logic [3:0] beat_vcs;
  always_comb begin
    beat_vcs = '0;
    for (int vc = 0; vc < int'(NumVcs); vc++) begin
      vc_grant_count[vc] = hot_value(vc_grant[vc]);
      legal_now[vc] = hot_value(therm_hot(request_now[vc].legal));
      beat_vcs = beat_vcs + 4'(vc_grant_count[vc] != '0);
    end
  end

  a_plan_stable :
  assert property (plan_valid && !plan_ready && !flush |=> plan_valid && $stable(
      plan_used
  ) && $stable(
      plan_vc
  ) && $stable(
      plan_second
  ) && $stable(
      plan_slot
  ) && $stable(
      plan_ends
  ));

  a_plan_not_empty :
  assert property (plan_valid |-> plan_used != '0);

  a_holder_onehot :
  assert property ($onehot(holder_q));

  // A cap written below the count of the flit being filled stops the fast path for the rest
  // of that flit and keeps the slots already taken, so only a grant is held to the cap.
  a_fast_cap :
  assert property (step && fast_served != '0 |-> 5'(fast_used_q) + 5'(fast_served[0]) +
      5'(fast_served[1]) <= 5'(fast_cap_q));

  a_five_vcs_per_beat :
  assert property (beat_vcs <= 4'(MaxBeatVcs));

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc_assert
    a_grant_onehot :
    assert property ($onehot(vc_grant[vc]) && !vc_grant[vc][ThermBits]);

    // Taking at most the legal take means at most one message end and only credited starts.
    // A saturated legal take exceeds every grant, so the check stays exact.
    a_legal :
    assert property (vc_grant_count[vc] <= legal_now[vc]);

    a_one_end_per_beat :
    assert property (vc_grant_count[vc] < second_end_tab[vc]);

    a_credit_for_starts :
    assert property (5'(starts_tab[vc][TabBits'(vc_grant_count[vc])]) + 5'(take_q[vc]) <=
        credit_avail[vc] || vc_grant_count[vc] == '0);

    a_take_within_avail :
    assert property (5'(credit_take[vc]) <= credit_avail[vc]);

    a_alloc_within_queue :
    assert property (PtrBits'(alloc_ptr_q[vc] - rd_ptr[vc]) <= PtrBits'(wr_ptr[vc] - rd_ptr[vc]));

    // The bypass gives the legal take of the tables, except in the cycle after a flush, where
    // the fill stands still and the registers are not yet loaded.
    if (LegalBypass) begin : g_bypass_assert
      a_bypass_exact :
      assert property (!flush_hold_q |-> bypass_request[vc] == make_request(
          legal_tab[vc][0], weight_q[vc]
      ));
    end

    a_arrival_behind_head :
    assert property (arrived[vc] |-> PtrBits'(wr_ptr[vc] - alloc_ptr_q[vc]) == PtrBits'(1));
  end

  // 2-beat flits: no flit starts while held
  if (StartWait) begin : g_start_assert
    a_start_held :
    assert property ((start_hold || (xbar_busy && lone_single)) && used_q == '0 |-> !closing &&
        used_next == '0);
  end

  // 8-beat flits: a lone message is held early in the offered flit, and a started flit leaves
  // in the cycle the offered flit's last beat is taken
  if (LateStart) begin : g_late_assert
    a_late_start_held :
    assert property (start_hold && lone_single && used_q == '0 |-> !plan_valid && used_next == '0);

    a_hand_over_close :
    assert property (xbar_busy && plan_ready && used_next != '0 |-> plan_valid);
  end

  // Used slots are contiguous from slot 0 and unused slots name VC 0
  for (genvar slot = 0; slot < MsgSlots; slot++) begin : g_slot_assert
    a_unused_slot_clear :
    assert property (plan_valid && 4'(slot) >= plan_used |-> plan_vc[slot] == '0 &&
        !plan_second[slot] && plan_slot[slot] == '0);
  end
`endif

endmodule
