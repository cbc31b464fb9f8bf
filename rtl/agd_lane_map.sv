// Lane table of a lane map: logical lane i on the i-th usable physical lane.
module agd_lane_map
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    parameter bit ValidFromNext = 1'b0,  // table_valid registered from map_next
    localparam int unsigned PhysLanes = agd_phys_lanes(Cfg),
    localparam int unsigned NumLanes = Cfg.NumLanes
) (
    input logic clk,
    input logic rst_n,
    input agd_lane_map_t map,
    // verilator lint_off UNUSEDSIGNAL
    // The receive side has no next map and leaves ValidFromNext off.
    input agd_lane_map_t map_next,  // map of the next cycle
    // verilator lint_on UNUSEDSIGNAL
    output logic table_valid,  // tables below match map
    output agd_width_e width,
    output logic [MapEpochBits-1:0] epoch,
    output logic [PhysLanes-1:0] lane_in_map,
    output logic [PhysLanes-1:0][LaneIdBits-1:0] lane_logical,
    output logic [NumLanes-1:0][LaneIdBits-1:0] logical_lane  // physical lane of each logical lane
);

  localparam int unsigned SettleCycles = 2;  // stages behind map_q

  agd_lane_map_t                                  map_q;
  logic          [           1:0]                 settle_q;
  logic          [           1:0]                 settle_d;
  logic          [LaneIdBits-1:0]                 width_lanes;
  logic          [ PhysLanes-1:0][LaneIdBits-1:0] rank;
  logic          [ PhysLanes-1:0]                 in_map;
  logic          [ PhysLanes-1:0]                 in_map_q;
  logic          [ PhysLanes-1:0][LaneIdBits-1:0] rank_q;
  logic          [  NumLanes-1:0][LaneIdBits-1:0] logical_lane_d;
  logic          [  NumLanes-1:0][LaneIdBits-1:0] logical_lane_q;

  // INPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_q <= '0;
      settle_q <= '0;
    end else begin
      map_q <= map;
      settle_q <= settle_d;
    end
  end

  always_comb begin
    settle_d = settle_q;
    if (map != map_q) begin
      settle_d = '0;
    end else if (settle_q != 2'(SettleCycles)) begin
      settle_d = settle_q + 1'b1;
    end
  end

  // The transmit side compares the next map a cycle early, so that table_valid leaves a flop.
  if (ValidFromNext) begin : g_valid_next
    logic valid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= settle_d == 2'(SettleCycles) && map_next == map;
      end
    end

    assign table_valid = valid_q;
  end else begin : g_valid
    assign table_valid = (settle_q == 2'(SettleCycles)) && (map == map_q);
  end

  assign width = map_q.width;
  assign epoch = map_q.epoch;

  // A width wider than the data lanes cannot be mapped, so it is clipped to NumLanes.
  always_comb begin
    width_lanes = LaneIdBits'(agd_width_lanes(map_q.width));
    if (width_lanes > LaneIdBits'(NumLanes)) begin
      width_lanes = LaneIdBits'(NumLanes);
    end
  end

  // RANK OF EACH USABLE LANE
  always_comb begin
    for (int p = 0; p < int'(PhysLanes); p++) begin
      rank[p] = '0;
      for (int q = 0; q < p; q++) begin
        rank[p] = rank[p] + LaneIdBits'(map_q.mask[q]);
      end
      in_map[p] = map_q.mask[p] && (rank[p] < width_lanes);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_map_q <= '0;
      rank_q   <= '0;
    end else begin
      in_map_q <= in_map;
      for (int p = 0; p < int'(PhysLanes); p++) begin
        rank_q[p] <= in_map[p] ? rank[p] : '0;
      end
    end
  end

  // PHYSICAL LANE OF EACH LOGICAL LANE
  always_comb begin
    for (int i = 0; i < int'(NumLanes); i++) begin
      logical_lane_d[i] = '0;
      for (int p = 0; p < int'(PhysLanes); p++) begin
        if (in_map_q[p] && rank_q[p] == LaneIdBits'(i)) begin
          logical_lane_d[i] = logical_lane_d[i] | LaneIdBits'(p);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      logical_lane_q <= '0;
    end else begin
      logical_lane_q <= logical_lane_d;
    end
  end

  assign lane_in_map  = in_map_q;
  assign lane_logical = rank_q;
  assign logical_lane = logical_lane_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (table_valid == (settle_q == 2'(SettleCycles) && map == map_q));
  assert property (table_valid |-> agd_width_lanes(map.width) <= NumLanes);
  assert property (table_valid |-> $countones(lane_in_map) <= agd_width_lanes(map.width));
`endif

endmodule
