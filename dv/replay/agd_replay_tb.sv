// One replay engine with its structs split into plain ports for the C++ testbench.
module agd_replay_tb
  import agd_pkg::*;
#(
    parameter bit Small = 1'b0,
    localparam agd_cfg_t Cfg = Small ? AgdSmallCfg : AgdDefaultCfg,
    localparam int unsigned BeatBits = agd_beat_bits(Cfg)
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] replay_timeout,
    input logic [ 3:0] replay_escalate,
    input logic [ 3:0] crc_fail_retrain,
    input logic        poison,
    input logic        poison_retry,  // from the model of the distributor drop
    input logic        sw_retrain,

    input  logic       tx_enable,
    input  logic       link_active,
    input  logic       flush,
    input  logic       resume,
    input  logic [1:0] cfg_epoch,
    input  logic       seq_empty_req,
    output logic       seq_empty_ack,

    input  logic                pk_valid,
    output logic                pk_ready,
    input  logic [BeatBits-1:0] pk_data,
    input  logic                pk_last,
    input  logic [         3:0] pk_used_slots,
    input  logic [        44:0] pk_slot_vc,

    output logic                tx_valid,
    input  logic                tx_ready,
    output logic [BeatBits-1:0] tx_data,
    output logic                tx_last,
    output logic                tx_poison,
    output logic                tx_repeat,

    // Distributor stand-in, straight on tx_data
    input logic [1:0] take_wait,
    input logic [2:0] beat_rows,

    input  logic [ 2:0] credit_vc,
    input  logic [11:0] credit_count,
    input  logic [95:0] credit_counts,
    output logic        credit_stamped,
    input  logic        rx_ready,
    input  logic [ 3:0] rx_map_epoch,
    input  logic        marker_req,

    input logic                rx_valid,
    input logic [BeatBits-1:0] rx_data,
    input logic                rx_last,
    input logic                rx_crc_ok,
    input logic                rx_crc_poison,
    input logic                rx_crc_repeat,
    input logic                rx_cut,

    output logic        rx_flit_done,
    output logic        rx_accept,
    output logic        far_valid,
    output logic [ 9:0] far_ack_seq,
    output logic        far_nak,
    output logic [ 2:0] far_credit_vc,
    output logic [11:0] far_credit_count,
    output logic        far_rx_ready,
    output logic [ 3:0] far_rx_map_epoch,
    output logic        far_marker_req,
    output logic [ 1:0] far_cfg_epoch,
    output logic        far_seq_empty,
    output logic [ 9:0] rx_accept_seq,
    output logic [ 1:0] rx_accept_epoch,
    output logic        far_counts_valid,
    output logic [95:0] far_counts,

    output logic       tx_new_valid,
    output logic [9:0] tx_new_seq,
    output logic [1:0] tx_new_epoch,
    output logic [9:0] tx_oldest_seq,
    output logic [9:0] tx_unacked,

    output logic       retrain_req,
    output logic [3:0] retrain_cause,
    output logic       all_acked,
    output logic       lost_flits,
    output logic [7:0] lost_count,
    output logic       crc_error,
    output logic       nak_sent,
    output logic       duplicate,
    output logic       replay_started,
    output logic       ack_out_of_window,
    output logic       late_read  // a planned replay read lost its bank
);

  agd_ctrl_t          ctrl;
  agd_flit_hdr_t      pk_hdr;
  agd_stamp_t         far_stamp;
  agd_retrain_cause_e cause;

  always_comb begin
    ctrl = agd_ctrl_default(Cfg);
    ctrl.replay_timeout = replay_timeout;
    ctrl.replay_escalate = replay_escalate;
    ctrl.crc_fail_retrain = crc_fail_retrain;
    ctrl.poison = poison;
    ctrl.sw_retrain = sw_retrain;
  end

  assign pk_hdr.used_slots = pk_used_slots;
  assign pk_hdr.slot_vc = pk_slot_vc;
  assign pk_hdr.cfg_epoch = '0;
  assign pk_hdr.seq_empty = 1'b0;

  agd_replay #(
      .Cfg      (Cfg),
      .OutStages(0)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl             (ctrl),
      .poison_retry     (poison_retry),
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
      .below_beats      (2'd0),
      .credit_vc        (credit_vc),
      .credit_count     (credit_count),
      .credit_counts    (credit_counts),
      .credit_stamped   (credit_stamped),
      .rx_ready         (rx_ready),
      .rx_map_epoch     (rx_map_epoch),
      .marker_req       (marker_req),
      .rx_valid         (rx_valid),
      .rx_data          (rx_data),
      .rx_last          (rx_last),
      .rx_crc_ok        (rx_crc_ok),
      .rx_crc_poison    (rx_crc_poison),
      .rx_crc_repeat    (rx_crc_repeat),
      .rx_cut           (rx_cut),
      .rx_flit_done     (rx_flit_done),
      .rx_accept        (rx_accept),
      .far_valid        (far_valid),
      .far_stamp        (far_stamp),
      .far_cfg_epoch    (far_cfg_epoch),
      .far_seq_empty    (far_seq_empty),
      .rx_accept_seq    (rx_accept_seq),
      .rx_accept_epoch  (rx_accept_epoch),
      .far_counts_valid (far_counts_valid),
      .far_counts       (far_counts),
      .tx_new_valid     (tx_new_valid),
      .tx_new_seq       (tx_new_seq),
      .tx_new_epoch     (tx_new_epoch),
      .tx_oldest_seq    (tx_oldest_seq),
      .tx_unacked       (tx_unacked),
      .retrain_req      (retrain_req),
      .retrain_cause    (cause),
      .all_acked        (all_acked),
      .lost_flits       (lost_flits),
      .lost_count       (lost_count),
      .crc_error        (crc_error),
      .nak_sent         (nak_sent),
      .duplicate        (duplicate),
      .replay_started   (replay_started),
      .ack_out_of_window(ack_out_of_window)
  );

  assign far_ack_seq = far_stamp.ack_seq;
  assign far_nak = far_stamp.nak;
  assign far_credit_vc = far_stamp.credit_vc;
  assign far_credit_count = far_stamp.credit_count;
  assign far_rx_ready = far_stamp.rx_ready;
  assign far_rx_map_epoch = far_stamp.rx_map_epoch;
  assign far_marker_req = far_stamp.marker_req;
  assign retrain_cause = cause;
  assign late_read = u_dut.u_tx.late_flit || u_dut.u_tx.late_replay || u_dut.u_tx.late_oldest;

endmodule
