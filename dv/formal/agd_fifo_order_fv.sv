// Two-token ordering harness for agd_fifo and agd_skid.
module agd_fifo_order_fv #(
    parameter bit Skid = 1'b0,
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 4,
    localparam int unsigned Entries = Skid ? 2 : Depth,
    localparam int unsigned CountBits = $clog2(Entries + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic [Width-1:0] push_data,
    input logic             pop_ready,
    input logic             mark_a,
    input logic             mark_b
);

  typedef logic [CountBits-1:0] count_t;

  logic             push_ready;
  logic             pop_valid;
  logic [Width-1:0] pop_data;
  logic             push;
  logic             pop;
  logic             first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  // DESIGN
  if (Skid) begin : g_skid
    agd_skid #(
        .Width(Width)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push_valid),
        .in_ready (push_ready),
        .in_data  (push_data),
        .out_valid(pop_valid),
        .out_ready(pop_ready),
        .out_data (pop_data)
    );
  end else begin : g_fifo
    logic [CountBits-1:0] count;

    agd_fifo #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data (push_data),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (pop_data),
        .count     (count)
    );
  end

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // OCCUPANCY MODEL
  count_t occupancy_q;
  count_t behind_pop;

  assign behind_pop = occupancy_q - count_t'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= behind_pop + count_t'(push);
    end
  end

  // TRACKED TOKENS
  // Either token may be any entry, so together they cover every pair of pushes. A token's
  // place is the number of entries ahead of it, and it must leave at the pop that finds it
  // at place 0, carrying the data it was pushed with.
  logic   [1:0]            mark;
  logic   [1:0]            held_q;
  count_t [1:0]            place_q;
  logic   [1:0][Width-1:0] data_q;
  logic   [1:0]            leave;
  logic                    b_after_a_q;  // token b was pushed after token a

  assign mark = {mark_b, mark_a};

  for (genvar token = 0; token < 2; token++) begin : g_token
    assign leave[token] = held_q[token] && pop && place_q[token] == '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[token]  <= 1'b0;
        place_q[token] <= '0;
        data_q[token]  <= '0;
      end else if (push && mark[token] && !held_q[token]) begin
        held_q[token]  <= 1'b1;
        place_q[token] <= behind_pop;
        data_q[token]  <= push_data;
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
    end else if (push && mark_b && !held_q[1]) begin
      b_after_a_q <= held_q[0] && !leave[0];
    end else if (push && mark_a && !held_q[0]) begin
      b_after_a_q <= 1'b0;
    end
  end

  // PROPERTIES
  always_comb begin
    if (first_q) assume (!rst_n);

    if (rst_n) begin
      // Capacity and presence
      assert (push_ready == (occupancy_q < count_t'(Entries)));
      assert (pop_valid == (occupancy_q != '0));

      // Nothing lost, duplicated or reordered
      for (int token = 0; token < 2; token++) begin
        if (held_q[token]) assert (place_q[token] < occupancy_q);
        if (held_q[token] && place_q[token] == '0) assert (pop_data == data_q[token]);
      end
      if (held_q == 2'b11 && b_after_a_q) assert (place_q[1] > place_q[0]);
    end

    cover (rst_n && leave[1] && b_after_a_q && !held_q[0] && occupancy_q == count_t'(Entries));
  end

  // MODEL AGAINST DESIGN STATE
  // These tie the model to the design state, so that induction closes at a small depth.
  if (Skid) begin : g_skid_check
    always_comb begin
      if (rst_n) begin
        assert (occupancy_q == count_t'(g_skid.u_dut.out_valid_q) +
                count_t'(g_skid.u_dut.skid_valid_q));
        for (int token = 0; token < 2; token++) begin
          if (held_q[token] && place_q[token] == count_t'(1)) begin
            assert (g_skid.u_dut.skid_data_q == data_q[token]);
          end
        end
      end
    end
  end else begin : g_fifo_check
    localparam int unsigned PtrBits = $clog2(Depth);

    function automatic logic [PtrBits-1:0] slot(logic [PtrBits-1:0] base, count_t offset);
      return PtrBits'((32'(base) + 32'(offset)) % Depth);
    endfunction

    always_comb begin
      if (rst_n) begin
        assert (g_fifo.count == occupancy_q);
        assert (32'(g_fifo.u_dut.read_ptr_q) < Depth);
        assert (g_fifo.u_dut.write_ptr_q == slot(g_fifo.u_dut.read_ptr_q, occupancy_q));
        for (int token = 0; token < 2; token++) begin
          if (held_q[token]) begin
            assert (g_fifo.u_dut.mem[slot(g_fifo.u_dut.read_ptr_q, place_q[token])] ==
                    data_q[token]);
          end
        end
      end
    end
  end

endmodule
