// Two-token message order harness for agd_unpacker_rxbuf.
module agd_rxbuf_order_fv #(
    parameter int unsigned Width = 4,
    parameter int unsigned Depth = 4,
    localparam int unsigned AddrBits = $clog2(Depth),
    localparam int unsigned CountBits = $clog2(Depth + 1) + 1,
    localparam int unsigned FreeBits = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             wr_valid,
    input logic [Width-1:0] wr_data,
    input logic             msg_ready,
    input logic             mark_a,
    input logic             mark_b
);

  typedef logic [CountBits-1:0] count_t;

  localparam int unsigned WaitMax = 2;  // a RAM read and the output register

  logic                msg_valid;
  logic [   Width-1:0] msg_data;
  logic                freed;
  logic                overrun;
  logic [FreeBits-1:0] free_entries;
  logic                accept;
  logic                pop;
  logic                first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  // DESIGN
  agd_unpacker_rxbuf #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .wr_valid    (wr_valid),
      .wr_data     (wr_data),
      .msg_valid   (msg_valid),
      .msg_ready   (msg_ready),
      .msg_data    (msg_data),
      .freed       (freed),
      .overrun     (overrun),
      .free_entries(free_entries)
  );

  // OCCUPANCY MODEL
  // A write is taken while an entry is free, a clear drops everything including a write in the
  // clear cycle, and a write to a full buffer is reported as an overrun.
  count_t occupancy_q;
  count_t behind_pop;
  logic   overrun_q;

  assign accept     = !clear && wr_valid && occupancy_q < count_t'(Depth);
  assign pop        = msg_valid && msg_ready;
  assign behind_pop = occupancy_q - count_t'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
      overrun_q   <= 1'b0;
    end else if (clear) begin
      occupancy_q <= '0;
      overrun_q   <= 1'b0;
    end else begin
      occupancy_q <= behind_pop + count_t'(accept);
      overrun_q   <= wr_valid && occupancy_q == count_t'(Depth);
    end
  end

  // TRACKED TOKENS
  logic   [1:0]            mark;
  logic   [1:0]            held_q;
  count_t [1:0]            place_q;
  logic   [1:0][Width-1:0] data_q;
  logic   [1:0]            leave;
  logic                    b_after_a_q;

  assign mark = {mark_b, mark_a};

  for (genvar token = 0; token < 2; token++) begin : g_token
    assign leave[token] = held_q[token] && pop && place_q[token] == '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[token]  <= 1'b0;
        place_q[token] <= '0;
        data_q[token]  <= '0;
      end else if (clear) begin
        held_q[token] <= 1'b0;
      end else if (accept && mark[token] && !held_q[token]) begin
        held_q[token]  <= 1'b1;
        place_q[token] <= behind_pop;
        data_q[token]  <= wr_data;
      end else if (leave[token]) begin
        held_q[token] <= 1'b0;
      end else if (held_q[token] && pop) begin
        place_q[token] <= place_q[token] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_after_a_q <= 1'b0;
    end else if (accept && mark_b && !held_q[1]) begin
      b_after_a_q <= held_q[0] && !leave[0];
    end else if (accept && mark_a && !held_q[0]) begin
      b_after_a_q <= 1'b0;
    end
  end

  // DELIVERY WAIT
  // Cycles a held message has waited with msg_valid low
  logic [1:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!clear && occupancy_q != '0 && !msg_valid) begin
      wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  // PROPERTIES
  always_comb begin
    if (first_q) assume (!rst_n);

    if (rst_n) begin
      // Accounting
      assert (32'(free_entries) + 32'(occupancy_q) == Depth);
      assert (overrun == overrun_q);
      if (msg_valid) assert (occupancy_q != '0);

      // A held message is offered within WaitMax cycles
      assert (32'(wait_q) <= WaitMax);

      // Nothing lost, duplicated or reordered
      for (int token = 0; token < 2; token++) begin
        if (held_q[token]) assert (place_q[token] < occupancy_q);
        if (held_q[token] && place_q[token] == '0 && msg_valid) begin
          assert (msg_data == data_q[token]);
        end
      end
      if (held_q == 2'b11 && b_after_a_q) assert (place_q[1] > place_q[0]);
    end

    // Model against design state, so that induction closes at a small depth
    if (rst_n) begin
      assert (occupancy_q == count_t'(u_dut.stored_q) + count_t'(u_dut.read_pending_q) +
              count_t'(u_dut.out_count_q));
      assert (u_dut.out_count_q + 2'(u_dut.read_pending_q) <= 2'd2);
      assert (u_dut.write_ptr_q == AddrBits'(u_dut.read_ptr_q + u_dut.stored_q));
      if (u_dut.out_count_q == '0) assert (wait_q <= 2'(u_dut.read_pending_q));
      for (int token = 0; token < 2; token++) begin
        if (held_q[token]) begin
          if (place_q[token] < count_t'(u_dut.out_count_q)) begin
            assert (u_dut.out_data_q[place_q[token]] == data_q[token]);
          end else if (u_dut.read_pending_q && place_q[token] == count_t'(u_dut.out_count_q)) begin
            assert (u_dut.u_ram.read_data == data_q[token]);
          end else begin
            assert (u_dut.u_ram.g_flops.mem[AddrBits'(u_dut.read_ptr_q + AddrBits'(place_q[token] -
                    count_t'(u_dut.out_count_q) - count_t'(u_dut.read_pending_q)))] == data_q[token]);
          end
        end
      end
    end

    cover (rst_n && leave[1] && b_after_a_q && !held_q[0] && occupancy_q == count_t'(Depth));
    cover (rst_n && overrun);
  end

endmodule
