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
    input logic clear,  // pulse, start of a PRBS test or of ACTIVE
    input logic bring_up,  // pulse, receive direction leaves PARAM
    input logic count_train,  // PRBS test window
    input logic count_active,  // receive direction ACTIVE
    input logic [PhysLanes-1:0] lane_marker_err,
    input logic [PhysLanes-1:0] lane_prbs_err,
    input logic [PhysLanes-1:0] lane_valid_drop,
    input logic [PhysLanes-1:0] prbs_locked,
    output logic [PhysLanes-1:0] over,  // count above threshold
    output logic [PhysLanes-1:0] dead,  // valid dropped and no lock since
    output logic [PhysLanes-1:0] failed,
    output logic fail_in_map  // pulse, a lane of the map was just marked failed
);

  localparam int unsigned CountBits = 16;

  logic [PhysLanes-1:0][CountBits-1:0] count;
  logic [PhysLanes-1:0] hit;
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
  for (genvar lane = 0; lane < PhysLanes; lane++) begin : g_lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count[lane] <= '0;
      end else if (clear) begin
        count[lane] <= '0;
      end else if (hit[lane] && count[lane] != '1) begin
        count[lane] <= count[lane] + 1'b1;
      end
    end

    assign over[lane] = count[lane] > threshold;
  end

  // DEAD LANES
  // A PRBS checker holds its lock while the lane carries no valid words, so a lane cut while
  // locked would still look usable. It counts as dead from the valid drop until it locks again
  // or a new bring-up starts, since the far transmitter is off during PARAM on every lane.
  logic [PhysLanes-1:0] locked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= '0;
      dead <= '0;
    end else begin
      locked_q <= prbs_locked;
      if (bring_up) dead <= '0;
      else dead <= (dead | lane_valid_drop) & ~(prbs_locked & ~locked_q);
    end
  end

  // FAILED MARKS
  assign newly_failed = over & ~failed & lane_en & {PhysLanes{count_active}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed <= '0;
      fail_in_map <= 1'b0;
    end else begin
      failed <= failed | newly_failed;
      fail_in_map <= |(newly_failed & map_mask);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (!(count_train && count_active));
  for (genvar lane = 0; lane < PhysLanes; lane++) begin : g_lane_assert
    assert property (failed[lane] |=> failed[lane]);
  end
  assert property (fail_in_map |-> $past(count_active));
`endif

endmodule
