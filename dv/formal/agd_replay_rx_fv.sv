// Receive order harness for agd_replay_rx.
module agd_replay_rx_fv
  import agd_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [         3:0] crc_fail_retrain,
    input logic                flush,
    input logic                rx_valid,
    input logic [SlotBits-1:0] rx_first_slot,
    input logic [SlotBits-1:0] rx_trailer,
    input logic                rx_last,
    input logic                rx_crc_ok,
    input logic                rx_crc_poison,
    input logic                rx_crc_repeat,
    input logic                rx_cut
);

  typedef logic [SeqBits-1:0] seq_t;

  localparam seq_t AheadMax = seq_t'(511);

  logic                                          rx_flit_done;
  logic                                          rx_accept;
  logic                                          far_valid;
  agd_stamp_t                                    far_stamp;
  logic       [CfgEpochBits-1:0]                 far_cfg_epoch;
  logic                                          far_seq_empty;
  logic                                          far_counts_valid;
  logic       [      NumVcs-1:0][CreditBits-1:0] far_counts;
  seq_t                                          local_ack_seq;
  logic                                          local_nak;
  logic                                          retrain_req;
  logic                                          crc_error;
  logic                                          nak_sent;
  logic                                          duplicate;
  logic                                          first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  // DESIGN
  agd_replay_rx #(
      .Cfg(AgdDefaultCfg)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .crc_fail_retrain(crc_fail_retrain),
      .flush           (flush),
      .rx_valid        (rx_valid),
      .rx_first_slot   (rx_first_slot),
      .rx_trailer      (rx_trailer),
      .rx_last         (rx_last),
      .rx_crc_ok       (rx_crc_ok),
      .rx_crc_poison   (rx_crc_poison),
      .rx_crc_repeat   (rx_crc_repeat),
      .rx_cut          (rx_cut),
      .rx_flit_done    (rx_flit_done),
      .rx_accept       (rx_accept),
      .far_valid       (far_valid),
      .far_stamp       (far_stamp),
      .far_cfg_epoch   (far_cfg_epoch),
      .far_seq_empty   (far_seq_empty),
      .far_counts_valid(far_counts_valid),
      .far_counts      (far_counts),
      .local_ack_seq   (local_ack_seq),
      .local_nak       (local_nak),
      .retrain_req     (retrain_req),
      .crc_error       (crc_error),
      .nak_sent        (nak_sent),
      .duplicate       (duplicate)
  );

  // RECEIVER MODEL
  agd_trailer_t trailer;
  logic         flit_end;
  logic         sequenced;
  seq_t         lead;
  logic         known;
  logic         taken;
  logic         good;
  logic         bad;
  logic         keep;
  logic         in_order;
  logic         ahead;
  logic         behind;
  logic         opens;
  seq_t         expected_q;
  logic         episode_q;
  logic         poison_valid_q;
  seq_t         poison_seq_q;

  assign trailer   = agd_trailer_t'(rx_trailer);
  assign flit_end  = rx_valid && rx_last && !flush;
  assign sequenced = trailer.used_slots != '0 || trailer.seq_empty;
  assign lead      = trailer.seq - expected_q;
  assign known     = poison_valid_q && trailer.seq == poison_seq_q;
  assign taken     = rx_crc_ok || (rx_crc_repeat && sequenced && (known || lead > AheadMax));
  assign good      = flit_end && taken;
  assign bad       = flit_end && !taken && !rx_cut;
  assign keep      = bad && (rx_crc_poison || rx_crc_repeat) && sequenced && lead <= AheadMax;
  assign in_order  = good && sequenced && lead == '0;
  assign ahead     = good && sequenced && lead != '0 && lead <= AheadMax;
  assign behind    = good && sequenced && lead > AheadMax;
  assign opens     = (bad || ahead) && !episode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
      episode_q  <= 1'b0;
    end else if (flush) begin
      expected_q <= '0;
      episode_q  <= 1'b0;
    end else if (in_order) begin
      expected_q <= expected_q + seq_t'(1);
      episode_q  <= 1'b0;
    end else if (opens) begin
      episode_q <= 1'b1;
    end
  end

  // Seq of the last poisoned flit counted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_valid_q <= 1'b0;
      poison_seq_q   <= '0;
    end else if (flush) begin
      poison_valid_q <= 1'b0;
    end else if (keep) begin
      poison_valid_q <= 1'b1;
      poison_seq_q   <= trailer.seq;
    end else if (in_order && trailer.seq == poison_seq_q) begin
      poison_valid_q <= 1'b0;
    end
  end

  // VERDICT MODEL
  logic end_q;
  logic accept_q;
  logic duplicate_q;
  logic opens_q;
  logic bad_q;
  logic repeat_taken_q;
  logic cut_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q          <= 1'b0;
      accept_q       <= 1'b0;
      duplicate_q    <= 1'b0;
      opens_q        <= 1'b0;
      bad_q          <= 1'b0;
      repeat_taken_q <= 1'b0;
      cut_q          <= 1'b0;
    end else begin
      end_q          <= flit_end;
      accept_q       <= in_order;
      duplicate_q    <= behind;
      opens_q        <= opens;
      bad_q          <= bad;
      repeat_taken_q <= in_order && rx_crc_repeat;
      cut_q          <= flit_end && rx_cut;
    end
  end

  // PROPERTIES
  always_comb begin
    if (first_q) assume (!rst_n);

    // The CRC checker gives at most one verdict per flit
    if (rx_valid && rx_last)
      assume (3'(rx_crc_ok) + 3'(rx_crc_poison) + 3'(rx_crc_repeat) + 3'(rx_cut) <= 3'd1);

    if (rst_n) begin
      // Flits are accepted once each, in seq order modulo 1,024
      assert (rx_accept == accept_q);
      assert (local_ack_seq == expected_q - seq_t'(1));

      // A flit behind the expected seq is a silent duplicate
      assert (duplicate == duplicate_q);

      // One NAK per error episode, repeated in every trailer while it is open
      assert (nak_sent == opens_q);
      assert (local_nak == episode_q);

      // Every flit gets one verdict, and a cut flit counts no CRC error
      assert (rx_flit_done == end_q);
      assert (crc_error == bad_q);
      if (cut_q) assert (!crc_error && !nak_sent && !far_valid);

      // Model against design state, so that induction closes at a small depth
      assert (u_dut.expected_q == expected_q);
      assert (u_dut.poison_valid_q == poison_valid_q);
      if (poison_valid_q) assert (u_dut.poison_seq_q == poison_seq_q);
    end

    cover (rst_n && rx_accept && expected_q == seq_t'(3));
    cover (rst_n && nak_sent && expected_q != '0);
    cover (rst_n && duplicate && expected_q != '0);
    cover (rst_n && repeat_taken_q);
    cover (rst_n && cut_q && expected_q != '0);
  end

endmodule
