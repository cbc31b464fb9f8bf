// Self-checking testbench of the AXI subordinate against a far-end manager model.
module agd_axi_sub_tb;
  import agd_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Ids = 1 << AxiIdBits;
  localparam int unsigned Tags = AgdDefaultCfg.AxiTags;
  localparam int unsigned DataSlots = AxiDataBits / SlotBits;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned EarlyWLimit = 4;  // W beats held ahead of their AW with the link up
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;
  localparam logic [1:0] RespSlvErr = 2'b10;

  logic clk = 1'b0;
  logic rst_n;
  logic sequence_rst_n = 1'b0;
  logic power_on = 1'b1;

  // The reset falls after time 0, so the asynchronous reset branches see an edge.
  initial #0.5 power_on = 1'b0;
  assign rst_n = sequence_rst_n || power_on;

  // DEVICE UNDER TEST
  logic                        enable;
  logic                        link_down;
  logic                        link_flush;
  agd_axi_req_t                axi_req;
  agd_axi_rsp_t                axi_rsp;
  logic                        tx_req_valid;
  logic                        tx_req_ready;
  agd_msg_t                    tx_req_msg;
  logic                        tx_wr_valid;
  logic                        tx_wr_ready;
  agd_msg_t                    tx_wr_msg;
  logic                        rx_rsp_valid;
  logic                        rx_rsp_ready;
  agd_msg_t                    rx_rsp_msg;
  logic                        rx_b_valid;
  logic         [SlotBits-1:0] rx_b_hdr;
  logic                        quiesce_req;
  logic                        stack_quiesce_req;
  logic                        stack_quiesce_ack;
  logic                        quiesced;
  logic                        idle;

  agd_axi_sub #(
      .Cfg(AgdDefaultCfg)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (enable),
      .link_down        (link_down),
      .link_flush       (link_flush),
      .axi_req          (axi_req),
      .axi_rsp          (axi_rsp),
      .tx_req_valid     (tx_req_valid),
      .tx_req_ready     (tx_req_ready),
      .tx_req_msg       (tx_req_msg),
      .tx_wr_valid      (tx_wr_valid),
      .tx_wr_ready      (tx_wr_ready),
      .tx_wr_msg        (tx_wr_msg),
      .rx_rsp_valid     (rx_rsp_valid),
      .rx_rsp_ready     (rx_rsp_ready),
      .rx_rsp_msg       (rx_rsp_msg),
      .rx_b_valid       (rx_b_valid),
      .rx_b_hdr         (rx_b_hdr),
      .quiesce_req      (quiesce_req),
      .stack_quiesce_req(stack_quiesce_req),
      .stack_quiesce_ack(stack_quiesce_ack),
      .quiesced         (quiesced),
      .idle             (idle)
  );

  always #1 clk = !clk;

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

  // REFERENCE DATA
  // The far memory and the manager agree on data, strobes and response codes by address.
  function automatic logic [31:0] mix(logic [63:0] value);
    logic [63:0] x;
    x = value * 64'h9E37_79B9_7F4A_7C15;
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    return x[63:32] ^ x[31:0];
  endfunction

  function automatic logic [AxiDataBits-1:0] data_of(logic [63:0] addr, int unsigned beat,
                                                     bit write);
    logic [AxiDataBits-1:0] data;
    for (int word = 0; word < AxiDataBits / 32; word++) begin
      data[32*word+:32] = mix(addr ^ (64'(beat) << 40) ^ (64'(word) << 52) ^ 64'(write));
    end
    return data;
  endfunction

  function automatic logic [AxiDataBits/8-1:0] strb_of(logic [63:0] addr, int unsigned beat);
    return {mix(addr ^ 64'(beat) ^ 64'h55), mix(addr ^ 64'(beat) ^ 64'hAA)} | 64'h1;
  endfunction

  function automatic logic [1:0] resp_of(logic [63:0] addr);
    case (addr[4:0])
      5'h1F:   return RespSlvErr;
      5'h0E:   return RespExOkay;
      default: return RespOkay;
    endcase
  endfunction

  // TRANSACTIONS
  typedef struct {
    bit          write;
    agd_axi_ax_t ax;
    bit          taken;
    bit          no_msg;         // taken in LINK_DOWN, must never reach the link
    bit          cut;            // outstanding at LINK_DOWN or link reset: SLVERR allowed
    bit          flushed;        // outstanding at a link reset: no message afterwards
    bit          msg_seen;
    bit          rsp_delivered;  // the far end has returned its whole response
    bit          pad_seen;
    bit          slverr_seen;
    int unsigned port_beats;     // R beats or W beats at the port
    int unsigned far_beats;      // W beats at the far end
    bit          done;
  } txn_t;

  txn_t txns[$];
  int unsigned ar_pending[$];
  int unsigned aw_pending[$];
  int unsigned w_plan[$];
  int unsigned w_beat;
  int unsigned read_expect[Ids][$];
  int unsigned write_expect[Ids][$];

  // Far-end manager model
  typedef struct {
    int unsigned seq;
    int unsigned beat;
    logic [5:0]  tag;
  } far_read_t;

  far_read_t         far_reads            [ Ids] [$];
  logic        [5:0] far_writes           [ Ids] [$];
  int unsigned       far_write_seq        [Tags];
  bit                far_write_known      [Tags];
  bit                far_read_busy        [Tags];
  agd_msg_t          early_w              [Tags] [$];
  agd_msg_t          far_rsp_q            [   $];
  int unsigned       b_arrivals           [   $];
  int unsigned       far_rsp_seq          [   $];

  // TEST CONTROLS
  string             test_name;
  int unsigned       seed;
  int unsigned       errors = 0;
  int unsigned       cycle = 0;
  int unsigned       total = 1500;
  int unsigned       issued = 0;
  int unsigned       completed = 0;
  int unsigned       reads_out = 0;
  int unsigned       writes_out = 0;
  int unsigned       max_reads_out = 0;
  int unsigned       max_writes_out = 0;
  int unsigned       issue_pct = 60;
  int unsigned       gen_pct = 60;
  bit                count_check = 1'b0;
  bit                quiesce_prev = 1'b0;
  bit                ack_prev = 1'b0;
  int unsigned       ready_pct = 80;
  int unsigned       rsp_pct = 70;
  int unsigned       max_len = 8;
  int unsigned       fixed_len = 0;
  int unsigned       present_pct = 90;
  int unsigned       aw_pct = 100;
  bit                w_eager = 1'b0;
  int unsigned       early_beats = 0;
  int unsigned       early_held = 0;      // W beats taken whose AW is not taken yet
  int unsigned       early_held_max = 0;
  bit                down_seen = 1'b0;
  bit                fresh = 1'b1;      // no AW or AR taken since the reset
  int unsigned       w_beats = 0;
  int unsigned       r_beats = 0;
  bit                far_hold = 1'b0;
  bit                far_halt = 1'b0;
  bit                b_stall = 1'b0;
  bit                r_stall = 1'b0;
  bit                hold_check = 1'b0;
  bit                down_prev = 1'b0;
  int unsigned       b_delivered = 0;
  int unsigned       slverr_count = 0;
  int unsigned       pad_count = 0;
  int unsigned       quiesced_seen = 0;
  int unsigned       reset_countdown = 5;
  bit                closed = 1'b0;  // the port has closed on quiesce_req
  bit                aw_owed = 1'b0;
  bit                ar_owed = 1'b0;
  int unsigned       late_aw = 0;  // AWs taken after closing because their W beats came first
  bit                reset_request = 1'b0;
  bit                arrival_check = 1'b1;  // off once a cut allows SLVERR completions
  int unsigned       last_b_cycle = 0;
  int unsigned       last_rlast_cycle = 0;
  int unsigned       last_aw_cycle = 0;
  int unsigned       last_ar_cycle = 0;

  task automatic error(string text);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %0d: cycle %0d: %s", errors, cycle, text);
    end
  endtask

  // GENERATOR
  function automatic void generate_txn();
    txn_t txn;
    int unsigned seq;
    txn = '{default: '0};
    seq = txns.size();
    if (ar_pending.size() >= 2) txn.write = 1'b1;
    else if (aw_pending.size() >= 2) txn.write = 1'b0;
    else txn.write = chance(50);
    txn.ax.id   = AxiIdBits'(rand32() % Ids);
    txn.ax.addr = (64'(seq) << 12) | 64'(rand32() % 4096);
    txn.ax.len  = 8'(chance(3) ? rand32() % 64 : rand32() % max_len);
    if (chance(1)) txn.ax.len = 8'd255;
    if (fixed_len != 0) txn.ax.len = 8'(fixed_len);
    txn.ax.size = 3'(rand32() % 7);
    txn.ax.burst = 2'(rand32() % 3);
    txn.ax.lock = resp_of(txn.ax.addr) == RespExOkay;
    txn.ax.cache = 4'(rand32());
    txn.ax.prot = 3'(rand32());
    txn.ax.qos = 4'(rand32());
    txn.ax.region = 4'(rand32());
    txn.ax.user = 24'(rand32());
    txns.push_back(txn);
    if (txn.write) begin
      aw_pending.push_back(seq);
      w_plan.push_back(seq);
    end else begin
      ar_pending.push_back(seq);
    end
    issued++;
  endfunction

  // Transactions that reached the link and whose response has not all come back
  function automatic int unsigned old_pending();
    int unsigned count = 0;
    foreach (txns[seq]) begin
      if (txns[seq].taken && !txns[seq].no_msg && !txns[seq].flushed &&
          !txns[seq].rsp_delivered && txns[seq].cut) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic void mark_outstanding_cut(bit flush);
    foreach (txns[seq]) begin
      if (txns[seq].taken && !txns[seq].done) begin
        txns[seq].cut = 1'b1;
      end
      // A link reset also ends the wait for responses of transactions already completed
      if (flush && txns[seq].taken && !txns[seq].rsp_delivered) begin
        txns[seq].flushed = 1'b1;
      end
    end
  endfunction

  function automatic void far_clear();
    for (int id = 0; id < Ids; id++) begin
      far_reads[id].delete();
      far_writes[id].delete();
    end
    for (int tag = 0; tag < Tags; tag++) begin
      far_write_known[tag] = 1'b0;
      far_read_busy[tag]   = 1'b0;
      early_w[tag].delete();
    end
    far_rsp_q.delete();
    far_rsp_seq.delete();
  endfunction

  // PORT CHECKS
  task automatic check_r();
    int unsigned seq;
    int unsigned beat;
    logic [63:0] addr;
    bit real_ok;
    bit error_ok;
    if (read_expect[axi_rsp.r.id].size() == 0) begin
      error($sformatf("R beat with ID %0d and no read outstanding", axi_rsp.r.id));
      return;
    end
    seq = read_expect[axi_rsp.r.id][0];
    beat = txns[seq].port_beats;
    addr = txns[seq].ax.addr;
    real_ok = axi_rsp.r.data == data_of(addr, beat, 1'b0) && axi_rsp.r.resp == resp_of(addr) &&
        !txns[seq].slverr_seen;
    error_ok = axi_rsp.r.data == '0 && axi_rsp.r.resp == RespSlvErr && txns[seq].cut;
    if (!real_ok && !error_ok) begin
      error($sformatf("read %0d beat %0d: wrong data or response %0d", seq, beat, axi_rsp.r.resp));
    end
    if (error_ok && !real_ok) begin
      txns[seq].slverr_seen = 1'b1;
      slverr_count++;
    end
    if (axi_rsp.r.last != (beat == int'(txns[seq].ax.len))) begin
      error($sformatf("read %0d beat %0d: RLAST %0d", seq, beat, axi_rsp.r.last));
    end
    txns[seq].port_beats++;
    if (axi_rsp.r.last) begin
      void'(read_expect[axi_rsp.r.id].pop_front());
      txns[seq].done = 1'b1;
      completed++;
      reads_out--;
    end
  endtask

  task automatic check_b();
    int unsigned seq;
    if (write_expect[axi_rsp.b.id].size() == 0) begin
      error($sformatf("B with ID %0d and no write outstanding", axi_rsp.b.id));
      return;
    end
    seq = write_expect[axi_rsp.b.id].pop_front();
    if (arrival_check && (b_arrivals.size() == 0 || b_arrivals.pop_front() != seq)) begin
      error($sformatf("write %0d: B out of its arrival order", seq));
    end
    if (txns[seq].port_beats != int'(txns[seq].ax.len) + 1) begin
      error($sformatf("write %0d: B before its %0d W beats", seq, txns[seq].ax.len + 1));
    end
    if (axi_rsp.b.resp != resp_of(
            txns[seq].ax.addr
        ) && !(txns[seq].cut && axi_rsp.b.resp == RespSlvErr)) begin
      error($sformatf("write %0d: BRESP %0d", seq, axi_rsp.b.resp));
    end
    if (txns[seq].cut && axi_rsp.b.resp == RespSlvErr) begin
      slverr_count++;
    end
    txns[seq].done = 1'b1;
    completed++;
    writes_out--;
    b_delivered++;
  endtask

  // FAR END
  task automatic far_take_w(logic [5:0] tag, agd_msg_t msg);
    agd_axi_wr_hdr_t hdr;
    int unsigned seq;
    int unsigned beat;
    logic [63:0] addr;
    logic [AxiDataBits-1:0] data;
    hdr  = agd_axi_wr_hdr_t'(msg[0]);
    seq  = far_write_seq[tag];
    beat = txns[seq].far_beats;
    addr = txns[seq].ax.addr;
    for (int slot = 0; slot < DataSlots; slot++) begin
      data[SlotBits*slot+:SlotBits] = msg[1+slot];
    end
    if (beat > int'(txns[seq].ax.len)) begin
      error($sformatf("write %0d: W message beyond its burst", seq));
      return;
    end
    if (hdr.strb == '0 && data == '0 && txns[seq].cut) begin
      txns[seq].pad_seen = 1'b1;
      pad_count++;
    end else if (hdr.strb != strb_of(
            addr, beat
        ) || data != data_of(
            addr, beat, 1'b1
        ) || txns[seq].pad_seen) begin
      error($sformatf("write %0d beat %0d: wrong W message", seq, beat));
    end
    if (hdr.last != (beat == int'(txns[seq].ax.len))) begin
      error($sformatf("write %0d beat %0d: last %0d", seq, beat, hdr.last));
    end
    txns[seq].far_beats++;
  endtask

  task automatic far_take_req(agd_msg_t msg);
    agd_axi_req_hdr_t hdr;
    int unsigned seq;
    hdr = agd_axi_req_hdr_t'(msg[0]);
    seq = int'(hdr.addr >> 12);
    if (seq >= txns.size()) begin
      error("request message with an unknown address");
      return;
    end
    if (hdr.is_write != txns[seq].write || hdr.id != txns[seq].ax.id ||
        hdr.addr != txns[seq].ax.addr || hdr.len != txns[seq].ax.len ||
        hdr.size != txns[seq].ax.size || hdr.burst != txns[seq].ax.burst ||
        hdr.lock != txns[seq].ax.lock || hdr.cache != txns[seq].ax.cache ||
        hdr.prot != txns[seq].ax.prot || hdr.qos != txns[seq].ax.qos ||
        hdr.region != txns[seq].ax.region || hdr.user != txns[seq].ax.user) begin
      error($sformatf("request %0d: fields changed on the link", seq));
    end
    if (txns[seq].no_msg || txns[seq].flushed || txns[seq].msg_seen) begin
      error($sformatf("request %0d: message not expected", seq));
    end
    txns[seq].msg_seen = 1'b1;
    for (int slot = 1; slot < MaxMsgSlots; slot++) begin
      if (msg[slot] != '0) error("request message with data slots");
    end
    if (hdr.is_write) begin
      if (far_write_known[hdr.tag]) begin
        error($sformatf("write tag %0d reused while outstanding", hdr.tag));
      end
      far_write_known[hdr.tag] = 1'b1;
      far_write_seq[hdr.tag]   = seq;
      far_writes[hdr.id].push_back(hdr.tag);
      while (early_w[hdr.tag].size() > 0) begin
        far_take_w(hdr.tag, early_w[hdr.tag].pop_front());
      end
    end else begin
      if (far_read_busy[hdr.tag]) begin
        error($sformatf("read tag %0d reused while outstanding", hdr.tag));
      end
      far_read_busy[hdr.tag] = 1'b1;
      far_reads[hdr.id].push_back('{seq: seq, beat: 0, tag: hdr.tag});
    end
  endtask

  // One R beat per cycle from a random ID, in order within each ID
  task automatic far_respond_r();
    int unsigned start;
    start = rand32() % Ids;
    for (int step = 0; step < Ids; step++) begin
      int unsigned id;
      id = (start + step) % Ids;
      if (far_reads[id].size() > 0) begin
        far_read_t read;
        agd_axi_rsp_hdr_t hdr;
        agd_msg_t msg;
        logic [AxiDataBits-1:0] data;
        read = far_reads[id][0];
        hdr = '0;
        hdr.tag = read.tag;
        hdr.resp = resp_of(txns[read.seq].ax.addr);
        hdr.last = read.beat == int'(txns[read.seq].ax.len);
        data = data_of(txns[read.seq].ax.addr, read.beat, 1'b0);
        msg = '0;
        msg[0] = SlotBits'(hdr);
        for (int slot = 0; slot < DataSlots; slot++) begin
          msg[1+slot] = data[SlotBits*slot+:SlotBits];
        end
        far_rsp_q.push_back(msg);
        far_rsp_seq.push_back(hdr.last ? read.seq : '1);
        if (hdr.last) begin
          void'(far_reads[id].pop_front());
          far_read_busy[read.tag] = 1'b0;
        end else begin
          far_reads[id][0].beat++;
        end
        return;
      end
    end
  endtask

  // One B per cycle for a write whose W beats have all arrived, in AW order within each ID
  task automatic far_respond_b();
    int unsigned start;
    start = rand32() % Ids;
    for (int step = 0; step < Ids; step++) begin
      int unsigned id;
      id = (start + step) % Ids;
      if (far_writes[id].size() > 0) begin
        logic [5:0] tag;
        int unsigned seq;
        tag = far_writes[id][0];
        seq = far_write_seq[tag];
        if (txns[seq].far_beats == int'(txns[seq].ax.len) + 1) begin
          agd_axi_rsp_hdr_t hdr;
          hdr = '0;
          hdr.is_b = 1'b1;
          hdr.tag = tag;
          hdr.resp = resp_of(txns[seq].ax.addr);
          rx_b_valid <= 1'b1;
          rx_b_hdr   <= SlotBits'(hdr);
          txns[seq].rsp_delivered = 1'b1;
          b_arrivals.push_back(seq);
          void'(far_writes[id].pop_front());
          far_write_known[tag] = 1'b0;
          return;
        end
      end
    end
  endtask

  // CYCLE MODEL
  task automatic reset_state();
    arrival_check = 1'b0;
    foreach (txns[seq]) begin
      if (txns[seq].taken && !txns[seq].done) begin
        txns[seq].done = 1'b1;
        txns[seq].flushed = 1'b1;
        completed++;
      end
    end
    ar_pending.delete();
    aw_pending.delete();
    w_plan.delete();
    w_beat = 0;
    early_held = 0;
    down_seen = 1'b0;
    fresh = 1'b1;
    for (int id = 0; id < Ids; id++) begin
      read_expect[id].delete();
      write_expect[id].delete();
    end
    // Transactions generated but never taken are dropped from the count
    foreach (txns[seq]) begin
      if (!txns[seq].taken && !txns[seq].done) begin
        txns[seq].done   = 1'b1;
        txns[seq].no_msg = 1'b1;
        completed++;
      end
    end
    reads_out  = 0;
    writes_out = 0;
    far_clear();
    axi_req <= '0;
    rx_rsp_valid <= 1'b0;
    rx_b_valid <= 1'b0;
  endtask

  task automatic check_quiet();
    if (axi_rsp.aw_ready || axi_rsp.w_ready || axi_rsp.ar_ready || axi_rsp.b_valid ||
        axi_rsp.r_valid || tx_req_valid || tx_wr_valid || rx_rsp_ready) begin
      error("a ready or valid is high in reset");
    end
  endtask

  // The port closes in the first cycle of stack_quiesce_req. Only the AW and AR waiting then,
  // AWs whose W beats came first and W beats of AWs already taken pass after that.
  task automatic check_closed();
    if (!stack_quiesce_req) begin
      closed = 1'b0;
      return;
    end
    if (!closed) begin
      closed  = 1'b1;
      aw_owed = axi_req.aw_valid;
      ar_owed = axi_req.ar_valid;
    end
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      if (!aw_owed) begin
        if (txns[aw_pending[0]].port_beats == 0) error("AW taken after the port closed");
        else late_aw++;
      end
      aw_owed = 1'b0;
    end
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      if (!ar_owed) error("AR taken after the port closed");
      ar_owed = 1'b0;
    end
    if (axi_req.w_valid && axi_rsp.w_ready && !txns[w_plan[0]].taken) begin
      error("W beat ahead of its AW taken after the port closed");
    end
  endtask

  task automatic sample ();
    bit down_now;
    down_now = link_down || down_prev;

    // Outputs, against the state before this edge
    if (idle && (reads_out != 0 || writes_out != 0)) begin
      error("idle with transactions outstanding");
    end
    // No tag can be allocated before the first AW or AR after reset
    if (fresh && !idle) begin
      error("not idle before the first AW or AR after reset");
    end
    if (link_down || link_flush) fresh = 1'b0;
    if (quiesced) begin
      quiesced_seen++;
      if (!ack_prev || reads_out != 0 || writes_out != 0) begin
        error("quiesced without the stack ack or with transactions outstanding");
      end
    end
    if (stack_quiesce_req != quiesce_prev) begin
      error("stack_quiesce_req does not follow quiesce_req");
    end
    quiesce_prev = quiesce_req;
    ack_prev = stack_quiesce_ack;
    check_closed();

    // AXI port handshakes
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      int unsigned seq;
      last_ar_cycle = cycle;
      seq = ar_pending.pop_front();
      fresh = 1'b0;
      txns[seq].taken = 1'b1;
      txns[seq].no_msg = down_now;
      txns[seq].cut = down_now;
      read_expect[txns[seq].ax.id].push_back(seq);
      reads_out++;
      if (hold_check && !down_now && old_pending() != 0) begin
        error("AR taken while an old response is outstanding");
      end
    end
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      int unsigned seq;
      last_aw_cycle = cycle;
      seq = aw_pending.pop_front();
      fresh = 1'b0;
      txns[seq].taken = 1'b1;
      txns[seq].no_msg = down_now;
      txns[seq].cut = down_now;
      early_held -= txns[seq].port_beats;
      write_expect[txns[seq].ax.id].push_back(seq);
      writes_out++;
      if (hold_check && !down_now && old_pending() != 0) begin
        error("AW taken while an old response is outstanding");
      end
    end
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      w_beats++;
      if (!txns[w_plan[0]].taken) begin
        early_beats++;
        early_held++;
      end
      txns[w_plan[0]].port_beats++;
      if (w_beat == int'(txns[w_plan[0]].ax.len)) begin
        void'(w_plan.pop_front());
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end
    if (axi_rsp.r_valid && axi_req.r_ready) begin
      r_beats++;
      if (axi_rsp.r.last) last_rlast_cycle = cycle;
      check_r();
    end
    if (axi_rsp.b_valid && axi_req.b_ready) begin
      last_b_cycle = cycle;
      check_b();
    end

    // Early W limit, while the link has stayed up since the reset
    down_seen = down_seen || down_now;
    if (!down_seen) begin
      if (early_held > EarlyWLimit) begin
        error($sformatf("%0d W beats held ahead of their AW", early_held));
      end
      early_held_max = (early_held > early_held_max) ? early_held : early_held_max;
    end

    max_reads_out  = (reads_out > max_reads_out) ? reads_out : max_reads_out;
    max_writes_out = (writes_out > max_writes_out) ? writes_out : max_writes_out;
    if (count_check && (reads_out > Tags || writes_out > Tags)) begin
      error("more than 64 transactions of one kind outstanding");
    end

    // Link side
    if (link_flush) begin
      mark_outstanding_cut(1'b1);
      far_clear();
    end else begin
      if (tx_req_valid && tx_req_ready) begin
        far_take_req(tx_req_msg);
      end
      if (tx_wr_valid && tx_wr_ready) begin
        agd_axi_wr_hdr_t hdr;
        hdr = agd_axi_wr_hdr_t'(tx_wr_msg[0]);
        if (far_write_known[hdr.tag]) begin
          far_take_w(hdr.tag, tx_wr_msg);
        end else begin
          early_w[hdr.tag].push_back(tx_wr_msg);
        end
      end
      if (rx_rsp_valid && rx_rsp_ready) begin
        if (far_rsp_seq[0] != '1) begin
          txns[far_rsp_seq[0]].rsp_delivered = 1'b1;
        end
        void'(far_rsp_q.pop_front());
        void'(far_rsp_seq.pop_front());
      end
    end

    down_prev = link_down;
  endtask

  task automatic drive_port();
    // AR
    if (!axi_req.ar_valid || axi_rsp.ar_ready) begin
      if (ar_pending.size() > 0 && chance(issue_pct)) begin
        axi_req.ar <= txns[ar_pending[0]].ax;
        axi_req.ar_valid <= 1'b1;
      end else begin
        axi_req.ar_valid <= 1'b0;
      end
    end

    // AW
    if (!axi_req.aw_valid || axi_rsp.aw_ready) begin
      if (aw_pending.size() > 0 && chance(issue_pct) && chance(aw_pct)) begin
        axi_req.aw <= txns[aw_pending[0]].ax;
        axi_req.aw_valid <= 1'b1;
      end else begin
        axi_req.aw_valid <= 1'b0;
      end
    end

    // W, ahead of its AW when the plan allows
    if (!axi_req.w_valid || axi_rsp.w_ready) begin
      if (w_plan.size() > 0 && (w_eager || chance(issue_pct))) begin
        logic [63:0] addr;
        addr = txns[w_plan[0]].ax.addr;
        axi_req.w.data  <= data_of(addr, w_beat, 1'b1);
        axi_req.w.strb  <= strb_of(addr, w_beat);
        axi_req.w.last  <= w_beat == int'(txns[w_plan[0]].ax.len);
        axi_req.w_valid <= 1'b1;
      end else begin
        axi_req.w_valid <= 1'b0;
      end
    end

    axi_req.r_ready <= !r_stall && chance(ready_pct);
    axi_req.b_ready <= !b_stall && chance(ready_pct);
  endtask

  task automatic drive_far();
    tx_req_ready <= !far_halt && chance(ready_pct);
    tx_wr_ready  <= !far_halt && chance(ready_pct);
    rx_b_valid   <= 1'b0;
    if (!far_halt && !far_hold) begin
      if (far_rsp_q.size() < 4 && chance(rsp_pct)) begin
        far_respond_r();
      end
      if (chance(rsp_pct)) begin
        far_respond_b();
      end
    end
    if (rx_rsp_valid && !rx_rsp_ready && far_rsp_q.size() > 0) begin
      rx_rsp_valid <= 1'b1;
    end else if (far_rsp_q.size() > 0 && chance(present_pct)) begin
      rx_rsp_valid <= 1'b1;
      rx_rsp_msg   <= far_rsp_q[0];
    end else begin
      rx_rsp_valid <= 1'b0;
    end
  endtask

  // Every channel is presented in the first cycle after reset.
  task automatic present_all();
    while (ar_pending.size() == 0 || aw_pending.size() == 0) begin
      generate_txn();
    end
    axi_req.ar <= txns[ar_pending[0]].ax;
    axi_req.ar_valid <= 1'b1;
    axi_req.aw <= txns[aw_pending[0]].ax;
    axi_req.aw_valid <= 1'b1;
    axi_req.w.data <= data_of(txns[w_plan[0]].ax.addr, 0, 1'b1);
    axi_req.w.strb <= strb_of(txns[w_plan[0]].ax.addr, 0);
    axi_req.w.last <= txns[w_plan[0]].ax.len == 0;
    axi_req.w_valid <= 1'b1;
  endtask

  // The pending queues change in sample, so the port is driven from their new heads.
  always @(posedge clk) begin
    if (reset_countdown != 0) begin
      if (!rst_n) check_quiet();
      reset_countdown--;
      if (reset_countdown == 0) begin
        if (cycle != 0) present_all();
        sequence_rst_n <= 1'b1;
      end
    end else if (!rst_n) begin
      check_quiet();
    end else if (reset_request) begin
      reset_request = 1'b0;
      sequence_rst_n <= 1'b0;
      reset_state();
      reset_countdown = 6;
    end else begin
      cycle++;
      sample ();
      if (issued < total && (ar_pending.size() < 2 || aw_pending.size() < 2) && chance(
              gen_pct
          )) begin
        generate_txn();
      end
      drive_port();
      drive_far();
    end
  end

  // SCENARIOS
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_done(int unsigned limit);
    int unsigned start;
    start = cycle;
    while ((completed < issued || issued < total) && cycle - start < limit) begin
      @(posedge clk);
    end
    if (completed < issued || issued < total) begin
      error($sformatf("only %0d of %0d transactions completed", completed, issued));
    end
  endtask

  // The B store and the R channel hold responses when LINK_DOWN comes.
  task automatic link_down_episode(int unsigned length);
    arrival_check = 1'b0;
    b_stall = 1'b1;
    r_stall = 1'b1;
    wait_cycles(60);
    link_down <= 1'b1;
    enable <= 1'b0;
    far_halt = 1'b1;
    @(posedge clk);
    mark_outstanding_cut(1'b0);
    wait_cycles(length / 2);
    b_stall = 1'b0;
    r_stall = 1'b0;
    wait_cycles(length - length / 2);
    link_down <= 1'b0;
    far_halt   = 1'b0;
    hold_check = 1'b1;
    wait_cycles(4);
    enable <= 1'b1;
  endtask

  task automatic link_reset_episode();
    arrival_check = 1'b0;
    b_stall = 1'b1;
    r_stall = 1'b1;
    wait_cycles(60);
    link_flush <= 1'b1;
    enable <= 1'b0;
    @(posedge clk);
    link_flush <= 1'b0;
    wait_cycles(20);
    b_stall = 1'b0;
    r_stall = 1'b0;
    wait_cycles(20 + rand32() % 40);
    enable <= 1'b1;
  endtask

  // AW comes late and pauses now and then, so W beats often arrive first
  task automatic run_random();
    count_check = 1'b1;
    aw_pct = 30;
    w_eager = 1'b1;
    while (issued < total && cycle < MaxCycles) begin
      wait_cycles(400);
      aw_pct = 0;
      wait_cycles(40);
      aw_pct = 30;
    end
    wait_done(MaxCycles);
    $display("MEASURE random W beats taken ahead of their AW %0d, at most %0d held at once",
             early_beats, early_held_max);
    if (early_beats == 0) error("no W beat came ahead of its AW");
    if (early_held_max != EarlyWLimit) error("the early W limit was never reached");
  endtask

  task automatic run_quiesce();
    total = 400;
    count_check = 1'b1;
    wait_cycles(200);
    quiesce_req <= 1'b1;
    wait_cycles(20);
    if (quiesced_seen != 0) error("quiesced before the stack acknowledged");
    stack_quiesce_ack <= 1'b1;
    gen_pct = 0;
    while (reads_out + writes_out != 0 && cycle < MaxCycles) begin
      @(posedge clk);
    end
    wait_cycles(10);
    if (!quiesced) error("not quiesced with nothing outstanding");
    quiesce_req <= 1'b0;
    stack_quiesce_ack <= 1'b0;
    gen_pct = 60;
    wait_done(MaxCycles);
  endtask

  // Disable and enable again with B responses in flight and BREADY stalled
  task automatic run_toggle();
    int unsigned taken;
    total = 1200;
    count_check = 1'b1;
    for (int round = 0; round < 4; round++) begin
      wait_cycles(300 + rand32() % 200);
      gen_pct = 0;
      b_stall = 1'b1;
      quiesce_req <= 1'b1;
      stack_quiesce_ack <= 1'b1;
      wait_cycles(40);
      b_stall = 1'b0;
      while (reads_out + writes_out != 0) begin
        @(posedge clk);
        if (cycle >= MaxCycles) return;
      end
      wait_cycles(10);
      if (!quiesced) error($sformatf("round %0d: not quiesced with nothing outstanding", round));
      enable <= 1'b0;
      gen_pct = 60;
      @(posedge clk);
      taken = issued - ar_pending.size() - aw_pending.size();
      wait_cycles(200);
      if (issued - ar_pending.size() - aw_pending.size() != taken) begin
        error($sformatf("round %0d: request taken while disabled", round));
      end
      enable <= 1'b1;
      quiesce_req <= 1'b0;
      stack_quiesce_ack <= 1'b0;
    end
    wait_done(MaxCycles);
  endtask

  // The fabric keeps issuing after quiesce_req. What was taken completes, the port reports
  // quiesced with AW and AR still presented, and it takes them once the request falls.
  task automatic run_close();
    int unsigned taken;
    total = 2000;
    count_check = 1'b1;
    aw_pct = 30;
    w_eager = 1'b1;
    for (int round = 0; round < 8; round++) begin
      wait_cycles(200 + rand32() % 200);
      // W beats run ahead while no AW is presented
      aw_pct = 0;
      for (int wait_count = 0; wait_count < 2000; wait_count++) begin
        @(posedge clk);
        if (w_plan.size() != 0 && !txns[w_plan[0]].taken && txns[w_plan[0]].port_beats != 0) break;
      end
      quiesce_req <= 1'b1;
      wait_cycles(4);
      aw_pct = 30;
      wait_cycles(rand32() % 30);
      stack_quiesce_ack <= 1'b1;
      while ((reads_out + writes_out != 0 || !quiesced) && cycle < MaxCycles) begin
        @(posedge clk);
      end
      if (ar_pending.size() + aw_pending.size() == 0) begin
        error($sformatf("round %0d: no request left waiting at the port", round));
      end
      taken = issued - ar_pending.size() - aw_pending.size();
      wait_cycles(100);
      if (issued - ar_pending.size() - aw_pending.size() != taken) begin
        error($sformatf("round %0d: request taken while quiesced", round));
      end
      if (!quiesced) error($sformatf("round %0d: quiesced fell with the port closed", round));
      quiesce_req <= 1'b0;
      stack_quiesce_ack <= 1'b0;
    end
    wait_done(MaxCycles);
    $display("MEASURE close AWs taken after closing for W beats that came first %0d", late_aw);
    if (late_aw == 0) error("no AW was taken for W beats held at closing");
  endtask

  task automatic run_tags();
    total = 300;
    issue_pct = 100;
    gen_pct = 100;
    count_check = 1'b1;
    max_len = 4;
    far_hold = 1'b1;
    wait_cycles(3000);
    if (reads_out != Tags || writes_out != Tags) begin
      error($sformatf(
            "%0d reads and %0d writes outstanding, not %0d each", reads_out, writes_out, Tags));
    end
    if (axi_rsp.ar_ready || axi_rsp.aw_ready) error("AR or AW ready with every tag in use");
    far_hold = 1'b0;
    wait_done(MaxCycles);
    $display("MEASURE tags outstanding reads %0d writes %0d", max_reads_out, max_writes_out);
  endtask

  // Every channel at one beat per cycle with bursts of 16 beats
  task automatic run_rate();
    int unsigned w_start;
    int unsigned r_start;
    total = 600;
    fixed_len = 15;
    issue_pct = 100;
    gen_pct = 100;
    ready_pct = 100;
    rsp_pct = 100;
    present_pct = 100;
    wait_cycles(300);
    w_start = w_beats;
    r_start = r_beats;
    wait_cycles(2000);
    $display("MEASURE rate W beats per cycle %0.3f R beats per cycle %0.3f (target 0.9)",
             real'(w_beats - w_start) / 2000.0, real'(r_beats - r_start) / 2000.0);
    if (w_beats - w_start < 1800 || r_beats - r_start < 1800) begin
      error("W or R below 0.9 beats per cycle");
    end
    wait_done(MaxCycles);
  endtask

  // With every tag of a kind in use, one B or one last R beat is taken at the port while an AW
  // and an AR wait. The tag it returns is taken by the waiting request of its kind in the third
  // cycle after that handshake, and the request of the other kind stays waiting.
  task automatic run_tag_return();
    total = 400;
    issue_pct = 100;
    gen_pct = 100;
    ready_pct = 100;
    max_len = 1;
    count_check = 1'b1;
    b_stall = 1'b1;
    r_stall = 1'b1;
    for (int round = 0; round < 8; round++) begin
      int unsigned writes_before;
      int unsigned reads_before;
      bit write_round;
      write_round = round % 2 == 0;
      while ((reads_out != Tags || writes_out != Tags || ar_pending.size() == 0 ||
              aw_pending.size() == 0) && cycle < MaxCycles) begin
        @(posedge clk);
      end
      wait_cycles(100);
      if (!axi_req.aw_valid || !axi_req.ar_valid || axi_rsp.aw_ready || axi_rsp.ar_ready) begin
        error($sformatf("round %0d: AW and AR not both waiting with every tag in use", round));
      end
      writes_before = writes_out;
      reads_before = reads_out;

      // Release one response, a beat at a time for a read, until its last beat is taken
      if (write_round) begin
        @(negedge clk);
        while (!axi_rsp.b_valid && cycle < MaxCycles) @(negedge clk);
        b_stall = 1'b0;
        @(negedge clk);
        b_stall = 1'b1;
        while (writes_out == writes_before && cycle < MaxCycles) @(posedge clk);
      end else begin
        while (reads_out == reads_before && cycle < MaxCycles) begin
          @(negedge clk);
          while (!axi_rsp.r_valid && cycle < MaxCycles) @(negedge clk);
          r_stall = 1'b0;
          @(negedge clk);
          r_stall = 1'b1;
          wait_cycles(2);
        end
      end
      wait_cycles(8);
      if (write_round) begin
        if (last_aw_cycle != last_b_cycle + 3) begin
          error($sformatf("round %0d: AW taken %0d cycles after the B that returned its tag",
                          round, int'(last_aw_cycle) - int'(last_b_cycle)));
        end
        if (last_ar_cycle > last_b_cycle) error($sformatf("round %0d: AR taken without a tag", round));
      end else begin
        if (last_ar_cycle != last_rlast_cycle + 3) begin
          error($sformatf("round %0d: AR taken %0d cycles after the last R beat that returned its tag",
                          round, int'(last_ar_cycle) - int'(last_rlast_cycle)));
        end
        if (last_aw_cycle > last_rlast_cycle) error($sformatf("round %0d: AW taken without a tag", round));
      end
    end
    b_stall = 1'b0;
    r_stall = 1'b0;
    wait_done(MaxCycles);
  endtask

  task automatic run_bstall();
    total = 300;
    issue_pct = 100;
    gen_pct = 100;
    count_check = 1'b1;
    b_stall = 1'b1;
    wait_cycles(4000);
    if (writes_out != Tags) error($sformatf("%0d writes outstanding, not %0d", writes_out, Tags));
    b_stall = 1'b0;
    wait_done(MaxCycles);
    if (b_delivered < Tags) error("B responses lost");
  endtask

  task automatic run_linkdown();
    wait_cycles(1500);
    link_down_episode(400);
    wait_cycles(2000);
    link_down_episode(30);
    wait_cycles(500);
    link_down_episode(1);
    wait_done(MaxCycles);
    if (slverr_count == 0) error("no SLVERR completion seen");
    if (pad_count == 0) error("no WSTRB 0 beat seen");
    $display("MEASURE linkdown slverr %0d pads %0d", slverr_count, pad_count);
  endtask

  task automatic run_flush();
    wait_cycles(1500);
    link_reset_episode();
    wait_cycles(2000);
    link_reset_episode();
    wait_cycles(300);
    link_down_episode(200);
    wait_cycles(50);
    link_reset_episode();
    wait_done(MaxCycles);
    if (slverr_count == 0) error("no SLVERR completion seen");
  endtask

  task automatic run_reset();
    wait_cycles(1500);
    reset_request = 1'b1;
    wait_cycles(10);
    wait_done(MaxCycles);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 64'h2545_F491_4F6C_DD1D ^ (64'(seed) * 64'hBF58_476D_1CE4_E5B9);
    void'(rand32());
    enable = 1'b1;
    link_down = 1'b0;
    link_flush = 1'b0;
    axi_req = '0;
    tx_req_ready = 1'b0;
    tx_wr_ready = 1'b0;
    rx_rsp_valid = 1'b0;
    rx_rsp_msg = '0;
    rx_b_valid = 1'b0;
    rx_b_hdr = '0;
    quiesce_req = 1'b0;
    stack_quiesce_ack = 1'b0;
    far_clear();
    wait (rst_n);
    case (test_name)
      "random": run_random();
      "quiesce": run_quiesce();
      "toggle": run_toggle();
      "close": run_close();
      "tags": run_tags();
      "bstall": run_bstall();
      "tag_return": run_tag_return();
      "rate": run_rate();
      "linkdown": run_linkdown();
      "flush": run_flush();
      "reset": run_reset();
      default: error($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(20);
    if (!idle) error("not idle at the end");
    foreach (txns[seq]) begin
      if (txns[seq].taken && !txns[seq].no_msg && !txns[seq].flushed && !txns[seq].msg_seen) begin
        error($sformatf("request %0d never reached the link", seq));
        break;
      end
    end
    for (int tag = 0; tag < Tags; tag++) begin
      if (early_w[tag].size() != 0) begin
        error($sformatf("W messages of tag %0d without a request", tag));
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    wait (cycle >= MaxCycles);
    error("timeout");
    $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
