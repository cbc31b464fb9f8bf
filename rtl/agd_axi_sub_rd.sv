// Read side of the AXI subordinate: tags, R beats back to the port and SLVERR completion.
module agd_axi_sub_rd
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    parameter int unsigned OutDepth = 8,
    localparam int unsigned Tags = Cfg.AxiTags,
    localparam int unsigned TagBits = $clog2(Tags)
) (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic down,    // registered LINK_DOWN
    input logic flush,

    // AR taken at the port
    input  logic                 ar_tagged,    // sent on the link with the picked tag
    input  logic                 ar_local,     // taken in LINK_DOWN, completed here
    input  logic [AxiIdBits-1:0] ar_id,
    input  logic [          7:0] ar_len,
    output logic [  TagBits-1:0] tag,
    output logic                 tag_valid,
    output logic                 local_ready,
    output logic                 hold,

    // R messages of VC 2
    input  logic     rx_rsp_valid,
    output logic     rx_rsp_ready,
    input  agd_msg_t rx_rsp_msg,

    // R channel
    output logic                   r_valid,
    input  logic                   r_ready,
    output logic [  AxiIdBits-1:0] r_id,
    output logic [AxiDataBits-1:0] r_data,
    output logic [            1:0] r_resp,
    output logic                   r_last,

    output logic idle,
    output logic empty
);

  localparam int unsigned DataSlots = AxiDataBits / SlotBits;
  localparam int unsigned OutBits = $clog2(OutDepth);
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef struct packed {
    logic                   has_tag;
    logic [TagBits-1:0]     tag;
    logic [AxiIdBits-1:0]   id;
    logic [1:0]             resp;
    logic                   last;
    logic [AxiDataBits-1:0] data;
  } beat_t;

  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    logic [7:0]           len;
  } local_t;

  // TAGS
  logic [Tags-1:0] allocated;
  logic [Tags-1:0] free_set;
  logic            all_free;
  logic [Tags-1:0] rsp_done_q;  // last real beat committed or discarded
  logic [Tags-1:0] port_done_q;  // RLAST taken at the port
  logic [Tags-1:0] zombie_q;
  logic            zombie_any_q;
  logic            drain_q;

  agd_axi_sub_tags #(
      .Tags(Tags)
  ) u_tags (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (ar_tagged),
      .pick_tag  (tag),
      .pick_valid(tag_valid),
      .free_set  (free_set),
      .free_all  (flush),
      .allocated (allocated),
      .all_free  (all_free)
  );

  assign free_set = allocated & rsp_done_q & port_done_q;

  logic [7:0] len_q[Tags];

  always_ff @(posedge clk) begin
    if (ar_tagged) begin
      len_q[tag] <= ar_len;
    end
  end

  // ORDER PER ID
  logic                                   list_remove;
  logic [     AxiIdBits-1:0]              list_remove_id;
  logic [(1<<AxiIdBits)-1:0][TagBits-1:0] list_head;
  logic [(1<<AxiIdBits)-1:0]              list_nonempty;
  logic [(1<<AxiIdBits)-1:0][        7:0] sent_q;  // R beats committed of each list head
  logic [       TagBits-1:0]              next_head;
  logic                                   next_valid;

  agd_axi_sub_order #(
      .Tags(Tags),
      .Ids (1 << AxiIdBits)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .append    (ar_tagged),
      .append_id (ar_id),
      .append_tag(tag),
      .remove    (list_remove),
      .remove_id (list_remove_id),
      .next_head (next_head),
      .next_valid(next_valid),
      .head      (list_head),
      .nonempty  (list_nonempty)
  );

  // R MESSAGES IN
  agd_axi_rsp_hdr_t rx_hdr;
  logic [TagBits-1:0] rx_tag;
  logic rx_take;
  logic rx_discard;
  logic rx_commit;
  beat_t rx_beat;
  logic out_room;

  assign rx_hdr = agd_axi_rsp_hdr_t'(rx_rsp_msg[0]);
  assign rx_tag = rx_hdr.tag[TagBits-1:0];

  // The far manager answers each ID in request order, so a live beat belongs to the head of its
  // list and the ID is found among the heads.
  logic [(1<<AxiIdBits)-1:0] rx_match;
  logic                      rx_listed;
  logic [     AxiIdBits-1:0] rx_id;

  always_comb begin
    for (int list = 0; list < (1 << AxiIdBits); list++) begin
      rx_match[list] = list_nonempty[list] && list_head[list] == rx_tag;
    end
  end

  agd_axi_sub_first #(
      .Width(1 << AxiIdBits)
  ) u_rx_id (
      .bits (rx_match),
      .found(rx_listed),
      .index(rx_id)
  );

  // Every beat is discarded while draining, because no tag then has a live response.
  assign rx_rsp_ready = active && !flush && (down || drain_q || out_room);
  assign rx_take = rx_rsp_valid && rx_rsp_ready;
  assign rx_discard = down || drain_q || zombie_q[rx_tag] || !allocated[rx_tag];
  assign rx_commit = rx_take && !rx_discard;

  always_comb begin
    rx_beat = '0;
    rx_beat.has_tag = 1'b1;
    rx_beat.tag = rx_tag;
    rx_beat.id = rx_id;
    rx_beat.resp = rx_hdr.resp;
    rx_beat.last = rx_hdr.last;
    for (int slot = 0; slot < int'(DataSlots); slot++) begin
      rx_beat.data[SlotBits*slot+:SlotBits] = rx_rsp_msg[1+slot];
    end
  end

  // SLVERR COMPLETION
  logic                   gen_load_q;
  logic                   gen_active_q;
  logic                   gen_tagged_q;
  logic   [  TagBits-1:0] gen_tag_q;
  logic   [AxiIdBits-1:0] gen_id_q;
  logic   [          7:0] gen_left_q;
  logic                   gen_push;
  logic                   gen_start;
  logic   [AxiIdBits-1:0] first_id;
  logic   [  TagBits-1:0] first_tag;
  beat_t                  gen_beat;
  logic                   local_valid;
  logic                   local_pop;
  local_t                 local_head;
  logic                   local_empty;
  logic   [          2:0] local_count;

  logic                   any_listed;

  agd_axi_sub_first #(
      .Width(1 << AxiIdBits)
  ) u_first (
      .bits (list_nonempty),
      .found(any_listed),
      .index(first_id)
  );

  assign first_tag = list_head[first_id];

  // Lists first, so transactions of one ID finish in request order
  assign gen_start = drain_q && !gen_load_q && !gen_active_q && (any_listed || local_valid);
  assign local_pop = gen_start && !any_listed;
  assign gen_push  = gen_active_q && out_room;

  agd_fifo #(
      .Width($bits(local_t)),
      .Depth(4)
  ) u_local (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ar_local),
      .push_ready(local_ready),
      .push_data (local_t'{id: ar_id, len: ar_len}),
      .pop_valid (local_valid),
      .pop_ready (local_pop),
      .pop_data  (local_head),
      .count     (local_count)
  );

  assign local_empty = !local_valid;

  logic unused_rx;
  assign unused_rx = ^{rx_hdr.reserved, rx_hdr.is_b, local_count, next_head, next_valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_load_q <= 1'b0;
      gen_active_q <= 1'b0;
      gen_tagged_q <= 1'b0;
      gen_tag_q <= '0;
      gen_id_q <= '0;
      gen_left_q <= '0;
    end else begin
      // The beat count of a listed tag is read in a second cycle to keep the pick path short.
      if (gen_start) begin
        gen_load_q <= 1'b1;
        gen_tagged_q <= any_listed;
        gen_tag_q <= first_tag;
        gen_id_q <= any_listed ? first_id : local_head.id;
        gen_left_q <= local_head.len;
      end else if (gen_load_q) begin
        gen_load_q   <= 1'b0;
        gen_active_q <= 1'b1;
        if (gen_tagged_q) begin
          gen_left_q <= len_q[gen_tag_q] - sent_q[gen_id_q];
        end
      end else if (gen_push) begin
        if (gen_left_q == '0) begin
          gen_active_q <= 1'b0;
        end
        gen_left_q <= gen_left_q - 1'b1;
      end
    end
  end

  always_comb begin
    gen_beat = '0;
    gen_beat.has_tag = gen_tagged_q;
    gen_beat.tag = gen_tag_q;
    gen_beat.id = gen_id_q;
    gen_beat.resp = RespSlvErr;
    gen_beat.last = gen_left_q == '0;
  end

  // List heads leave when their last beat is committed to the R channel.
  always_comb begin
    list_remove = 1'b0;
    list_remove_id = rx_beat.id;
    if (rx_commit && rx_hdr.last) begin
      list_remove = 1'b1;
    end
    if (gen_push && gen_tagged_q && gen_beat.last) begin
      list_remove = 1'b1;
      list_remove_id = gen_id_q;
    end
  end

  // BEAT COUNTS
  // The far manager keeps the order of each ID, so beats arrive only for the head of a list and
  // one count per ID is enough. It returns to 0 when the head completes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      if (rx_commit) begin
        sent_q[rx_beat.id] <= rx_hdr.last ? '0 : sent_q[rx_beat.id] + 1'b1;
      end
      if (gen_push && gen_tagged_q && gen_beat.last) begin
        sent_q[gen_id_q] <= '0;
      end
    end
  end

  // R OUTPUT QUEUE
  // The RAM output is the R channel register. The next beat is read when the presented one is
  // taken, and a read waits one cycle after the write of its entry.
  logic  [OutBits:0] out_write_q;
  logic  [OutBits:0] out_read_q;
  logic              out_valid_q;
  logic              out_push;
  logic              out_fetch;
  logic              out_stored;
  beat_t             out_in;
  beat_t             out_beat;

  assign out_in = gen_active_q ? gen_beat : rx_beat;
  assign out_push = gen_push || rx_commit;
  assign out_stored = out_write_q != out_read_q;
  assign out_room = (out_write_q - out_read_q) != (OutBits + 1)'(OutDepth);
  assign out_fetch = out_stored && (!out_valid_q || r_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_write_q <= '0;
      out_read_q  <= '0;
      out_valid_q <= 1'b0;
    end else begin
      out_write_q <= out_write_q + (OutBits + 1)'(out_push);
      out_read_q  <= out_read_q + (OutBits + 1)'(out_fetch);
      out_valid_q <= out_fetch || (out_valid_q && !r_ready);
    end
  end

  agd_ram_1r1w #(
      .Width($bits(beat_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (out_fetch),
      .read_addr (out_read_q[OutBits-1:0]),
      .read_data (out_beat),
      .write_en  (out_push),
      .write_addr(out_write_q[OutBits-1:0]),
      .write_data(out_in)
  );

  assign r_valid = out_valid_q;
  assign r_id    = out_beat.id;
  assign r_data  = out_beat.data;
  assign r_resp  = out_beat.resp;
  assign r_last  = out_beat.last;

  // TAG STATE
  logic [Tags-1:0] alloc_mask;
  logic [Tags-1:0] rsp_done_set;
  logic [Tags-1:0] port_done_set;
  logic [Tags-1:0] zombie_next;

  always_comb begin
    alloc_mask = '0;
    rsp_done_set = '0;
    port_done_set = '0;
    if (ar_tagged) begin
      alloc_mask[tag] = 1'b1;
    end
    if (rx_take && rx_hdr.last) begin
      rsp_done_set[rx_tag] = 1'b1;
    end
    if (r_valid && r_ready && out_beat.last && out_beat.has_tag) begin
      port_done_set[out_beat.tag] = 1'b1;
    end
  end

  assign zombie_next = flush ? '0 : (zombie_q | (down ? allocated & ~rsp_done_q : '0)) & ~free_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_done_q <= '0;
      port_done_q <= '0;
      zombie_q <= '0;
      zombie_any_q <= 1'b0;
      drain_q <= 1'b0;
    end else begin
      rsp_done_q <= (rsp_done_q | rsp_done_set) & ~alloc_mask;
      port_done_q <= (port_done_q | port_done_set) & ~alloc_mask;
      zombie_q <= zombie_next;
      zombie_any_q <= |zombie_next;
      if (down || flush) begin
        drain_q <= 1'b1;
      end else if (!any_listed && local_empty && !gen_active_q && !zombie_any_q && empty) begin
        drain_q <= 1'b0;
      end
    end
  end

  assign empty = !r_valid && !out_stored && !gen_load_q && !gen_active_q;
  assign hold  = drain_q;
  assign idle  = all_free && !drain_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  initial begin
    assert (2 ** OutBits == OutDepth && OutDepth >= 2)
    else $fatal(1, "the R output queue needs a power-of-two depth");
  end

  a_r_stable :
  assert property (r_valid && !r_ready |=> r_valid && $stable(out_beat));

  a_out_no_overflow :
  assert property (out_push |-> out_room);

  a_beat_count :
  assert property (rx_commit |-> sent_q[rx_beat.id] <= len_q[rx_tag] &&
                   rx_hdr.last == (sent_q[rx_beat.id] == len_q[rx_tag]));

  a_beat_of_a_head :
  assert property (rx_commit |-> rx_listed && $onehot(rx_match));

  a_no_b_here :
  assert property (rx_rsp_valid |-> !rx_hdr.is_b);

  a_one_source :
  assert property (!(gen_active_q && rx_commit));

  a_generator_in_drain :
  assert property (gen_load_q || gen_active_q |-> drain_q);

  a_generator_count :
  assert property (gen_load_q && gen_tagged_q |-> sent_q[gen_id_q] <= len_q[gen_tag_q]);

  for (genvar list = 0; list < (1 << AxiIdBits); list++) begin : g_sent_assert
    a_no_count_without_list :
    assert property (!list_nonempty[list] |-> sent_q[list] == '0);
  end

  a_tagged_only_outside_drain :
  assert property (ar_tagged |-> !drain_q && !down && !ar_local);
`endif

endmodule
