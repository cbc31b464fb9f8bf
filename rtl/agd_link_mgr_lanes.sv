// Per-lane error counters and failed-lane marks of the receive direction.
module agd_link_mgr_lanes
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    localparam int unsigned PhysLanes = agd_phys_lanes(Cfg)
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] threshold,
    input logic [PhysLanes-1:0] lane_en,
    input logic [PhysLanes-1:0] map_mask,
    input logic count_train,  // PRBS test window
    input logic count_active,  // receive direction ACTIVE
    input logic [PhysLanes-1:0] lane_marker_err,
    input logic [PhysLanes-1:0] lane_prbs_err,
    input logic [PhysLanes-1:0] lane_valid_drop,
    input logic [PhysLanes-1:0] overflow_lanes,  // lanes named by a deskew overflow
    input logic count_overflow,  // receive direction in ALIGN or ACTIVE
    input logic clear_failed,  // pulse, drops every failed mark
    output logic [PhysLanes-1:0] over,  // count above threshold
    output logic [PhysLanes-1:0] failed,
    output logic fail_in_map  // pulse, a lane of the map was just marked failed
);

  localparam int unsigned CountBits = 16;
  localparam int unsigned OverflowLimit = 2;  // overflows naming a lane before it fails
  localparam int unsigned OverflowBits = $clog2(OverflowLimit + 1);

  logic [PhysLanes-1:0][CountBits-1:0] count;
  logic [PhysLanes-1:0][OverflowBits-1:0] overflow_count;
  logic counting;
  logic [PhysLanes-1:0] hit;
  logic [PhysLanes-1:0] overflow_over;
  logic [PhysLanes-1:0] newly_failed;

  // ERROR EVENTS
  always_comb begin
    hit = '0;
    if (count_train) begin
      hit = lane_prbs_err;
    end else if (count_active) begin
      hit = lane_prbs_err | lane_marker_err | lane_valid_drop;
    end
    hit &= lane_en;
  end

  // COUNTERS
  // Counts stay at zero outside the PRBS test window and ACTIVE, so the errors of a PRBS test
  // never reach the failed marks of the ACTIVE period that follows it.
  assign counting = count_train || count_active;

  for (genvar lane = 0; lane < PhysLanes; lane++) begin : g_lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count[lane] <= '0;
      end else if (!counting || (clear_failed && failed[lane])) begin
        count[lane] <= '0;
      end else if (hit[lane] && count[lane] != '1) begin
        count[lane] <= count[lane] + 1'b1;
      end
    end

    assign over[lane] = count[lane] > threshold;
  end

  // OVERFLOW ATTRIBUTIONS
  // Counts restart whenever the direction leaves ALIGN and ACTIVE, so only the overflows of one
  // bring-up or retrain add up.
  for (genvar lane = 0; lane < PhysLanes; lane++) begin : g_overflow
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        overflow_count[lane] <= '0;
      end else if (!count_overflow || clear_failed) begin
        overflow_count[lane] <= '0;
      end else if (overflow_lanes[lane] && !overflow_over[lane]) begin
        overflow_count[lane] <= overflow_count[lane] + 1'b1;
      end
    end

    assign overflow_over[lane] = overflow_count[lane] == OverflowBits'(OverflowLimit);
  end

  // FAILED MARKS
  assign newly_failed = ((over & {PhysLanes{count_active}}) | overflow_over) & ~failed & lane_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed <= '0;
      fail_in_map <= 1'b0;
    end else begin
      failed <= clear_failed ? '0 : failed | newly_failed;
      fail_in_map <= |(newly_failed & map_mask);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (!(count_train && count_active));
  assert property (!counting |=> count == '0);
  for (genvar lane = 0; lane < PhysLanes; lane++) begin : g_lane_assert
    assert property (failed[lane] && !clear_failed |=> failed[lane]);
  end
  assert property (fail_in_map |-> $past(count_active || count_overflow));
`endif

endmodule
