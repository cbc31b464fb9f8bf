// Replay engine: go-back-N transmit and receive sides of one adapter.
module agd_replay
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    parameter int unsigned OutStages = 2,  // registers between tx_data and the distributor
    localparam int unsigned BeatBits = agd_beat_bits(Cfg)
) (
    input logic      clk,
    input logic      rst_n,
    input agd_ctrl_t ctrl,
    input logic      poison_retry, // a poisoned flit was dropped before the lanes

    // LINK CONTROL
    input  logic                    tx_enable,
    input  logic                    link_active,
    input  logic                    flush,
    input  logic                    resume,
    input  logic [CfgEpochBits-1:0] cfg_epoch,
    input  logic                    seq_empty_req,
    output logic                    seq_empty_ack,

    // PACKER
    input  logic                         pk_valid,
    output logic                         pk_ready,
    input  logic          [BeatBits-1:0] pk_data,
    input  logic                         pk_last,
    input  agd_flit_hdr_t                pk_hdr,

    // CRC GENERATOR
    output logic                tx_valid,
    input  logic                tx_ready,
    output logic [BeatBits-1:0] tx_data,
    output logic                tx_last,
    output logic                tx_poison,
    output logic                tx_repeat,

    // DISTRIBUTOR LOOKAHEAD
    input logic [1:0] take_wait,
    input logic [2:0] beat_rows,
    input logic [1:0] below_beats,

    // STAMP INPUTS
    input  logic [      VcBits-1:0]                 credit_vc,
    input  logic [  CreditBits-1:0]                 credit_count,
    input  logic [      NumVcs-1:0][CreditBits-1:0] credit_counts,
    output logic                                    credit_stamped,
    input  logic                                    rx_ready,
    input  logic [MapEpochBits-1:0]                 rx_map_epoch,
    input  logic                                    marker_req,

    // CRC CHECKER
    input logic                rx_valid,
    input logic [BeatBits-1:0] rx_data,
    input logic                rx_last,
    input logic                rx_crc_ok,
    input logic                rx_crc_poison,
    input logic                rx_crc_repeat,
    input logic                rx_cut,

    // RECEIVE VERDICT
    output logic                          rx_flit_done,
    output logic                          rx_accept,
    output logic                          far_valid,
    output agd_stamp_t                    far_stamp,
    output logic       [CfgEpochBits-1:0] far_cfg_epoch,
    output logic                          far_seq_empty,
    output logic       [     SeqBits-1:0] rx_accept_seq,
    output logic       [CfgEpochBits-1:0] rx_accept_epoch,

    // IDLE FLIT COUNTS
    output logic                              far_counts_valid,
    output logic [NumVcs-1:0][CreditBits-1:0] far_counts,

    // TRANSMIT WINDOW
    output logic                    tx_new_valid,
    output logic [     SeqBits-1:0] tx_new_seq,
    output logic [CfgEpochBits-1:0] tx_new_epoch,
    output logic [     SeqBits-1:0] tx_oldest_seq,
    output logic [     SeqBits-1:0] tx_unacked,

    // STATUS
    output logic                     retrain_req,
    output agd_retrain_cause_e       retrain_cause,
    output logic                     all_acked,
    output logic                     lost_flits,
    output logic               [7:0] lost_count,
    output logic                     crc_error,
    output logic                     nak_sent,
    output logic                     duplicate,
    output logic                     replay_started,
    output logic                     ack_out_of_window
);

  localparam int unsigned TrailerLsb = BeatBits - SlotBits;

  logic [SeqBits-1:0] local_ack_seq;
  logic               local_nak;
  logic               tx_retrain;
  logic               rx_retrain;

  // TRANSMIT
  agd_replay_tx #(
      .Cfg      (Cfg),
      .OutStages(OutStages)
  ) u_tx (
      .clk              (clk),
      .rst_n            (rst_n),
      .replay_timeout   (ctrl.replay_timeout),
      .replay_escalate  (ctrl.replay_escalate),
      .poison           (ctrl.poison || poison_retry),
      .poison_dropped   (poison_retry),
      .tx_enable        (tx_enable),
      .link_active      (link_active),
      .flush            (flush),
      .resume           (resume),
      .cfg_epoch        (cfg_epoch),
      .seq_empty_req    (seq_empty_req),
      .seq_empty_ack    (seq_empty_ack),
      .pk_valid         (pk_valid),
      .pk_ready         (pk_ready),
      .pk_data          (pk_data),
      .pk_last          (pk_last),
      .pk_hdr           (pk_hdr),
      .tx_valid         (tx_valid),
      .tx_ready         (tx_ready),
      .tx_data          (tx_data),
      .tx_last          (tx_last),
      .tx_poison        (tx_poison),
      .tx_repeat        (tx_repeat),
      .take_wait        (take_wait),
      .beat_rows        (beat_rows),
      .below_beats      (below_beats),
      .credit_vc        (credit_vc),
      .credit_count     (credit_count),
      .credit_counts    (credit_counts),
      .credit_stamped   (credit_stamped),
      .rx_ready         (rx_ready),
      .rx_map_epoch     (rx_map_epoch),
      .marker_req       (marker_req),
      .local_ack_seq    (local_ack_seq),
      .local_nak        (local_nak),
      .far_valid        (far_valid),
      .far_ack_seq      (far_stamp.ack_seq),
      .far_nak          (far_stamp.nak),
      .new_valid        (tx_new_valid),
      .new_seq          (tx_new_seq),
      .new_epoch        (tx_new_epoch),
      .oldest_seq       (tx_oldest_seq),
      .unacked_count    (tx_unacked),
      .retrain_req      (tx_retrain),
      .all_acked        (all_acked),
      .lost_flits       (lost_flits),
      .lost_count       (lost_count),
      .replay_started   (replay_started),
      .ack_out_of_window(ack_out_of_window)
  );

  // RECEIVE
  agd_replay_rx #(
      .Cfg(Cfg)
  ) u_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .crc_fail_retrain(ctrl.crc_fail_retrain),
      .flush           (flush),
      .rx_valid        (rx_valid),
      .rx_first_slot   (rx_data[SlotBits-1:0]),
      .rx_trailer      (rx_data[BeatBits-1-:SlotBits]),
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
      .retrain_req     (rx_retrain),
      .crc_error       (crc_error),
      .nak_sent        (nak_sent),
      .duplicate       (duplicate)
  );

  // ACCEPTED FLIT
  // Both registers are loaded from the flit whose verdict rx_accept gives.
  assign rx_accept_seq = local_ack_seq;
  assign rx_accept_epoch = far_cfg_epoch;

  // RETRAIN
  // A CRC retrain and an escalation in the same cycle give one request, reported as CRC.
  assign retrain_req = tx_retrain || rx_retrain;
  assign retrain_cause = rx_retrain ? RetrainCrc : RetrainReplay;

  // The other controls belong to other units, and the message slots of a received beat
  // go to the unpacker.
  logic unused_inputs;
  assign unused_inputs = ^{
      ctrl.prbs_test_clocks,
      ctrl.lane_err_threshold,
      ctrl.wrr_weight,
      ctrl.fast_cap,
      ctrl.sb_timeout,
      ctrl.sb_retry_max,
      ctrl.max_width,
      ctrl.clear_failed,
      ctrl.drain_timeout,
      ctrl.lane_disable,
      ctrl.loopback,
      ctrl.sw_retrain,
      rx_data[TrailerLsb-1:0]
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (!$isunknown({retrain_req, all_acked, tx_valid, pk_ready, rx_flit_done}));
  assert property (lost_flits |-> $past(flush));
  assert property (rx_accept |-> far_valid);
`endif

endmodule
