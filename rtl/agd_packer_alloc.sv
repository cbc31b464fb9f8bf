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
    output logic                                          plan_valid,
    input  logic                                          plan_ready,
    output logic [                    3:0]                plan_used,
    output logic [           MsgSlots-1:0][   VcBits-1:0] plan_vc,
    output logic [           MsgSlots-1:0][EntryBits-1:0] plan_entry,
    output logic [           MsgSlots-1:0][          2:0] plan_slot,
    output logic [agd_flit_beats(Cfg)-1:0][   NumVcs-1:0] plan_ends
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

  function automatic logic [RingBits-1:0] ring_add(logic [RingBits-1:0] base,
                                                   logic [RingBits:0] offset);
    logic [RingBits:0] sum;
    sum = {1'b0, base} + offset;
    return (sum >= (RingBits + 1)'(RingSize)) ? RingBits'(sum - (RingBits + 1)'(RingSize)) :
        RingBits'(sum);
  endfunction

  function automatic take_t sat_add(take_t a, take_t b, take_t limit);
    logic [4:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > {1'b0, limit}) ? limit : sum[3:0];
  endfunction

  function automatic take_t min_take(take_t a, take_t b);
    return (a < b) ? a : b;
  endfunction

  // Slots a VC may take in one beat: the rest of its head message and, with a credit for it,
  // all but the last slot of the next one, so that at most one message ends in the beat. A
  // credit-free message (a B response) starts without one.
  function automatic take_t legal_take(logic [PtrBits-1:0] count, logic [2:0] done,
                                       logic [2:0] head_len, logic [2:0] next_len, logic head_free,
                                       logic next_free, logic [4:0] credit);
    take_t rest;
    logic  head_needs;
    head_needs = done == '0 && !head_free;
    rest = take_t'(head_len - done);
    if (count == '0 || (head_needs && credit == '0)) begin
      return '0;
    end
    if (count >= PtrBits'(2) && credit >= 5'(head_needs) + 5'(!next_free)) begin
      return rest + take_t'(next_len) - take_t'(1);
    end
    return rest;
  endfunction

  // CONTROLS
  // Weights and the fast-path cap are registered so that the register file's output timing
  // does not add to the fill path. A weight of 0 is held as 1.
  localparam agd_ctrl_t CtrlReset = agd_ctrl_default(Cfg);

  take_t [NumVcs-1:0] weight_q;
  take_t fast_cap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_q   <= CtrlReset.wrr_weight;
      fast_cap_q <= CtrlReset.fast_cap;
    end else begin
      for (int vc = 0; vc < int'(NumVcs); vc++) begin
        weight_q[vc] <= (wrr_weight[vc] == '0) ? take_t'(1) : wrr_weight[vc];
      end
      fast_cap_q <= fast_cap;
    end
  end

  // REGISTERED STATE
  logic [NumVcs-1:0][PtrBits-1:0] alloc_ptr_q;
  logic [NumVcs-1:0][2:0] head_done_q;
  take_t [NumVcs-1:0] legal_q;
  logic [NumVcs-1:0][3:0] take_q;
  logic [RingBits-1:0] holder_q;
  take_t quota_q;
  take_t fast_used_q;
  logic fast_first_q;  // 1: VC 5 goes before VC 4
  logic flush_hold_q;

  logic [BeatIdxBits-1:0] beat_q;
  logic closed_q;
  logic [3:0] used_q;
  logic [MsgSlots-1:0][VcBits-1:0] vc_q;
  logic [MsgSlots-1:0][EntryBits-1:0] entry_q;
  logic [MsgSlots-1:0][2:0] slot_q;
  logic [FlitBeats-1:0][NumVcs-1:0] ends_q;

  // PER-VC TABLES
  // Indexed by the slots k taken in this beat: the head position, the messages ended, the
  // credited messages started, and the legal take of the next beat. All come from registered state and the
  // push of this cycle, in parallel with the beat fill.
  logic [NumVcs-1:0][BeatSlots:0] ends_tab;
  logic [NumVcs-1:0][BeatSlots:0][2:0] done_tab;
  logic [NumVcs-1:0][BeatSlots:0][1:0] starts_tab;
  take_t [NumVcs-1:0][BeatSlots:0] legal_tab;
  take_t [NumVcs-1:0] second_end_tab;

  always_comb begin
    for (int vc = 0; vc < int'(NumVcs); vc++) begin
      logic [PtrBits-1:0] stored;
      logic [PtrBits-1:0] count;
      logic [2:0] len[3];
      logic free[3];
      logic [4:0] budget;
      take_t first_end;
      take_t second_end;

      stored = wr_ptr[vc] - alloc_ptr_q[vc];
      count  = stored + PtrBits'(push[vc]);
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

        ended = take_t'(k) >= first_end;
        done = ended ? 3'(take_t'(k) - first_end) : head_done_q[vc] + 3'(k);
        starts = 2'(k > 0 && head_done_q[vc] == '0 && !free[0]) +
            2'(take_t'(k) > first_end && !free[1]) + 2'(take_t'(k) > second_end && !free[2]);
        credit_left = (budget > 5'(starts)) ? budget - 5'(starts) : '0;

        ends_tab[vc][k] = ended;
        done_tab[vc][k] = done;
        starts_tab[vc][k] = starts;
        legal_tab[vc][k] = legal_take(
          count - PtrBits'(ended),
          done,
          ended ? len[1] : len[0],
          ended ? len[2] : len[1],
          ended ? free[1] : free[0],
          ended ? free[2] : free[1],
          credit_left
        );
      end
    end
  end

  // BEAT FILL
  take_t [NumVcs-1:0] legal_now;
  logic step;
  take_t cap;
  logic [NumCands-1:0][VcBits-1:0] cand_vc;
  take_t [NumCands-1:0] cand_take;
  take_t [NumCands-1:0] cand_offset;
  take_t [NumCands-1:0] cand_start;
  take_t [NumCands-1:0] cand_grant;
  logic [RingCands-1:0] cand_allowed;
  take_t [NumVcs-1:0] vc_grant;
  take_t beat_total;
  logic beat_full;
  logic closing;
  logic [3:0] used_next;

  always_comb begin
    for (int vc = 0; vc < int'(NumVcs); vc++) begin
      legal_now[vc] = LegalBypass ? legal_tab[vc][0] : legal_q[vc];
    end
  end

  // A flush overrides every register the fill writes, so the fill does not wait for it.
  assign step = !closed_q && !flush_hold_q;
  assign cap  = (beat_q == BeatIdxBits'(FlitBeats - 1)) ? take_t'(BeatSlots - 1) :
      take_t'(BeatSlots);

  always_comb begin
    take_t fast_left;
    take_t [RingCands-1:0] prefix;
    logic [2:0] rank;
    logic fill_found;
    take_t pass_total;
    logic excluded_seen;

    // Candidates in priority order
    fast_left = (fast_cap_q > fast_used_q) ? fast_cap_q - fast_used_q : '0;
    cand_vc[0] = fast_first_q ? VcCohRsp : VcCohSnp;
    cand_vc[1] = fast_first_q ? VcCohSnp : VcCohRsp;
    cand_take[0] = take_t'(step && legal_now[cand_vc[0]] != '0 && fast_left != '0);
    cand_take[1] = take_t'(step && legal_now[cand_vc[1]] != '0 && fast_left > cand_take[0]);
    for (int pos = 0; pos < int'(RingSize); pos++) begin
      logic [VcBits-1:0] vc;
      take_t quota;
      vc = ring_vc(ring_add(holder_q, (RingBits + 1)'(pos)));
      quota = (pos == 0) ? quota_q : weight_q[vc];
      cand_vc[2+pos] = vc;
      cand_take[2+pos] = step ? min_take(legal_now[vc], quota) : '0;
    end

    // Five VCs per beat: candidates after the fifth with slots are held back
    rank = '0;
    for (int cand = 0; cand < int'(RingCands); cand++) begin
      cand_allowed[cand] = rank < 3'(MaxBeatVcs);
      rank = rank + 3'(cand_take[cand] != '0);
    end

    // Saturating prefix sum, log depth
    for (int cand = 0; cand < int'(RingCands); cand++) begin
      prefix[cand] = min_take(cand_take[cand], cap);
    end
    for (int span = 1; span < int'(RingCands); span = span * 2) begin
      take_t [RingCands-1:0] level;
      level = prefix;
      for (int cand = span; cand < int'(RingCands); cand++) begin
        level[cand] = sat_add(prefix[cand], prefix[cand-span], cap);
      end
      prefix = level;
    end

    pass_total = prefix[RingCands-1];
    excluded_seen = 1'b0;
    for (int cand = 0; cand < int'(RingCands); cand++) begin
      cand_start[cand] = (cand == 0) ? '0 : prefix[cand-1];
      cand_offset[cand] = '0;
      cand_grant[cand] = cand_allowed[cand] ? min_take(cand_take[cand], cap - cand_start[cand]) :
          '0;
      if (!cand_allowed[cand] && !excluded_seen) begin
        excluded_seen = 1'b1;
        pass_total = cand_start[cand];
      end
    end

    // Fill: the first ring VC in the beat that could take more than its quota gets the room
    // left, so that a beat is only short when no VC in it can legally take more.
    fill_found = 1'b0;
    cand_vc[FillCand] = '0;
    cand_take[FillCand] = '0;
    cand_offset[FillCand] = '0;
    for (int pos = 0; pos < int'(RingSize); pos++) begin
      logic [VcBits-1:0] vc;
      vc = cand_vc[2+pos];
      if (!fill_found && step && cand_allowed[2+pos] && legal_now[vc] > cand_take[2+pos]) begin
        fill_found = 1'b1;
        cand_vc[FillCand] = vc;
        cand_take[FillCand] = legal_now[vc] - cand_take[2+pos];
        cand_offset[FillCand] = cand_take[2+pos];
      end
    end
    cand_start[FillCand] = pass_total;
    cand_grant[FillCand] = min_take(cand_take[FillCand], cap - pass_total);
    beat_total = pass_total + cand_grant[FillCand];
  end

  assign beat_full = beat_total == cap;
  assign used_next = used_q + beat_total;
  assign closing = step && used_next != '0 && (!beat_full || beat_q == BeatIdxBits'(FlitBeats - 1));

  // Every VC has one candidate before the fill, so its grant is selected, not summed, and
  // only the fill piece is added.
  always_comb begin
    vc_grant = '0;
    for (int cand = 0; cand < int'(RingCands); cand++) begin
      vc_grant[cand_vc[cand]] = vc_grant[cand_vc[cand]] | cand_grant[cand];
    end
    vc_grant[cand_vc[FillCand]] = vc_grant[cand_vc[FillCand]] + cand_grant[FillCand];
  end

  // SLOT SOURCES OF THIS BEAT
  logic [BeatSlots-1:0][VcBits-1:0] beat_vc;
  logic [BeatSlots-1:0][EntryBits-1:0] beat_entry;
  logic [BeatSlots-1:0][2:0] beat_slot;

  always_comb begin
    for (int pos = 0; pos < int'(BeatSlots); pos++) begin
      beat_vc[pos] = '0;
      beat_entry[pos] = '0;
      beat_slot[pos] = '0;
      for (int cand = 0; cand < int'(NumCands); cand++) begin
        logic [TabBits-1:0] index;
        logic [ VcBits-1:0] vc;
        vc = cand_vc[cand];
        index = TabBits'(cand_offset[cand] + take_t'(pos) - cand_start[cand]);
        if (take_t'(pos) >= cand_start[cand] &&
            take_t'(pos) < cand_start[cand] + cand_grant[cand]) begin
          beat_vc[pos] = beat_vc[pos] | vc;
          beat_entry[pos] = beat_entry[pos] |
              EntryBits'(alloc_ptr_q[vc] + PtrBits'(ends_tab[vc][index]));
          beat_slot[pos] = beat_slot[pos] | done_tab[vc][index];
        end
      end
    end
  end

  // TURN UPDATE
  // The first ring VC that got less than it asked for holds the turn with the rest of its
  // quota. If every VC got what it asked for, the turn passes to the VC after the last one
  // served, so a VC that can take no more in a beat ends its turn early.
  logic [RingBits-1:0] holder_next;
  take_t quota_next;

  always_comb begin
    logic cut_found;
    logic served_found;
    logic [RingBits:0] last_served;
    holder_next = holder_q;
    quota_next = quota_q;
    cut_found = 1'b0;
    served_found = 1'b0;
    last_served = '0;
    for (int pos = 0; pos < int'(RingSize); pos++) begin
      if (cand_grant[2+pos] != '0) begin
        served_found = 1'b1;
        last_served  = (RingBits + 1)'(pos);
      end
    end
    for (int pos = int'(RingSize) - 1; pos >= 0; pos--) begin
      if (cand_grant[2+pos] < cand_take[2+pos]) begin
        cut_found   = 1'b1;
        holder_next = ring_add(holder_q, (RingBits + 1)'(pos));
        quota_next  = ((pos == 0) ? quota_q : weight_q[cand_vc[2+pos]]) - cand_grant[2+pos];
      end
    end
    if (!cut_found && served_found) begin
      holder_next = ring_add(holder_q, last_served + 1'b1);
      quota_next  = weight_q[ring_vc(holder_next)];
    end
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q  <= '0;
      head_done_q  <= '0;
      legal_q      <= '0;
      take_q       <= '0;
      holder_q     <= '0;
      quota_q      <= take_t'(1);
      fast_used_q  <= '0;
      fast_first_q <= 1'b0;
      flush_hold_q <= 1'b0;
    end else begin
      flush_hold_q <= flush;
      if (flush) begin
        for (int vc = 0; vc < int'(NumVcs); vc++) begin
          alloc_ptr_q[vc] <= (agd_vc_stack(VcBits'(vc)) == StackAxi) ?
              wr_ptr[vc] + PtrBits'(push[vc]) : rd_ptr[vc];
        end
        head_done_q <= '0;
        legal_q     <= '0;
        take_q      <= '0;
        fast_used_q <= '0;
      end else begin
        for (int vc = 0; vc < int'(NumVcs); vc++) begin
          alloc_ptr_q[vc] <= alloc_ptr_q[vc] + PtrBits'(ends_tab[vc][TabBits'(vc_grant[vc])]);
          head_done_q[vc] <= done_tab[vc][TabBits'(vc_grant[vc])];
          legal_q[vc]     <= legal_tab[vc][TabBits'(vc_grant[vc])];
          take_q[vc]      <= 4'(starts_tab[vc][TabBits'(vc_grant[vc])]);
        end
        if (step) begin
          holder_q <= holder_next;
          quota_q <= quota_next;
          fast_used_q <= closing ? '0 : fast_used_q + cand_grant[0] + cand_grant[1];
          if (cand_grant[0] != '0 && cand_grant[1] == '0) begin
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
  logic [MsgSlots-1:0][EntryBits-1:0] merged_entry;
  logic [MsgSlots-1:0][2:0] merged_slot;
  logic [FlitBeats-1:0][NumVcs-1:0] merged_ends;

  always_comb begin
    merged_used = used_q;
    merged_vc = vc_q;
    merged_entry = entry_q;
    merged_slot = slot_q;
    merged_ends = ends_q;
    if (step) begin
      merged_used = used_next;
      for (int slot = 0; slot < int'(MsgSlots); slot++) begin
        if (slot / int'(BeatSlots) == int'(beat_q)) begin
          merged_vc[slot] = beat_vc[slot%BeatSlots];
          merged_entry[slot] = beat_entry[slot%BeatSlots];
          merged_slot[slot] = beat_slot[slot%BeatSlots];
        end
      end
      for (int vc = 0; vc < int'(NumVcs); vc++) begin
        merged_ends[beat_q][vc] = ends_tab[vc][TabBits'(vc_grant[vc])];
      end
    end
  end

  assign plan_valid = closed_q || closing;
  assign plan_used = merged_used;
  assign plan_vc = merged_vc;
  assign plan_entry = merged_entry;
  assign plan_slot = merged_slot;
  assign plan_ends = merged_ends;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q   <= '0;
      closed_q <= 1'b0;
      used_q   <= '0;
      vc_q     <= '0;
      entry_q  <= '0;
      slot_q   <= '0;
      ends_q   <= '0;
    end else if (flush || (plan_valid && plan_ready)) begin
      beat_q   <= '0;
      closed_q <= 1'b0;
      used_q   <= '0;
      vc_q     <= '0;
      entry_q  <= '0;
      slot_q   <= '0;
      ends_q   <= '0;
    end else if (step) begin
      closed_q <= closing;
      used_q   <= merged_used;
      vc_q     <= merged_vc;
      entry_q  <= merged_entry;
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

  logic [3:0] beat_vcs;
  always_comb begin
    beat_vcs = '0;
    for (int vc = 0; vc < int'(NumVcs); vc++) begin
      beat_vcs = beat_vcs + 4'(vc_grant[vc] != '0);
    end
  end

  a_plan_stable :
  assert property (plan_valid && !plan_ready && !flush |=> plan_valid && $stable(
      plan_used
  ) && $stable(
      plan_vc
  ) && $stable(
      plan_entry
  ) && $stable(
      plan_slot
  ) && $stable(
      plan_ends
  ));

  a_plan_not_empty :
  assert property (plan_valid |-> plan_used != '0);

  a_beat_within_cap :
  assert property (beat_total <= cap);

  a_five_vcs_per_beat :
  assert property (beat_vcs <= 4'(MaxBeatVcs));

  a_fast_cap :
  assert property (step |-> fast_used_q + cand_grant[0] + cand_grant[1] <= fast_cap_q);

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc_assert
    // Taking at most the legal take means at most one message end and only credited starts.
    a_legal :
    assert property (vc_grant[vc] <= legal_now[vc]);

    a_one_end_per_beat :
    assert property (vc_grant[vc] < second_end_tab[vc]);

    a_credit_for_starts :
    assert property (5'(starts_tab[vc][TabBits'(vc_grant[vc])]) + 5'(take_q[vc]) <=
        credit_avail[vc] || vc_grant[vc] == '0);

    a_take_within_avail :
    assert property (5'(credit_take[vc]) <= credit_avail[vc]);

    a_alloc_within_queue :
    assert property (PtrBits'(alloc_ptr_q[vc] - rd_ptr[vc]) <= PtrBits'(wr_ptr[vc] - rd_ptr[vc]));
  end

  // Used slots are contiguous from slot 0 and unused slots name VC 0
  for (genvar slot = 0; slot < MsgSlots; slot++) begin : g_slot_assert
    a_unused_slot_clear :
    assert property (plan_valid && 4'(slot) >= plan_used |-> plan_vc[slot] == '0 &&
        plan_entry[slot] == '0 && plan_slot[slot] == '0);
  end
`endif

endmodule
