// Credit return and progress harness for agd_credit.
module agd_credit_return_fv
  import agd_pkg::*;
#(
    parameter int unsigned RxBufDepth = 16,
    parameter int unsigned TrailerMax = 7,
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
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  flush,
    input logic [    NumVcs-1:0]                 freed,
    input logic [    NumVcs-1:0][          15:0] free_entries,
    input logic                                  adv_taken,
    input logic                                  far_valid,
    input logic [    VcBits-1:0]                 far_vc,
    input logic [CreditBits-1:0]                 far_count,
    input logic                                  far_counts_valid,
    input logic [    NumVcs-1:0][CreditBits-1:0] far_counts,
    input logic [    NumVcs-1:0][           3:0] take,
    input logic [    VcBits-1:0]                 watch_vc
);

  typedef logic [CreditBits-1:0] count_t;

  localparam count_t AvailMax = count_t'(16);

  logic   [VcBits-1:0]      adv_vc;
  count_t                   adv_count;
  count_t [NumVcs-1:0]      adv_counts;
  logic   [NumVcs-1:0][4:0] avail;
  logic   [NumVcs-1:0]      returned;
  logic   [NumVcs-1:0]      limit_held;
  count_t [NumVcs-1:0]      limit;
  logic                     tx_overgrant;
  logic                     first_q = 1'b1;
  logic   [VcBits-1:0]      watch_q;  // the watched VC never changes
  logic                     taken_q;

  always_ff @(posedge clk) first_q <= 1'b0;
  always_ff @(posedge clk) watch_q <= watch_vc;
  always_ff @(posedge clk) taken_q <= adv_taken;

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

  // RESTART WINDOW
  localparam int unsigned RestartCycles = agd_flit_beats(Cfg) + 8;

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

  // ADVERTISED FREE
  // A free of the watched VC outside the restart window is pending until a trailer that
  // carries it is taken. adv_taken trails its stamp by a cycle, so the stamp must come from a
  // cycle after the free, when the count already includes it.
  logic       pending_q;
  logic       armed_q;
  logic [3:0] trailers_q;
  logic       carried;

  assign carried = adv_taken && armed_q && u_dut.shown_vc_q == watch_vc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q  <= 1'b0;
      armed_q    <= 1'b0;
      trailers_q <= '0;
    end else begin
      if (restarting || carried) begin
        pending_q  <= 1'b0;
        armed_q    <= 1'b0;
        trailers_q <= '0;
      end else begin
        if (freed[watch_vc] && !pending_q) begin
          pending_q <= 1'b1;
        end
        armed_q <= pending_q;
        if (armed_q && adv_taken) trailers_q <= trailers_q + 1'b1;
      end
    end
  end

  // LOCAL CONSUMED MODEL
  count_t [NumVcs-1:0] consumed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumed_q <= '0;
    end else begin
      for (int vc = 0; vc < NumVcs; vc++) begin
        consumed_q[vc] <= flush ? '0 : consumed_q[vc] + count_t'(take[vc]);
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (first_q) assume (!rst_n);
    if (!first_q) assume (watch_vc == watch_q);

    // One trailer per flit, and a flit takes at least two beats
    if (!first_q) assume (!(adv_taken && taken_q));
    for (int vc = 0; vc < NumVcs; vc++) begin
      assume (5'(take[vc]) <= avail[vc]);
      assume (free_entries[vc] <= 16'(RxBufDepth));
    end

    if (rst_n) begin
      // A freed entry is advertised within TrailerMax trailers
      assert (32'(trailers_q) <= TrailerMax);

      // No VC starves while its credits are available
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (!limit_held[vc]) begin
          assert (avail[vc] == '0);
        end else if (count_t'(limit[vc] - consumed_q[vc]) >= AvailMax) begin
          assert (avail[vc] == 5'(AvailMax));
        end else begin
          assert (avail[vc] == 5'(limit[vc] - consumed_q[vc]));
        end
      end
    end

    // Model against design state, so that induction closes at a small depth
    if (rst_n) begin
      assert (u_dut.restart_q == restart_q);
      for (int vc = 0; vc < NumVcs; vc++) begin
        assert (u_dut.consumed_q[vc] == consumed_q[vc]);
        if (u_dut.limit_valid_q[vc]) begin
          assert (count_t'(limit[vc] - consumed_q[vc]) <= count_t'(RxBufDepth));
        end
      end
      if (pending_q) assert (u_dut.changed_q[watch_vc] || carried);
      if (!armed_q) assert (trailers_q == '0);
      if (armed_q) assert (pending_q);
      if (armed_q && !carried) begin
        assert (32'(trailers_q) + 32'(VcBits'(watch_vc - u_dut.adv_vc_q)) <= TrailerMax);
        if (!taken_q) begin
          assert (32'(trailers_q) + 32'(VcBits'(watch_vc - u_dut.shown_vc_q)) <= TrailerMax);
        end
      end
    end

    cover (rst_n && carried && trailers_q == 4'(TrailerMax));
  end

endmodule
