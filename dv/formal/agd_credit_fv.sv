// Credit conservation harness for agd_credit with a modelled far receiver.
module agd_credit_fv
  import agd_pkg::*;
#(
    parameter int unsigned RxBufDepth = 16,
    localparam agd_cfg_t Cfg = '{
        NumLanes: 32,
        NumSpares: 2,
        ReplayDepth: 128,
        RxBufDepth: RxBufDepth,
        TxQueueDepth: 4,
        DeskewDepth: 16,
        SkewMax: 8,
        MarkerRows: 4096,
        AlignMarkerRows: 32,
        SbBitClocks: 8,
        BRespDepth: 64,
        AxiTags: 64
    }
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [NumVcs-1:0] freed,
    input logic [NumVcs-1:0][15:0] free_entries,
    input logic adv_taken,
    input logic far_valid,
    input logic [VcBits-1:0] far_vc,
    input logic [CreditBits-1:0] far_count,
    input logic far_counts_valid,
    input logic [NumVcs-1:0][CreditBits-1:0] far_counts,
    input logic [NumVcs-1:0][1:0] far_freed,  // entries the far buffer frees
    input logic [NumVcs-1:0][4:0] far_residue,  // far entries still held at a flush
    input logic [NumVcs-1:0][3:0] take
);

  typedef logic [CreditBits-1:0] count_t;

  localparam count_t Depth = count_t'(RxBufDepth);
  localparam count_t LagMax = count_t'(1024);  // how stale an honest far count may be
  localparam int unsigned RestartCycles = agd_flit_beats(Cfg) + 8;

  logic   [VcBits-1:0]      adv_vc;
  count_t                   adv_count;
  count_t [NumVcs-1:0]      adv_counts;
  logic   [NumVcs-1:0][4:0] avail;
  logic   [NumVcs-1:0]      returned;
  logic   [NumVcs-1:0]      limit_held;
  count_t [NumVcs-1:0]      limit;
  logic                     tx_overgrant;
  logic                     first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  // DESIGN
  agd_credit #(
      .Cfg(Cfg)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .freed           (freed),
      .free_entries    (free_entries),
      .adv_vc          (adv_vc),
      .adv_count       (adv_count),
      .adv_taken       (adv_taken),
      .adv_counts      (adv_counts),
      .far_valid       (far_valid),
      .far_vc          (far_vc),
      .far_count       (far_count),
      .far_counts_valid(far_counts_valid),
      .far_counts      (far_counts),
      .take            (take),
      .avail           (avail),
      .returned        (returned),
      .limit_held      (limit_held),
      .limit           (limit),
      .tx_overgrant    (tx_overgrant)
  );

  // RESTART WINDOW MODEL
  logic [4:0] restart_q;
  logic       restarting;

  assign restarting = flush || restart_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= '0;
    end else if (flush) begin
      restart_q <= 5'(RestartCycles);
    end else if (restart_q != '0) begin
      restart_q <= restart_q - 1'b1;
    end
  end

  // LOCAL COUNT MODEL
  count_t [NumVcs-1:0] local_q;

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_local
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        local_q[vc] <= Depth;
      end else begin
        local_q[vc] <= (restarting ? count_t'(free_entries[vc]) : local_q[vc]) + count_t'(freed[vc]);
      end
    end
  end

  // FAR RECEIVER MODEL
  // The far buffer holds every message taken and not yet freed. Its cumulative count starts at
  // the depth less what a flush leaves in the buffer and grows by one per entry freed. A far
  // count outside the restart window is honest when it is one the far end has sent, at most
  // LagMax old.
  count_t [NumVcs-1:0] consumed_q;
  count_t [NumVcs-1:0] held_q;
  count_t [NumVcs-1:0] granted_q;
  count_t [NumVcs-1:0] session_q;  // far frees since the flush, up to LagMax
  logic   [NumVcs-1:0] dishonest_q;

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_far
    logic   trailer_offer;
    logic   honest;
    count_t held_next;
    count_t lag_limit;
    count_t session_next;

    assign trailer_offer = far_valid && far_vc == VcBits'(vc);
    assign lag_limit = (session_q[vc] < LagMax) ? session_q[vc] : LagMax;
    assign honest = restarting ||
        ((!trailer_offer || count_t'(granted_q[vc] - far_count) <= lag_limit) &&
         (!far_counts_valid || count_t'(granted_q[vc] - far_counts[vc]) <= lag_limit));
    assign held_next = held_q[vc] + count_t'(take[vc]) - count_t'(far_freed[vc]);
    assign session_next = (session_q[vc] < LagMax) ? session_q[vc] + count_t'(far_freed[vc]) :
        session_q[vc];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        consumed_q[vc]  <= '0;
        held_q[vc]      <= '0;
        granted_q[vc]   <= Depth;
        session_q[vc]   <= '0;
        dishonest_q[vc] <= 1'b0;
      end else if (flush) begin
        consumed_q[vc]  <= '0;
        held_q[vc]      <= count_t'(far_residue[vc]);
        granted_q[vc]   <= Depth - count_t'(far_residue[vc]);
        session_q[vc]   <= '0;
        dishonest_q[vc] <= 1'b0;
      end else begin
        consumed_q[vc]  <= consumed_q[vc] + count_t'(take[vc]);
        held_q[vc]      <= held_next;
        granted_q[vc]   <= granted_q[vc] + count_t'(far_freed[vc]);
        session_q[vc]   <= session_next;
        dishonest_q[vc] <= dishonest_q[vc] || !honest;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (first_q) assume (!rst_n);

    for (int vc = 0; vc < NumVcs; vc++) begin
      assume (free_entries[vc] <= 16'(RxBufDepth));
      assume (far_residue[vc] <= 5'(RxBufDepth));
      assume (count_t'(far_freed[vc]) <= held_q[vc]);
      if (rst_n) assume (5'(take[vc]) <= avail[vc]);
    end

    if (rst_n) begin
      for (int vc = 0; vc < NumVcs; vc++) begin
        // Credits used never exceed what the far end advertised
        if (!dishonest_q[vc]) begin
          assert (held_q[vc] <= Depth);
          if (limit_held[vc]) begin
            assert (count_t'(limit[vc] - consumed_q[vc]) <=
                    count_t'(granted_q[vc] - consumed_q[vc]));
          end
        end

        // Credits returned never exceed what was taken, whatever the far counts
        if (limit_held[vc]) assert (count_t'(limit[vc] - consumed_q[vc]) <= Depth);
        assert (count_t'(avail[vc]) <= (limit_held[vc] ? count_t'(limit[vc] - consumed_q[vc]) : '0));
        if (returned[vc]) assert (limit_held[vc] && count_t'(limit[vc] - consumed_q[vc]) == Depth);

        // Local counts advance by the entries freed and nothing else
        assert (adv_counts[vc] == local_q[vc]);

        // Model against design state, so that induction closes at a small depth
        assert (u_dut.consumed_q[vc] == consumed_q[vc]);
        if (!dishonest_q[vc])
          assert (count_t'(granted_q[vc] - consumed_q[vc]) == Depth - held_q[vc]);
      end
      assert (restart_q <= 5'(RestartCycles));
      assert (5'(u_dut.restart_q) == restart_q);
    end

    cover (rst_n && !dishonest_q[2] && held_q[2] == Depth && consumed_q[2] > Depth);
    cover (rst_n && !restarting && tx_overgrant && limit_held[5]);
  end

endmodule
