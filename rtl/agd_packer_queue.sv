// Transmit queue of one virtual channel, read slot by slot by the packer crossbar.
module agd_packer_queue
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    parameter int unsigned Vc = 0,
    localparam int unsigned Depth = Cfg.TxQueueDepth,
    localparam int unsigned EntryBits = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned PtrBits = EntryBits + 1,
    localparam int unsigned BeatSlots = agd_beat_slots(Cfg)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Message in
    input  logic           in_valid,
    output logic           in_ready,
    input  agd_msg_t       in_msg,
    output logic           in_push,
    output logic     [2:0] in_len,
    output logic           in_free,

    // Pointers and lengths seen by the allocator
    output logic [PtrBits-1:0]      wr_ptr,
    output logic [PtrBits-1:0]      rd_ptr,
    output logic [  Depth-1:0][2:0] entry_len,
    output logic [  Depth-1:0]      entry_free,
    input  logic                    release_msg,

    // Crossbar reads, one per slot of a beat, from the head message or the one after it
    input  logic [BeatSlots-1:0]               rd_second,
    input  logic [BeatSlots-1:0][         2:0] rd_slot,
    output logic [BeatSlots-1:0][SlotBits-1:0] rd_data
);

  localparam int unsigned StoredSlots = int'(agd_msg_len(VcBits'(Vc), '0));
  localparam bit VariableLength = Vc == int'(VcAxiRsp);
  localparam bit FlushEmpties = agd_vc_stack(VcBits'(Vc)) == StackAxi;

  logic [SlotBits-1:0] store_q[Depth][StoredSlots];
  logic [2:0] len_q[Depth];
  logic [Depth-1:0] free_q;
  logic [PtrBits-1:0] wr_ptr_q;
  logic [PtrBits-1:0] rd_ptr_q;
  logic [PtrBits-1:0] occupancy;
  logic [PtrBits-1:0] occupancy_next;
  logic ready_q;

  assign in_len = agd_msg_len(VcBits'(Vc), in_msg[0]);
  assign in_free = VariableLength && in_msg[0][0];
  assign in_push = in_valid && ready_q;
  assign in_ready = ready_q;

  assign occupancy = wr_ptr_q - rd_ptr_q;
  assign occupancy_next = occupancy + PtrBits'(in_push) - PtrBits'(release_msg);

  // POINTERS
  // The ready flag is a register so that it is low in reset and never depends on out_ready.
  // A flush of an AXI queue also drops the message pushed in the flush cycle, because the
  // AXI bridge treats every message it handed over before the link reset as gone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ready_q  <= 1'b0;
    end else if (FlushEmpties && flush) begin
      wr_ptr_q <= wr_ptr_q + PtrBits'(in_push);
      rd_ptr_q <= wr_ptr_q + PtrBits'(in_push);
      ready_q  <= 1'b1;
    end else begin
      wr_ptr_q <= wr_ptr_q + PtrBits'(in_push);
      rd_ptr_q <= rd_ptr_q + PtrBits'(release_msg);
      ready_q  <= occupancy_next < PtrBits'(Depth);
    end
  end

  assign wr_ptr = wr_ptr_q;
  assign rd_ptr = rd_ptr_q;

  // STORAGE
  always_ff @(posedge clk) begin
    if (in_push) begin
      for (int slot = 0; slot < int'(StoredSlots); slot++) begin
        store_q[wr_ptr_q[EntryBits-1:0]][slot] <= in_msg[slot];
      end
    end
  end

  // Only VC 2 mixes lengths, and its one-slot messages (B) need no credit.
  if (VariableLength) begin : g_len
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int entry = 0; entry < int'(Depth); entry++) begin
          len_q[entry] <= 3'd1;
        end
        free_q <= '0;
      end else if (in_push) begin
        len_q[wr_ptr_q[EntryBits-1:0]]  <= in_len;
        free_q[wr_ptr_q[EntryBits-1:0]] <= in_free;
      end
    end
  end else begin : g_fixed_len
    always_comb begin
      for (int entry = 0; entry < int'(Depth); entry++) begin
        len_q[entry] = 3'(StoredSlots);
      end
      free_q = '0;
    end
  end

  assign entry_free = free_q;

  always_comb begin
    for (int entry = 0; entry < int'(Depth); entry++) begin
      entry_len[entry] = len_q[entry];
    end
  end

  // SLOT READS
  // The beat on the output holds slots of the head message and the one after it only,
  // because every message that ended in an earlier beat has been released. A one-slot VC
  // puts at most one slot in a beat, so all its read ports share one read of the head.
  logic [EntryBits-1:0] head_entry;
  logic [EntryBits-1:0] next_entry;

  assign head_entry = rd_ptr_q[EntryBits-1:0];
  assign next_entry = head_entry + 1'b1;

  if (StoredSlots == 1) begin : g_read_head
    always_comb begin
      for (int pos = 0; pos < int'(BeatSlots); pos++) begin
        rd_data[pos] = store_q[head_entry][0];
      end
    end

    logic unused_read;
    assign unused_read = ^{rd_second, rd_slot, next_entry};
  end else if (BeatSlots >= 4) begin : g_read_window
    // From four ports on, the two messages are selected once and shared.
    logic [1:0][StoredSlots-1:0][SlotBits-1:0] window;

    always_comb begin
      for (int slot = 0; slot < int'(StoredSlots); slot++) begin
        window[0][slot] = store_q[head_entry][slot];
        window[1][slot] = store_q[next_entry][slot];
      end
      for (int pos = 0; pos < int'(BeatSlots); pos++) begin
        rd_data[pos] = '0;
        for (int slot = 0; slot < int'(StoredSlots); slot++) begin
          if (rd_slot[pos] == 3'(slot)) begin
            rd_data[pos] = window[rd_second[pos]][slot];
          end
        end
      end
    end
  end else begin : g_read_direct
    always_comb begin
      for (int pos = 0; pos < int'(BeatSlots); pos++) begin
        logic [EntryBits-1:0] entry;
        entry = rd_second[pos] ? next_entry : head_entry;
        rd_data[pos] = '0;
        for (int slot = 0; slot < int'(StoredSlots); slot++) begin
          if (rd_slot[pos] == 3'(slot)) begin
            rd_data[pos] = store_q[entry][slot];
          end
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  initial begin
    assert (Depth >= 2 && (Depth & (Depth - 1)) == 0)
    else $fatal(1, "TxQueueDepth must be a power of two of at least 2");
  end

  // The AXI ports withdraw a waiting message in the link reset cycle, since the queue drops it.
  a_in_stable :
  assert property (in_valid && !in_ready |=> (FlushEmpties && flush) || (in_valid && $stable(
      in_msg
  )));

  a_no_overflow :
  assert property (in_push |-> occupancy < PtrBits'(Depth));

  a_occupancy_bound :
  assert property (occupancy <= PtrBits'(Depth));

  a_release_bound :
  assert property (release_msg |-> occupancy != '0);

  a_push_lands :
  assert property (in_push |=> store_q[$past(wr_ptr_q[EntryBits-1:0])][0] == $past(in_msg[0]));

  a_release_advances :
  assert property (release_msg && !(FlushEmpties && flush) |=> rd_ptr_q == $past(rd_ptr_q) + 1'b1);

  if (VariableLength) begin : g_len_assert
    a_free_only_b :
    assert property (in_push && in_free |-> in_len == 3'd1);
  end else begin : g_fixed_assert
    a_never_free :
    assert property (entry_free == '0 && !in_free);
  end

  if (FlushEmpties) begin : g_flush_assert
    a_flush_empties :
    assert property (flush |=> occupancy == '0);
  end
`endif

endmodule
