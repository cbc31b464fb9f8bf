// Replay buffer of the transmitter: two RAM banks with registered pins, write queues and read prefetch.
module agd_replay_buf
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    localparam int unsigned BeatBits = agd_beat_bits(Cfg),
    localparam int unsigned TagBits = $clog2(Cfg.ReplayDepth) + $clog2(agd_flit_beats(Cfg))
) (
    input logic clk,
    input logic rst_n,

    // WRITE
    input logic                write_valid,
    input logic [ TagBits-1:0] write_tag,
    input logic [BeatBits-1:0] write_data,

    // READ
    input  logic                read_valid,
    input  logic [ TagBits-1:0] read_tag,
    input  logic                read_held,   // the RAM output stage holds the last beat read
    output logic [BeatBits-1:0] read_data,

    // READ PLAN FOR THE NEXT CYCLE
    input logic               plan_flit_valid,    // a replayed flit continues
    input logic [TagBits-1:0] plan_flit_tag,
    input logic               plan_replay_valid,  // the replay pointer is in use
    input logic [TagBits-1:0] plan_replay_tag,
    input logic               plan_oldest_valid,
    input logic [TagBits-1:0] plan_oldest_tag,
    input logic               plan_boundary,      // a flit may start
    input logic               plan_oldest_first,  // transmission is off, so a resume comes next

    // PLANNED READS NOT MADE
    output logic late_flit,
    output logic late_replay,
    output logic late_oldest
);

  localparam int unsigned FlitBeats = agd_flit_beats(Cfg);
  localparam int unsigned BankDepth = Cfg.ReplayDepth * FlitBeats / 2;
  localparam int unsigned BankAddrBits = $clog2(BankDepth);
  localparam int unsigned Wants = 3;
  localparam int unsigned CacheEntries = 2;
  localparam int unsigned QueueDepth = 1;

  // RAM BANKS
  logic [1:0] bank_en_q;
  logic [1:0] bank_we_q;
  logic [1:0][BankAddrBits-1:0] bank_addr_q;
  logic [1:0][TagBits-1:0] bank_tag_q;
  logic [1:0] bank_en_d;
  logic [1:0] bank_we_d;
  logic [1:0][TagBits-1:0] bank_tag_d;
  logic [1:0][BeatBits-1:0] bank_rdata;
  logic [1:0] landed_q;  // the bank output holds the read of the last cycle
  logic [1:0][TagBits-1:0] landed_tag_q;

  // WRITE QUEUES
  logic [1:0][QueueDepth-1:0] queue_valid_q;
  logic [1:0][QueueDepth-1:0][TagBits-1:0] queue_tag_q;
  logic [1:0][QueueDepth-1:0][BeatBits-1:0] queue_data_q;
  logic [1:0][QueueDepth-1:0] queue_valid_d;
  logic [1:0][QueueDepth-1:0][TagBits-1:0] queue_tag_d;
  logic [1:0][QueueDepth-1:0][BeatBits-1:0] queue_data_d;
  logic [1:0] queue_overflow;
  logic [1:0] queue_aged;  // the queued write lost the bank last cycle

  // PREFETCH CACHE
  logic [CacheEntries-1:0] cache_valid_q;
  logic [CacheEntries-1:0][TagBits-1:0] cache_tag_q;
  logic [CacheEntries-1:0][BeatBits-1:0] cache_data_q;
  logic [CacheEntries-1:0] cache_valid_d;
  logic [CacheEntries-1:0][TagBits-1:0] cache_tag_d;
  logic [CacheEntries-1:0][BeatBits-1:0] cache_data_d;

  // READ PLANNING
  logic [Wants-1:0] want_valid;
  logic [Wants-1:0][TagBits-1:0] want_tag;
  logic [Wants-1:0] want_urgent;
  logic [Wants-1:0] want_ready;  // held, landing or queued next cycle
  logic [Wants-1:0][1:0] want_order;
  logic [Wants-1:0] want_late_d;
  logic [Wants-1:0] want_late_q;

  // READ SOURCE
  logic source_queue;
  logic source_landed;
  logic source_cache;
  logic source_bank;
  logic [BeatBits-1:0] source_data;
  logic from_bank_q;  // the beat is on the bank output, not in hold_q
  logic from_bank_sel_q;
  logic [BeatBits-1:0] hold_q;

  // RAM BANKS
  // Even beats sit in bank 0 and odd beats in bank 1, entry by entry. A tag is the entry and beat,
  // so its low bit picks the bank and the rest is the bank address. Every bank pin is driven by a
  // register, so writes wait in a short queue per bank and replayed beats are read a cycle ahead.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    agd_ram_1p #(
        .Width(BeatBits),
        .Depth(BankDepth)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (bank_en_q[bank]),
        .we   (bank_we_q[bank]),
        .addr (bank_addr_q[bank]),
        .wdata(queue_data_q[bank][0]),
        .rdata(bank_rdata[bank])
    );
  end

  // WRITE QUEUES
  // A write that lost its bank to a read takes the bank in the next cycle, ahead of any read.
  // Writes to one bank come at most every other cycle, so the queue is free again in time.
  for (genvar bank = 0; bank < 2; bank++) begin : g_aged
    assign queue_aged[bank] = queue_valid_q[bank][0] && !bank_we_q[bank];
  end

  always_comb begin
    queue_valid_d  = queue_valid_q;
    queue_tag_d    = queue_tag_q;
    queue_data_d   = queue_data_q;
    queue_overflow = '0;
    for (int bank = 0; bank < 2; bank++) begin
      if (bank_we_q[bank]) begin
        for (int slot = 0; slot + 1 < int'(QueueDepth); slot++) begin
          queue_valid_d[bank][slot] = queue_valid_q[bank][slot+1];
          queue_tag_d[bank][slot]   = queue_tag_q[bank][slot+1];
          queue_data_d[bank][slot]  = queue_data_q[bank][slot+1];
        end
        queue_valid_d[bank][QueueDepth-1] = 1'b0;
      end
      if (write_valid && write_tag[0] == bank[0]) begin
        queue_overflow[bank] = queue_valid_d[bank][QueueDepth-1];
        for (int slot = QueueDepth - 1; slot >= 0; slot--) begin
          if (!queue_valid_d[bank][slot] && (slot == 0 || queue_valid_d[bank][slot-1])) begin
            queue_valid_d[bank][slot] = 1'b1;
            queue_tag_d[bank][slot]   = write_tag;
            queue_data_d[bank][slot]  = write_data;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
      queue_tag_q   <= '0;
    end else begin
      queue_valid_q <= queue_valid_d;
      queue_tag_q   <= queue_tag_d;
    end
  end

  always_ff @(posedge clk) begin
    queue_data_q <= queue_data_d;
  end

  // PREFETCH CACHE
  // A landed read is kept only while a planned read wants it and no newer write to it is queued.
  function automatic logic wanted(logic [TagBits-1:0] tag);
    logic hit;
    hit = 1'b0;
    for (int want = 0; want < Wants; want++) begin
      hit |= want_valid[want] && want_tag[want] == tag;
    end
    return hit;
  endfunction

  function automatic logic queued_now(logic [TagBits-1:0] tag);
    logic hit;
    hit = write_valid && write_tag == tag;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      hit |= queue_valid_q[tag[0]][slot] && queue_tag_q[tag[0]][slot] == tag;
    end
    return hit;
  endfunction

  always_comb begin
    logic [CacheEntries-1:0] keep;
    logic placed;
    placed = 1'b0;
    cache_valid_d = cache_valid_q;
    cache_tag_d = cache_tag_q;
    cache_data_d = cache_data_q;
    for (int entry = 0; entry < CacheEntries; entry++) begin
      if (write_valid && cache_tag_q[entry] == write_tag) begin
        cache_valid_d[entry] = 1'b0;
      end
      keep[entry] = cache_valid_d[entry] && wanted(cache_tag_q[entry]);
    end
    for (int bank = 0; bank < 2; bank++) begin
      if (landed_q[bank] && wanted(landed_tag_q[bank]) && !queued_now(landed_tag_q[bank])) begin
        placed = 1'b0;
        for (int entry = 0; entry < CacheEntries; entry++) begin
          if (keep[entry] && cache_tag_d[entry] == landed_tag_q[bank]) begin
            placed = 1'b1;
          end
        end
        for (int entry = 0; entry < CacheEntries; entry++) begin
          if (!placed && !keep[entry]) begin
            placed = 1'b1;
            keep[entry] = 1'b1;
            cache_valid_d[entry] = 1'b1;
            cache_tag_d[entry] = landed_tag_q[bank];
            cache_data_d[entry] = bank_rdata[bank];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_valid_q <= '0;
      cache_tag_q   <= '0;
    end else begin
      cache_valid_q <= cache_valid_d;
      cache_tag_q   <= cache_tag_d;
    end
  end

  always_ff @(posedge clk) begin
    cache_data_q <= cache_data_d;
  end

  // READ PLANNING
  // A read that could be taken next cycle goes ahead of a write that has just arrived.
  assign want_valid[0] = plan_flit_valid;
  assign want_tag[0] = plan_flit_tag;
  assign want_urgent[0] = 1'b1;
  assign want_valid[1] = plan_replay_valid;
  assign want_tag[1] = plan_replay_tag;
  assign want_urgent[1] = plan_boundary;
  assign want_valid[2] = plan_oldest_valid;
  assign want_tag[2] = plan_oldest_tag;
  assign want_urgent[2] = plan_boundary;
  assign want_order = plan_oldest_first ? {2'd1, 2'd2, 2'd0} : {2'd2, 2'd1, 2'd0};

  always_comb begin
    for (int want = 0; want < Wants; want++) begin
      want_ready[want] = 1'b0;
      for (int entry = 0; entry < CacheEntries; entry++) begin
        want_ready[want] |= cache_valid_d[entry] && cache_tag_d[entry] == want_tag[want];
      end
      for (int slot = 0; slot < QueueDepth; slot++) begin
        want_ready[want] |= queue_valid_d[want_tag[want][0]][slot] &&
            queue_tag_d[want_tag[want][0]][slot] == want_tag[want];
      end
      want_ready[want] |= bank_en_q[want_tag[want][0]] && !bank_we_q[want_tag[want][0]] &&
          bank_tag_q[want_tag[want][0]] == want_tag[want];
    end
  end

  always_comb begin
    logic [1:0] urgent_read;
    logic [1:0] spare_read;
    logic [1:0][TagBits-1:0] urgent_tag;
    logic [1:0][TagBits-1:0] spare_tag;
    logic [1:0] pick;
    urgent_read = '0;
    spare_read  = '0;
    urgent_tag  = '0;
    spare_tag   = '0;
    for (int rank = Wants - 1; rank >= 0; rank--) begin
      pick = want_order[rank];
      if (want_valid[pick] && !want_ready[pick]) begin
        if (want_urgent[pick]) begin
          urgent_read[want_tag[pick][0]] = 1'b1;
          urgent_tag[want_tag[pick][0]]  = want_tag[pick];
        end else begin
          spare_read[want_tag[pick][0]] = 1'b1;
          spare_tag[want_tag[pick][0]]  = want_tag[pick];
        end
      end
    end
    for (int bank = 0; bank < 2; bank++) begin
      bank_en_d[bank]  = 1'b0;
      bank_we_d[bank]  = 1'b0;
      bank_tag_d[bank] = spare_tag[bank];
      if (queue_aged[bank]) begin
        bank_en_d[bank]  = 1'b1;
        bank_we_d[bank]  = 1'b1;
        bank_tag_d[bank] = queue_tag_q[bank][0];
      end else if (urgent_read[bank]) begin
        bank_en_d[bank]  = 1'b1;
        bank_tag_d[bank] = urgent_tag[bank];
      end else if (queue_valid_d[bank][0]) begin
        bank_en_d[bank]  = 1'b1;
        bank_we_d[bank]  = 1'b1;
        bank_tag_d[bank] = queue_tag_d[bank][0];
      end else if (spare_read[bank]) begin
        bank_en_d[bank] = 1'b1;
      end
    end
  end

  // A planned read that a waiting write or a higher read keeps from its bank is reported, so
  // the sequencer holds the beat back for a cycle instead of reading a stale bank output. The
  // flag is built beside the arbitration, not from its result, to stay off the address path.
  always_comb begin
    logic [Wants-1:0] needed;
    logic [Wants-1:0][Wants-1:0] clash;
    logic [Wants-1:0][Wants-1:0] above;
    for (int want = 0; want < Wants; want++) begin
      needed[want] = want_valid[want] && want_urgent[want] && !want_ready[want];
    end
    for (int want = 0; want < Wants; want++) begin
      for (int other = 0; other < Wants; other++) begin
        clash[want][other] = want_tag[other][0] == want_tag[want][0] &&
            want_tag[other] != want_tag[want];
        above[want][other] = 1'b0;
      end
    end
    for (int rank = 0; rank < Wants; rank++) begin
      for (int lower = rank + 1; lower < Wants; lower++) begin
        above[want_order[lower]][want_order[rank]] = 1'b1;
      end
    end
    for (int want = 0; want < Wants; want++) begin
      want_late_d[want] = needed[want] && (queue_aged[want_tag[want][0]] ||
          |(needed & clash[want] & above[want]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_late_q <= '0;
    end else begin
      want_late_q <= want_late_d;
    end
  end

  assign late_flit   = want_late_q[0];
  assign late_replay = want_late_q[1];
  assign late_oldest = want_late_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_en_q <= '0;
      bank_we_q <= '0;
      bank_addr_q <= '0;
      bank_tag_q <= '0;
      landed_q <= '0;
      landed_tag_q <= '0;
    end else begin
      bank_en_q <= bank_en_d;
      bank_we_q <= bank_we_d;
      for (int bank = 0; bank < 2; bank++) begin
        bank_addr_q[bank] <= BankAddrBits'(bank_tag_d[bank] >> 1);
      end
      bank_tag_q <= bank_tag_d;
      landed_q <= bank_en_q & ~bank_we_q;
      landed_tag_q <= bank_tag_q;
    end
  end

  // READ SOURCE
  // A queued write is newer than anything read from the bank, so it goes first.
  always_comb begin
    logic [0:0] bank;
    bank = read_tag[0];
    source_queue = 1'b0;
    source_landed = 1'b0;
    source_cache = 1'b0;
    source_data = bank_rdata[bank];
    for (int entry = 0; entry < CacheEntries; entry++) begin
      if (cache_valid_q[entry] && cache_tag_q[entry] == read_tag) begin
        source_cache = 1'b1;
        source_data  = cache_data_q[entry];
      end
    end
    if (landed_q[bank] && landed_tag_q[bank] == read_tag) begin
      source_landed = 1'b1;
      source_data   = bank_rdata[bank];
    end
    for (int slot = 0; slot < QueueDepth; slot++) begin
      if (queue_valid_q[bank][slot] && queue_tag_q[bank][slot] == read_tag) begin
        source_queue = 1'b1;
        source_data  = queue_data_q[bank][slot];
      end
    end
    source_bank = bank_en_q[bank] && !bank_we_q[bank] && bank_tag_q[bank] == read_tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      from_bank_q <= 1'b0;
      from_bank_sel_q <= 1'b0;
    end else begin
      if (read_valid) begin
        from_bank_q <= !(source_queue || source_landed || source_cache);
        from_bank_sel_q <= read_tag[0];
      end else if (read_held) begin
        from_bank_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      hold_q <= source_data;
    end else if (from_bank_q) begin
      hold_q <= bank_rdata[from_bank_sel_q];
    end
  end

  assign read_data = from_bank_q ? bank_rdata[from_bank_sel_q] : hold_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  initial begin
    assert (FlitBeats >= 2 && FlitBeats % 2 == 0);
  end

  assert property (read_valid |-> source_queue || source_landed || source_cache || source_bank);
  assert property (queue_overflow == '0);

  // Write queues: one bank write every other cycle at most, and no write waits two cycles
  a_write_spacing :
  assert property (write_valid |=> !(write_valid && write_tag[0] == $past(write_tag[0])));
  a_aged_write_issued :
  assert property ((queue_aged & ~(bank_en_d & bank_we_d)) == '0);
  for (genvar bank = 0; bank < 2; bank++) begin : g_wait_check
    a_write_wait :
    assert property (queue_valid_q[bank][0] && !bank_we_q[bank] |=> bank_we_q[bank]);
  end
  assert property (from_bank_q |-> landed_q[from_bank_sel_q]);
  assert property (&cache_valid_q |-> cache_tag_q[0] != cache_tag_q[CacheEntries-1]);
  assert property (!$isunknown({write_valid, read_valid}));
`endif

endmodule
