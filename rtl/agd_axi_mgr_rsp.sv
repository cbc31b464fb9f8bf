// VC 2 transmit side of the remote AXI manager: R and B capture, B first, R credit gate.
module agd_axi_mgr_rsp
  import agd_pkg::*;
#(
    localparam int unsigned TagBits = 6
) (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic link_flush,
    input logic discard,     // responses of transactions from before a link reset

    // Fabric R and B, tags already looked up
    input  logic                   r_valid,
    output logic                   r_ready,
    input  logic [    TagBits-1:0] r_tag,
    input  logic [            1:0] r_resp,
    input  logic                   r_last,
    input  logic [AxiDataBits-1:0] r_data,
    input  logic                   b_valid,
    output logic                   b_ready,
    input  logic [    TagBits-1:0] b_tag,
    input  logic [            1:0] b_resp,

    // Packer queue of VC 2
    output logic           tx_rsp_valid,
    input  logic           tx_rsp_ready,
    output agd_msg_t       tx_rsp_msg,
    input  logic     [4:0] rsp_credit_avail,
    input  logic     [3:0] rsp_credit_take,

    output logic empty
);

  localparam int unsigned DataSlots = AxiDataBits / SlotBits;

  typedef struct packed {
    logic [TagBits-1:0]     tag;
    logic [1:0]             resp;
    logic                   last;
    logic [AxiDataBits-1:0] data;
  } read_beat_t;

  typedef struct packed {
    logic [TagBits-1:0] tag;
    logic [1:0]         resp;
  } write_rsp_t;

  // CAPTURE
  read_beat_t r_in;
  read_beat_t r_head;
  write_rsp_t b_in;
  write_rsp_t b_head;
  logic       r_in_ready;
  logic       b_in_ready;
  logic       r_head_valid;
  logic       b_head_valid;
  logic       r_head_ready;
  logic       b_head_ready;

  assign r_in = '{tag: r_tag, resp: r_resp, last: r_last, data: r_data};
  assign b_in = '{tag: b_tag, resp: b_resp};

  // Old responses are taken at full rate and dropped.
  assign r_ready = active && (discard || r_in_ready);
  assign b_ready = active && (discard || b_in_ready);

  // Both entries leave at a link reset.
  agd_skid #(
      .Width($bits(read_beat_t))
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (link_flush),
      .in_valid (r_valid && active && !discard),
      .in_ready (r_in_ready),
      .in_data  (r_in),
      .out_valid(r_head_valid),
      .out_ready(r_head_ready || link_flush),
      .out_data (r_head)
  );

  agd_skid #(
      .Width($bits(write_rsp_t))
  ) u_b_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (link_flush),
      .in_valid (b_valid && active && !discard),
      .in_ready (b_in_ready),
      .in_data  (b_in),
      .out_valid(b_head_valid),
      .out_ready(b_head_ready || link_flush),
      .out_data (b_head)
  );

  // SELECTION
  logic     [4:0] pending_q;  // R messages handed over and not started
  logic           out_valid_q;
  agd_msg_t       out_msg_q;
  logic           out_load;
  logic           credit_ok;
  logic           take_b;
  logic           take_r;

  assign credit_ok    = rsp_credit_avail > pending_q;
  assign out_load     = !out_valid_q || (tx_rsp_valid && tx_rsp_ready);
  assign take_b       = out_load && b_head_valid && !link_flush;
  assign take_r       = out_load && r_head_valid && !b_head_valid && credit_ok && !link_flush;
  assign b_head_ready = take_b;
  assign r_head_ready = take_r;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (link_flush) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= take_b || take_r;
    end
  end

  // Slots 1 to 4 keep stale data under a B, which is one slot long.
  always_ff @(posedge clk) begin
    if (take_b) begin
      out_msg_q[0] <= SlotBits'(agd_axi_rsp_hdr_t
'{reserved: '0, last: 1'b0, resp: b_head.resp, tag: b_head.tag, is_b: 1'b1}
      );
    end else if (take_r) begin
      out_msg_q[0] <= SlotBits'(agd_axi_rsp_hdr_t
'{reserved: '0, last: r_head.last, resp: r_head.resp, tag: r_head.tag, is_b: 1'b0}
      );
      for (int slot = 0; slot < int'(DataSlots); slot++) begin
        out_msg_q[1+slot] <= r_head.data[SlotBits*slot+:SlotBits];
      end
    end
  end

  // The packer empties its queue at a link reset, so nothing is handed over in that cycle.
  assign tx_rsp_valid = out_valid_q && !link_flush;
  assign tx_rsp_msg   = out_msg_q;

  // R CREDIT COUNT
  logic [4:0] pending_sum;

  assign pending_sum = pending_q + 5'(take_r);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (link_flush) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_sum > 5'(rsp_credit_take)) ? pending_sum - 5'(rsp_credit_take) : '0;
    end
  end

  assign empty = !r_head_valid && !b_head_valid && !out_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_tx_stable :
  assert property (tx_rsp_valid && !tx_rsp_ready |=> link_flush || (tx_rsp_valid && $stable(
      tx_rsp_msg
  )));

  a_pending_not_negative :
  assert property (5'(rsp_credit_take) <= pending_sum);

  a_pending_within_credit :
  assert property (pending_q <= rsp_credit_avail);

  a_b_not_behind_r :
  assert property (b_head_valid && out_load && !link_flush |-> take_b);

  a_known :
  assert property (!$isunknown(
      {r_valid, b_valid, tx_rsp_ready, rsp_credit_take, rsp_credit_avail}
  ));
`endif

endmodule
