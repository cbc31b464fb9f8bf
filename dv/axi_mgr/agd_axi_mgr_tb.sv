// Self-checking testbench of the remote AXI manager with a memory subordinate and a VC 2 sink.
module agd_axi_mgr_tb;
  import agd_pkg::*;

  localparam int unsigned Tags = 64;
  localparam int unsigned Ids = 16;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned CreditMax = 16;
  localparam int unsigned FarBuffer = 48;  // VC 2 receive buffer of the far end, messages
  localparam int unsigned DataWords = AxiDataBits / 32;
  localparam int unsigned TimeoutCycles = 400000;

  // DUT
  logic clk;
  logic rst_n;
  logic link_flush;
  agd_axi_req_t axi_req;
  agd_axi_rsp_t axi_rsp;
  logic rx_req_valid;
  logic rx_req_ready;
  agd_msg_t rx_req_msg;
  logic rx_wr_valid;
  logic rx_wr_ready;
  agd_msg_t rx_wr_msg;
  logic tx_rsp_valid;
  logic tx_rsp_ready;
  agd_msg_t tx_rsp_msg;
  logic [4:0] rsp_credit_avail;
  logic [3:0] rsp_credit_take;
  logic idle;
  logic drained;

  agd_axi_mgr u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_flush      (link_flush),
      .axi_req         (axi_req),
      .axi_rsp         (axi_rsp),
      .rx_req_valid    (rx_req_valid),
      .rx_req_ready    (rx_req_ready),
      .rx_req_msg      (rx_req_msg),
      .rx_wr_valid     (rx_wr_valid),
      .rx_wr_ready     (rx_wr_ready),
      .rx_wr_msg       (rx_wr_msg),
      .tx_rsp_valid    (tx_rsp_valid),
      .tx_rsp_ready    (tx_rsp_ready),
      .tx_rsp_msg      (tx_rsp_msg),
      .rsp_credit_avail(rsp_credit_avail),
      .rsp_credit_take (rsp_credit_take),
      .idle            (idle),
      .drained         (drained)
  );

  // RANDOM NUMBERS
  longint unsigned rng;

  function automatic int unsigned rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[47:16];
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand32() % 100) < percent;
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
  endfunction

  function automatic logic [31:0] mix32(logic [31:0] value);
    logic [31:0] x;
    x = value ^ (value >> 16);
    x = x * 32'h7FEB_352D;
    x = x ^ (x >> 15);
    x = x * 32'h846C_A68B;
    return x ^ (x >> 16);
  endfunction

  // TRANSACTIONS
  class txn_c;
    bit is_write;
    logic [5:0] tag;
    logic [3:0] id;
    logic [63:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [3:0] region;
    logic [23:0] user;
    logic [AxiDataBits-1:0] wdata[];
    logic [AxiDataBits/8-1:0] wstrb[];
    bit old;  // issued before a link reset
    bit dropped;  // never to reach the fabric
    bit addr_done;  // AW or AR taken by the fabric
    int unsigned w_done;  // W beats taken by the fabric
    int unsigned w_real;  // W beats that carry real data
    int unsigned r_sent;  // R beats taken by the manager
    bit fabric_done;  // RLAST or B taken by the manager
    int unsigned ready_cycle;
    int unsigned delivered;  // R beats or B started at the packer
  endclass

  // Read data and response codes follow from the request, so the fabric and the check agree.
  function automatic logic [AxiDataBits-1:0] read_data(txn_c txn, int unsigned beat);
    logic [AxiDataBits-1:0] data;
    for (int word = 0; word < int'(DataWords); word++) begin
      data[32*word+:32] =
          mix32(txn.addr[31:0] ^ mix32(txn.addr[63:32] ^ 32'(beat) ^ (32'(word) << 16)));
    end
    return data;
  endfunction

  function automatic logic [1:0] read_resp(txn_c txn, int unsigned beat);
    return 2'(mix32(txn.addr[31:0] ^ 32'(beat) ^ 32'h0BAD_F00D) >> 7);
  endfunction

  function automatic logic [1:0] write_resp(txn_c txn);
    return 2'(mix32(txn.addr[31:0] ^ 32'h5151_0B0B) >> 9);
  endfunction

  // MESSAGE FORMATS
  function automatic agd_msg_t req_message(txn_c txn);
    agd_msg_t msg;
    logic [127:0] header;
    msg = '0;
    header = '0;
    header[0] = txn.is_write;
    header[6:1] = txn.tag;
    header[10:7] = txn.id;
    header[74:11] = txn.addr;
    header[82:75] = txn.len;
    header[85:83] = txn.size;
    header[87:86] = txn.burst;
    header[88] = txn.lock;
    header[92:89] = txn.cache;
    header[95:93] = txn.prot;
    header[99:96] = txn.qos;
    header[103:100] = txn.region;
    header[127:104] = txn.user;
    msg[0] = header;
    return msg;
  endfunction

  function automatic agd_msg_t wr_message(txn_c txn, int unsigned beat);
    agd_msg_t msg;
    logic [127:0] header;
    header = '0;
    header[5:0] = txn.tag;
    header[6] = beat == int'(txn.len);
    header[70:7] = txn.wstrb[beat];
    msg[0] = header;
    for (int slot = 0; slot < 4; slot++) begin
      msg[1+slot] = txn.wdata[beat][128*slot+:128];
    end
    return msg;
  endfunction

  // TEST SETTINGS
  string test_name;
  int unsigned seed;
  int unsigned errors;
  int unsigned cycle;
  bit running;

  int unsigned target_txns;
  int unsigned max_len;
  int unsigned id_span;
  int unsigned write_percent;
  int unsigned req_rate;
  int unsigned wr_rate;
  int unsigned fabric_ready_rate;
  int unsigned fabric_delay;
  int unsigned gap_rate;
  int unsigned sink_rate;
  int unsigned return_rate;
  bit credit_stall;
  bit generate_on;

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // BENCH STATE
  txn_c req_q[$];  // VC 0 receive buffer
  txn_c wr_q[$];  // VC 1 receive buffer, one entry per beat
  int unsigned wr_beat_q[$];
  txn_c exp_aw[$];  // taken by the manager, AW not presented yet
  txn_c exp_ar[$];
  txn_c cur_aw;
  txn_c cur_ar;
  txn_c open_bursts[$];  // AW presented, WLAST not taken
  txn_c read_pend[Ids][$];  // AR taken, per ID in order
  txn_c write_pend[Ids][$];  // AW taken, per ID in order
  txn_c live_read[Tags];
  txn_c live_write[Tags];
  bit read_tag_busy[Tags];
  bit write_tag_busy[Tags];
  agd_msg_t sink_q[$];  // packer queue of VC 2
  txn_c r_txn;
  txn_c b_txn;

  int unsigned generated;
  int unsigned completed;
  int unsigned old_out;
  int unsigned credit_gap;
  int unsigned credit_out;  // started R messages the far end has not freed yet
  int unsigned r_delivered;
  int unsigned b_delivered;
  int unsigned w_beats;
  int unsigned r_blocked_cycles;
  int unsigned b_during_stall;
  int unsigned r_during_stall;
  int unsigned flush_count;
  int unsigned closing_beats;
  int unsigned reset_credit_cycles;
  bit flush_now;

  function automatic void clear_fabric();
    req_q.delete();
    wr_q.delete();
    wr_beat_q.delete();
    exp_aw.delete();
    exp_ar.delete();
    cur_aw = null;
    cur_ar = null;
    open_bursts.delete();
    for (int id = 0; id < int'(Ids); id++) begin
      read_pend[id].delete();
      write_pend[id].delete();
    end
    for (int tag = 0; tag < int'(Tags); tag++) begin
      live_read[tag] = null;
      live_write[tag] = null;
      read_tag_busy[tag] = 1'b0;
      write_tag_busy[tag] = 1'b0;
    end
    sink_q.delete();
    r_txn = null;
    b_txn = null;
    old_out = 0;
    credit_gap = 0;
    credit_out = 0;
  endfunction

  // GENERATOR
  function automatic int free_tag(bit is_write);
    int start;
    start = int'(below(Tags));
    for (int step = 0; step < int'(Tags); step++) begin
      int tag;
      tag = (start + step) % int'(Tags);
      if (is_write ? !write_tag_busy[tag] : !read_tag_busy[tag]) return tag;
    end
    return -1;
  endfunction

  function automatic void generate_txn();
    txn_c txn;
    int   tag;
    txn = new();
    txn.is_write = chance(write_percent);
    tag = free_tag(txn.is_write);
    if (tag < 0) return;
    txn.tag = 6'(tag);
    txn.id = 4'(below(id_span));
    txn.addr = {rand32(), rand32()};
    txn.len = 8'(chance(3) ? below(256) : below(max_len + 1));
    txn.size = 3'(below(7));
    txn.burst = 2'(below(3));
    txn.lock = chance(10);
    txn.cache = 4'(rand32());
    txn.prot = 3'(rand32());
    txn.qos = 4'(rand32());
    txn.region = 4'(rand32());
    txn.user = 24'(rand32());
    if (txn.is_write) begin
      txn.wdata = new[int'(txn.len) + 1];
      txn.wstrb = new[int'(txn.len) + 1];
      for (int beat = 0; beat <= int'(txn.len); beat++) begin
        for (int word = 0; word < int'(DataWords); word++) begin
          txn.wdata[beat][32*word+:32] = rand32();
        end
        txn.wstrb[beat] = {rand32(), rand32()};
      end
      txn.w_real = int'(txn.len) + 1;
      write_tag_busy[tag] = 1'b1;
      live_write[tag] = txn;
      req_q.push_back(txn);
      for (int beat = 0; beat <= int'(txn.len); beat++) begin
        wr_q.push_back(txn);
        wr_beat_q.push_back(beat);
      end
    end else begin
      read_tag_busy[tag] = 1'b1;
      live_read[tag] = txn;
      req_q.push_back(txn);
    end
    generated++;
  endfunction

  // FABRIC CHECKS
  function automatic void check_ax(txn_c txn, agd_axi_ax_t ax, string channel);
    if (ax.id !== txn.id || ax.addr !== txn.addr || ax.len !== txn.len || ax.size !== txn.size ||
        ax.burst !== txn.burst || ax.lock !== txn.lock || ax.cache !== txn.cache ||
        ax.prot !== txn.prot || ax.qos !== txn.qos || ax.region !== txn.region ||
        ax.user !== txn.user) begin
      error($sformatf(
            "%s fields differ from the request of tag %0d (id %0d addr %h)",
            channel,
            txn.tag,
            txn.id,
            txn.addr
            ));
    end
  endfunction

  function automatic void finish_fabric(txn_c txn);
    txn.fabric_done = 1'b1;
    if (txn.old) begin
      if (old_out == 0) error("old transaction count underflow");
      else old_out--;
    end
  endfunction

  // SINK CHECKS
  function automatic void deliver(agd_msg_t msg);
    logic [127:0] header;
    logic [5:0] tag;
    txn_c txn;
    header = msg[0];
    tag = header[6:1];
    if (header[0]) begin
      txn = live_write[tag];
      if (txn == null || !txn.fabric_done) begin
        error($sformatf("B with tag %0d has no completed write", tag));
        return;
      end
      if (header[8:7] !== write_resp(txn) || header[127:9] != '0) begin
        error($sformatf("B of tag %0d: header %h, resp %0d expected", tag, header, write_resp(txn)
              ));
      end
      live_write[tag] = null;
      write_tag_busy[tag] = 1'b0;
      completed++;
      b_delivered++;
      if (credit_stall) b_during_stall++;
    end else begin
      int unsigned beat;
      txn = live_read[tag];
      if (txn == null || txn.delivered >= txn.r_sent) begin
        error($sformatf("R with tag %0d has no beat taken from the fabric", tag));
        return;
      end
      beat = txn.delivered;
      if (header[8:7] !== read_resp(
              txn, beat
          ) || header[9] !== (beat == int'(txn.len)) || header[127:10] != '0) begin
        error($sformatf("R of tag %0d beat %0d: header %h", tag, beat, header));
      end
      if (msg[4:1] !== read_data(txn, beat)) begin
        error($sformatf("R of tag %0d beat %0d: data differs", tag, beat));
      end
      txn.delivered++;
      r_delivered++;
      if (credit_stall) r_during_stall++;
      if (beat == int'(txn.len)) begin
        live_read[tag] = null;
        read_tag_busy[tag] = 1'b0;
        completed++;
      end
    end
  endfunction

  // LINK RESET
  // Called with the sampled values of the link reset cycle, after its handshakes.
  function automatic void apply_flush(bit aw_held, bit ar_held, bit w_held);
    flush_count++;
    req_q.delete();
    wr_q.delete();
    wr_beat_q.delete();
    foreach (exp_aw[index]) exp_aw[index].dropped = 1'b1;
    foreach (exp_ar[index]) exp_ar[index].dropped = 1'b1;
    exp_aw.delete();
    exp_ar.delete();
    if (cur_aw != null && !aw_held) error("AW record without a held AW");
    if (cur_ar != null && !ar_held) error("AR record without a held AR");

    // Everything presented or taken at the fabric is now old
    for (int tag = 0; tag < int'(Tags); tag++) begin
      txn_c txn;
      txn = live_read[tag];
      if (txn != null && !txn.dropped && (txn.addr_done || txn == cur_ar) && !txn.fabric_done) begin
        txn.old = 1'b1;
        old_out++;
      end
      if (txn != null) completed++;
      txn = live_write[tag];
      if (txn != null && !txn.dropped && (txn.addr_done || txn == cur_aw || open_has(
              txn
          )) && !txn.fabric_done) begin
        txn.old = 1'b1;
        old_out++;
      end
      if (txn != null) completed++;
      live_read[tag] = null;
      live_write[tag] = null;
      read_tag_busy[tag] = 1'b0;
      write_tag_busy[tag] = 1'b0;
    end

    // The beat shown in the reset cycle completes as it is, the rest carry no strobes
    foreach (open_bursts[index]) begin
      int unsigned real_beats;
      real_beats = open_bursts[index].w_done + ((index == 0 && w_held) ? 1 : 0);
      if (real_beats < open_bursts[index].w_real) open_bursts[index].w_real = real_beats;
    end

    sink_q.delete();
    credit_gap = 0;
    credit_out = 0;
    reset_credit_cycles = 8 + below(24);
  endfunction

  function automatic bit open_has(txn_c txn);
    foreach (open_bursts[index]) if (open_bursts[index] == txn) return 1'b1;
    return 1'b0;
  endfunction

  // CYCLE MODEL
  bit prev_flush;
  agd_axi_r_t r_drive;
  agd_axi_b_t b_drive;

  always @(posedge clk) begin
    if (running && rst_n) begin
      bit req_fire;
      bit wr_fire;
      bit aw_fire;
      bit ar_fire;
      bit w_fire;
      bit r_fire;
      bit b_fire;
      bit rsp_fire;
      int unsigned take;
      int unsigned sink_r;
      cycle++;

      req_fire = rx_req_valid && rx_req_ready;
      wr_fire  = rx_wr_valid && rx_wr_ready;
      aw_fire  = axi_req.aw_valid && axi_rsp.aw_ready;
      ar_fire  = axi_req.ar_valid && axi_rsp.ar_ready;
      w_fire   = axi_req.w_valid && axi_rsp.w_ready;
      r_fire   = axi_rsp.r_valid && axi_req.r_ready;
      b_fire   = axi_rsp.b_valid && axi_req.b_ready;
      rsp_fire = tx_rsp_valid && tx_rsp_ready;

      // Drained means that no old transaction is left at the fabric
      if (drained && old_out != 0) error("drained is high with old transactions outstanding");

      // VC 0 AND VC 1 RECEIVE BUFFERS
      if (req_fire) begin
        txn_c txn;
        txn = req_q.pop_front();
        if (old_out != 0) error("request taken before the old transactions returned");
        if (txn.is_write) exp_aw.push_back(txn);
        else exp_ar.push_back(txn);
      end
      if (wr_fire) begin
        void'(wr_q.pop_front());
        void'(wr_beat_q.pop_front());
        if (old_out != 0) error("write data taken before the old transactions returned");
      end

      // AW, AR AND W AT THE FABRIC
      if (axi_req.aw_valid) begin
        if (cur_aw == null) begin
          if (exp_aw.size() == 0) begin
            error("AW without a request");
          end else begin
            cur_aw = exp_aw.pop_front();
            open_bursts.push_back(cur_aw);
          end
        end
        if (cur_aw != null) check_ax(cur_aw, axi_req.aw, "AW");
        if (aw_fire && cur_aw != null) begin
          cur_aw.addr_done = 1'b1;
          write_pend[cur_aw.id].push_back(cur_aw);
          cur_aw = null;
        end
      end
      if (axi_req.ar_valid) begin
        if (cur_ar == null) begin
          if (exp_ar.size() == 0) error("AR without a request");
          else cur_ar = exp_ar.pop_front();
        end
        if (cur_ar != null) check_ax(cur_ar, axi_req.ar, "AR");
        if (ar_fire && cur_ar != null) begin
          cur_ar.addr_done   = 1'b1;
          cur_ar.ready_cycle = cycle + below(fabric_delay + 1);
          read_pend[cur_ar.id].push_back(cur_ar);
          cur_ar = null;
        end
      end
      if (axi_req.w_valid && open_bursts.size() == 0) error("W beat before its AW");
      if (w_fire && open_bursts.size() != 0) begin
        txn_c txn;
        int unsigned beat;
        txn  = open_bursts[0];
        beat = txn.w_done;
        if (axi_req.w.last !== (beat == int'(txn.len))) begin
          error($sformatf(
                "WLAST %0d on beat %0d of a %0d-beat burst", axi_req.w.last, beat, int'(txn.len) + 1
                ));
        end
        if (beat < txn.w_real) begin
          if (axi_req.w.data !== txn.wdata[beat] || axi_req.w.strb !== txn.wstrb[beat]) begin
            error($sformatf("W beat %0d of tag %0d differs", beat, txn.tag));
          end
        end else begin
          closing_beats++;
          if (axi_req.w.strb != '0) error("closing W beat with strobes set");
        end
        txn.w_done++;
        w_beats++;
        if (axi_req.w.last) begin
          void'(open_bursts.pop_front());
          txn.ready_cycle = cycle + below(fabric_delay + 1);
        end
      end

      // R AND B FROM THE FABRIC
      if (r_fire) begin
        r_txn.r_sent++;
        if (r_txn.r_sent == int'(r_txn.len) + 1) begin
          void'(read_pend[r_txn.id].pop_front());
          finish_fabric(r_txn);
        end
        r_txn = null;
      end
      if (axi_rsp.r_valid && !axi_req.r_ready) r_blocked_cycles++;
      if (b_fire) begin
        void'(write_pend[b_txn.id].pop_front());
        finish_fabric(b_txn);
        b_txn = null;
      end

      // VC 2 SINK
      if (prev_flush && tx_rsp_valid) error("VC 2 message offered in the link reset cycle");
      if (rsp_fire) sink_q.push_back(tx_rsp_msg);

      // LINK RESET CYCLE
      if (prev_flush) begin
        apply_flush(axi_req.aw_valid && !aw_fire, axi_req.ar_valid && !ar_fire,
                    axi_req.w_valid && !w_fire);
      end
      prev_flush = flush_now;

      // Each queued R must hold a credit
      sink_r = 0;
      foreach (sink_q[index]) if (!sink_q[index][0][0]) sink_r++;
      if (sink_r > credit_gap)
        error($sformatf("%0d R queued with %0d credits", sink_r, credit_gap));

      // Packer start, one message a cycle; a B needs no credit
      take = 0;
      rsp_credit_avail <= 5'((credit_gap > CreditMax) ? CreditMax : credit_gap);
      if (sink_q.size() != 0 && !flush_now) begin
        agd_msg_t head;
        head = sink_q[0];
        if (head[0][0]) begin
          void'(sink_q.pop_front());
          deliver(head);
        end else if (credit_gap != 0) begin
          void'(sink_q.pop_front());
          credit_gap--;
          credit_out++;
          take = 1;
          deliver(head);
        end
      end
      rsp_credit_take <= 4'(take);
      tx_rsp_ready <= sink_q.size() < QueueDepth && chance(sink_rate);

      // Far buffer frees entries; none during a stall and none until the new session's count
      if (reset_credit_cycles != 0) begin
        reset_credit_cycles--;
        if (reset_credit_cycles == 0) begin
          credit_gap = FarBuffer;
          credit_out = 0;
        end
      end else if (!credit_stall && credit_out != 0 && chance(return_rate)) begin
        credit_out--;
        credit_gap++;
      end

      // NEW REQUESTS AND WRITE DATA
      if (generate_on && generated < target_txns && req_q.size() < 8) generate_txn();
      if (flush_now) begin
        rx_req_valid <= 1'b0;
        rx_wr_valid  <= 1'b0;
      end else begin
        if ((!rx_req_valid || req_fire) && req_q.size() != 0 && chance(req_rate)) begin
          rx_req_valid <= 1'b1;
          rx_req_msg   <= req_message(req_q[0]);
        end else if (req_fire || req_q.size() == 0) begin
          rx_req_valid <= 1'b0;
        end
        if ((!rx_wr_valid || wr_fire) && wr_q.size() != 0 && chance(wr_rate)) begin
          rx_wr_valid <= 1'b1;
          rx_wr_msg   <= wr_message(wr_q[0], wr_beat_q[0]);
        end else if (wr_fire || wr_q.size() == 0) begin
          rx_wr_valid <= 1'b0;
        end
      end

      // FABRIC READIES
      axi_rsp.aw_ready <= chance(fabric_ready_rate);
      axi_rsp.ar_ready <= chance(fabric_ready_rate);
      axi_rsp.w_ready  <= chance(fabric_ready_rate);

      // R beats of different IDs interleave; within an ID they follow the AR order
      if (r_txn == null) begin
        int candidates[$];
        candidates.delete();
        for (int id = 0; id < int'(Ids); id++) begin
          if (read_pend[id].size() != 0 && read_pend[id][0].ready_cycle <= cycle) begin
            candidates.push_back(id);
          end
        end
        if (candidates.size() != 0 && !chance(gap_rate)) begin
          r_txn = read_pend[candidates[below(candidates.size())]][0];
        end
      end
      if (r_txn != null) begin
        r_drive.id   = r_txn.id;
        r_drive.data = read_data(r_txn, r_txn.r_sent);
        r_drive.resp = read_resp(r_txn, r_txn.r_sent);
        r_drive.last = r_txn.r_sent == int'(r_txn.len);
        axi_rsp.r <= r_drive;
      end
      axi_rsp.r_valid <= r_txn != null;

      // A B follows its AW and its last W beat
      if (b_txn == null) begin
        int candidates[$];
        candidates.delete();
        for (int id = 0; id < int'(Ids); id++) begin
          if (write_pend[id].size() != 0 && write_pend[id][0].w_done == int'(write_pend[id][0].len) + 1 &&
              write_pend[id][0].ready_cycle <= cycle) begin
            candidates.push_back(id);
          end
        end
        if (candidates.size() != 0 && !chance(gap_rate)) begin
          b_txn = write_pend[candidates[below(candidates.size())]][0];
        end
      end
      if (b_txn != null) begin
        b_drive.id   = b_txn.id;
        b_drive.resp = write_resp(b_txn);
        axi_rsp.b <= b_drive;
      end
      axi_rsp.b_valid <= b_txn != null;

      link_flush <= flush_now;
      flush_now = 1'b0;
    end
  end

  // RESET CHECKS
  // Sampled from the second clock of reset, when every flop has seen it
  int unsigned reset_clocks;

  always @(posedge clk) begin
    if (running && !rst_n) begin
      reset_clocks++;
      if (reset_clocks > 1 && (axi_req.aw_valid || axi_req.w_valid || axi_req.ar_valid ||
                               axi_req.r_ready || axi_req.b_ready || rx_req_ready ||
                               rx_wr_ready || tx_rsp_valid)) begin
        error("a valid or ready is high in reset");
      end
    end else begin
      reset_clocks = 0;
    end
  end

  // TEST SEQUENCES
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_done();
    int unsigned start;
    start = cycle;
    while ((completed < generated || (generate_on && generated < target_txns) || !idle ||
            !drained || old_out != 0) &&
           cycle - start < TimeoutCycles) begin
      @(posedge clk);
    end
    if (completed < generated) begin
      error($sformatf("only %0d of %0d transactions completed", completed, generated));
    end
    if (!idle || !drained) error("manager not idle and drained at the end");
  endtask

  task automatic reset_dut(int unsigned clocks);
    rst_n <= 1'b0;
    wait_cycles(clocks);
    clear_fabric();
    generated = 0;
    completed = 0;
    axi_rsp <= '0;

    // A write offered in the first cycle after reset
    write_percent = 100;
    generate_txn();
    write_percent = 50;
    rx_req_valid <= 1'b1;
    rx_req_msg <= req_message(req_q[0]);
    rx_wr_valid <= 1'b1;
    rx_wr_msg <= wr_message(wr_q[0], wr_beat_q[0]);
    link_flush <= 1'b0;
    rsp_credit_take <= '0;
    rsp_credit_avail <= '0;
    reset_credit_cycles = 4;
    rst_n <= 1'b1;
  endtask

  // Link reset as soon as a write burst is started at the fabric
  task automatic flush_in_write_burst();
    int unsigned start;
    start = cycle;
    while (cycle - start < 20000) begin
      @(posedge clk);
      if (open_bursts.size() != 0 && open_bursts[0].w_done != 0 &&
          open_bursts[0].w_done <= int'(open_bursts[0].len) && r_txn != null) begin
        break;
      end
    end
    if (open_bursts.size() == 0 || open_bursts[0].w_done == 0) begin
      error("no write burst in progress to cut");
    end
    flush_now = 1'b1;
    @(posedge clk);
  endtask

  task automatic run_test();
    case (test_name)
      "random": begin
        wait_done();
      end
      "one_id": begin
        wait_done();
      end
      "rate": begin
        int unsigned start;
        write_percent = 0;
        wait_cycles(300);
        start = r_delivered;
        wait_cycles(1000);
        $display("R messages in 1000 cycles: %0d", r_delivered - start);
        if (r_delivered - start < 950) begin
          error($sformatf("%0d R messages in 1000 cycles", r_delivered - start));
        end
        write_percent = 100;
        wait_cycles(300);
        start = w_beats;
        wait_cycles(1000);
        $display("W beats in 1000 cycles: %0d", w_beats - start);
        if (w_beats - start < 950) error($sformatf("%0d W beats in 1000 cycles", w_beats - start));
        generate_on = 1'b0;
        wait_done();
      end
      "b_under_r_stall": begin
        wait_cycles(300);
        credit_stall = 1'b1;
        wait_cycles(3000);
        if (b_during_stall < 100) error($sformatf("only %0d B during the R stall", b_during_stall));
        if (r_blocked_cycles < 500) error("RREADY never held the fabric back");
        credit_stall = 1'b0;
        wait_done();
        $display("B during stall %0d, R started during stall %0d, RREADY low %0d cycles",
                 b_during_stall, r_during_stall, r_blocked_cycles);
      end
      "flush_write": begin
        for (int round = 0; round < 6; round++) begin
          wait_cycles(200 + below(400));
          flush_in_write_burst();
        end
        target_txns = generated + 400;
        wait_done();
        if (closing_beats == 0) error("no closing W beat seen");
        $display("link resets %0d, closing beats %0d", flush_count, closing_beats);
      end
      "flush_twice": begin
        int unsigned during_drain;
        during_drain = 0;
        for (int round = 0; round < 6; round++) begin
          wait_cycles(200 + below(400));
          flush_in_write_burst();
          wait_cycles(1 + below(20));
          if (!drained) during_drain++;
          flush_now = 1'b1;
          @(posedge clk);
        end
        if (during_drain < 3) error($sformatf("only %0d link resets met a drain", during_drain));
        target_txns = generated + 400;
        wait_done();
        if (closing_beats == 0) error("no closing W beat seen");
        $display("link resets %0d, closing beats %0d", flush_count, closing_beats);
      end
      "flush_read": begin
        for (int round = 0; round < 6; round++) begin
          wait_cycles(100 + below(600));
          flush_now = 1'b1;
          @(posedge clk);
        end
        target_txns = generated + 400;
        wait_done();
      end
      "reset": begin
        for (int round = 0; round < 4; round++) begin
          wait_cycles(300 + below(500));
          reset_dut(3 + below(5));
        end
        target_txns = 400;
        wait_done();
      end
      default: begin
        error($sformatf("unknown test %s", test_name));
      end
    endcase
  endtask

  function automatic void configure();
    target_txns = 1500;
    max_len = 15;
    id_span = Ids;
    write_percent = 50;
    req_rate = 70;
    wr_rate = 80;
    fabric_ready_rate = 70;
    fabric_delay = 40;
    gap_rate = 20;
    sink_rate = 80;
    return_rate = 60;
    credit_stall = 1'b0;
    generate_on = 1'b1;
    case (test_name)
      "one_id": begin
        id_span = 2;
        max_len = 7;
      end
      "rate": begin
        target_txns = 100000;
        max_len = 15;
        req_rate = 100;
        wr_rate = 100;
        fabric_ready_rate = 100;
        fabric_delay = 0;
        gap_rate = 0;
        sink_rate = 100;
        return_rate = 100;
      end
      "b_under_r_stall": begin
        target_txns = 3000;
        max_len = 3;
      end
      "flush_write", "flush_twice", "flush_read", "reset": begin
        target_txns = 100000;
      end
      default: begin
      end
    endcase
  endfunction

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    link_flush = 1'b0;
    axi_rsp = '0;
    rx_req_valid = 1'b0;
    rx_req_msg = '0;
    rx_wr_valid = 1'b0;
    rx_wr_msg = '0;
    tx_rsp_ready = 1'b0;
    rsp_credit_avail = '0;
    rsp_credit_take = '0;
    errors = 0;
    cycle = 0;
    flush_now = 1'b0;
    prev_flush = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 64'h2545_F491_4F6C_DD1D ^ (64'(seed) * 64'hBF58_476D_1CE4_E5B9);
    void'(rand32());
    configure();
    clear_fabric();
    reset_credit_cycles = 4;
    running = 1'b1;
    wait_cycles(5);
    rst_n <= 1'b1;
    run_test();
    $display("%s: %0d transactions, %0d R and %0d B delivered, %0d W beats, %0d cycles", test_name,
             generated, r_delivered, b_delivered, w_beats, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  always #1 clk = !clk;

endmodule
