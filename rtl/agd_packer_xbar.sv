// Packer output stage: holds the offered flit and steers queue slots into its beats.
module agd_packer_xbar
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    localparam int unsigned BeatSlots = agd_beat_slots(Cfg),
    localparam int unsigned BeatBits = agd_beat_bits(Cfg),
    localparam int unsigned FlitBeats = agd_flit_beats(Cfg),
    localparam int unsigned BeatIdxBits = (FlitBeats > 1) ? $clog2(FlitBeats) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Closed flit from the allocator
    input  logic                                       plan_valid,
    output logic                                       plan_ready,
    input  logic [                    3:0]             plan_used,
    input  logic [           MsgSlots-1:0][VcBits-1:0] plan_vc,
    input  logic [           MsgSlots-1:0]             plan_second,
    input  logic [           MsgSlots-1:0][       2:0] plan_slot,
    input  logic [agd_flit_beats(Cfg)-1:0][NumVcs-1:0] plan_ends,

    // Queue reads and releases
    output logic [BeatSlots-1:0]                              rd_second,
    output logic [BeatSlots-1:0][          2:0]               rd_slot,
    input  logic [   NumVcs-1:0][BeatSlots-1:0][SlotBits-1:0] rd_data,
    output logic [   NumVcs-1:0]                              release_msg,

    // Beats to the replay engine
    output logic                            out_valid,
    input  logic                            out_ready,
    output logic          [   BeatBits-1:0] out_data,
    output logic                            out_last,
    output agd_flit_hdr_t                   out_hdr,
    output logic          [BeatIdxBits-1:0] out_beat
);

  logic valid_q;
  logic [BeatIdxBits-1:0] beat_q;
  logic [3:0] used_q;
  logic [FlitSlots-1:0][VcBits-1:0] vc_q;
  logic [FlitSlots-1:0] second_q;
  logic [FlitSlots-1:0][2:0] slot_q;
  logic [FlitBeats-1:0][NumVcs-1:0] ends_q;
  logic last_beat;

  assign last_beat  = beat_q == BeatIdxBits'(FlitBeats - 1);
  assign plan_ready = !flush && (!valid_q || (out_ready && last_beat));

  // OFFERED FLIT
  // Slot 15 is left empty for the trailer, which the replay engine stamps.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      beat_q  <= '0;
      used_q  <= '0;
      vc_q    <= '0;
      second_q <= '0;
      slot_q  <= '0;
      ends_q  <= '0;
    end else if (flush) begin
      valid_q <= 1'b0;
      beat_q  <= '0;
    end else if (plan_valid && plan_ready) begin
      valid_q <= 1'b1;
      beat_q  <= '0;
      used_q  <= plan_used;
      vc_q    <= {VcBits'(0), plan_vc};
      second_q <= {1'b0, plan_second};
      slot_q  <= {3'd0, plan_slot};
      ends_q  <= plan_ends;
    end else if (valid_q && out_ready) begin
      valid_q <= !last_beat;
      beat_q  <= last_beat ? '0 : beat_q + 1'b1;
    end
  end

  // A message leaves its queue when the beat holding its last slot is taken. Releasing at
  // the end of the flit instead would leave a four-entry queue short of one message per cycle.
  assign release_msg = (valid_q && out_ready && !flush) ? ends_q[beat_q] : '0;

  // SLOT CROSSBAR
  always_comb begin
    for (int pos = 0; pos < int'(BeatSlots); pos++) begin
      rd_second[pos] = second_q[int'(beat_q)*BeatSlots+pos];
      rd_slot[pos]   = slot_q[int'(beat_q)*BeatSlots+pos];
    end
  end

  always_comb begin
    for (int pos = 0; pos < int'(BeatSlots); pos++) begin
      int unsigned slot;
      slot = int'(beat_q) * BeatSlots + pos;
      out_data[SlotBits*pos+:SlotBits] = (4'(slot) < used_q) ? rd_data[vc_q[slot]][pos] : '0;
    end
  end

  assign out_valid = valid_q;
  assign out_last  = last_beat;
  assign out_beat  = beat_q;

  always_comb begin
    out_hdr = '0;
    out_hdr.used_slots = used_q;
    for (int slot = 0; slot < int'(MsgSlots); slot++) begin
      out_hdr.slot_vc[slot] = vc_q[slot];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [BeatSlots-1:0][NumVcs-1:0] beat_vc_onehot;
  logic [NumVcs-1:0] beat_vcs;
  always_comb begin
    beat_vcs = '0;
    for (int pos = 0; pos < int'(BeatSlots); pos++) begin
      int unsigned slot;
      slot = int'(beat_q) * BeatSlots + pos;
      beat_vc_onehot[pos] = (4'(slot) < used_q) ? NumVcs'(1) << vc_q[slot] : '0;
      beat_vcs = beat_vcs | beat_vc_onehot[pos];
    end
  end

  a_out_stable :
  assert property (out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_last
  ) && $stable(
      out_hdr
  ));

  a_hdr_stable_in_flit :
  assert property (out_valid && out_ready && !out_last && !flush |=> $stable(out_hdr));

  a_flit_not_empty :
  assert property (out_valid |-> out_hdr.used_slots != '0);

  a_five_vcs_per_beat :
  assert property (out_valid |-> $countones(beat_vcs) <= 5);

  for (genvar slot = 0; slot < MsgSlots; slot++) begin : g_slot_assert
    a_used_contiguous :
    assert property (out_valid && 4'(slot) >= out_hdr.used_slots |-> out_hdr.slot_vc[slot] == '0);
  end
`endif

endmodule
