// Write data side of the AXI subordinate: W beats matched to bursts in AW order, VC 1 messages.
module agd_axi_sub_wdata
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    parameter int unsigned HoldBeats = 4,
    localparam int unsigned Tags = Cfg.AxiTags,
    localparam int unsigned TagBits = $clog2(Tags)
) (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic enable,
    input logic down,    // registered LINK_DOWN
    input logic flush,

    // Bursts in AW order
    input  logic                 aw_push,
    input  logic                 aw_tagged,
    input  logic [  TagBits-1:0] aw_tag,
    input  logic [AxiIdBits-1:0] aw_id,
    input  logic [          7:0] aw_len,
    output logic                 aw_room,

    // W channel
    input  logic                     w_valid,
    output logic                     w_ready,
    input  logic [  AxiDataBits-1:0] w_data,
    input  logic [AxiDataBits/8-1:0] w_strb,
    input  logic                     w_last,

    // VC 1 messages
    output logic     tx_wr_valid,
    input  logic     tx_wr_ready,
    output agd_msg_t tx_wr_msg,

    // Bursts whose W beats have all been taken at the port
    output logic                 done_valid,
    output logic [  TagBits-1:0] done_tag,
    output logic                 local_valid,  // untagged burst, completed at the port
    input  logic                 local_ready,
    output logic [AxiIdBits-1:0] local_id,

    output logic busy,  // bursts still owed at the port or on the link
    output logic empty
);

  localparam int unsigned DataSlots = AxiDataBits / SlotBits;
  localparam int unsigned PtrBits = TagBits + 1;

  typedef struct packed {
    logic                 has_tag;
    logic [TagBits-1:0]   tag;
    logic [AxiIdBits-1:0] id;
    logic [7:0]           len;
  } burst_t;

  typedef struct packed {
    logic [AxiDataBits-1:0]   data;
    logic [AxiDataBits/8-1:0] strb;
    logic                     last;
  } wbeat_t;

  // W HOLD FIFO
  logic hold_push_ready;
  logic hold_valid;
  logic hold_pop;
  wbeat_t hold_beat;
  logic [$clog2(HoldBeats+1)-1:0] hold_count;

  agd_fifo #(
      .Width($bits(wbeat_t)),
      .Depth(HoldBeats)
  ) u_hold (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(w_valid && w_ready),
      .push_ready(hold_push_ready),
      .push_data (wbeat_t'{data: w_data, strb: w_strb, last: w_last}),
      .pop_valid (hold_valid),
      .pop_ready (hold_pop),
      .pop_data  (hold_beat),
      .count     (hold_count)
  );

  // BURST QUEUE
  // The port cursor follows the W beats taken, the link cursor the VC 1 messages sent. They
  // move together except while padding cut bursts after LINK_DOWN and after a link reset.
  burst_t               burst_q     [Tags];
  logic   [PtrBits-1:0] write_ptr_q;
  logic   [PtrBits-1:0] port_ptr_q;
  logic   [        7:0] port_beat_q;
  logic   [PtrBits-1:0] link_ptr_q;
  logic   [        7:0] link_beat_q;
  logic                 pad_q;
  logic   [PtrBits-1:0] port_used;
  logic   [PtrBits-1:0] link_used;
  logic                 port_has;
  logic                 link_has;
  logic                 coupled;
  burst_t               port_burst;
  burst_t               link_burst;

  assign port_used = write_ptr_q - port_ptr_q;
  assign link_used = write_ptr_q - link_ptr_q;
  assign aw_room = port_used < PtrBits'(Tags) && link_used < PtrBits'(Tags);
  assign port_has = port_ptr_q != write_ptr_q;
  assign link_has = link_ptr_q != write_ptr_q;
  assign coupled = !pad_q && port_ptr_q == link_ptr_q;
  assign port_burst = burst_q[port_ptr_q[TagBits-1:0]];
  assign link_burst = burst_q[link_ptr_q[TagBits-1:0]];

  logic unused_burst;
  assign unused_burst = ^{link_burst.id, hold_count};

  always_ff @(posedge clk) begin
    if (aw_push) begin
      burst_q[write_ptr_q[TagBits-1:0]] <= burst_t'{
          has_tag: aw_tagged,
          tag: aw_tag,
          id: aw_id,
          len: aw_len
      };
    end
  end

  // W beats come early only while the link is up, but owed beats are taken in any state.
  assign w_ready = active && hold_push_ready && (enable || down || port_has);

  // PORT CURSOR
  logic port_last;
  logic port_step;
  logic port_send;
  logic link_slot;

  // A message is loaded only while the queue takes one, so the held one leaves in that cycle.
  assign link_slot = tx_wr_ready;
  assign port_last = port_beat_q == port_burst.len;
  assign port_step = active && !flush && port_has && hold_valid &&
      (coupled ? link_slot : (!port_last || port_burst.has_tag || local_ready));
  assign port_send = port_step && coupled;
  assign hold_pop = port_step;

  assign done_valid = port_step && port_last && port_burst.has_tag;
  assign done_tag = port_burst.tag;
  assign local_valid = port_step && port_last && !port_burst.has_tag;
  assign local_id = port_burst.id;

  // LINK CURSOR
  logic link_last;
  logic link_skip;
  logic link_pad;
  logic link_step;

  assign link_last = link_beat_q == link_burst.len;
  assign link_skip = active && !flush && pad_q && link_has && !link_burst.has_tag;
  assign link_pad  = active && !flush && pad_q && link_has && link_burst.has_tag && link_slot;
  assign link_step = link_pad || port_send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      port_ptr_q <= '0;
      port_beat_q <= '0;
      link_ptr_q <= '0;
      link_beat_q <= '0;
      pad_q <= 1'b0;
    end else begin
      write_ptr_q <= write_ptr_q + PtrBits'(aw_push);
      if (port_step) begin
        port_beat_q <= port_last ? '0 : port_beat_q + 1'b1;
        port_ptr_q  <= port_ptr_q + PtrBits'(port_last);
      end
      pad_q <= down || (pad_q && link_has);
      if (flush) begin
        link_ptr_q  <= write_ptr_q;
        link_beat_q <= '0;
      end else if (link_skip) begin
        link_ptr_q  <= link_ptr_q + 1'b1;
        link_beat_q <= '0;
      end else if (link_step) begin
        link_beat_q <= link_last ? '0 : link_beat_q + 1'b1;
        link_ptr_q  <= link_ptr_q + PtrBits'(link_last);
      end
    end
  end

  // VC 1 MESSAGE
  logic            tx_valid_q;
  agd_msg_t        tx_msg_q;
  agd_axi_wr_hdr_t tx_hdr;

  always_comb begin
    tx_hdr = '0;
    tx_hdr.tag = 6'(link_burst.tag);
    tx_hdr.last = link_last;
    if (port_send) begin
      tx_hdr.strb = 64'(hold_beat.strb);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid_q <= 1'b0;
    end else if (flush) begin
      tx_valid_q <= 1'b0;
    end else if (link_step) begin
      tx_valid_q <= 1'b1;
    end else if (tx_wr_ready) begin
      tx_valid_q <= 1'b0;
    end
  end

  // Pad beats carry WSTRB 0 and zero data.
  always_ff @(posedge clk) begin
    if (link_step) begin
      tx_msg_q[0] <= SlotBits'(tx_hdr);
      for (int slot = 0; slot < int'(DataSlots); slot++) begin
        tx_msg_q[1+slot] <= port_send ? hold_beat.data[SlotBits*slot+:SlotBits] : '0;
      end
    end
  end

  // The queue drops a message offered in the cycle of a link reset.
  assign tx_wr_valid = tx_valid_q && !flush;
  assign tx_wr_msg = tx_msg_q;

  assign busy = port_has || pad_q;
  assign empty = !hold_valid && !tx_valid_q && !port_has;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_tx_wr_stable :
  assert property (tx_wr_valid && !tx_wr_ready |=> flush || (tx_wr_valid && $stable(tx_wr_msg)));

  a_tx_no_overwrite :
  assert property (link_step |-> !tx_valid_q || tx_wr_ready);

  a_coupled_tagged :
  assert property (port_has && coupled |-> port_burst.has_tag && port_beat_q == link_beat_q);

  a_wlast_matches :
  assert property (port_step |-> hold_beat.last == port_last);

  a_queue_room :
  assert property (aw_push |-> aw_room);

  a_one_message :
  assert property (!(link_pad && port_send));

  a_untagged_in_down :
  assert property (aw_push && !aw_tagged |-> down);
`endif

endmodule
