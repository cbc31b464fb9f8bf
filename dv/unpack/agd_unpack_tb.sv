// Unit bench top: unpacker and credit manager side by side, flattened ports for the harness.
module agd_unpack_tb
  import agd_pkg::*;
#(
    parameter bit Small = 1'b0,
    localparam agd_cfg_t Cfg = Small ? AgdSmallCfg : AgdDefaultCfg,
    localparam int unsigned BeatBits = agd_beat_bits(Cfg)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [        NumStacks-1:0] stack_enable,
    input  logic                         flush,
    input  logic                         in_valid,
    input  logic [         BeatBits-1:0] in_data,
    input  logic                         in_last,
    input  logic                         in_flit_done,
    input  logic                         in_accept,
    output logic [           NumVcs-1:0] msg_valid,
    input  logic [           NumVcs-1:0] msg_ready,
    output logic [   NumVcs*MsgBits-1:0] msg,
    output logic [           NumVcs-1:0] freed,
    output logic [        NumVcs*16-1:0] free_entries,
    output logic [           NumVcs-1:0] overrun,
    output logic [           NumVcs-1:0] disabled_drop,
    output logic                         b_valid,
    output logic [         SlotBits-1:0] b_hdr,
    output logic [           VcBits-1:0] adv_vc,
    output logic [       CreditBits-1:0] adv_count,
    input  logic                         adv_taken,
    output logic [NumVcs*CreditBits-1:0] adv_counts,
    input  logic                         far_valid,
    input  logic [           VcBits-1:0] far_vc,
    input  logic [       CreditBits-1:0] far_count,
    input  logic                         far_counts_valid,
    input  logic [NumVcs*CreditBits-1:0] far_counts,
    input  logic [         NumVcs*4-1:0] take,
    output logic [         NumVcs*5-1:0] avail,
    output logic [           NumVcs-1:0] returned,
    output logic                         tx_overgrant,

    // Far limits of the credit manager, for the acceptance check
    output logic [NumVcs*CreditBits-1:0] peek_limit,
    output logic [NumVcs-1:0] peek_limit_valid
);

  agd_msg_t [NumVcs-1:0]       unpacker_msg;
  logic     [NumVcs-1:0][15:0] unpacker_free;
  logic     [NumVcs-1:0]       unpacker_freed;
  logic     [NumVcs-1:0][ 4:0] credit_avail;

  assign msg          = unpacker_msg;
  assign free_entries = unpacker_free;
  assign freed        = unpacker_freed;
  assign avail        = credit_avail;

  agd_unpacker #(
      .Cfg(Cfg)
  ) u_unpacker (
      .clk          (clk),
      .rst_n        (rst_n),
      .stack_enable (stack_enable),
      .flush        (flush),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .in_last      (in_last),
      .in_flit_done (in_flit_done),
      .in_accept    (in_accept),
      .msg_valid    (msg_valid),
      .msg_ready    (msg_ready),
      .msg          (unpacker_msg),
      .freed        (unpacker_freed),
      .free_entries (unpacker_free),
      .overrun      (overrun),
      .disabled_drop(disabled_drop),
      .b_valid      (b_valid),
      .b_hdr        (b_hdr)
  );

  agd_credit #(
      .Cfg(Cfg)
  ) u_credit (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .freed           (unpacker_freed),
      .free_entries    (unpacker_free),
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
      .avail           (credit_avail),
      .returned        (returned),
      .limit_held      (peek_limit_valid),
      .limit           (peek_limit),
      .tx_overgrant    (tx_overgrant)
  );

endmodule
