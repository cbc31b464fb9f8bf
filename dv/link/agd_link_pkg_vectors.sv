// Package format functions brought out for the C++ format test.
module agd_link_pkg_vectors
  import agd_pkg::*;
(
    input  logic [  LaneIdBits-1:0] lane,
    input  logic                    spare,
    input  logic [MapEpochBits-1:0] tx_epoch,
    input  logic [MapEpochBits-1:0] rx_epoch,
    input  logic                    rx_ready,
    input  logic [            23:0] crc_data,
    input  logic [    WordBits-1:0] marker_in,
    input  logic [    SlotBits-1:0] trailer_in,
    output logic [            30:0] seed,
    output logic [             7:0] crc,
    output logic [    WordBits-1:0] marker,
    output logic                    marker_good,
    output logic [     SeqBits-1:0] trailer_seq,
    output logic [     SeqBits-1:0] trailer_ack,
    output logic [  CreditBits-1:0] trailer_credit,
    output logic [  MsgSlots*3-1:0] trailer_slot_vc,
    output logic [            31:0] trailer_flags
);

  agd_trailer_t trailer;

  assign seed = agd_prbs_seed(lane);
  assign crc = agd_crc8(64'(crc_data), 24);
  assign marker = agd_marker_make(lane, spare, tx_epoch, rx_epoch, rx_ready);
  assign marker_good = agd_marker_ok(agd_marker_t'(marker_in));

  assign trailer = agd_trailer_t'(trailer_in);
  assign trailer_seq = trailer.seq;
  assign trailer_ack = trailer.ack_seq;
  assign trailer_credit = trailer.credit_count;
  assign trailer_slot_vc = trailer.slot_vc;
  assign trailer_flags = {
    8'(trailer.used_slots),
    4'(trailer.credit_vc),
    4'(trailer.rx_map_epoch),
    4'(trailer.cfg_epoch),
    7'd0,
    trailer.nak,
    trailer.rx_ready,
    trailer.marker_req,
    trailer.seq_empty,
    trailer.reserved == '0
  };

endmodule
