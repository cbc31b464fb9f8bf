// Lane distributor: beats to rows, scrambling, marker rows and the lane map.
module agd_lane_dist
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    localparam int unsigned PhysLanes = agd_phys_lanes(Cfg),
    localparam int unsigned BeatBits = agd_beat_bits(Cfg)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  agd_tx_mode_e                                mode,
    input  agd_lane_map_t                               map,
    input  agd_tx_mode_e                                mode_next,
    input  agd_lane_map_t                               map_next,
    output agd_tx_mode_e                                mode_applied,
    output logic               [MapEpochBits-1:0]       map_epoch_applied,
    input  logic               [   PhysLanes-1:0]       lane_en,
    input  logic                                        rx_ready,
    input  logic               [MapEpochBits-1:0]       rx_map_epoch,
    input  logic                                        marker_req,
    input  agd_retrain_cause_e                          retrain_cause,
    input  logic                                        flush,
    input  logic                                        in_valid,
    output logic                                        in_ready,
    input  logic               [    BeatBits-1:0]       in_data,
    input  logic                                        in_last,
    output logic               [             1:0]       take_wait,
    output logic               [             2:0]       beat_rows,
    output logic               [   PhysLanes-1:0][31:0] phy_tx_data,
    output logic               [   PhysLanes-1:0]       phy_tx_valid,
    output logic               [   PhysLanes-1:0]       phy_tx_lane_en
);

  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned FlitBeats = agd_flit_beats(Cfg);
  localparam int unsigned BeatIndexBits = $clog2(FlitBeats);
  localparam int unsigned RowCountBits = $clog2(Cfg.MarkerRows + 1);
  localparam logic [BeatIndexBits-1:0] LastBeat = BeatIndexBits'(FlitBeats - 1);

  typedef enum logic [2:0] {
    RowOff,
    RowPrbs,
    RowMarker,
    RowFiller,  // scrambled zeros between ALIGN marker rows
    RowData,
    RowRetrain
  } row_kind_e;

  localparam int unsigned RetrainRows = 2;

  // Rows per beat minus one at each width
  function automatic logic [1:0] last_row(agd_width_e width);
    int unsigned rows;
    rows = NumLanes / agd_width_lanes(width);
    return (rows == 0) ? 2'd0 : 2'(rows - 1);
  endfunction

  // LANE TABLE
  logic                                          table_valid;
  agd_width_e                                    table_width;
  logic       [MapEpochBits-1:0]                 table_epoch;
  logic       [   PhysLanes-1:0]                 table_in_map;
  logic       [   PhysLanes-1:0][LaneIdBits-1:0] table_logical;
  // The inverse table serves the receiver only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [    NumLanes-1:0][LaneIdBits-1:0] table_logical_lane;
  /* verilator lint_on UNUSEDSIGNAL */

  agd_lane_map #(
      .Cfg          (Cfg),
      .ValidFromNext(1'b1)
  ) u_lane_map (
      .clk         (clk),
      .rst_n       (rst_n),
      .map         (map),
      .map_next    (map_next),
      .table_valid (table_valid),
      .width       (table_width),
      .epoch       (table_epoch),
      .lane_in_map (table_in_map),
      .lane_logical(table_logical),
      .logical_lane(table_logical_lane)
  );

  // APPLIED MODE AND MAP
  agd_tx_mode_e mode_q;
  agd_lane_map_t map_q;
  agd_width_e width_q;
  logic [MapEpochBits-1:0] epoch_q;
  logic [PhysLanes-1:0] in_map_q;
  logic [PhysLanes-1:0][LaneIdBits-1:0] logical_q;

  // SCHEDULE
  row_kind_e kind_q;  // row in the output stage
  row_kind_e kind_d;
  logic [1:0] row_q;  // row within the beat
  logic [1:0] row_d;
  logic [BeatIndexBits-1:0] beat_index_q;
  logic [BeatIndexBits-1:0] beat_index_d;
  logic [RowCountBits-1:0] rows_since_q;  // non-marker rows since a marker row
  logic [1:0] run_q;  // consecutive marker rows, saturating
  logic force_marker_q;
  logic marker_req_q;
  logic [BeatBits-1:0] beat_q;
  logic rx_ready_q;
  logic [MapEpochBits-1:0] rx_map_epoch_q;
  logic [1:0] retrain_left_q;  // retrain rows still to send
  logic [1:0] retrain_left_d;
  agd_retrain_cause_e retrain_cause_q;

  logic last_row_of_beat;
  logic mid_flit;
  logic apply;
  logic change_q;  // mode or map differs from the applied copy
  agd_tx_mode_e next_mode;
  agd_lane_map_t next_map;
  logic marker_needed;
  logic take_next;
  logic take_first;
  logic take;
  logic accept;

  assign last_row_of_beat = row_q == last_row(width_q);
  assign mid_flit = !flush && kind_q == RowData && !(last_row_of_beat && beat_index_q == LastBeat);
  // The compare with the applied mode and map is made a cycle early, from the next mode and map
  // of the link manager, so that apply and in_ready start from flops.
  assign apply = !mid_flit && table_valid && change_q;
  assign next_mode = apply ? mode : mode_q;
  assign next_map = apply ? map : map_q;

  // Every marker insertion in ACTIVE is a run of at least two rows. A lone marker row is the
  // ALIGN pattern, which the receiver does not frame into flits.
  assign marker_needed = force_marker_q || apply || flush || marker_req_q || marker_req ||
      run_q == 2'd1 || rows_since_q >= RowCountBits'(Cfg.MarkerRows);

  always_comb begin
    kind_d = kind_q;
    row_d = row_q;
    beat_index_d = beat_index_q;
    retrain_left_d = '0;
    take_next = 1'b0;
    take_first = 1'b0;
    if (mid_flit) begin
      kind_d = RowData;
      if (last_row_of_beat) begin
        row_d = '0;
        beat_index_d = beat_index_q + 1'b1;
        take_next = 1'b1;
      end else begin
        row_d = row_q + 1'b1;
      end
    end else begin
      row_d = '0;
      beat_index_d = '0;
      case (next_mode)
        TxOff: kind_d = RowOff;
        TxPrbs: begin
          // Leaving ACTIVE for a retrain: the far receiver stops framing on the retrain rows
          if (apply && mode_q == TxActive) begin
            kind_d = RowRetrain;
            retrain_left_d = 2'(RetrainRows - 1);
          end else if (retrain_left_q != '0) begin
            kind_d = RowRetrain;
            retrain_left_d = retrain_left_q - 1'b1;
          end else begin
            kind_d = RowPrbs;
          end
        end
        TxAlign: begin
          if (force_marker_q || apply || flush ||
              rows_since_q >= RowCountBits'(Cfg.AlignMarkerRows - 1)) begin
            kind_d = RowMarker;
          end else begin
            kind_d = RowFiller;
          end
        end
        default: begin
          if (marker_needed) begin
            kind_d = RowMarker;
          end else begin
            take_first = 1'b1;
            kind_d = in_valid ? RowData : RowMarker;
          end
        end
      endcase
    end
  end

  // Outside ACTIVE every beat offered is dropped. A flit stamped before the map change would
  // otherwise go out after ALIGN with a stale receiver status, and the replay engine resends
  // every unacknowledged flit on resuming anyway.
  assign take     = !flush && (take_next || take_first);
  assign in_ready = take || (!flush && mode_q != TxActive);
  assign accept   = in_valid && take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= TxOff;
      map_q <= '0;
      change_q <= 1'b0;
      width_q <= Width8;
      epoch_q <= '0;
      in_map_q <= '0;
      logical_q <= '0;
      kind_q <= RowOff;
      row_q <= '0;
      beat_index_q <= '0;
      rows_since_q <= '0;
      run_q <= '0;
      force_marker_q <= 1'b0;
      marker_req_q <= 1'b0;
      rx_ready_q <= 1'b0;
      rx_map_epoch_q <= '0;
      retrain_left_q <= '0;
      retrain_cause_q <= RetrainCrc;
    end else begin
      if (apply) begin
        mode_q <= mode;
        map_q <= map;
        width_q <= table_width;
        epoch_q <= table_epoch;
        in_map_q <= table_in_map;
        logical_q <= table_logical;
      end
      change_q <= mode_next != next_mode || map_next != next_map;

      kind_q <= kind_d;
      row_q <= row_d;
      beat_index_q <= beat_index_d;
      retrain_left_q <= retrain_left_d;
      if (apply && mode_q == TxActive) retrain_cause_q <= retrain_cause;

      if (kind_d == RowMarker) begin
        rows_since_q <= '0;
        run_q <= (run_q == 2'd2) ? 2'd2 : run_q + 1'b1;
      end else begin
        run_q <= '0;
        if ((kind_d == RowData || kind_d == RowFiller) &&
            rows_since_q != RowCountBits'(Cfg.MarkerRows)) begin
          rows_since_q <= rows_since_q + 1'b1;
        end
      end

      force_marker_q <= (force_marker_q || flush || apply) && kind_d != RowMarker;
      marker_req_q <= (marker_req_q || marker_req) && kind_d != RowMarker;

      rx_ready_q <= rx_ready;
      rx_map_epoch_q <= rx_map_epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      beat_q <= in_data;
    end
  end

  // SCRAMBLERS
  logic [NumLanes-1:0][31:0] row_word;
  logic [NumLanes-1:0][31:0] scrambled;
  logic                      scrambler_load;
  logic                      scrambler_advance;

  // Word i of row r of a beat is beat word r * width + i.
  always_comb begin
    for (int i = 0; i < int'(NumLanes); i++) begin
      int unsigned index;
      case (width_q)
        Width32: index = i;
        Width16: index = (i < 16) ? 16 * int'(row_q) + i : NumLanes;
        default: index = (i < 8) ? 8 * int'(row_q) + i : NumLanes;
      endcase
      row_word[i] = '0;
      if (kind_q == RowData && index < NumLanes) begin
        row_word[i] = beat_q[32*index+:32];
      end
    end
  end

  assign scrambler_load = flush || kind_q == RowMarker;
  assign scrambler_advance = kind_q == RowData || kind_q == RowFiller;

  for (genvar i = 0; i < int'(NumLanes); i++) begin : g_scrambler
    agd_scrambler u_scrambler (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (scrambler_load),
        .seed    (agd_prbs_seed(LaneIdBits'(i))),
        .advance (scrambler_advance),
        .data_in (row_word[i]),
        .data_out(scrambled[i])
    );
  end

  // PRBS OUTSIDE THE MAP
  logic [PhysLanes-1:0][31:0] prbs_word;
  logic                       prbs_advance;
  logic                       prbs_seeded_q;

  // The generators leave reset with a fixed state, so the lane seeds are loaded in the first
  // cycle after reset and again at every flush.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_seeded_q <= 1'b0;
    end else begin
      prbs_seeded_q <= 1'b1;
    end
  end

  assign prbs_advance = kind_q != RowMarker && kind_q != RowRetrain && kind_q != RowOff;

  for (genvar p = 0; p < int'(PhysLanes); p++) begin : g_prbs
    agd_scrambler u_prbs (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (flush || !prbs_seeded_q),
        .seed    (agd_prbs_seed(LaneIdBits'(p))),
        .advance (prbs_advance),
        .data_in ('0),
        .data_out(prbs_word[p])
    );
  end

  // PHY OUTPUT REGISTER
  logic [PhysLanes-1:0][31:0] marker_word;
  logic [PhysLanes-1:0][31:0] retrain_word;
  logic [PhysLanes-1:0][31:0] lane_word;

  // Lanes outside the map send a spare marker with their physical number
  for (genvar p = 0; p < int'(PhysLanes); p++) begin : g_marker
    assign marker_word[p] = agd_marker_make(
        in_map_q[p] ? logical_q[p] : LaneIdBits'(p),
        !in_map_q[p],
        epoch_q,
        rx_map_epoch_q,
        rx_ready_q
    );
  end

  // Lanes outside the map send their spare marker in a retrain row
  for (genvar p = 0; p < int'(PhysLanes); p++) begin : g_retrain
    assign retrain_word[p] = in_map_q[p] ? agd_retrain_word_make(
        logical_q[p], epoch_q, retrain_cause_q
    ) : marker_word[p];
  end

  always_comb begin
    for (int p = 0; p < int'(PhysLanes); p++) begin
      if (kind_q == RowMarker) begin
        lane_word[p] = marker_word[p];
      end else if (kind_q == RowRetrain) begin
        lane_word[p] = retrain_word[p];
      end else if (kind_q != RowPrbs && in_map_q[p]) begin
        lane_word[p] = scrambled[logical_q[p]];
      end else begin
        lane_word[p] = prbs_word[p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_tx_valid   <= '0;
      phy_tx_lane_en <= '0;
    end else begin
      phy_tx_valid   <= (kind_q == RowOff) ? '0 : lane_en;
      phy_tx_lane_en <= lane_en;
    end
  end

  always_ff @(posedge clk) begin
    phy_tx_data <= lane_word;
  end

  // TRANSMIT LOOKAHEAD
  assign take_wait = (kind_q == RowData) ? last_row(width_q) - row_q : '0;
  assign beat_rows = 3'(last_row(width_q)) + 3'd1;

  assign mode_applied = mode_q;
  assign map_epoch_applied = epoch_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Beats of a flit follow each other without a gap
  assert property (take_next && !flush |-> in_valid);
  assert property (accept |-> in_last == (kind_d == RowData && beat_index_d == LastBeat));
  assert property (in_valid && !in_ready && !flush |=> in_valid && $stable(
      in_data
  ) && $stable(
      in_last
  ));

  // Beats are dropped only outside ACTIVE
  assert property (in_valid && in_ready && !accept |-> mode_q != TxActive);
  assert property (3'(take_wait) < beat_rows);

  // Retrain rows come only between ACTIVE and the PRBS rows of a retrain
  assert property (kind_d == RowRetrain |-> next_mode == TxPrbs && !mid_flit);
  assert property (apply && mode_q == TxActive && mode == TxPrbs |-> kind_d == RowRetrain);

  // Registered compare matches the applied mode and map
  assert property (change_q == (mode != mode_q || map != map_q));

  // Mode and map change only between flits
  assert property (mid_flit |=> $stable(mode_q) && $stable(map_q));
  assert property (apply |-> agd_width_lanes(map.width) <= NumLanes);

  // Lanes outside TxOff carry a word every cycle
  assert property (kind_q != RowOff |=> phy_tx_valid == $past(lane_en));
  assert property (!$isunknown({mode, flush, marker_req, in_valid}));
`endif

endmodule
