// Two-token message order harness for agd_packer_queue.
module agd_packer_queue_fv
  import agd_pkg::*;
#(
    parameter int unsigned Vc = int'(VcAxiRsp),
    parameter int unsigned DataBits = 4,
    localparam agd_cfg_t Cfg = AgdSmallCfg,
    localparam int unsigned Depth = Cfg.TxQueueDepth,
    localparam int unsigned EntryBits = $clog2(Depth),
    localparam int unsigned PtrBits = EntryBits + 1,
    localparam int unsigned BeatSlots = agd_beat_slots(Cfg)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic                          in_valid,
    input agd_msg_t                      in_msg,
    input logic                          release_msg,
    input logic     [BeatSlots-1:0]      rd_second,
    input logic     [BeatSlots-1:0][2:0] rd_slot,
    input logic                          mark_a,
    input logic                          mark_b
);

  typedef logic [PtrBits-1:0] count_t;

  localparam int unsigned StoredSlots = int'(agd_msg_len(VcBits'(Vc), '0));
  localparam bit FlushEmpties = agd_vc_stack(VcBits'(Vc)) == StackAxi;

  logic                               in_ready;
  logic                               in_push;
  logic [          2:0]               in_len;
  logic                               in_free;
  logic [  PtrBits-1:0]               wr_ptr;
  logic [  PtrBits-1:0]               rd_ptr;
  logic [    Depth-1:0][         2:0] entry_len;
  logic [    Depth-1:0]               entry_free;
  logic [BeatSlots-1:0][SlotBits-1:0] rd_data;
  logic                               first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  // DESIGN
  agd_packer_queue #(
      .Cfg(Cfg),
      .Vc (Vc)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_msg     (in_msg),
      .in_push    (in_push),
      .in_len     (in_len),
      .in_free    (in_free),
      .wr_ptr     (wr_ptr),
      .rd_ptr     (rd_ptr),
      .entry_len  (entry_len),
      .entry_free (entry_free),
      .release_msg(release_msg),
      .rd_second  (rd_second),
      .rd_slot    (rd_slot),
      .rd_data    (rd_data)
  );

  // OCCUPANCY MODEL
  // A flush of an AXI queue drops every message, the one pushed in the flush cycle included.
  logic   clearing;
  count_t occupancy_q;
  count_t behind_release;
  logic   ready_q;

  assign clearing       = FlushEmpties && flush;
  assign behind_release = occupancy_q - count_t'(release_msg);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
      ready_q     <= 1'b0;
    end else if (clearing) begin
      occupancy_q <= '0;
      ready_q     <= 1'b1;
    end else begin
      occupancy_q <= behind_release + count_t'(in_push);
      ready_q     <= behind_release + count_t'(in_push) < count_t'(Depth);
    end
  end

  // TRACKED TOKENS
  // Either token may be any message, so together they cover every pair of pushes.
  logic   [1:0]                                mark;
  logic   [1:0]                                held_q;
  count_t [1:0]                                place_q;
  logic   [1:0][StoredSlots-1:0][SlotBits-1:0] data_q;
  logic   [1:0][            2:0]               len_q;
  logic   [1:0]                                free_q;
  logic   [1:0]                                leave;
  logic                                        b_after_a_q;

  assign mark = {mark_b, mark_a};

  for (genvar token = 0; token < 2; token++) begin : g_token
    assign leave[token] = held_q[token] && release_msg && place_q[token] == '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[token]  <= 1'b0;
        place_q[token] <= '0;
        data_q[token]  <= '0;
        len_q[token]   <= '0;
        free_q[token]  <= 1'b0;
      end else if (clearing) begin
        held_q[token] <= 1'b0;
      end else if (in_push && mark[token] && !held_q[token]) begin
        held_q[token]  <= 1'b1;
        place_q[token] <= behind_release;
        data_q[token]  <= in_msg[StoredSlots-1:0];
        len_q[token]   <= in_len;
        free_q[token]  <= in_free;
      end else if (leave[token]) begin
        held_q[token] <= 1'b0;
      end else if (held_q[token] && release_msg) begin
        place_q[token] <= place_q[token] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_after_a_q <= 1'b0;
    end else if (in_push && mark_b && !held_q[1]) begin
      b_after_a_q <= held_q[0] && !leave[0];
    end else if (in_push && mark_a && !held_q[0]) begin
      b_after_a_q <= 1'b0;
    end
  end

  function automatic logic [EntryBits-1:0] entry_at(count_t place);
    return EntryBits'(rd_ptr + place);
  endfunction

  // PROPERTIES
  always_comb begin
    if (first_q) assume (!rst_n);
    if (rst_n) assume (!release_msg || occupancy_q != '0);

    // The queue reads no payload bit but the length flag in bit 0 of the header, so a few
    // free bits per slot stand for any payload.
    for (int slot = 0; slot < MaxMsgSlots; slot++) begin
      assume (in_msg[slot][SlotBits-1:DataBits] == '0);
    end

    if (rst_n) begin
      // Capacity
      assert (in_ready == ready_q);
      assert (count_t'(wr_ptr - rd_ptr) == occupancy_q);
      assert (occupancy_q <= count_t'(Depth));

      // Nothing lost, duplicated or reordered
      for (int token = 0; token < 2; token++) begin
        if (held_q[token]) begin
          assert (place_q[token] < occupancy_q);
          assert (entry_len[entry_at(place_q[token])] == len_q[token]);
          assert (entry_free[entry_at(place_q[token])] == free_q[token]);
          for (int pos = 0; pos < BeatSlots; pos++) begin
            if (StoredSlots == 1) begin
              if (place_q[token] == '0) assert (rd_data[pos] == data_q[token][0]);
            end else if (32'(rd_slot[pos]) < StoredSlots && rd_slot[pos] < len_q[token] &&
                         place_q[token] == count_t'(rd_second[pos])) begin
              assert (rd_data[pos] == data_q[token][rd_slot[pos]]);
            end
          end
        end
      end
      if (held_q == 2'b11 && b_after_a_q) assert (place_q[1] > place_q[0]);
    end

    // Model against design state, so that induction closes at a small depth
    if (rst_n) begin
      for (int token = 0; token < 2; token++) begin
        if (held_q[token]) begin
          for (int slot = 0; slot < StoredSlots; slot++) begin
            if (3'(slot) < len_q[token]) begin
              assert (u_dut.store_q[entry_at(place_q[token])][slot] == data_q[token][slot]);
            end
          end
        end
      end
    end

    cover (rst_n && leave[1] && b_after_a_q && !held_q[0] && occupancy_q == count_t'(Depth));
  end

endmodule
