// Remote AXI4 manager: issues the far subordinate's transactions on the local fabric.
module agd_axi_mgr
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    parameter type axi_req_t = agd_axi_req_t,
    parameter type axi_rsp_t = agd_axi_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic link_flush,

    // Local fabric
    output axi_req_t axi_req,
    input  axi_rsp_t axi_rsp,

    // Receive buffers of VCs 0 and 1, packer queue of VC 2
    input  logic           rx_req_valid,
    output logic           rx_req_ready,
    input  agd_msg_t       rx_req_msg,
    input  logic           rx_wr_valid,
    output logic           rx_wr_ready,
    input  agd_msg_t       rx_wr_msg,
    output logic           tx_rsp_valid,
    input  logic           tx_rsp_ready,
    output agd_msg_t       tx_rsp_msg,
    input  logic     [4:0] rsp_credit_avail,
    input  logic     [3:0] rsp_credit_take,

    output logic idle,
    output logic drained
);

  localparam int unsigned Tags = Cfg.AxiTags;
  localparam int unsigned TagBits = 6;
  localparam int unsigned Ids = 2 ** AxiIdBits;
  localparam int unsigned CountBits = $clog2(Tags + 1);
  localparam int unsigned DataSlots = AxiDataBits / SlotBits;

  typedef struct packed {
    agd_axi_ax_t        ax;
    logic [TagBits-1:0] tag;
  } request_t;

  typedef struct packed {
    agd_axi_w_t         beat;
    logic [TagBits-1:0] tag;
  } write_t;

  typedef struct packed {
    logic [7:0]         len;
    logic [TagBits-1:0] tag;
  } burst_t;

  logic active_q;
  logic draining_q;
  logic take_open;

  // Low in reset, so no ready is raised while the logic behind it is in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // New messages wait in the receive buffers until the old transactions are gone.
  assign take_open = active_q && !draining_q && !link_flush;

  // REQUEST DECODE
  agd_axi_req_hdr_t req_hdr;
  request_t         req_in;
  logic             aw_in_ready;
  logic             ar_in_ready;

  assign req_hdr = agd_axi_req_hdr_t'(rx_req_msg[0]);

  // Requests are one slot long
  logic unused_req_slots;
  assign unused_req_slots = ^rx_req_msg[MaxMsgSlots-1:1];

  always_comb begin
    req_in = '0;
    req_in.ax.id = req_hdr.id;
    req_in.ax.addr = req_hdr.addr;
    req_in.ax.len = req_hdr.len;
    req_in.ax.size = req_hdr.size;
    req_in.ax.burst = req_hdr.burst;
    req_in.ax.lock = req_hdr.lock;
    req_in.ax.cache = req_hdr.cache;
    req_in.ax.prot = req_hdr.prot;
    req_in.ax.qos = req_hdr.qos;
    req_in.ax.region = req_hdr.region;
    req_in.ax.user = req_hdr.user;
    req_in.tag = req_hdr.tag;
  end

  assign rx_req_ready = take_open && (req_hdr.is_write ? aw_in_ready : ar_in_ready);

  // AW AND AR
  request_t aw_out;
  request_t ar_out;
  logic     aw_valid;
  logic     ar_valid;
  logic     aw_fire;
  logic     ar_fire;
  logic     aw_held_q;
  logic     aw_first;

  // A request already presented stays through a link reset, because AXI forbids taking it back.
  agd_skid #(
      .Width($bits(request_t))
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (link_flush),
      .in_valid (rx_req_valid && take_open && req_hdr.is_write),
      .in_ready (aw_in_ready),
      .in_data  (req_in),
      .out_valid(aw_valid),
      .out_ready(axi_rsp.aw_ready),
      .out_data (aw_out)
  );

  agd_skid #(
      .Width($bits(request_t))
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (link_flush),
      .in_valid (rx_req_valid && take_open && !req_hdr.is_write),
      .in_ready (ar_in_ready),
      .in_data  (req_in),
      .out_valid(ar_valid),
      .out_ready(axi_rsp.ar_ready),
      .out_data (ar_out)
  );

  assign aw_fire = aw_valid && axi_rsp.aw_ready;
  assign ar_fire = ar_valid && axi_rsp.ar_ready;

  // First cycle of each AW on the fabric
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
    end else begin
      aw_held_q <= aw_valid && !axi_rsp.aw_ready;
    end
  end

  assign aw_first = aw_valid && !aw_held_q;

  // OPEN WRITE BURSTS
  // Every AW from its presentation to its WLAST, oldest first. At most one per write tag.
  burst_t                 burst_in;
  burst_t                 burst_head;
  logic                   burst_open;
  logic                   burst_push_ready;
  logic   [CountBits-1:0] unused_burst_count;
  logic                   w_last_fire;

  assign burst_in = '{len: aw_out.ax.len, tag: aw_out.tag};

  agd_fifo #(
      .Width($bits(burst_t)),
      .Depth(Tags)
  ) u_bursts (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_first),
      .push_ready(burst_push_ready),
      .push_data (burst_in),
      .pop_valid (burst_open),
      .pop_ready (w_last_fire),
      .pop_data  (burst_head),
      .count     (unused_burst_count)
  );

  // W BEATS
  agd_axi_wr_hdr_t       wr_hdr;
  write_t                w_in;
  write_t                w_out;
  logic                  w_in_ready;
  logic                  w_held;
  logic                  w_shown;
  logic                  w_valid;
  logic                  w_fire;
  logic            [7:0] beat_q;
  agd_axi_w_t            close_beat;

  assign wr_hdr = agd_axi_wr_hdr_t'(rx_wr_msg[0]);

  logic unused_wr_hdr;
  assign unused_wr_hdr = ^wr_hdr.reserved;

  always_comb begin
    w_in = '0;
    w_in.beat.strb = wr_hdr.strb;
    w_in.beat.last = wr_hdr.last;
    w_in.tag = wr_hdr.tag;
    for (int slot = 0; slot < int'(DataSlots); slot++) begin
      w_in.beat.data[SlotBits*slot+:SlotBits] = rx_wr_msg[1+slot];
    end
  end

  assign rx_wr_ready = take_open && w_in_ready;

  // A beat not yet shown leaves at a link reset, and a shown one stays until W is taken.
  agd_skid #(
      .Width($bits(write_t))
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (link_flush),
      .in_valid (rx_wr_valid && take_open),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(w_held),
      .out_ready((w_shown && axi_rsp.w_ready) || (link_flush && !w_shown)),
      .out_data (w_out)
  );

  // A beat shows only while the AW of its burst is presented or taken.
  assign w_shown = w_held && burst_open;

  // After a link reset the open bursts are closed with empty beats, behind a beat already shown.
  always_comb begin
    close_beat = '0;
    close_beat.last = beat_q == burst_head.len;
  end

  assign w_valid = w_shown || (draining_q && !w_held && burst_open);
  assign w_fire = w_valid && axi_rsp.w_ready;
  assign w_last_fire = w_fire && axi_req.w.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (w_last_fire) begin
      beat_q <= '0;
    end else if (w_fire) begin
      beat_q <= beat_q + 8'd1;
    end
  end

  // FABRIC REQUEST PORT
  logic r_ready;
  logic b_ready;

  always_comb begin
    axi_req = '0;
    axi_req.aw = aw_out.ax;
    axi_req.aw_valid = aw_valid;
    axi_req.w = w_held ? w_out.beat : close_beat;
    axi_req.w_valid = w_valid;
    axi_req.b_ready = b_ready;
    axi_req.ar = ar_out.ax;
    axi_req.ar_valid = ar_valid;
    axi_req.r_ready = r_ready;
  end

  // TAG LISTS
  logic                 r_fire;
  logic                 b_fire;
  logic [  TagBits-1:0] read_tag;
  logic [  TagBits-1:0] write_tag;
  logic                 read_known;
  logic                 write_known;
  logic                 reads_empty;
  logic                 writes_empty;
  logic [CountBits-1:0] unused_reads;
  logic [CountBits-1:0] unused_writes;

  assign r_fire = axi_rsp.r_valid && r_ready;
  assign b_fire = axi_rsp.b_valid && b_ready;

  agd_axi_mgr_tags #(
      .Tags(Tags),
      .Ids (Ids)
  ) u_read_tags (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ar_fire),
      .push_id   (ar_out.ax.id),
      .push_tag  (ar_out.tag),
      .head_id   (axi_rsp.r.id),
      .head_tag  (read_tag),
      .head_valid(read_known),
      .pop       (r_fire && axi_rsp.r.last && read_known),
      .empty     (reads_empty),
      .total     (unused_reads)
  );

  agd_axi_mgr_tags #(
      .Tags(Tags),
      .Ids (Ids)
  ) u_write_tags (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (aw_fire),
      .push_id   (aw_out.ax.id),
      .push_tag  (aw_out.tag),
      .head_id   (axi_rsp.b.id),
      .head_tag  (write_tag),
      .head_valid(write_known),
      .pop       (b_fire && write_known),
      .empty     (writes_empty),
      .total     (unused_writes)
  );

  // RESPONSES
  logic rsp_empty;

  agd_axi_mgr_rsp u_rsp (
      .clk             (clk),
      .rst_n           (rst_n),
      .active          (active_q),
      .link_flush      (link_flush),
      .discard         (draining_q),
      .r_valid         (axi_rsp.r_valid),
      .r_ready         (r_ready),
      .r_tag           (read_tag),
      .r_resp          (axi_rsp.r.resp),
      .r_last          (axi_rsp.r.last),
      .r_data          (axi_rsp.r.data),
      .b_valid         (axi_rsp.b_valid),
      .b_ready         (b_ready),
      .b_tag           (write_tag),
      .b_resp          (axi_rsp.b.resp),
      .tx_rsp_valid    (tx_rsp_valid),
      .tx_rsp_ready    (tx_rsp_ready),
      .tx_rsp_msg      (tx_rsp_msg),
      .rsp_credit_avail(rsp_credit_avail),
      .rsp_credit_take (rsp_credit_take),
      .empty           (rsp_empty)
  );

  // DRAIN AFTER LINK RESET
  logic fabric_quiet;

  assign fabric_quiet = reads_empty && writes_empty && !aw_valid && !ar_valid && !burst_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining_q <= 1'b0;
    end else begin
      draining_q <= link_flush || (draining_q && !fabric_quiet);
    end
  end

  assign drained = !draining_q;
  assign idle    = fabric_quiet && !w_held && rsp_empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Tags == 2 ** TagBits)
    else $fatal(1, "agd_axi_mgr needs 64 tags, the width of the message tag field");
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_aw_stable :
  assert property (axi_req.aw_valid && !axi_rsp.aw_ready |=> axi_req.aw_valid && $stable(
      axi_req.aw
  ));

  a_w_stable :
  assert property (axi_req.w_valid && !axi_rsp.w_ready |=> axi_req.w_valid && $stable(axi_req.w));

  a_ar_stable :
  assert property (axi_req.ar_valid && !axi_rsp.ar_ready |=> axi_req.ar_valid && $stable(
      axi_req.ar
  ));

  a_w_after_aw :
  assert property (axi_req.w_valid |-> burst_open);

  a_w_order :
  assert property (w_shown |-> w_out.tag == burst_head.tag);

  a_w_last_at_length :
  assert property (w_fire |-> axi_req.w.last == (beat_q == burst_head.len));

  a_bursts_fit :
  assert property (aw_first |-> burst_push_ready);

  a_r_known :
  assert property (r_fire |-> read_known);

  a_b_known :
  assert property (b_fire |-> write_known);

  a_rx_closed_while_draining :
  assert property (draining_q |-> !rx_req_ready && !rx_wr_ready);

  // Checked on the falling edge after a rising one, once the reset has reached every flop.
  // The flag lives in simulation only and needs its initial value, hence the waiver.
  // verilator lint_off PROCASSINIT
  bit clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;
  // verilator lint_on PROCASSINIT

  a_quiet_in_reset :
  assert property (@(negedge clk) disable iff (1'b0) !rst_n && clocked |-> !axi_req.aw_valid &&
      !axi_req.w_valid && !axi_req.ar_valid && !axi_req.r_ready && !axi_req.b_ready &&
      !rx_req_ready && !rx_wr_ready && !tx_rsp_valid);
`endif

endmodule
