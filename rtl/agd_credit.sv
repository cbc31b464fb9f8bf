// Credit accounting for both directions of the link.
module agd_credit
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  flush,
    input  logic [    NumVcs-1:0]                 freed,
    input  logic [    NumVcs-1:0][          15:0] free_entries,
    output logic [    VcBits-1:0]                 adv_vc,
    output logic [CreditBits-1:0]                 adv_count,
    input  logic                                  adv_taken,
    output logic [    NumVcs-1:0][CreditBits-1:0] adv_counts,        // slot 0 of an idle flit
    input  logic                                  far_valid,
    input  logic [    VcBits-1:0]                 far_vc,
    input  logic [CreditBits-1:0]                 far_count,
    input  logic                                  far_counts_valid,  // CRC-good far idle flit
    input  logic [    NumVcs-1:0][CreditBits-1:0] far_counts,
    input  logic [    NumVcs-1:0][           3:0] take,
    output logic [    NumVcs-1:0][           4:0] avail,
    output logic [    NumVcs-1:0]                 returned,
    output logic [    NumVcs-1:0]                 limit_held,        // a far count has arrived
    output logic [    NumVcs-1:0][CreditBits-1:0] limit,             // far counts as taken
    output logic                                  tx_overgrant
);

  typedef logic [CreditBits-1:0] count_t;

  localparam count_t DepthCount = CreditBits'(Cfg.RxBufDepth);
  localparam int unsigned AvailMax = 16;
  localparam count_t HalfRange = count_t'(1 << (CreditBits - 1));

  // Messages of flits accepted just before a flush still reach the buffers for a few cycles,
  // so the restart keeps reloading from the free entries until they have all landed.
  localparam int unsigned RestartCycles = agd_flit_beats(Cfg) + 8;
  localparam int unsigned RestartBits = $clog2(RestartCycles + 1);

  // RESTART WINDOW
  logic [RestartBits-1:0] restart_q;
  logic                   restarting;

  assign restarting = flush || (restart_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= '0;
    end else if (flush) begin
      restart_q <= RestartBits'(RestartCycles);
    end else if (restart_q != '0) begin
      restart_q <= restart_q - 1'b1;
    end
  end

  // FREED COUNTS
  count_t [NumVcs-1:0] count_q;
  count_t [NumVcs-1:0] count_next;
  logic   [NumVcs-1:0] changed_q;
  logic   [NumVcs-1:0] changed_next;
  logic   [VcBits-1:0] adv_vc_q;
  logic   [VcBits-1:0] shown_vc_q;  // VC displayed in the previous cycle
  logic   [NumVcs-1:0] freed_q;

  // adv_taken comes one cycle after the trailer was stamped, and the display may have moved in
  // between. So the VC displayed in the stamp cycle is the one cleared, and a message freed in
  // that cycle, which the stamped count does not include, keeps its VC marked.
  always_comb begin
    for (int vc = 0; vc < NumVcs; vc++) begin
      count_next[vc] = count_t'(freed[vc]) +
                       (restarting ? count_t'(free_entries[vc]) : count_q[vc]);
      changed_next[vc] = restarting || freed[vc] || freed_q[vc] ||
                         (changed_q[vc] && !(adv_taken && shown_vc_q == VcBits'(vc)));
    end
  end

  // ADVERTISEMENT ORDER
  // The displayed VC stays until a trailer takes it, unless it has nothing new and another has.
  logic              reselect;
  logic [VcBits-1:0] search_vc;
  logic [VcBits-1:0] adv_vc_next;

  assign reselect  = adv_taken || !changed_q[adv_vc_q];
  assign search_vc = adv_taken ? shown_vc_q : adv_vc_q;

  always_comb begin
    adv_vc_next = adv_vc_q;
    if (reselect) begin
      if (adv_taken) begin
        adv_vc_next = shown_vc_q + 1'b1;
      end
      for (int step = NumVcs; step >= 1; step--) begin
        if (changed_next[search_vc+VcBits'(step)]) begin
          adv_vc_next = search_vc + VcBits'(step);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q    <= {NumVcs{DepthCount}};
      changed_q  <= '1;
      adv_vc_q   <= '0;
      shown_vc_q <= '0;
      freed_q    <= '0;
    end else begin
      count_q    <= count_next;
      changed_q  <= changed_next;
      adv_vc_q   <= adv_vc_next;
      shown_vc_q <= adv_vc_q;
      freed_q    <= freed;
    end
  end

  assign adv_vc     = adv_vc_q;
  assign adv_count  = count_q[adv_vc_q];
  assign adv_counts = count_q;

  // FAR LIMITS AND CONSUMED COUNTS
  count_t [NumVcs-1:0] limit_q;
  logic   [NumVcs-1:0] limit_valid_q;

  assign limit_held = limit_valid_q;
  assign limit = limit_q;
  count_t [NumVcs-1:0]      consumed_q;
  logic   [NumVcs-1:0][4:0] avail_q;
  logic   [NumVcs-1:0]      returned_q;
  logic   [NumVcs-1:0]      overgrant_vc;
  logic                     tx_overgrant_q;

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_tx
    count_t [1:0] offer;  // 0 from the trailer, 1 from an idle flit
    logic   [1:0] offered;
    count_t [1:0] offer_gap;
    logic   [1:0] offer_in_range;
    logic   [1:0] offer_newer;
    logic   [1:0] offer_load;
    logic         pick_idle;
    logic         load;
    count_t       consumed_next;
    count_t       limit_next;
    logic         limit_valid_next;
    count_t       gap_next;

    // Far counts during the restart window may come from flits of the old session. A count
    // 1 to 2,047 ahead of the limit (modulo 4,096) is newer, and an older or equal one is
    // dropped without a pulse because every trailer repeats some VC's count.
    assign offer[0]   = far_count;
    assign offer[1]   = far_counts[vc];
    assign offered[0] = far_valid && (far_vc == VcBits'(vc)) && !restarting;
    assign offered[1] = far_counts_valid && !restarting;

    for (genvar source = 0; source < 2; source++) begin : g_offer
      count_t advance;

      assign offer_gap[source] = offer[source] - consumed_q[vc];
      assign advance = offer[source] - limit_q[vc];
      assign offer_in_range[source] = offer_gap[source] <= DepthCount;
      assign offer_newer[source] = !limit_valid_q[vc] || (advance != '0 && !advance[CreditBits-1]);
      assign offer_load[source] = offered[source] && offer_in_range[source] && offer_newer[source];
    end

    // Two counts that both load lie within the buffer depth ahead of consumed, so the newer one
    // is the one further ahead and no modulo compare between them is needed.
    assign pick_idle        = offer_load[1] && (!offer_load[0] || offer_gap[1] > offer_gap[0]);
    assign load             = offer_load != '0;
    assign overgrant_vc[vc] = (offered & offer_newer & ~offer_in_range) != '0;

    assign consumed_next    = flush ? '0 : consumed_q[vc] + count_t'(take[vc]);
    assign limit_next       = !load ? limit_q[vc] : pick_idle ? offer[1] : offer[0];
    assign limit_valid_next = !flush && (load || limit_valid_q[vc]);
    assign gap_next         = limit_next - consumed_next;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        limit_q[vc]       <= '0;
        limit_valid_q[vc] <= 1'b0;
        consumed_q[vc]    <= '0;
        avail_q[vc]       <= '0;
        returned_q[vc]    <= 1'b0;
      end else begin
        limit_q[vc]       <= limit_next;
        limit_valid_q[vc] <= limit_valid_next;
        consumed_q[vc]    <= consumed_next;
        if (!limit_valid_next) begin
          avail_q[vc] <= '0;
        end else if (gap_next >= count_t'(AvailMax)) begin
          avail_q[vc] <= 5'(AvailMax);
        end else begin
          avail_q[vc] <= 5'(gap_next);
        end
        returned_q[vc] <= limit_valid_next && (gap_next == DepthCount);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_overgrant_q <= 1'b0;
    end else begin
      tx_overgrant_q <= overgrant_vc != '0;
    end
  end

  assign avail        = avail_q;
  assign returned     = returned_q;
  assign tx_overgrant = tx_overgrant_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  initial begin
    assert (Cfg.RxBufDepth >= AvailMax && Cfg.RxBufDepth < (1 << (CreditBits - 1)))
    else $error("receive buffer depth must lie between 16 and 2,047 for 12-bit counts");
  end

  a_adv_known :
  assert property (!$isunknown({adv_vc, adv_count}));

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc_assert
    a_take_within_avail :
    assert property (5'(take[vc]) <= avail[vc]);

    a_take_needs_limit :
    assert property (take[vc] != '0 |-> limit_valid_q[vc]);

    a_consumed_behind_limit :
    assert property (limit_valid_q[vc] |-> count_t'(limit_q[vc] - consumed_q[vc]) <= DepthCount);

    a_no_credit_without_limit :
    assert property (!limit_valid_q[vc] |-> avail[vc] == '0);

    a_free_entries_bound :
    assert property (free_entries[vc] <= 16'(Cfg.RxBufDepth));

    a_limit_never_older :
    assert property (limit_valid_q[vc] && !flush |=> limit_q[vc] - $past(limit_q[vc]) < HalfRange);

    // Conservation
    a_avail_within_limit :
    assert property (count_t'(avail[vc]) <=
        (limit_valid_q[vc] ? count_t'(limit_q[vc] - consumed_q[vc]) : '0));

    // Progress
    a_avail_from_gap :
    assert property (avail[vc] == (!limit_valid_q[vc] ? 5'd0 :
        count_t'(limit_q[vc] - consumed_q[vc]) >= count_t'(AvailMax) ? 5'(AvailMax) :
        5'(limit_q[vc] - consumed_q[vc])));

    a_returned_all :
    assert property (returned[vc] |->
        limit_valid_q[vc] && count_t'(limit_q[vc] - consumed_q[vc]) == DepthCount);

    a_limit_from_far :
    assert property ($changed(
        limit_q[vc]
    ) |-> ($past(
        far_valid && far_vc == VcBits'(vc)
    ) && limit_q[vc] == $past(
        far_count
    )) || ($past(
        far_counts_valid
    ) && limit_q[vc] == $past(
        far_counts[vc]
    )));

    a_count_by_freed :
    assert property (!restarting |=> count_q[vc] == $past(count_q[vc] + count_t'(freed[vc])));
  end

  a_changed_shown_first :
  assert property (changed_q != '0 |-> changed_q[adv_vc_q]);
`endif

endmodule
