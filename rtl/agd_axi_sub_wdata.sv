// Write data side of the AXI subordinate: W beats matched to bursts in AW order, VC 1 messages.
module agd_axi_sub_wdata
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    parameter int unsigned EarlyBeats = 4,
    parameter int unsigned HoldDepth = 8,
    localparam int unsigned Tags = Cfg.AxiTags,
    localparam int unsigned TagBits = $clog2(Tags)
) (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic enable,
    input logic down,    // registered LINK_DOWN
    input logic flush,
    input logic quiesce, // registered quiesce request

    // Bursts in AW order
    input  logic                 aw_push,
    input  logic                 aw_tagged,
    input  logic [  TagBits-1:0] aw_tag,
    input  logic [AxiIdBits-1:0] aw_id,
    input  logic [          7:0] aw_len,
    output logic                 aw_room,
    output logic                 w_early,    // W beats taken ahead of their AW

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
  localparam int unsigned OwnerBits = (TagBits > AxiIdBits) ? TagBits : AxiIdBits;
  localparam int unsigned HoldBits = $clog2(HoldDepth);
  localparam int unsigned BalanceBits = TagBits + 10;

  typedef struct packed {
    logic                 has_tag;
    logic [OwnerBits-1:0] owner;    // tag, or the ID of a burst taken in LINK_DOWN
    logic [7:0]           len;
  } burst_t;

  typedef struct packed {
    logic                     last;
    logic [AxiDataBits/8-1:0] strb;
    logic [AxiDataBits-1:0]   data;
  } wbeat_t;

  typedef logic signed [BalanceBits-1:0] balance_t;

  localparam balance_t EarlyFloor = -balance_t'(EarlyBeats);

  // W BALANCE
  // Beats owed by the bursts taken, less the beats taken. It is negative while beats wait for
  // their AW.
  balance_t balance_q;
  logic     w_take;
  logic     early_room;
  logic     w_owed;

  assign w_take = w_valid && w_ready;
  assign w_owed = balance_q > balance_t'(0);
  assign w_early = balance_q < balance_t'(0);
  assign early_room = balance_q > EarlyFloor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      balance_q <= '0;
    end else begin
      balance_q <= balance_q + (aw_push ? balance_t'(aw_len) + balance_t'(1) : balance_t'(0)) -
          balance_t'(w_take);
    end
  end

  // Once the port closes on a quiesce request, only owed beats are taken.
  logic hold_room;
  assign w_ready = active && hold_room && (w_owed || (!quiesce && (down || (enable && early_room))));

  // W HOLD RAM
  // The read port doubles as the data of the VC 1 message: a beat is read when its message is
  // loaded, and the RAM output holds it until the next read.
  logic   [HoldBits:0] hold_write_q;
  logic   [HoldBits:0] hold_read_q;
  logic                hold_has;
  logic                hold_pop;
  logic                hold_read;
  wbeat_t              sent_beat;

  assign hold_has  = hold_write_q != hold_read_q;
  assign hold_room = (hold_write_q - hold_read_q) != (HoldBits + 1)'(HoldDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_write_q <= '0;
      hold_read_q  <= '0;
    end else begin
      hold_write_q <= hold_write_q + (HoldBits + 1)'(w_take);
      hold_read_q  <= hold_read_q + (HoldBits + 1)'(hold_pop);
    end
  end

  agd_ram_1r1w #(
      .Width($bits(wbeat_t)),
      .Depth(HoldDepth)
  ) u_hold (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (hold_read),
      .read_addr (hold_read_q[HoldBits-1:0]),
      .read_data (sent_beat),
      .write_en  (w_take),
      .write_addr(hold_write_q[HoldBits-1:0]),
      .write_data(wbeat_t'{last: w_last, strb: w_strb, data: w_data})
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
  logic                 port_wants;
  logic                 link_wants;
  logic                 link_reads;
  logic                 link_turn_q;
  burst_t               burst;

  assign port_used = write_ptr_q - port_ptr_q;
  assign link_used = write_ptr_q - link_ptr_q;
  assign aw_room = port_used < PtrBits'(Tags) && link_used < PtrBits'(Tags);
  assign port_has = port_ptr_q != write_ptr_q;
  assign link_has = link_ptr_q != write_ptr_q;
  assign coupled = !pad_q && port_ptr_q == link_ptr_q;

  // Coupled cursors share one entry. While padding they take turns on the one read port, so
  // each runs at half rate in LINK_DOWN.
  assign port_wants = port_has && hold_has;
  assign link_wants = pad_q && link_has;
  assign link_reads = !coupled && link_wants && (!port_wants || link_turn_q);
  assign burst = burst_q[link_reads?link_ptr_q[TagBits-1:0] : port_ptr_q[TagBits-1:0]];

  always_ff @(posedge clk) begin
    if (aw_push) begin
      burst_q[write_ptr_q[TagBits-1:0]] <= burst_t'{
          has_tag: aw_tagged,
          owner: aw_tagged ? OwnerBits'(aw_tag) : OwnerBits'(aw_id),
          len: aw_len
      };
    end
  end

  // PORT CURSOR
  logic port_last;
  logic port_step;
  logic port_send;
  logic link_slot;

  // A message is loaded only while the queue takes one, so the held one leaves in that cycle.
  assign link_slot = tx_wr_ready;
  assign port_last = port_beat_q == burst.len;
  assign port_step = active && !flush && port_wants && !link_reads &&
      (coupled ? link_slot : (!port_last || burst.has_tag || local_ready));
  assign port_send = port_step && coupled;
  assign hold_pop = port_step;
  assign hold_read = port_send;

  assign done_valid = port_step && port_last && burst.has_tag;
  assign done_tag = TagBits'(burst.owner);
  assign local_valid = port_step && port_last && !burst.has_tag;
  assign local_id = AxiIdBits'(burst.owner);

  // LINK CURSOR
  logic link_last;
  logic link_skip;
  logic link_pad;
  logic link_step;

  assign link_last = link_beat_q == burst.len;
  assign link_skip = active && !flush && link_reads && !burst.has_tag;
  assign link_pad  = active && !flush && link_reads && burst.has_tag && link_slot;
  assign link_step = link_pad || port_send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      port_ptr_q <= '0;
      port_beat_q <= '0;
      link_ptr_q <= '0;
      link_beat_q <= '0;
      pad_q <= 1'b0;
      link_turn_q <= 1'b0;
    end else begin
      write_ptr_q <= write_ptr_q + PtrBits'(aw_push);
      if (port_step) begin
        port_beat_q <= port_last ? '0 : port_beat_q + 1'b1;
        port_ptr_q  <= port_ptr_q + PtrBits'(port_last);
      end
      pad_q <= down || (pad_q && link_has);
      if (!coupled && port_wants && link_wants) begin
        link_turn_q <= !link_turn_q;
      end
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
  logic                          tx_valid_q;
  logic            [TagBits-1:0] msg_tag_q;
  logic                          msg_last_q;
  logic                          msg_data_q;  // beat from the RAM, else a pad
  agd_axi_wr_hdr_t               tx_hdr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid_q <= 1'b0;
      msg_tag_q  <= '0;
      msg_last_q <= 1'b0;
      msg_data_q <= 1'b0;
    end else begin
      if (flush) begin
        tx_valid_q <= 1'b0;
      end else if (link_step) begin
        tx_valid_q <= 1'b1;
      end else if (tx_wr_ready) begin
        tx_valid_q <= 1'b0;
      end
      if (link_step) begin
        msg_tag_q  <= TagBits'(burst.owner);
        msg_last_q <= link_last;
        msg_data_q <= port_send;
      end
    end
  end

  // Pad beats carry WSTRB 0 and zero data.
  always_comb begin
    tx_hdr = '0;
    tx_hdr.tag = 6'(msg_tag_q);
    tx_hdr.last = msg_last_q;
    tx_hdr.strb = msg_data_q ? 64'(sent_beat.strb) : '0;
    tx_wr_msg = '0;
    tx_wr_msg[0] = SlotBits'(tx_hdr);
    for (int slot = 0; slot < int'(DataSlots); slot++) begin
      tx_wr_msg[1+slot] = msg_data_q ? sent_beat.data[SlotBits*slot+:SlotBits] : '0;
    end
  end

  // The queue drops a message offered in the cycle of a link reset.
  assign tx_wr_valid = tx_valid_q && !flush;

  assign busy = port_has || pad_q;
  assign empty = !hold_has && !tx_valid_q && !port_has;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  initial begin
    assert (2 ** HoldBits == HoldDepth && HoldDepth >= EarlyBeats)
    else $fatal(1, "the W hold RAM needs a power-of-two depth of at least the early beats");
  end

  a_tx_wr_stable :
  assert property (tx_wr_valid && !tx_wr_ready |=> flush || (tx_wr_valid && $stable(tx_wr_msg)));

  a_tx_no_overwrite :
  assert property (link_step |-> !tx_valid_q || tx_wr_ready);

  a_coupled_tagged :
  assert property (port_has && coupled |-> burst.has_tag && port_beat_q == link_beat_q);

  a_wlast_matches :
  assert property (tx_valid_q && msg_data_q |-> sent_beat.last == msg_last_q);

  a_queue_room :
  assert property (aw_push |-> aw_room);

  a_one_message :
  assert property (!(link_pad && port_send));

  a_untagged_in_down :
  assert property (aw_push && !aw_tagged |-> down);

  a_owed_beats_held :
  assert property (w_owed |-> port_has);
`endif

endmodule
