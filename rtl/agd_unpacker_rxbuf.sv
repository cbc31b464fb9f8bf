// Receive buffer of one virtual channel with a prefetching output stage.
module agd_unpacker_rxbuf #(
    parameter int unsigned Width = 128,
    parameter int unsigned Depth = 256,
    localparam int unsigned AddrBits = $clog2(Depth),
    localparam int unsigned FreeBits = 16
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic                wr_valid,
    input  logic [   Width-1:0] wr_data,
    output logic                msg_valid,
    input  logic                msg_ready,
    output logic [   Width-1:0] msg_data,
    output logic                freed,
    output logic                overrun,
    output logic [FreeBits-1:0] free_entries
);

  localparam logic [FreeBits-1:0] DepthCount = FreeBits'(Depth);

  logic [AddrBits-1:0]            write_ptr_q;
  logic [AddrBits-1:0]            read_ptr_q;
  logic [  AddrBits:0]            stored_q;  // entries in the RAM not yet read
  logic                           read_pending_q;  // RAM data arrives this cycle
  logic [         1:0]            out_count_q;
  logic [         1:0][Width-1:0] out_data_q;
  logic [FreeBits-1:0]            free_q;
  logic                           overrun_q;

  logic                           pop;
  logic                           accept;
  logic                           bypass;
  logic                           ram_write;
  logic                           ram_read;
  logic                           read_if_pop;
  logic                           read_if_hold;
  logic                           incoming;
  logic [   Width-1:0]            incoming_data;
  logic [   Width-1:0]            ram_read_data;
  logic [         1:0]            kept;

  assign msg_valid    = out_count_q != '0;
  assign msg_data     = out_data_q[0];
  assign freed        = pop;
  assign overrun      = overrun_q;
  assign free_entries = free_q;

  // WRITE SIDE
  // A full buffer counts the output stage too, so a pop in the same cycle does not make room.
  assign pop          = msg_valid && msg_ready;
  assign accept       = wr_valid && (free_q != '0);
  assign bypass       = accept && (stored_q == '0) && !read_pending_q && (out_count_q != 2'd2);
  assign ram_write    = accept && !bypass;

  // PREFETCH
  // msg_ready only selects between two read enables computed from flops, so the port's ready
  // reaches the RAM through a single mux.
  assign read_if_hold = (stored_q != '0) && (2'(out_count_q) + 2'(read_pending_q) <= 2'd1);
  assign read_if_pop  = (stored_q != '0) && (2'(out_count_q) + 2'(read_pending_q) <= 2'd2);
  assign ram_read     = pop ? read_if_pop : read_if_hold;

  agd_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (ram_read),
      .read_addr (read_ptr_q),
      .read_data (ram_read_data),
      .write_en  (ram_write),
      .write_addr(write_ptr_q),
      .write_data(wr_data)
  );

  // OUTPUT STAGE
  assign incoming      = read_pending_q || bypass;
  assign incoming_data = read_pending_q ? ram_read_data : wr_data;
  assign kept          = out_count_q - 2'(pop);

  always_ff @(posedge clk) begin
    if (kept == 2'd0) begin
      out_data_q[0] <= incoming_data;
    end else if (pop) begin
      out_data_q[0] <= out_data_q[1];
    end
    if (kept == 2'd1) begin
      out_data_q[1] <= incoming_data;
    end
  end

  // POINTERS AND COUNTS
  // A clear empties the buffer at once. A write in the clear cycle is dropped, and a RAM read
  // still in flight is ignored.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      read_pending_q <= 1'b0;
      out_count_q <= '0;
      free_q <= DepthCount;
      overrun_q <= 1'b0;
    end else if (clear) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      read_pending_q <= 1'b0;
      out_count_q <= '0;
      free_q <= DepthCount;
      overrun_q <= 1'b0;
    end else begin
      if (ram_write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      stored_q <= stored_q + (AddrBits + 1)'(ram_write) - (AddrBits + 1)'(ram_read);
      read_pending_q <= ram_read;
      out_count_q <= kept + 2'(incoming);
      free_q <= free_q - FreeBits'(accept) + FreeBits'(pop);
      overrun_q <= wr_valid && (free_q == '0);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  initial begin
    assert ((1 << AddrBits) == Depth && Depth < (1 << FreeBits))
    else $error("receive buffer depth must be a power of two below 65,536");
  end

  logic [FreeBits-1:0] held_total;
  assign held_total = FreeBits'(stored_q) + FreeBits'(read_pending_q) + FreeBits'(out_count_q);

  a_entries_accounted :
  assert property (held_total + free_q == DepthCount);

  a_out_stage_bound :
  assert property (out_count_q + 2'(read_pending_q) <= 2'd2);

  a_no_silent_overflow :
  assert property (wr_valid && free_q == '0 && !clear |=> overrun);

  a_overrun_only_when_full :
  assert property (overrun |-> $past(wr_valid && free_q == '0 && !clear));

  a_order_bypass :
  assert property (bypass |-> stored_q == '0 && !read_pending_q && !ram_read);

  a_no_read_write_collision :
  assert property (ram_write && ram_read |-> write_ptr_q != read_ptr_q);

  a_msg_stable :
  assert property (msg_valid && !msg_ready && !clear |=> msg_valid && $stable(msg_data));

  a_clear_empties :
  assert property (clear |=> !msg_valid && free_q == DepthCount);

  a_stored_read :
  assert property (stored_q != '0 && out_count_q == '0 && !read_pending_q && !clear |=>
                   read_pending_q);

  a_read_offered :
  assert property (read_pending_q && out_count_q == '0 && !clear |=> msg_valid);
`endif

endmodule
