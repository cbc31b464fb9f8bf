// Link state machine of the receive direction, with the PRBS test and the map computation.
module agd_link_mgr_rx
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    localparam int unsigned PhysLanes = agd_phys_lanes(Cfg)
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] prbs_test_clocks,
    input logic [15:0] sb_timeout,
    input agd_width_e max_width,
    input logic [PhysLanes-1:0] lane_allowed,  // not disabled by software
    input logic param_done,
    input logic link_reset,
    input logic force_down,
    input logic far_retrain,  // far transmitter asks for a retrain
    input agd_retrain_cause_e far_cause,
    input logic sw_retrain,
    input logic crc_retrain,  // consecutive CRC failures
    input logic misaligned,
    input logic overflow,
    input logic lane_fail,  // a lane of the map was marked failed
    input logic retrain_done,  // our own request acknowledged
    input logic retrain_sw_done,
    input logic map_done,
    input logic aligned,
    input logic [PhysLanes-1:0] prbs_locked,
    input logic [PhysLanes-1:0] candidates,  // enabled, not failed, not dead
    input logic [PhysLanes-1:0] over,
    output agd_link_state_e rx_state,
    output agd_rx_mode_e rx_mode,
    output agd_lane_map_t rx_map,
    output logic rx_ready,
    output logic [MapEpochBits-1:0] rx_map_epoch,
    output logic align_flush,  // pulse, entering ALIGN
    output logic map_req,  // pulse, send MAP
    output logic retrain_req,  // pulse, send SbRetrain for this direction
    output logic retrain_sw_req,  // pulse, send SbRetrain for software
    output agd_retrain_cause_e retrain_cause,
    output logic retrain_start,  // pulse, entered RETRAIN or left LINK_DOWN
    output logic count_train,
    output logic lanes_down  // pulse, too few usable lanes
);

  localparam int unsigned TimerBits = 17;
  localparam int unsigned LockSettle = 16;  // clocks before an early end of the lock wait
  localparam int unsigned TrainAttempts = 4;
  localparam int unsigned OverflowLimit = 4;
  localparam int unsigned IndexBits = $clog2(PhysLanes);
  localparam int unsigned ScanBits = $clog2(PhysLanes + 1);

  typedef enum logic [1:0] {
    TrainLock,
    TrainTest,
    TrainScan,
    TrainDecide
  } train_phase_e;

  train_phase_e phase;
  logic [TimerBits-1:0] timer;
  logic [TimerBits-1:0] lock_limit;
  logic long_lock;
  logic lock_seen;
  logic [TimerBits-1:0] lock_base;  // timer at the first lock of a long wait
  logic [TimerBits-1:0] since_lock;
  logic first_lock;
  logic [$clog2(TrainAttempts)-1:0] attempts;
  logic [PhysLanes-1:0] usable;
  logic [IndexBits-1:0] scan_index;
  logic [ScanBits-1:0] scan_count;
  logic [PhysLanes-1:0] mask8;
  logic [PhysLanes-1:0] mask16;
  logic [PhysLanes-1:0] mask32;
  logic all_locked;
  logic lock_end;
  logic test_end;
  logic scan_end;

  logic wait_done;
  logic wait_sw;
  logic map_sent;
  logic seen_unaligned;
  logic [15:0] align_timer;
  logic [$clog2(OverflowLimit+1)-1:0] overflow_count;
  logic overflow_limit;
  logic align_fail;
  logic far_request;
  logic sw_trigger;
  logic active_trigger;
  logic own_trigger;

  int unsigned width_limit;
  agd_width_e limit_width;
  agd_width_e map_limit;  // width limit the map was computed under
  logic map_change;
  agd_width_e new_width;
  logic [PhysLanes-1:0] new_mask;
  logic width_ok;
  agd_lane_map_t new_map;
  agd_link_state_e state_next;

  // PRBS TEST
  // The long wait of a bring-up covers a far transmitter that enters TRAIN later. Once one
  // candidate lane has locked, that transmitter is sending PRBS on every lane, so a lane still
  // unlocked then gets the PRBS test time of a retrain and no more, within the same limit.
  assign lock_limit = (long_lock ? TimerBits'(sb_timeout) : '0) + TimerBits'(prbs_test_clocks);
  assign since_lock = timer - lock_base;
  assign all_locked = (prbs_locked & candidates) == candidates && |candidates;
  assign first_lock = phase == TrainLock && long_lock && !lock_seen &&
                      timer >= TimerBits'(LockSettle) && |(prbs_locked & candidates);
  assign lock_end = phase == TrainLock &&
                    ((all_locked && timer >= TimerBits'(LockSettle)) || timer >= lock_limit ||
                     (lock_seen && since_lock >= TimerBits'(prbs_test_clocks)));
  assign test_end = phase == TrainTest && timer >= TimerBits'(prbs_test_clocks);
  assign scan_end = phase == TrainScan && scan_index == IndexBits'(PhysLanes - 1);

  // WIDTH AND MAP
  always_comb begin
    width_limit = agd_width_lanes(max_width);
    limit_width = max_width;
    if (Cfg.NumLanes < width_limit) begin
      width_limit = Cfg.NumLanes;
      limit_width = Cfg.NumLanes >= 16 ? Width16 : Width8;
    end
    width_ok  = 1'b1;
    new_width = Width8;
    new_mask  = mask8;
    if (int'(scan_count) >= 32 && width_limit >= 32) begin
      new_width = Width32;
      new_mask  = mask32;
    end else if (int'(scan_count) >= 16 && width_limit >= 16) begin
      new_width = Width16;
      new_mask  = mask16;
    end else if (int'(scan_count) < 8) begin
      width_ok = 1'b0;
    end

    new_map = '0;
    new_map.mask = MaxPhysLanes'(new_mask);
    new_map.width = new_width;
    new_map.epoch = rx_map.epoch + 1'b1;
  end

  // RETRAIN TRIGGERS
  // Software asks for a new map by changing the width limit or by disabling a lane of the map.
  assign map_change = map_limit != limit_width || |(rx_map.mask[PhysLanes-1:0] & ~lane_allowed);
  assign overflow_limit = overflow && overflow_count == ($bits(overflow_count))'(OverflowLimit - 1);
  assign align_fail = overflow_limit || lane_fail || (map_sent && align_timer >= sb_timeout);
  // A far request that meets a retrain in progress was made under the map being replaced, so
  // only ALIGN and ACTIVE take it, and only on the epoch of the request (checked by the caller).
  // In ALIGN such a request comes from a far transmitter that has left the ALIGN rows, so waiting
  // for the alignment timeout would only delay the retrain. A disabled lane still in the new map
  // triggers again from ACTIVE.
  assign far_request = far_retrain && rx_state inside {LinkAlign, LinkActive};
  // CMD retrain restarts a direction waiting in ALIGN as well, because the software request it
  // sends asks the far transmitter to retrain and that transmitter takes it in ALIGN.
  assign sw_trigger = sw_retrain && rx_state inside {LinkAlign, LinkActive};
  assign active_trigger = far_retrain || sw_retrain || crc_retrain || misaligned ||
                          overflow_limit || lane_fail || map_change;
  assign own_trigger = !far_request && !sw_trigger &&
                       (rx_state == LinkActive ? active_trigger : align_fail);

  // NEXT STATE
  always_comb begin
    state_next = rx_state;
    case (rx_state)
      LinkReset: state_next = LinkParam;
      LinkParam: if (param_done) state_next = LinkTrain;
      LinkTrain: begin
        if (phase == TrainDecide) begin
          if (width_ok) state_next = LinkAlign;
          else if (attempts == ($bits(attempts))'(TrainAttempts - 1)) state_next = LinkDown;
        end
      end
      LinkAlign: begin
        if (align_fail || sw_retrain || far_retrain) state_next = LinkRetrain;
        else if (aligned && seen_unaligned) state_next = LinkActive;
      end
      LinkActive: if (active_trigger) state_next = LinkRetrain;
      LinkRetrain: begin
        if (!wait_done || (wait_sw ? retrain_sw_done : retrain_done)) state_next = LinkTrain;
      end
      // A parameter mismatch and a failed sideband hold force_down until reset, so only a
      // LINK_DOWN for too few lanes is left here.
      LinkDown: if (sw_retrain) state_next = LinkTrain;
      default: state_next = LinkReset;
    endcase

    if (force_down) state_next = LinkDown;
    else if (link_reset && !(rx_state inside {LinkReset, LinkDown})) state_next = LinkParam;
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_state <= LinkReset;
      rx_map <= '0;
      rx_map_epoch <= '0;
      map_limit <= Width8;
      phase <= TrainLock;
      timer <= '0;
      long_lock <= 1'b0;
      lock_seen <= 1'b0;
      lock_base <= '0;
      attempts <= '0;
      usable <= '0;
      scan_index <= '0;
      scan_count <= '0;
      mask8 <= '0;
      mask16 <= '0;
      mask32 <= '0;
      wait_done <= 1'b0;
      wait_sw <= 1'b0;
      map_sent <= 1'b0;
      seen_unaligned <= 1'b0;
      align_timer <= '0;
      overflow_count <= '0;
      retrain_cause <= RetrainCrc;
      align_flush <= 1'b0;
      map_req <= 1'b0;
      retrain_req <= 1'b0;
      retrain_sw_req <= 1'b0;
      retrain_start <= 1'b0;
      lanes_down <= 1'b0;
    end else begin
      rx_state <= state_next;
      align_flush <= 1'b0;
      map_req <= 1'b0;
      retrain_req <= 1'b0;
      retrain_sw_req <= 1'b0;
      retrain_start <= 1'b0;
      lanes_down <= 1'b0;

      // PRBS test, then one lane per clock into the map masks
      if (rx_state == LinkTrain) begin
        timer <= timer + 1'b1;
        case (phase)
          TrainLock: begin
            if (lock_end) begin
              phase <= TrainTest;
              timer <= '0;
            end else if (first_lock) begin
              lock_seen <= 1'b1;
              lock_base <= timer;
            end
          end
          TrainTest: begin
            if (test_end) begin
              phase <= TrainScan;
              usable <= candidates & prbs_locked & ~over;
              scan_index <= '0;
              scan_count <= '0;
              mask8 <= '0;
              mask16 <= '0;
              mask32 <= '0;
            end
          end
          TrainScan: begin
            if (usable[scan_index]) begin
              scan_count <= scan_count + 1'b1;
              mask8[scan_index] <= int'(scan_count) < 8;
              mask16[scan_index] <= int'(scan_count) < 16;
              mask32[scan_index] <= int'(scan_count) < 32;
            end
            scan_index <= scan_index + 1'b1;
            if (scan_end) phase <= TrainDecide;
          end
          TrainDecide: begin
            if (!width_ok) begin
              attempts <= attempts + 1'b1;
              phase <= TrainLock;
              timer <= '0;
              long_lock <= 1'b1;
              lock_seen <= 1'b0;
            end
          end
          default: phase <= TrainLock;
        endcase
      end

      // Entering TRAIN
      if (rx_state != LinkTrain && state_next == LinkTrain) begin
        phase <= TrainLock;
        timer <= '0;
        long_lock <= rx_state inside {LinkParam, LinkDown};
        lock_seen <= 1'b0;
        attempts <= '0;
      end
      if (rx_state == LinkDown && state_next == LinkTrain) begin
        retrain_start <= 1'b1;
        retrain_cause <= RetrainSoftware;
      end

      // Entering ALIGN: new map, old one dropped with rx_ready
      if (rx_state == LinkTrain && state_next == LinkAlign) begin
        rx_map <= new_map;
        map_limit <= limit_width;
        map_req <= 1'b1;
        align_flush <= 1'b1;
        attempts <= '0;
      end
      if (state_next == LinkAlign) begin
        if (rx_state != LinkAlign) begin
          map_sent <= 1'b0;
          seen_unaligned <= 1'b0;
          align_timer <= '0;
          overflow_count <= '0;
        end else begin
          if (map_done) map_sent <= 1'b1;
          if (!aligned) seen_unaligned <= 1'b1;
          if (map_sent) align_timer <= align_timer + 1'b1;
        end
      end
      if ((rx_state == LinkAlign || rx_state == LinkActive) && overflow) begin
        overflow_count <= overflow_count + 1'b1;
      end

      // Entering ACTIVE
      if (rx_state != LinkActive && state_next == LinkActive) begin
        rx_map_epoch   <= rx_map.epoch;
        overflow_count <= '0;
      end

      // Entering RETRAIN
      if (rx_state != LinkRetrain && state_next == LinkRetrain) begin
        retrain_start <= 1'b1;
        wait_done <= !far_request;
        wait_sw <= !far_request && sw_trigger;
        retrain_sw_req <= !far_request && sw_trigger;
        retrain_req <= own_trigger;
        if (far_request) retrain_cause <= far_cause;
        else if (sw_trigger) retrain_cause <= RetrainSoftware;
        else if (rx_state == LinkActive && crc_retrain) retrain_cause <= RetrainCrc;
        else if (rx_state == LinkActive && (lane_fail || map_change)) begin
          retrain_cause <= RetrainLaneErr;
        end else retrain_cause <= RetrainAlign;
      end

      // Too few usable lanes after every attempt
      if (rx_state == LinkTrain && state_next == LinkDown) begin
        lanes_down <= 1'b1;
      end
    end
  end

  // LANE MODE
  always_comb begin
    case (rx_state)
      LinkTrain, LinkRetrain: rx_mode = RxTrain;
      LinkAlign: rx_mode = RxAlign;
      LinkActive: rx_mode = RxActive;
      default: rx_mode = RxOff;
    endcase
  end

  assign rx_ready = rx_state == LinkActive;
  assign count_train = rx_state == LinkTrain && phase == TrainTest;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Legal transitions
  assert property ($past(
      rx_state
  ) == LinkReset |-> rx_state inside {LinkReset, LinkParam, LinkDown});
  assert property ($past(
      rx_state
  ) == LinkParam |-> rx_state inside {LinkParam, LinkTrain, LinkDown});
  assert property ($past(
      rx_state
  ) == LinkTrain |-> rx_state inside {LinkTrain, LinkAlign, LinkParam, LinkDown});
  assert property ($past(
      rx_state
  ) == LinkAlign |-> rx_state inside {LinkAlign, LinkActive, LinkRetrain, LinkParam, LinkDown});
  assert property ($past(
      rx_state
  ) == LinkActive |-> rx_state inside {LinkActive, LinkRetrain, LinkParam, LinkDown});
  assert property ($past(
      rx_state
  ) == LinkRetrain |-> rx_state inside {LinkRetrain, LinkTrain, LinkParam, LinkDown});
  assert property ($past(rx_state) == LinkDown |-> rx_state inside {LinkDown, LinkTrain});
  assert property (rx_state == LinkDown && force_down |=> rx_state == LinkDown);

  // rx_ready names the map in use, and the map only changes on the way into ALIGN
  assert property (rx_ready |-> rx_map_epoch == rx_map.epoch);
  assert property ($changed(rx_map) |-> rx_state == LinkAlign && $past(rx_state) == LinkTrain);
  assert property (rx_state == LinkAlign |-> $countones(
      rx_map.mask
  ) == agd_width_lanes(
      rx_map.width
  ));
  assert property (!(retrain_req && retrain_sw_req));

  // The first lock of a long wait is kept
  assert property (rx_state == LinkTrain && first_lock && !lock_end |=>
                   lock_seen && lock_base == $past(
      timer
  ));
  assert property (rx_state == LinkTrain && phase == TrainLock && lock_seen |-> lock_base <= timer);
  assert property (lock_seen |-> long_lock);

  // A far request on the map being aligned on ends ALIGN at once
  assert property (rx_state == LinkAlign && far_retrain && !force_down && !link_reset |=>
                   rx_state == LinkRetrain && !wait_done);

  // A map change from software retrains an ACTIVE direction at once
  assert property (rx_state == LinkActive && map_change && !force_down && !link_reset |=>
                   rx_state == LinkRetrain);
`endif

endmodule
