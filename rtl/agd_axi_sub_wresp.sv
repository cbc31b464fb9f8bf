// Write response side of the AXI subordinate: tags, B store and SLVERR completion.
module agd_axi_sub_wresp
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    localparam int unsigned Tags = Cfg.AxiTags,
    localparam int unsigned TagBits = $clog2(Tags)
) (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic down,    // registered LINK_DOWN
    input logic flush,

    // AW taken with a tag
    input  logic                 aw_tagged,
    input  logic [AxiIdBits-1:0] aw_id,
    output logic [  TagBits-1:0] tag,
    output logic                 tag_valid,
    output logic                 hold,

    // From the write data side
    input  logic                 done_valid,
    input  logic [  TagBits-1:0] done_tag,
    input  logic                 local_valid,
    output logic                 local_ready,
    input  logic [AxiIdBits-1:0] local_id,
    input  logic                 data_busy,

    // B headers of VC 2
    input logic                rx_b_valid,
    input logic [SlotBits-1:0] rx_b_hdr,

    // B channel
    output logic                 b_valid,
    input  logic                 b_ready,
    output logic [AxiIdBits-1:0] b_id,
    output logic [          1:0] b_resp,

    output logic idle,
    output logic empty
);

  localparam int unsigned StoreDepth = Cfg.BRespDepth;
  localparam int unsigned StoreBits = $clog2(StoreDepth);
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef struct packed {
    logic [TagBits-1:0] tag;
    logic [1:0]         resp;
  } stored_t;

  typedef struct packed {
    logic                 has_tag;
    logic [TagBits-1:0]   tag;
    logic [AxiIdBits-1:0] id;
    logic [1:0]           resp;
  } bresp_t;

  // TAGS
  logic [Tags-1:0] allocated;
  logic [Tags-1:0] free_set;
  logic            all_free;
  logic [Tags-1:0] rsp_done_q;  // real B stored or discarded
  logic [Tags-1:0] w_done_q;  // every W beat taken at the port
  logic [Tags-1:0] port_done_q;  // B taken at the port
  logic [Tags-1:0] zombie_q;
  logic            zombie_any_q;
  logic            drain_q;

  agd_axi_sub_tags #(
      .Tags(Tags)
  ) u_tags (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (aw_tagged),
      .pick_tag  (tag),
      .pick_valid(tag_valid),
      .free_set  (free_set),
      .free_all  (flush),
      .allocated (allocated),
      .all_free  (all_free)
  );

  assign free_set = allocated & rsp_done_q & port_done_q;

  // ORDER PER ID
  logic                                   list_remove;
  logic [     AxiIdBits-1:0]              list_remove_id;
  logic                                   remove_q;
  logic [     AxiIdBits-1:0]              remove_id_q;
  logic [(1<<AxiIdBits)-1:0][TagBits-1:0] list_head;
  logic [(1<<AxiIdBits)-1:0]              list_nonempty;
  logic [       TagBits-1:0]              next_head;
  logic                                   next_valid;

  agd_axi_sub_order #(
      .Tags(Tags),
      .Ids (1 << AxiIdBits)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .append    (aw_tagged),
      .append_id (aw_id),
      .append_tag(tag),
      .remove    (remove_q),
      .remove_id (remove_id_q),
      .next_head (next_head),
      .next_valid(next_valid),
      .head      (list_head),
      .nonempty  (list_nonempty)
  );

  // B STORE
  agd_axi_rsp_hdr_t rx_hdr;
  logic [TagBits-1:0] rx_tag;
  logic rx_discard;
  logic store_push;
  logic store_pop;
  stored_t store_q[StoreDepth];
  logic [StoreBits:0] store_write_q;
  logic [StoreBits:0] store_read_q;
  logic store_has;
  stored_t store_head;

  assign rx_hdr = agd_axi_rsp_hdr_t'(rx_b_hdr);
  assign rx_tag = rx_hdr.tag[TagBits-1:0];
  assign rx_discard = flush || down || drain_q || zombie_q[rx_tag] || !allocated[rx_tag];
  assign store_push = active && rx_b_valid && !rx_discard;
  assign store_has = store_write_q != store_read_q;
  assign store_head = store_q[store_read_q[StoreBits-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_write_q <= '0;
      store_read_q  <= '0;
    end else if (flush) begin
      store_write_q <= '0;
      store_read_q  <= '0;
    end else begin
      store_write_q <= store_write_q + (StoreBits + 1)'(store_push);
      store_read_q  <= store_read_q + (StoreBits + 1)'(store_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (store_push) begin
      store_q[store_write_q[StoreBits-1:0]] <= stored_t'{tag: rx_tag, resp: rx_hdr.resp};
    end
  end

  // SLVERR COMPLETION
  // A list head completes once its W beats are in. Its real B may not wait in the store then,
  // because the store goes first and takes nothing new while draining. The lists are looked at
  // one per cycle in turn, so a head waits at most 16 cycles once its W beats are in.
  logic [AxiIdBits-1:0] scan_q;
  logic                 scan_ready;
  logic                 local_has;
  logic [AxiIdBits-1:0] local_head;
  logic                 local_pop;
  logic [          2:0] local_count;

  assign scan_ready = list_nonempty[scan_q] && w_done_q[list_head[scan_q]] &&
      !(remove_q && remove_id_q == scan_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= '0;
    end else if (drain_q) begin
      scan_q <= scan_q + 1'b1;
    end
  end

  agd_fifo #(
      .Width(AxiIdBits),
      .Depth(4)
  ) u_local (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(local_valid),
      .push_ready(local_ready),
      .push_data (local_id),
      .pop_valid (local_has),
      .pop_ready (local_pop),
      .pop_data  (local_head),
      .count     (local_count)
  );

  // A stored B belongs to the head of its list, which is the next head when the list loses
  // its head in this cycle.
  logic [(1<<AxiIdBits)-1:0] store_match;
  logic                      store_listed;
  logic [     AxiIdBits-1:0] store_id;

  always_comb begin
    for (int id = 0; id < (1 << AxiIdBits); id++) begin
      if (remove_q && remove_id_q == AxiIdBits'(id)) begin
        store_match[id] = next_valid && next_head == store_head.tag;
      end else begin
        store_match[id] = list_nonempty[id] && list_head[id] == store_head.tag;
      end
    end
  end

  agd_axi_sub_first #(
      .Width(1 << AxiIdBits)
  ) u_store_id (
      .bits (store_match),
      .found(store_listed),
      .index(store_id)
  );

  logic unused_rx;
  assign unused_rx = ^{rx_hdr.reserved, rx_hdr.last, rx_hdr.is_b, local_count};

  // B CHANNEL
  // The store goes first, then list heads, then bursts taken in LINK_DOWN, which are younger
  // than every listed one.
  logic   b_valid_q;
  bresp_t b_q;
  logic   load_ok;
  logic   gen_load;
  bresp_t b_next;

  assign load_ok   = active && (!b_valid_q || b_ready);
  assign store_pop = load_ok && !flush && store_has;
  assign gen_load  = load_ok && !store_has && drain_q && scan_ready;
  assign local_pop = load_ok && !store_has && drain_q && !(|list_nonempty) && local_has;

  always_comb begin
    b_next = '0;
    list_remove = 1'b0;
    list_remove_id = scan_q;
    if (store_pop) begin
      b_next.has_tag = 1'b1;
      b_next.tag = store_head.tag;
      b_next.id = store_id;
      b_next.resp = store_head.resp;
      list_remove = 1'b1;
      list_remove_id = b_next.id;
    end else if (gen_load) begin
      b_next.has_tag = 1'b1;
      b_next.tag = list_head[scan_q];
      b_next.id = scan_q;
      b_next.resp = RespSlvErr;
      list_remove = 1'b1;
    end else begin
      b_next.id   = local_head;
      b_next.resp = RespSlvErr;
    end
  end

  // A head leaves its list one cycle after its B is loaded, to keep the pick path short.
  // Its ID is not picked again in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remove_q <= 1'b0;
      remove_id_q <= '0;
    end else begin
      remove_q <= list_remove;
      remove_id_q <= list_remove_id;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (load_ok) begin
      b_valid_q <= store_pop || gen_load || local_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (store_pop || gen_load || local_pop) begin
      b_q <= b_next;
    end
  end

  assign b_valid = b_valid_q;
  assign b_id = b_q.id;
  assign b_resp = b_q.resp;

  // TAG STATE
  logic [Tags-1:0] alloc_mask;
  logic [Tags-1:0] rsp_done_set;
  logic [Tags-1:0] w_done_set;
  logic [Tags-1:0] port_done_set;
  logic [Tags-1:0] zombie_next;

  always_comb begin
    alloc_mask = '0;
    rsp_done_set = '0;
    w_done_set = '0;
    port_done_set = '0;
    if (aw_tagged) begin
      alloc_mask[tag] = 1'b1;
    end
    if (active && rx_b_valid) begin
      rsp_done_set[rx_tag] = 1'b1;
    end
    if (done_valid) begin
      w_done_set[done_tag] = 1'b1;
    end
    if (b_valid_q && b_ready && b_q.has_tag) begin
      port_done_set[b_q.tag] = 1'b1;
    end
  end

  assign zombie_next = flush ? '0 : (zombie_q | (down ? allocated & ~rsp_done_q : '0)) & ~free_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_done_q <= '0;
      w_done_q <= '0;
      port_done_q <= '0;
      zombie_q <= '0;
      zombie_any_q <= 1'b0;
      drain_q <= 1'b0;
    end else begin
      rsp_done_q <= (rsp_done_q | rsp_done_set) & ~alloc_mask;
      w_done_q <= (w_done_q | w_done_set) & ~alloc_mask;
      port_done_q <= (port_done_q | port_done_set) & ~alloc_mask;
      zombie_q <= zombie_next;
      zombie_any_q <= |zombie_next;
      if (down || flush) begin
        drain_q <= 1'b1;
      end else if (!(|list_nonempty) && !local_has && !store_has && !b_valid_q &&
                   !zombie_any_q && !data_busy) begin
        drain_q <= 1'b0;
      end
    end
  end

  assign hold  = drain_q;
  assign idle  = all_free && !drain_q;
  assign empty = !b_valid_q && !store_has && !local_has;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  initial begin
    assert (StoreDepth >= Tags && 2 ** StoreBits == StoreDepth)
    else $fatal(1, "the B store needs a power-of-two depth of at least the write tags");
  end

  a_b_stable :
  assert property (b_valid && !b_ready |=> b_valid && $stable(b_q));

  a_store_no_overflow :
  assert property (store_push |-> (store_write_q - store_read_q) < (StoreBits + 1)'(StoreDepth));

  a_one_b_per_tag :
  assert property (store_push |-> !rsp_done_q[rx_tag]);

  a_store_closed_in_drain :
  assert property (drain_q |-> !store_push);

  a_store_head_in_order :
  assert property (store_pop |-> store_listed && $onehot(store_match));

  a_w_done_once :
  assert property (done_valid |-> !w_done_q[done_tag]);

  a_b_after_w :
  assert property (b_valid_q && b_ready && b_q.has_tag && !drain_q |-> w_done_q[b_q.tag]);

  a_is_b :
  assert property (rx_b_valid |-> rx_hdr.is_b);
`endif

endmodule
