// Error log ring of sixteen timestamped entries, one written per cycle.
module agd_regs_log
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    parameter int unsigned LogEntries = 16
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Counted events and lanes above the physical ones are not logged.
    input  agd_event_t                                        events,
    // verilator lint_on UNUSEDSIGNAL
    output logic       [      2*LogEntries-1:0][WordBits-1:0] words,
    output logic       [$clog2(LogEntries)-1:0]               next,
    output logic                                              wrapped
);

  localparam int unsigned PhysLanes = agd_phys_lanes(Cfg);
  localparam int unsigned PointerBits = $clog2(LogEntries);
  localparam int unsigned DetailBits = 8;

  // Waiting flags, lowest index logged first
  localparam int unsigned WaitOverrun = 0;
  localparam int unsigned WaitDrop = WaitOverrun + NumVcs;
  localparam int unsigned WaitLinkDown = WaitDrop + NumVcs;  // receive, then transmit
  localparam int unsigned WaitRetrain = WaitLinkDown + 2;
  localparam int unsigned WaitLost = WaitRetrain + 1;
  localparam int unsigned WaitDrain = WaitLost + 1;
  localparam int unsigned WaitLane = WaitDrain + 1;
  localparam int unsigned WaitRemote = WaitLane + PhysLanes;
  localparam int unsigned WaitBits = WaitRemote + 1;

  localparam logic [7:0] CodeOverrun = 8'd1;
  localparam logic [7:0] CodeDrop = 8'd2;
  localparam logic [7:0] CodeLinkDown = 8'd3;
  localparam logic [7:0] CodeRetrain = 8'd4;
  localparam logic [7:0] CodeLost = 8'd5;
  localparam logic [7:0] CodeDrain = 8'd6;
  localparam logic [7:0] CodeLaneFailed = 8'd7;
  localparam logic [7:0] CodeRemote = 8'd8;

  typedef struct packed {
    logic [DetailBits-1:0] detail;
    logic [1:0]            zero_high;
    logic [LaneIdBits-1:0] lane;
    logic [4:0]            zero_low;
    logic [VcBits-1:0]     vc;
    logic [7:0]            code;
  } entry_t;

  typedef struct packed {
    logic [WordBits-1:0] timestamp;
    entry_t              entry;
  } record_t;

  // Fixed fields of the entry a waiting flag writes
  function automatic entry_t entry_of(int unsigned index);
    entry_t fixed;
    fixed = '0;
    if (index < WaitDrop) begin
      fixed.code = CodeOverrun;
      fixed.vc   = VcBits'(index - WaitOverrun);
    end else if (index < WaitLinkDown) begin
      fixed.code = CodeDrop;
      fixed.vc   = VcBits'(index - WaitDrop);
    end else if (index < WaitRetrain) begin
      fixed.code = CodeLinkDown;
    end else if (index == WaitRetrain) begin
      fixed.code = CodeRetrain;
    end else if (index == WaitLost) begin
      fixed.code = CodeLost;
    end else if (index == WaitDrain) begin
      fixed.code = CodeDrain;
    end else if (index < WaitRemote) begin
      fixed.code = CodeLaneFailed;
      fixed.lane = LaneIdBits'(index - WaitLane);
    end else begin
      fixed.code = CodeRemote;
    end
    return fixed;
  endfunction

  // CYCLE COUNTER
  logic [WordBits-1:0] timestamp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timestamp_q <= '0;
    end else begin
      timestamp_q <= timestamp_q + 1'b1;
    end
  end

  // WAITING EVENTS
  logic [  WaitBits-1:0]      arrived;
  logic [  WaitBits-1:0]      waiting_q;
  logic [  WaitBits-1:0]      grant;
  logic [DetailBits-1:0]      lost_q;
  logic [           3:0]      retrain_cause_q;
  logic [           1:0][3:0] down_cause_q;  // per direction
  logic [  DetailBits:0]      lost_sum;

  always_comb begin
    arrived = '0;
    arrived[WaitOverrun+:NumVcs] = events.overrun;
    arrived[WaitDrop+:NumVcs] = events.disabled_drop;
    arrived[WaitLinkDown+:2] = events.link_down;
    arrived[WaitRetrain] = events.retrain;
    arrived[WaitLost] = events.lost_flits;
    arrived[WaitDrain] = events.drain_timeout;
    arrived[WaitLane+:PhysLanes] = events.lane_failed[PhysLanes-1:0];
    arrived[WaitRemote] = events.remote_timeout;
  end

  assign grant    = waiting_q & (~waiting_q + 1'b1);
  assign lost_sum = {1'b0, lost_q} + (DetailBits + 1)'(events.lost_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
      lost_q    <= '0;
      retrain_cause_q <= '0;
      down_cause_q <= '0;
    end else begin
      waiting_q <= (waiting_q & ~grant) | arrived;
      for (int direction = 0; direction < 2; direction++) begin
        if (events.link_down[direction] &&
            !(waiting_q[WaitLinkDown+direction] && !grant[WaitLinkDown+direction])) begin
          down_cause_q[direction] <= events.down_cause;
        end
      end
      if (events.retrain && !(waiting_q[WaitRetrain] && !grant[WaitRetrain])) begin
        retrain_cause_q <= events.retrain_cause;
      end
      if (events.lost_flits) begin
        if (waiting_q[WaitLost] && !grant[WaitLost]) begin
          lost_q <= lost_sum[DetailBits] ? '1 : lost_sum[DetailBits-1:0];
        end else begin
          lost_q <= events.lost_count;
        end
      end
    end
  end

  // ENTRY OF THE GRANTED EVENT
  entry_t entry;

  always_comb begin
    entry = '0;
    for (int unsigned index = 0; index < WaitBits; index++) begin
      if (grant[index]) begin
        entry = entry | entry_of(index);
      end
    end
    for (int direction = 0; direction < 2; direction++) begin
      if (grant[WaitLinkDown+direction]) begin
        entry.detail = DetailBits'(down_cause_q[direction]);
      end
    end
    if (grant[WaitLost]) begin
      entry.detail = lost_q;
    end
    if (grant[WaitRetrain]) begin
      entry.detail = DetailBits'(retrain_cause_q);
    end
  end

  // RING
  record_t [ LogEntries-1:0] record_q;
  logic    [PointerBits-1:0] next_q;
  logic                      wrapped_q;
  logic                      write;

  assign write = waiting_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q  <= '0;
      next_q    <= '0;
      wrapped_q <= 1'b0;
    end else if (write) begin
      record_q[next_q] <= '{timestamp: timestamp_q, entry: entry};
      next_q <= next_q + 1'b1;
      if (next_q == PointerBits'(LogEntries - 1)) begin
        wrapped_q <= 1'b1;
      end
    end
  end

  for (genvar i = 0; i < LogEntries; i++) begin : g_words
    assign words[2*i]   = record_q[i].entry;
    assign words[2*i+1] = record_q[i].timestamp;
  end

  assign next    = next_q;
  assign wrapped = wrapped_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  initial begin
    assert (LogEntries == 2 ** PointerBits)
    else $fatal(1, "the error log ring must have a power-of-two size");
  end

  a_grant_onehot :
  assert property ($onehot0(grant));

  a_grant_when_waiting :
  assert property (write |-> $onehot(grant) && entry.code != '0);

  a_event_kept :
  assert property (|arrived |=> waiting_q != '0);

  a_wrapped_held :
  assert property (wrapped_q |=> wrapped_q);

  a_pointer_steps :
  assert property (write |=> next_q == $past(next_q) + 1'b1);
`endif

endmodule
