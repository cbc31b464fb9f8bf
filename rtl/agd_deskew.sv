// Receive lanes: deskew, marker alignment, flit framing and beat assembly.
module agd_deskew
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    localparam int unsigned PhysLanes = agd_phys_lanes(Cfg),
    localparam int unsigned BeatBits = agd_beat_bits(Cfg)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  agd_rx_mode_e                                mode,
    input  agd_lane_map_t                               map,
    input  logic                                        flush,
    input  logic               [   PhysLanes-1:0][31:0] phy_rx_data,
    input  logic               [   PhysLanes-1:0]       phy_rx_valid,
    output logic                                        out_valid,
    output logic               [    BeatBits-1:0]       out_data,
    output logic                                        out_last,
    output logic                                        out_cut,            // padding beat
    output logic                                        aligned,
    output logic                                        overflow,
    output logic               [   PhysLanes-1:0]       overflow_lanes,
    output logic                                        misaligned,
    output logic                                        marker_seen,
    output logic                                        far_rx_ready,
    output logic               [MapEpochBits-1:0]       far_rx_epoch,
    output logic                                        far_retrain,        // retrain row seen
    output agd_retrain_cause_e                          far_retrain_cause,
    output logic               [   PhysLanes-1:0]       lane_marker_err,
    output logic               [   PhysLanes-1:0]       lane_prbs_err,
    output logic               [   PhysLanes-1:0]       lane_valid_drop,
    output logic               [   PhysLanes-1:0]       prbs_locked
);

  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned FlitBeats = agd_flit_beats(Cfg);
  localparam int unsigned BeatIndexBits = $clog2(FlitBeats);
  localparam int unsigned CountBits = $clog2(PhysLanes + 1);
  localparam int unsigned SettleBits = $clog2(Cfg.SkewMax + 2);
  localparam logic [BeatIndexBits-1:0] LastBeat = BeatIndexBits'(FlitBeats - 1);

  typedef enum logic [1:0] {
    AlignIdle,
    AlignSettle,  // discard words until no marker row is in flight
    AlignHunt,
    AlignLocked
  } align_state_e;

  typedef enum logic [1:0] {
    FrameIdle,
    FrameFiller,  // rows after a lone marker row, not delivered
    FrameData
  } frame_state_e;

  // Rows per beat minus one at each width
  function automatic logic [1:0] last_row_of_beat(agd_width_e lanes);
    int unsigned rows;
    rows = NumLanes / agd_width_lanes(lanes);
    return (rows == 0) ? 2'd0 : 2'(rows - 1);
  endfunction

  // LANE TABLE
  logic                                          table_valid;
  agd_width_e                                    width;
  logic       [MapEpochBits-1:0]                 epoch;
  logic       [   PhysLanes-1:0]                 in_map;
  logic       [   PhysLanes-1:0][LaneIdBits-1:0] lane_logical;
  logic       [    NumLanes-1:0][LaneIdBits-1:0] logical_lane;

  agd_lane_map #(
      .Cfg(Cfg)
  ) u_lane_map (
      .clk         (clk),
      .rst_n       (rst_n),
      .map         (map),
      .map_next    ('0),
      .table_valid (table_valid),
      .width       (width),
      .epoch       (epoch),
      .lane_in_map (in_map),
      .lane_logical(lane_logical),
      .logical_lane(logical_lane)
  );

  // LANES
  align_state_e                       align_q;
  logic                               lane_restart;
  logic                               fifo_enable;
  logic                               discard;
  logic                               hunt;
  logic                               pop_all;
  logic                               spare_hold;
  logic                               skip_bound;
  logic                               hunt_mode;
  logic         [PhysLanes-1:0]       holding;
  logic         [PhysLanes-1:0]       held_too_long;
  logic         [PhysLanes-1:0]       empty;
  logic         [PhysLanes-1:0][31:0] head_word;
  logic         [PhysLanes-1:0]       head_marker;
  logic         [PhysLanes-1:0]       head_epoch_ok;
  logic         [PhysLanes-1:0]       head_retrain;
  logic         [PhysLanes-1:0]       prbs_report;

  assign hunt_mode = (mode == RxAlign || mode == RxActive) && table_valid;
  assign spare_hold = mode != RxOff;
  assign skip_bound = mode == RxTrain;
  assign fifo_enable = align_q != AlignIdle;
  assign discard = align_q == AlignSettle || align_q == AlignHunt;
  assign hunt = align_q == AlignHunt;

  always_comb begin
    for (int p = 0; p < int'(PhysLanes); p++) begin
      prbs_report[p] = mode == RxTrain || (spare_hold && !in_map[p]);
    end
  end

  for (genvar p = 0; p < int'(PhysLanes); p++) begin : g_lane
    agd_deskew_lane #(
        .Cfg (Cfg),
        .Lane(p)
    ) u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .phy_data     (phy_rx_data[p]),
        .phy_valid    (phy_rx_valid[p]),
        .in_map       (in_map[p]),
        .logical      (lane_logical[p]),
        .epoch        (epoch),
        .fifo_enable  (fifo_enable && in_map[p]),
        .restart      (lane_restart),
        .discard      (discard),
        .hunt         (hunt),
        .pop_all      (pop_all && in_map[p]),
        .spare_hold   (spare_hold),
        .skip_bound   (skip_bound),
        .prbs_report  (prbs_report[p]),
        .holding      (holding[p]),
        .held_too_long(held_too_long[p]),
        .empty        (empty[p]),
        .head_word    (head_word[p]),
        .head_marker  (head_marker[p]),
        .head_epoch_ok(head_epoch_ok[p]),
        .head_retrain (head_retrain[p]),
        .prbs_err     (lane_prbs_err[p]),
        .prbs_locked  (prbs_locked[p]),
        .valid_drop   (lane_valid_drop[p])
    );
  end

  // ALIGNMENT
  logic                  all_holding;
  logic                  too_long;
  logic                  release_lanes;
  logic                  overflow_now;
  logic                  underflow;
  logic                  slip_q;
  logic                  restart;
  logic [SettleBits-1:0] settle_q;
  logic                  marker_in_flight;

  assign all_holding = (&(holding | ~in_map)) && (|in_map);
  assign too_long = |(held_too_long & in_map);
  assign overflow_now = align_q == AlignHunt && too_long;
  assign release_lanes = align_q == AlignHunt && all_holding && !too_long;
  assign underflow = align_q == AlignLocked && |(empty & in_map);
  assign restart = flush || overflow_now || underflow || slip_q;
  assign lane_restart = align_q == AlignIdle || restart || !hunt_mode;
  assign pop_all = release_lanes || (align_q == AlignLocked && !underflow);

  // The hunt starts after SkewMax + 1 cycles without a marker word on any map lane. Every
  // lane then sees the same marker row first, even the first row of a run.
  assign marker_in_flight = |(head_marker & ~empty & in_map);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_q  <= AlignIdle;
      settle_q <= '0;
    end else if (!hunt_mode) begin
      align_q <= AlignIdle;
    end else if (align_q == AlignIdle || restart) begin
      align_q  <= AlignSettle;
      settle_q <= '0;
    end else begin
      case (align_q)
        AlignSettle: begin
          if (marker_in_flight) begin
            settle_q <= '0;
          end else begin
            settle_q <= settle_q + 1'b1;
            if (settle_q == SettleBits'(Cfg.SkewMax)) begin
              align_q <= AlignHunt;
            end
          end
        end
        AlignHunt: begin
          if (release_lanes) begin
            align_q <= AlignLocked;
          end
        end
        default: ;
      endcase
    end
  end

  // ROW REGISTER
  logic                       row_valid_q;
  logic                       row_first_q;
  logic [PhysLanes-1:0][31:0] row_word_q;
  logic [PhysLanes-1:0]       row_flag_q;
  logic [PhysLanes-1:0]       row_epoch_q;
  logic [PhysLanes-1:0]       row_retrain_q;  // retrain word of the map's epoch

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q   <= 1'b0;
      row_first_q   <= 1'b0;
      row_flag_q    <= '0;
      row_epoch_q   <= '0;
      row_retrain_q <= '0;
    end else begin
      row_valid_q   <= pop_all && !restart && hunt_mode;
      row_first_q   <= release_lanes && !restart && hunt_mode;
      row_flag_q    <= head_marker & in_map;
      row_epoch_q   <= head_marker & head_epoch_ok & in_map;
      row_retrain_q <= head_retrain & head_epoch_ok & in_map;
    end
  end

  always_ff @(posedge clk) begin
    row_word_q <= head_word;
  end

  // FRAMING
  frame_state_e                 frame_q;
  logic         [          1:0] run_q;  // consecutive marker rows, saturating
  logic         [          2:0] row_in_flit_q;
  logic         [PhysLanes-1:0] prev_flag_q;
  logic         [PhysLanes-1:0] early_q;  // marker in the row before the run
  logic         [PhysLanes-1:0] missed_q;  // marker missing in a row of the run
  logic                         run_epoch_q;  // the run carries the map's epoch
  logic         [CountBits-1:0] epoch_flag_count;
  logic                         run_end;
  logic         [CountBits-1:0] flag_count;
  logic         [CountBits-1:0] half_width;
  logic         [          2:0] last_row_of_flit;
  logic                         framing;
  logic                         in_flits;
  logic                         recognized;
  logic                         marker_row;
  logic                         retrain_row;
  logic         [CountBits-1:0] retrain_count;
  logic                         slip;
  logic                         flit_start;
  logic                         flit_row;
  logic         [          2:0] row_in_flit;
  logic         [PhysLanes-1:0] prev_flag;
  logic         [          1:0] run;

  always_comb begin
    case (width)
      Width32: last_row_of_flit = 3'd1;
      Width16: last_row_of_flit = 3'd3;
      default: last_row_of_flit = 3'd7;
    endcase
  end

  assign half_width = CountBits'(agd_width_lanes(width) / 2);
  assign flag_count = CountBits'($countones(row_flag_q));
  assign framing = row_valid_q && (frame_q != FrameIdle || row_first_q);
  assign prev_flag = row_first_q ? '0 : prev_flag_q;
  assign run = row_first_q ? 2'd0 : run_q;
  assign in_flits = !row_first_q && frame_q == FrameData;
  assign epoch_flag_count = CountBits'($countones(row_epoch_q));
  assign recognized = flag_count > half_width;
  assign marker_row = framing && recognized;
  assign retrain_count = CountBits'($countones(row_retrain_q));
  assign retrain_row = framing && mode == RxActive && retrain_count > half_width;

  // A lane has slipped when it misses its marker in a row of a marker run and shows it in the
  // row before or after the run. A data word that only looks like a marker next to a run is
  // not enough, because that happens about once in 2^23 words.
  assign run_end = framing && !recognized && !retrain_row && run != 2'd0;
  assign slip = run_end && |((early_q | row_flag_q) & missed_q);

  // Rows after a lone marker row are ALIGN filler. A run of two or more starts flits, which
  // then follow back to back until the next marker row. Flits after a run of another epoch
  // are striped under a map this receiver does not hold, so they are taken as filler.
  always_comb begin
    flit_start = 1'b0;
    flit_row   = 1'b0;
    if (framing && !recognized && !retrain_row && !slip) begin
      if ((run == 2'd2 && run_epoch_q) || (run == 2'd0 && in_flits && row_in_flit_q == '0)) begin
        flit_start = 1'b1;
        flit_row   = 1'b1;
      end else if (run == 2'd0 && in_flits) begin
        flit_row = 1'b1;
      end
    end
  end

  assign row_in_flit = flit_start ? 3'd0 : row_in_flit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= FrameIdle;
      run_q <= '0;
      row_in_flit_q <= '0;
      prev_flag_q <= '0;
      early_q <= '0;
      missed_q <= '0;
      run_epoch_q <= 1'b0;
      slip_q <= 1'b0;
    end else begin
      slip_q <= slip;
      // Framing stops at a retrain row and stays off until the mode changes or the lanes
      // realign, because only PRBS rows follow it.
      if (restart || !hunt_mode || slip || retrain_row) begin
        frame_q <= FrameIdle;
        run_q <= '0;
        row_in_flit_q <= '0;
        prev_flag_q <= '0;
      end else if (framing) begin
        prev_flag_q <= row_flag_q;
        if (recognized) begin
          frame_q <= FrameFiller;
          run_q <= (run == 2'd2) ? 2'd2 : run + 1'b1;
          run_epoch_q <= epoch_flag_count > half_width;
          row_in_flit_q <= '0;
          if (run == 2'd0) begin
            early_q  <= prev_flag;
            missed_q <= in_map & ~row_flag_q;
          end else begin
            missed_q <= missed_q | (in_map & ~row_flag_q);
          end
        end else if (flit_row) begin
          frame_q <= FrameData;
          run_q <= '0;
          row_in_flit_q <= (row_in_flit == last_row_of_flit) ? 3'd0 : row_in_flit + 1'b1;
        end else begin
          frame_q <= FrameFiller;
          run_q <= '0;
          row_in_flit_q <= '0;
        end
      end
    end
  end

  // DESCRAMBLERS
  logic [NumLanes-1:0][31:0] lane_data;
  logic [NumLanes-1:0][31:0] descrambled;

  // Logical lane i is the i-th lane of the map in ascending order, so it sits on a physical
  // lane from i to i + PhysLanes - W, W being the narrowest width that has lane i. The
  // concentrator only looks there.
  function automatic int unsigned lane_span(int unsigned lane);
    if (lane < agd_width_lanes(Width8)) return PhysLanes - agd_width_lanes(Width8);
    if (lane < agd_width_lanes(Width16)) return PhysLanes - agd_width_lanes(Width16);
    return PhysLanes - agd_width_lanes(Width32);
  endfunction

  always_comb begin
    for (int i = 0; i < int'(NumLanes); i++) begin
      lane_data[i] = '0;
      for (int offset = 0; offset <= int'(lane_span(i)); offset++) begin
        if (logical_lane[i] == LaneIdBits'(i + offset)) begin
          lane_data[i] = row_word_q[i+offset];
        end
      end
    end
  end

  for (genvar i = 0; i < int'(NumLanes); i++) begin : g_descrambler
    agd_scrambler u_descrambler (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (marker_row),
        .seed    (agd_prbs_seed(LaneIdBits'(i))),
        .advance (framing && !marker_row),
        .data_in (lane_data[i]),
        .data_out(descrambled[i])
    );
  end

  // BEAT ASSEMBLY
  logic                           deliver_q;  // the flit in progress goes out
  logic                           deliver;
  logic                           deliver_row;
  logic [              1:0]       row_in_beat;
  logic                           beat_done;
  logic [BeatIndexBits-1:0]       beats_out_q;
  logic                           abandon;
  logic                           pad;
  logic                           padding_q;
  logic [     NumLanes-1:0][31:0] staging_q;
  logic [     NumLanes-1:0][31:0] beat_word;
  logic [     NumLanes-1:0]       in_row;
  logic                           out_valid_q;
  logic                           out_last_q;
  logic                           out_cut_q;
  logic [     NumLanes-1:0][31:0] out_data_q;

  // A flit that starts while an abandoned one is still being padded is not delivered.
  assign deliver = flit_start ? mode == RxActive && !padding_q : deliver_q;
  assign deliver_row = flit_row && deliver && !restart;

  always_comb begin
    case (width)
      Width32: row_in_beat = '0;
      Width16: row_in_beat = (NumLanes >= 32) ? {1'b0, row_in_flit[0]} : 2'd0;
      default: row_in_beat = (NumLanes >= 32) ? row_in_flit[1:0] : 2'd0;
    endcase
  end

  // Beat word j comes from logical lane j mod W in row j / W of the beat.
  always_comb begin
    for (int j = 0; j < int'(NumLanes); j++) begin
      case (width)
        Width32: begin
          in_row[j] = 1'b1;
          beat_word[j] = descrambled[j];
        end
        Width16: begin
          in_row[j] = 2'(j / 16) == row_in_beat;
          beat_word[j] = descrambled[j%16];
        end
        default: begin
          in_row[j] = 2'(j / 8) == row_in_beat;
          beat_word[j] = descrambled[j%8];
        end
      endcase
    end
  end

  assign beat_done = deliver_row && row_in_beat == last_row_of_beat(width);

  // A flit whose first beat is out is always completed, with zero beats marked as cut if framing
  // is lost, so the CRC checker and unpacker never see a short flit.
  assign abandon = beats_out_q != '0 && !padding_q && !deliver_row &&
      (frame_q == FrameIdle || restart || !hunt_mode || slip || marker_row || retrain_row);
  assign pad = padding_q || abandon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deliver_q   <= 1'b0;
      beats_out_q <= '0;
      padding_q   <= 1'b0;
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_cut_q   <= 1'b0;
    end else begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_cut_q   <= 1'b0;
      if (flit_start) begin
        deliver_q <= deliver;
      end
      padding_q <= pad && beats_out_q != LastBeat;
      if (beat_done || pad) begin
        out_valid_q <= 1'b1;
        out_last_q  <= beats_out_q == LastBeat;
        out_cut_q   <= pad;
        beats_out_q <= (beats_out_q == LastBeat) ? '0 : beats_out_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < int'(NumLanes); j++) begin
      if (deliver_row && in_row[j]) begin
        staging_q[j] <= beat_word[j];
      end
    end
    if (beat_done) begin
      for (int j = 0; j < int'(NumLanes); j++) begin
        out_data_q[j] <= in_row[j] ? beat_word[j] : staging_q[j];
      end
    end else if (pad) begin
      out_data_q <= '0;
    end
  end

  assign out_valid = out_valid_q;
  assign out_last  = out_last_q;
  assign out_cut   = out_cut_q;
  assign out_data  = out_data_q;
  assign aligned   = align_q == AlignLocked || beats_out_q != '0 || out_valid_q;

  // STATUS
  logic [CountBits-1:0] ready_count;
  logic [MapEpochBits-1:0][CountBits-1:0] epoch_count;
  logic [3:0][CountBits-1:0] cause_count;
  logic [3:0] cause_vote;

  always_comb begin
    cause_count = '0;
    for (int p = 0; p < int'(PhysLanes); p++) begin
      if (row_retrain_q[p]) begin
        for (int b = 0; b < 4; b++) begin
          cause_count[b] = cause_count[b] + CountBits'(row_word_q[p][19+b]);
        end
      end
    end
    for (int b = 0; b < 4; b++) begin
      cause_vote[b] = {cause_count[b], 1'b0} > {1'b0, retrain_count};
    end
  end

  always_comb begin
    ready_count = '0;
    epoch_count = '0;
    for (int p = 0; p < int'(PhysLanes); p++) begin
      if (row_flag_q[p]) begin
        ready_count = ready_count + CountBits'(row_word_q[p][23]);
        for (int b = 0; b < int'(MapEpochBits); b++) begin
          epoch_count[b] = epoch_count[b] + CountBits'(row_word_q[p][19+b]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow <= 1'b0;
      misaligned <= 1'b0;
      marker_seen <= 1'b0;
      far_rx_ready <= 1'b0;
      far_rx_epoch <= '0;
      lane_marker_err <= '0;
      far_retrain <= 1'b0;
      far_retrain_cause <= RetrainCrc;
    end else begin
      overflow <= overflow_now;
      misaligned <= (slip || underflow) && mode == RxActive;
      marker_seen <= marker_row;
      far_retrain <= retrain_row;
      if (retrain_row) far_retrain_cause <= agd_retrain_cause_e'(cause_vote);
      lane_marker_err <= marker_row ? in_map & ~row_flag_q : '0;
      if (marker_row) begin
        far_rx_ready <= {ready_count, 1'b0} > {1'b0, flag_count};
        for (int b = 0; b < int'(MapEpochBits); b++) begin
          far_rx_epoch[b] <= {epoch_count[b], 1'b0} > {1'b0, flag_count};
        end
      end
    end
  end

  // OVERFLOW ATTRIBUTION
  // A lane counts as holding only if it held in the cycle before the overflow, so a marker that
  // arrives in the overflow cycle (SkewMax + 1 words behind the first) counts as late. When fewer
  // than half of the map's lanes hold, the holding lanes are early and are named. Otherwise the
  // lanes that do not hold are late and are named. The names follow overflow by one cycle to
  // keep the lane count off the hunt's critical path.
  logic [PhysLanes-1:0] held_q;
  logic [PhysLanes-1:0] overflow_held_q;
  logic [CountBits-1:0] held_count;
  logic                 held_early;

  assign held_count = CountBits'($countones(overflow_held_q));
  assign held_early = held_count < half_width;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      overflow_held_q <= '0;
      overflow_lanes <= '0;
    end else begin
      held_q <= holding & in_map;
      if (overflow_now) begin
        overflow_held_q <= held_q;
      end
      if (!overflow) begin
        overflow_lanes <= '0;
      end else if (held_early) begin
        overflow_lanes <= overflow_held_q;
      end else begin
        overflow_lanes <= in_map & ~overflow_held_q;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [BeatIndexBits-1:0] beats_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_seen_q <= '0;
    end else if (out_valid) begin
      beats_seen_q <= out_last ? '0 : beats_seen_q + 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A map that fills its width keeps every logical lane in its span. Unsigned, so a lane
  // below i wraps past the span.
  logic [NumLanes-1:0] lane_in_span;
  always_comb begin
    for (int i = 0; i < int'(NumLanes); i++) begin
      lane_in_span[i] = $countones(in_map) != int'(agd_width_lanes(width)) ||
          i >= int'(agd_width_lanes(width)) || 7'(logical_lane[i]) - 7'(i) <= 7'(lane_span(i));
    end
  end

  a_lanes_in_span :
  assert property (table_valid |-> &lane_in_span);

  // Every map lane is released in the same cycle
  assert property (pop_all |-> ((holding | ~in_map) == '1) || align_q == AlignLocked);
  assert property (align_q == AlignHunt ##1 align_q == AlignLocked |-> $past(all_holding));

  // No beat while not aligned, and out_last on every FlitBeats-th beat
  assert property (out_valid |-> aligned);
  assert property (out_valid |-> out_last == (beats_seen_q == LastBeat));
  assert property (out_valid && out_cut && !out_last |=> out_valid && out_cut);

  // Nothing is framed between a retrain row and the next realignment
  assert property (retrain_row && !restart && hunt_mode |=> !framing || row_first_q);

  // Flit rows follow each other, and overflow never goes unreported
  assert property (flit_row && !flit_start |-> row_in_flit_q != '0);
  assert property (align_q == AlignHunt && too_long |=> overflow);
  assert property (overflow |=> overflow_lanes != '0);
  assert property (overflow_lanes != '0 |-> $past(overflow) && (overflow_lanes & ~in_map) == '0);
  assert property (table_valid |-> agd_width_lanes(width) <= NumLanes);
  assert property (!$isunknown({mode, flush, phy_rx_valid}));

  // Spare marker words are skipped in every mode that reports PRBS errors
  assert property (prbs_report != '0 |-> spare_hold);
`endif

endmodule
