// Message assembly of one virtual channel from the slots of one beat.
module agd_unpacker_asm
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    parameter logic [VcBits-1:0] Vc = '0,
    localparam int unsigned BeatSlots = agd_beat_slots(Cfg),
    localparam int unsigned EntrySlots = int'(agd_msg_len(Vc, '0))
) (
    input logic clk,
    input logic rst_n,
    input logic beat_valid,
    // Rank of each slot among the slots of this VC (one-hot), and their count (thermometer)
    input logic [BeatSlots-1:0][BeatSlots-1:0] beat_rank,
    input logic [BeatSlots-1:0] beat_above,
    input logic [BeatSlots-1:0][SlotBits-1:0] beat_slots,
    input logic clear,
    output logic msg_valid,
    output logic [EntrySlots-1:0][SlotBits-1:0] msg_data
);

  localparam int unsigned CountBits = $clog2(BeatSlots + 1);

  logic                                msg_valid_q;
  logic [EntrySlots-1:0][SlotBits-1:0] msg_data_q;

  assign msg_valid = msg_valid_q;
  assign msg_data  = msg_data_q;

  // Slots holding a given rank in this beat, none past the beat
  function automatic logic [BeatSlots-1:0] rank_slots(logic [BeatSlots-1:0][BeatSlots-1:0] rank,
                                                      int k);
    logic [BeatSlots-1:0] slots;
    slots = '0;
    if (k >= 0 && k < int'(BeatSlots)) begin
      for (int s = 0; s < BeatSlots; s++) begin
        slots[s] = rank[s][k];
      end
    end
    return slots;
  endfunction

  function automatic logic [SlotBits-1:0] select_slot(logic [BeatSlots-1:0][SlotBits-1:0] slots,
                                                      logic [BeatSlots-1:0] select);
    logic [SlotBits-1:0] slot;
    slot = '0;
    for (int s = 0; s < BeatSlots; s++) begin
      slot |= select[s] ? slots[s] : '0;
    end
    return slot;
  endfunction

  if (EntrySlots == 1) begin : g_single

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        msg_valid_q <= 1'b0;
      end else begin
        msg_valid_q <= beat_valid && beat_above[0];
      end
    end

    always_ff @(posedge clk) begin
      if (beat_valid && beat_above[0]) begin
        msg_data_q[0] <= select_slot(beat_slots, rank_slots(beat_rank, 0));
      end
    end

    // Nothing is held between beats, so a clear has no effect.
    logic unused_clear;
    assign unused_clear = clear;

  end else begin : g_multi

    logic [EntrySlots-1:0]                held_q;  // one-hot slots of the partial message
    logic [EntrySlots-1:0][ SlotBits-1:0] partial_q;
    logic [  SlotBits-1:0]                first_header;
    logic                                 short_first;
    logic                                 ends_long;
    logic                                 ends;
    logic [EntrySlots-1:0][BeatSlots-1:0] done_select;
    logic [EntrySlots-1:0][BeatSlots-1:0] long_select;
    logic [EntrySlots-1:0]                done_held;
    logic [EntrySlots-1:0][ SlotBits-1:0] done_slots;
    logic [EntrySlots-1:0][ SlotBits-1:0] next_long;
    logic [EntrySlots-1:0][ SlotBits-1:0] next_short;
    logic [EntrySlots-1:0][ SlotBits-1:0] partial_next;
    logic [ CountBits-1:0]                beat_count;
    logic [           2:0]                held_count;
    logic [           2:0]                held_next;

    // LENGTH OF THE MESSAGE IN PROGRESS
    // Only five-slot messages can be partial, so a held message needs no stored length. A
    // one-slot message (a B response) can only start the beat, and both cases are built in
    // parallel so that its header bit selects late.
    assign first_header = select_slot(beat_slots, rank_slots(beat_rank, 0));
    assign short_first  = held_q[0] && (agd_msg_len(Vc, first_header) == 3'd1);

    always_comb begin
      ends_long = 1'b0;
      for (int h = 0; h < EntrySlots; h++) begin
        if (EntrySlots - h - 1 < BeatSlots) begin
          ends_long |= held_q[h] && beat_above[EntrySlots-h-1];
        end
      end
    end

    assign ends = short_first ? beat_above[0] : ends_long;

    // SLOT SELECTS
    always_comb begin
      for (int j = 0; j < EntrySlots; j++) begin
        done_select[j] = '0;
        long_select[j] = '0;
        done_held[j]   = 1'b0;
        for (int h = 0; h < EntrySlots; h++) begin
          if (h <= j) begin
            done_select[j] |= held_q[h] ? rank_slots(beat_rank, j - h) : '0;
          end else begin
            done_held[j] |= held_q[h];
          end
          long_select[j] |= held_q[h] ? rank_slots(beat_rank, j + int'(EntrySlots) - h) : '0;
        end
      end
    end

    always_comb begin
      for (int j = 0; j < EntrySlots; j++) begin
        done_slots[j] = done_held[j] ? partial_q[j] : select_slot(beat_slots, done_select[j]);
        next_long[j]  = select_slot(beat_slots, long_select[j]);
        next_short[j] = select_slot(beat_slots, rank_slots(beat_rank, j + 1));
      end
    end

    // SLOT COUNT
    always_comb begin
      beat_count = '0;
      held_count = '0;
      for (int k = 0; k < BeatSlots; k++) begin
        beat_count += CountBits'(beat_above[k]);
      end
      for (int h = 0; h < EntrySlots; h++) begin
        held_count |= held_q[h] ? 3'(h) : '0;
      end
    end

    always_comb begin
      if (!ends) begin
        partial_next = done_slots;
        held_next = held_count + 3'(beat_count);
      end else if (short_first) begin
        partial_next = next_short;
        held_next = 3'(beat_count - 1'b1);
      end else begin
        partial_next = next_long;
        held_next = 3'(4'(beat_count) + 4'(held_count) - 4'(EntrySlots));
      end
    end

    // STATE
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= EntrySlots'(1);
        msg_valid_q <= 1'b0;
      end else begin
        msg_valid_q <= beat_valid && ends;
        if (clear) begin
          held_q <= EntrySlots'(1);
        end else if (beat_valid) begin
          held_q <= EntrySlots'(1) << held_next;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (beat_valid) begin
        partial_q <= partial_next;
      end
      if (beat_valid && ends) begin
        msg_data_q[0] <= done_slots[0];
        for (int j = 1; j < EntrySlots; j++) begin
          msg_data_q[j] <= short_first ? '0 : done_slots[j];
        end
      end
    end

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar s = 0; s < BeatSlots; s++) begin : g_rank_assert
    a_rank_onehot :
    assert property (beat_valid |-> $onehot0(beat_rank[s]));
  end

  for (genvar k = 1; k < BeatSlots; k++) begin : g_above_assert
    a_above_thermometer :
    assert property (beat_valid && beat_above[k] |-> beat_above[k-1]);
  end

  if (EntrySlots == 1) begin : g_single_assert
    a_one_end_per_beat :
    assert property (beat_valid |-> !beat_above[1]);
  end else begin : g_multi_assert
    logic [SlotBits-1:0] second_header;
    int                  first_room;

    assign first_room = g_multi.short_first ? 1 : int'(EntrySlots) - int'(g_multi.held_count);
    assign second_header = select_slot(beat_slots, rank_slots(beat_rank, first_room));

    a_held_onehot :
    assert property ($onehot(g_multi.held_q));

    a_one_end_per_beat :
    assert property (beat_valid && g_multi.ends |->
                     int'(g_multi.beat_count) - first_room < int'(agd_msg_len(
        Vc, second_header
    )));
  end
`endif

endmodule
