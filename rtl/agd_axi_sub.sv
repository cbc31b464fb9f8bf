// Local AXI4 subordinate of the AXI bridge: requests to VC 0 and 1, responses from VC 2.
module agd_axi_sub
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    parameter type axi_req_t = agd_axi_req_t,
    parameter type axi_rsp_t = agd_axi_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic link_down,
    input logic link_flush,

    // Local fabric
    input  axi_req_t axi_req,
    output axi_rsp_t axi_rsp,

    // Packer queues of VCs 0 and 1
    output logic     tx_req_valid,
    input  logic     tx_req_ready,
    output agd_msg_t tx_req_msg,
    output logic     tx_wr_valid,
    input  logic     tx_wr_ready,
    output agd_msg_t tx_wr_msg,

    // Receive buffer of VC 2 (R) and B headers
    input  logic                    rx_rsp_valid,
    output logic                    rx_rsp_ready,
    input  agd_msg_t                rx_rsp_msg,
    input  logic                    rx_b_valid,
    input  logic     [SlotBits-1:0] rx_b_hdr,

    // Quiesce
    input  logic quiesce_req,
    output logic stack_quiesce_req,
    input  logic stack_quiesce_ack,
    output logic quiesced,
    output logic idle
);

  localparam int unsigned Tags = Cfg.AxiTags;
  localparam int unsigned TagBits = $clog2(Tags);

  logic active_q;
  logic down_q;
  logic quiesce_q;

  // Low in reset, so no ready is raised while the logic behind it is in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      down_q   <= 1'b0;
    end else begin
      active_q <= 1'b1;
      down_q   <= link_down;
    end
  end

  // READ AND WRITE SIDES
  logic                 ar_tagged;
  logic                 ar_local;
  logic [  TagBits-1:0] read_tag;
  logic                 read_tag_valid;
  logic                 read_local_ready;
  logic                 read_hold;
  logic                 read_idle;
  logic                 read_empty;
  logic [  TagBits-1:0] write_tag;
  logic                 write_tag_valid;
  logic                 write_hold;
  logic                 write_idle;
  logic                 write_empty;
  logic                 aw_tagged;
  logic                 aw_push;
  logic                 aw_room;
  logic                 w_early;
  logic                 done_valid;
  logic [  TagBits-1:0] done_tag;
  logic                 local_b_valid;
  logic                 local_b_ready;
  logic [AxiIdBits-1:0] local_b_id;
  logic                 data_busy;
  logic                 data_empty;

  agd_axi_sub_rd #(
      .Cfg(Cfg)
  ) u_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .active      (active_q),
      .down        (down_q),
      .flush       (link_flush),
      .ar_tagged   (ar_tagged),
      .ar_local    (ar_local),
      .ar_id       (AxiIdBits'(axi_req.ar.id)),
      .ar_len      (axi_req.ar.len),
      .tag         (read_tag),
      .tag_valid   (read_tag_valid),
      .local_ready (read_local_ready),
      .hold        (read_hold),
      .rx_rsp_valid(rx_rsp_valid),
      .rx_rsp_ready(rx_rsp_ready),
      .rx_rsp_msg  (rx_rsp_msg),
      .r_valid     (axi_rsp.r_valid),
      .r_ready     (axi_req.r_ready),
      .r_id        (axi_rsp.r.id),
      .r_data      (axi_rsp.r.data),
      .r_resp      (axi_rsp.r.resp),
      .r_last      (axi_rsp.r.last),
      .idle        (read_idle),
      .empty       (read_empty)
  );

  agd_axi_sub_wdata #(
      .Cfg(Cfg)
  ) u_wdata (
      .clk        (clk),
      .rst_n      (rst_n),
      .active     (active_q),
      .enable     (enable),
      .down       (down_q),
      .flush      (link_flush),
      .quiesce    (quiesce_q),
      .aw_push    (aw_push),
      .aw_tagged  (aw_tagged),
      .aw_tag     (write_tag),
      .aw_id      (AxiIdBits'(axi_req.aw.id)),
      .aw_len     (axi_req.aw.len),
      .aw_room    (aw_room),
      .w_early    (w_early),
      .w_valid    (axi_req.w_valid),
      .w_ready    (axi_rsp.w_ready),
      .w_data     (axi_req.w.data),
      .w_strb     (axi_req.w.strb),
      .w_last     (axi_req.w.last),
      .tx_wr_valid(tx_wr_valid),
      .tx_wr_ready(tx_wr_ready),
      .tx_wr_msg  (tx_wr_msg),
      .done_valid (done_valid),
      .done_tag   (done_tag),
      .local_valid(local_b_valid),
      .local_ready(local_b_ready),
      .local_id   (local_b_id),
      .busy       (data_busy),
      .empty      (data_empty)
  );

  agd_axi_sub_wresp #(
      .Cfg(Cfg)
  ) u_wresp (
      .clk        (clk),
      .rst_n      (rst_n),
      .active     (active_q),
      .down       (down_q),
      .flush      (link_flush),
      .aw_tagged  (aw_tagged),
      .aw_id      (AxiIdBits'(axi_req.aw.id)),
      .tag        (write_tag),
      .tag_valid  (write_tag_valid),
      .hold       (write_hold),
      .done_valid (done_valid),
      .done_tag   (done_tag),
      .local_valid(local_b_valid),
      .local_ready(local_b_ready),
      .local_id   (local_b_id),
      .data_busy  (data_busy),
      .rx_b_valid (rx_b_valid),
      .rx_b_hdr   (rx_b_hdr),
      .b_valid    (axi_rsp.b_valid),
      .b_ready    (axi_req.b_ready),
      .b_id       (axi_rsp.b.id),
      .b_resp     (axi_rsp.b.resp),
      .idle       (write_idle),
      .empty      (write_empty)
  );

  // AW AND AR
  // In LINK_DOWN a request takes no tag and no message slot. Otherwise AW and AR share the
  // VC 0 message register and alternate when both are ready in one cycle.
  logic aw_owed_q;
  logic ar_owed_q;
  logic aw_open;
  logic ar_open;
  logic open;
  logic hold;
  logic aw_can;
  logic ar_can;
  logic contest;
  logic aw_turn_q;
  logic aw_ready;
  logic ar_ready;
  logic aw_take;
  logic ar_take;

  assign open = active_q && !link_flush;

  // The port closes when the stack sees quiesce_req. An AW or AR waiting in that cycle is still
  // taken, and so is every AW whose W beats came first, because the drain waits for those beats.
  assign aw_open = !quiesce_q || aw_owed_q || w_early;
  assign ar_open = !quiesce_q || ar_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_owed_q <= 1'b1;
      ar_owed_q <= 1'b1;
    end else if (!quiesce_q) begin
      aw_owed_q <= 1'b1;
      ar_owed_q <= 1'b1;
    end else begin
      if (!axi_req.aw_valid || aw_take) begin
        aw_owed_q <= 1'b0;
      end
      if (!axi_req.ar_valid || ar_take) begin
        ar_owed_q <= 1'b0;
      end
    end
  end

  // After LINK_DOWN or a link reset both kinds wait until both sides have drained.
  assign hold = read_hold || write_hold;

  assign aw_can = open && aw_open && aw_room && (down_q ||
      (enable && !hold && write_tag_valid && tx_req_ready));
  assign ar_can = open && ar_open && (down_q ? read_local_ready :
      (enable && !hold && read_tag_valid && tx_req_ready));
  assign contest = !down_q && axi_req.aw_valid && axi_req.ar_valid && aw_can && ar_can;
  assign aw_ready = aw_can && !(contest && !aw_turn_q);
  assign ar_ready = ar_can && !(contest && aw_turn_q);
  assign aw_take = axi_req.aw_valid && aw_ready;
  assign ar_take = axi_req.ar_valid && ar_ready;

  assign aw_push = aw_take;
  assign aw_tagged = aw_take && !down_q;
  assign ar_tagged = ar_take && !down_q;
  assign ar_local = ar_take && down_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_turn_q <= 1'b0;
    end else if (contest) begin
      aw_turn_q <= !aw_turn_q;
    end
  end

  assign axi_rsp.aw_ready = aw_ready;
  assign axi_rsp.ar_ready = ar_ready;

  // VC 0 MESSAGE
  logic                            req_valid_q;
  logic             [SlotBits-1:0] req_slot_q;
  agd_axi_req_hdr_t                req_hdr;

  always_comb begin
    req_hdr = '0;
    if (aw_tagged) begin
      req_hdr.is_write = 1'b1;
      req_hdr.tag = 6'(write_tag);
      req_hdr.id = 4'(axi_req.aw.id);
      req_hdr.addr = 64'(axi_req.aw.addr);
      req_hdr.len = axi_req.aw.len;
      req_hdr.size = axi_req.aw.size;
      req_hdr.burst = axi_req.aw.burst;
      req_hdr.lock = axi_req.aw.lock;
      req_hdr.cache = axi_req.aw.cache;
      req_hdr.prot = axi_req.aw.prot;
      req_hdr.qos = axi_req.aw.qos;
      req_hdr.region = axi_req.aw.region;
      req_hdr.user = 24'(axi_req.aw.user);
    end else begin
      req_hdr.tag = 6'(read_tag);
      req_hdr.id = 4'(axi_req.ar.id);
      req_hdr.addr = 64'(axi_req.ar.addr);
      req_hdr.len = axi_req.ar.len;
      req_hdr.size = axi_req.ar.size;
      req_hdr.burst = axi_req.ar.burst;
      req_hdr.lock = axi_req.ar.lock;
      req_hdr.cache = axi_req.ar.cache;
      req_hdr.prot = axi_req.ar.prot;
      req_hdr.qos = axi_req.ar.qos;
      req_hdr.region = axi_req.ar.region;
      req_hdr.user = 24'(axi_req.ar.user);
    end
  end

  // A request is taken only while tx_req_ready is high, so the held one leaves in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (link_flush) begin
      req_valid_q <= 1'b0;
    end else if (aw_tagged || ar_tagged) begin
      req_valid_q <= 1'b1;
    end else if (tx_req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_tagged || ar_tagged) begin
      req_slot_q <= SlotBits'(req_hdr);
    end
  end

  // The queue drops a message offered in the cycle of a link reset.
  assign tx_req_valid = req_valid_q && !link_flush;
  always_comb begin
    tx_req_msg = '0;
    tx_req_msg[0] = req_slot_q;
  end

  // QUIESCE
  logic quiesced_q;
  logic idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_q <= 1'b0;
      quiesced_q <= 1'b0;
      idle_q <= 1'b1;
    end else begin
      quiesce_q <= quiesce_req;
      idle_q <= read_idle && write_idle && !aw_take && !ar_take;
      quiesced_q <= quiesce_q && stack_quiesce_ack && !aw_owed_q && !ar_owed_q && read_idle &&
          write_idle && read_empty && write_empty && data_empty && !req_valid_q && !aw_take &&
          !ar_take;
    end
  end

  assign stack_quiesce_req = quiesce_q;
  assign quiesced = quiesced_q;
  assign idle = idle_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_tx_req_stable :
  assert property (tx_req_valid && !tx_req_ready |=> link_flush || (tx_req_valid && $stable(
      tx_req_msg
  )));

  a_tx_req_no_overwrite :
  assert property (aw_tagged || ar_tagged |-> !req_valid_q || tx_req_ready);

  a_b_stable :
  assert property (axi_rsp.b_valid && !axi_req.b_ready |=> axi_rsp.b_valid && $stable(axi_rsp.b));

  a_r_stable :
  assert property (axi_rsp.r_valid && !axi_req.r_ready |=> axi_rsp.r_valid && $stable(axi_rsp.r));

  a_one_vc0_message :
  assert property (!(aw_tagged && ar_tagged));

  a_quiesced_empty :
  assert property (quiesced |-> !tx_req_valid && !tx_wr_valid && idle_q);

  a_closed_on_quiesce :
  assert property (quiesce_q && !aw_owed_q && !ar_owed_q && !w_early |-> !axi_rsp.aw_ready &&
                   !axi_rsp.ar_ready);

  // The first sampled cycle is skipped. A reset net that starts at 0 from random initial state
  // shows no falling edge, so the flops behind the outputs clear only at the first clock edge.
  // verilator lint_off PROCASSINIT
  // A checker flop with a start value, in simulation only; the design never reads it.
  logic sampled_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) sampled_q <= 1'b1;

  // No ready and no valid while in reset or in the first cycle after it
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!sampled_q) !active_q |-> !axi_rsp.aw_ready &&
                   !axi_rsp.w_ready && !axi_rsp.ar_ready && !axi_rsp.b_valid &&
                   !axi_rsp.r_valid && !tx_req_valid && !tx_wr_valid && !rx_rsp_ready);
`endif

endmodule
