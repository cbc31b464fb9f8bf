// Saturating event counters and per-lane error counters, cleared on read.
module agd_regs_count
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    parameter int unsigned NumCounters = 8,
    parameter int unsigned CountBits = 32,
    parameter int unsigned LaneCountBits = 16
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the counted events are read, and only the lane errors of existing lanes.
    input  agd_event_t                                              events,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [        NumCounters-1:0]                    clear,
    input  logic       [agd_phys_lanes(Cfg)-1:0]                    lane_clear,
    output logic       [        NumCounters-1:0][    CountBits-1:0] counts,
    output logic       [agd_phys_lanes(Cfg)-1:0][LaneCountBits-1:0] lane_counts
);

  localparam int unsigned PhysLanes = agd_phys_lanes(Cfg);
  localparam int unsigned AmountBits = 8;

  typedef logic [AmountBits-1:0] amount_t;

  // AMOUNT PER COUNTER
  amount_t [NumCounters-1:0] amount;
  amount_t                   overruns;

  always_comb begin
    overruns = '0;
    for (int vc = 0; vc < NumVcs; vc++) begin
      overruns = overruns + amount_t'(events.overrun[vc]);
    end
  end

  always_comb begin
    amount = '0;
    amount[0] = amount_t'(events.crc_error);
    amount[1] = amount_t'(events.nak_sent);
    amount[2] = amount_t'(events.replay_started);
    amount[3] = amount_t'(events.duplicate);
    amount[4] = amount_t'(events.retrain) + amount_t'(events.retrain_both);
    amount[5] = events.lost_flits ? events.lost_count : '0;
    amount[6] = amount_t'(events.ack_out_of_window);
    amount[7] = overruns;
  end

  // EVENT COUNTERS
  // A clearing read restarts the counter from the amount of the same cycle to avoid losing an event.
  logic [NumCounters-1:0][CountBits-1:0] count_q;

  for (genvar k = 0; k < NumCounters; k++) begin : g_counter
    logic [CountBits:0] sum;

    assign sum = {1'b0, count_q[k]} + (CountBits + 1)'(amount[k]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[k] <= '0;
      end else if (clear[k]) begin
        count_q[k] <= CountBits'(amount[k]);
      end else if (sum[CountBits]) begin
        count_q[k] <= '1;
      end else begin
        count_q[k] <= sum[CountBits-1:0];
      end
    end
  end

  assign counts = count_q;

  // LANE ERROR COUNTERS
  logic [PhysLanes-1:0][LaneCountBits-1:0] lane_count_q;

  for (genvar p = 0; p < PhysLanes; p++) begin : g_lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_count_q[p] <= '0;
      end else if (lane_clear[p]) begin
        lane_count_q[p] <= LaneCountBits'(events.lane_error[p]);
      end else if (events.lane_error[p] && lane_count_q[p] != '1) begin
        lane_count_q[p] <= lane_count_q[p] + 1'b1;
      end
    end
  end

  assign lane_counts = lane_count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  initial begin
    assert (NumCounters == 8)
    else $fatal(1, "agd_regs_count maps exactly eight event counters");
    assert (PhysLanes <= MaxPhysLanes)
    else $fatal(1, "more physical lanes than the event vector carries");
  end

  for (genvar k = 0; k < NumCounters; k++) begin : g_counter_assert
    a_count_saturates :
    assert property (!clear[k] && count_q[k] == '1 |=> count_q[k] == '1);

    a_count_never_falls :
    assert property (!clear[k] |=> count_q[k] >= $past(count_q[k]));
  end

  // RETRAINS adds 2 when both directions start together
  a_retrains_both :
  assert property (!clear[4] && events.retrain && events.retrain_both |=>
      count_q[4] == '1 || count_q[4] == $past(
      count_q[4]
  ) + CountBits'(2));

  for (genvar p = 0; p < PhysLanes; p++) begin : g_lane_assert
    a_lane_saturates :
    assert property (!lane_clear[p] && lane_count_q[p] == '1 |=> lane_count_q[p] == '1);

    a_lane_cleared :
    assert property (lane_clear[p] |=> lane_count_q[p] <= LaneCountBits'(1));
  end
`endif

endmodule
