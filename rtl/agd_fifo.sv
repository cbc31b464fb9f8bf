// Synchronous flop FIFO with registered full and empty.
module agd_fifo #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 push_valid,
    output logic                 push_ready,
    input  logic [    Width-1:0] push_data,
    output logic                 pop_valid,
    input  logic                 pop_ready,
    output logic [    Width-1:0] pop_data,
    output logic [CountBits-1:0] count
);

  localparam int unsigned PtrBits = $clog2(Depth);
  localparam logic [PtrBits-1:0] LastEntry = PtrBits'(Depth - 1);

  logic [    Width-1:0] mem         [Depth];
  logic [  PtrBits-1:0] write_ptr_q;
  logic [  PtrBits-1:0] read_ptr_q;
  logic [CountBits-1:0] count_q;
  logic [CountBits-1:0] count_next;
  logic                 full_q;
  logic                 empty_q;
  logic                 push;
  logic                 pop;

  assign push_ready = !full_q;
  assign pop_valid  = !empty_q;
  assign push       = push_valid && !full_q;
  assign pop        = pop_ready && !empty_q;
  assign pop_data   = mem[read_ptr_q];
  assign count      = count_q;

  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  // POINTERS AND FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      full_q <= 1'b0;
      empty_q <= 1'b1;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastEntry) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastEntry) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_next;
      full_q  <= count_next == CountBits'(Depth);
      empty_q <= count_next == '0;
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      mem[write_ptr_q] <= push_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "agd_fifo needs a depth of at least 2");
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (full_q == (count_q == CountBits'(Depth)));
  assert property (empty_q == (count_q == '0));
  assert property (push_valid && push_ready |-> count_q < CountBits'(Depth));
  assert property (pop_valid && pop_ready |-> count_q > '0);
  assert property (pop_valid && !pop_ready |=> pop_valid && $stable(pop_data));
  assert property (!$isunknown({push_valid, pop_ready}));

  // Ordering
  a_ptr_range :
  assert property (32'(read_ptr_q) < Depth && 32'(write_ptr_q) < Depth);

  a_ptr_count :
  assert property (32'(write_ptr_q) == ((32'(read_ptr_q) + 32'(count_q) >= Depth) ?
      32'(read_ptr_q) + 32'(count_q) - Depth : 32'(read_ptr_q) + 32'(count_q)));

  a_write_lands :
  assert property (push |=> mem[$past(write_ptr_q)] == $past(push_data));
`endif

endmodule
