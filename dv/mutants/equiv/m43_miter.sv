module agd_m43_miter
  import agd_pkg::*;
(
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
    input logic [    NumVcs-1:0][           3:0] take
);
  typedef struct packed {
    logic [VcBits-1:0]                     adv_vc;
    logic [CreditBits-1:0]                 adv_count;
    logic [NumVcs-1:0][CreditBits-1:0]     adv_counts;
    logic [NumVcs-1:0][4:0]                avail;
    logic [NumVcs-1:0]                     returned;
    logic [NumVcs-1:0]                     limit_held;
    logic [NumVcs-1:0][CreditBits-1:0]     limit;
    logic                                  tx_overgrant;
  } outputs_t;

  outputs_t gold, gate;

  agd_credit_gold u_gold (
      .clk, .rst_n, .flush, .freed, .free_entries, .adv_taken, .far_valid, .far_vc, .far_count,
      .far_counts_valid, .far_counts, .take,
      .adv_vc(gold.adv_vc), .adv_count(gold.adv_count), .adv_counts(gold.adv_counts),
      .avail(gold.avail), .returned(gold.returned), .limit_held(gold.limit_held),
      .limit(gold.limit), .tx_overgrant(gold.tx_overgrant)
  );

  agd_credit_gate u_gate (
      .clk, .rst_n, .flush, .freed, .free_entries, .adv_taken, .far_valid, .far_vc, .far_count,
      .far_counts_valid, .far_counts, .take,
      .adv_vc(gate.adv_vc), .adv_count(gate.adv_count), .adv_counts(gate.adv_counts),
      .avail(gate.avail), .returned(gate.returned), .limit_held(gate.limit_held),
      .limit(gate.limit), .tx_overgrant(gate.tx_overgrant)
  );

  // No input is constrained, because two loads with equal gaps carry equal counts.
  always_comb begin
    assert (gold == gate);
    assert (u_gold.restart_q == u_gate.restart_q);
    assert (u_gold.count_q == u_gate.count_q);
    assert (u_gold.changed_q == u_gate.changed_q);
    assert (u_gold.adv_vc_q == u_gate.adv_vc_q);
    assert (u_gold.shown_vc_q == u_gate.shown_vc_q);
    assert (u_gold.freed_q == u_gate.freed_q);
    assert (u_gold.limit_q == u_gate.limit_q);
    assert (u_gold.limit_valid_q == u_gate.limit_valid_q);
    assert (u_gold.consumed_q == u_gate.consumed_q);
    assert (u_gold.avail_q == u_gate.avail_q);
    assert (u_gold.returned_q == u_gate.returned_q);
    assert (u_gold.tx_overgrant_q == u_gate.tx_overgrant_q);
  end
endmodule
