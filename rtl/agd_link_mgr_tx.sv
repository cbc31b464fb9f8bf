// Link state machine of the transmit direction.
module agd_link_mgr_tx
  import agd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic param_done,
    input logic link_reset,
    input logic force_down,
    input logic far_map_valid,  // MAP from the far receiver
    input agd_lane_map_t far_map,
    input logic far_retrain,  // far receiver asks for a retrain
    input agd_retrain_cause_e far_cause,
    input logic local_retrain,  // replay escalation or a disabled lane
    input agd_retrain_cause_e local_cause,
    input logic sw_retrain,
    input logic retrain_done,  // our own request acknowledged
    input logic retrain_sw_done,
    input agd_tx_mode_e tx_mode_applied,
    input logic [MapEpochBits-1:0] tx_map_epoch_applied,
    input logic marker_far_valid,
    input logic marker_far_rx_ready,
    input logic [MapEpochBits-1:0] marker_far_rx_epoch,
    input logic flit_far_valid,
    input logic flit_far_rx_ready,
    input logic [MapEpochBits-1:0] flit_far_rx_epoch,
    output agd_link_state_e tx_state,
    output agd_tx_mode_e tx_mode,
    output agd_lane_map_t tx_map,
    output agd_tx_mode_e tx_mode_next,  // loaded into tx_mode at the next clock
    output agd_lane_map_t tx_map_next,  // loaded into tx_map at the next clock
    output logic tx_active,
    output logic replay_resume,
    output logic retrain_req,  // pulse, send SbRetrain for this direction
    output logic retrain_sw_req,  // pulse, send SbRetrain for software
    output logic retrain_start,  // pulse, entered RETRAIN
    output agd_retrain_cause_e retrain_cause  // of the last retrain
);

  logic wait_done;  // RETRAIN waits for our own request to be acknowledged
  logic wait_sw;
  logic applied;
  logic far_ready;
  logic status_ok;
  logic tx_active_q;
  agd_link_state_e state_next;

  // FAR RECEIVER STATUS
  assign applied = tx_mode_applied == TxAlign && tx_map_epoch_applied == tx_map.epoch;
  assign far_ready = (marker_far_valid && marker_far_rx_ready &&
                      marker_far_rx_epoch == tx_map.epoch) ||
                     (flit_far_valid && flit_far_rx_ready && flit_far_rx_epoch == tx_map.epoch);
  assign status_ok = applied && far_ready;

  // NEXT STATE
  always_comb begin
    state_next = tx_state;
    case (tx_state)
      LinkReset: state_next = LinkParam;
      LinkParam: if (param_done) state_next = LinkTrain;
      LinkTrain: if (far_map_valid) state_next = LinkAlign;
      LinkAlign: begin
        if (far_retrain) state_next = LinkRetrain;
        else if (far_map_valid) state_next = LinkAlign;
        else if (sw_retrain) state_next = LinkRetrain;
        else if (status_ok) state_next = LinkActive;
      end
      LinkActive: begin
        if (far_map_valid) state_next = LinkAlign;
        else if (far_retrain || sw_retrain || local_retrain) state_next = LinkRetrain;
      end
      LinkRetrain: begin
        if (far_map_valid) state_next = LinkAlign;
        else if (!wait_done) state_next = LinkTrain;
        else if (wait_sw ? retrain_sw_done : retrain_done) state_next = LinkTrain;
      end
      LinkDown:  state_next = LinkDown;
      default:   state_next = LinkReset;
    endcase

    if (tx_state != LinkDown) begin
      if (force_down) state_next = LinkDown;
      else if (link_reset && tx_state != LinkReset) state_next = LinkParam;
    end
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_state <= LinkReset;
      tx_map <= '0;
      wait_done <= 1'b0;
      wait_sw <= 1'b0;
      retrain_req <= 1'b0;
      retrain_sw_req <= 1'b0;
      retrain_start <= 1'b0;
      retrain_cause <= RetrainReplay;
    end else begin
      tx_state <= state_next;
      retrain_req <= 1'b0;
      retrain_sw_req <= 1'b0;
      retrain_start <= 1'b0;

      tx_map <= tx_map_next;

      if (tx_state != LinkRetrain && state_next == LinkRetrain) begin
        retrain_start <= 1'b1;
        wait_done <= !far_retrain;
        wait_sw <= !far_retrain && sw_retrain;
        retrain_sw_req <= !far_retrain && sw_retrain;
        retrain_req <= !far_retrain && !sw_retrain;
        if (far_retrain) retrain_cause <= far_cause;
        else if (sw_retrain) retrain_cause <= RetrainSoftware;
        else retrain_cause <= local_cause;
      end
    end
  end

  // NEXT MAP
  assign tx_map_next = (far_map_valid && state_next == LinkAlign) ? far_map : tx_map;

  // LANE MODE
  function automatic agd_tx_mode_e mode_of(agd_link_state_e state);
    case (state)
      LinkTrain, LinkRetrain: return TxPrbs;
      LinkAlign: return TxAlign;
      LinkActive: return TxActive;
      default: return TxOff;
    endcase
  endfunction

  // The mode is registered from the next state, so the lane distributor sees a flop and not a
  // decode of the state register. It follows tx_state exactly, because tx_state has no other load.
  assign tx_mode_next = mode_of(state_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_mode <= TxOff;
    end else begin
      tx_mode <= tx_mode_next;
    end
  end

  // FLIT ENABLE
  assign tx_active = tx_state == LinkActive && tx_mode_applied == TxActive &&
                     tx_map_epoch_applied == tx_map.epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_active_q <= 1'b0;
    end else begin
      tx_active_q <= tx_active;
    end
  end

  assign replay_resume = tx_active && !tx_active_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Legal transitions
  assert property ($past(
      tx_state
  ) == LinkReset |-> tx_state inside {LinkReset, LinkParam, LinkDown});
  assert property ($past(
      tx_state
  ) == LinkParam |-> tx_state inside {LinkParam, LinkTrain, LinkDown});
  assert property ($past(
      tx_state
  ) == LinkTrain |-> tx_state inside {LinkTrain, LinkAlign, LinkParam, LinkDown});
  assert property ($past(
      tx_state
  ) == LinkAlign |-> tx_state inside {LinkAlign, LinkActive, LinkRetrain, LinkParam, LinkDown});
  assert property ($past(
      tx_state
  ) == LinkActive |-> tx_state inside {LinkActive, LinkAlign, LinkRetrain, LinkParam, LinkDown});
  assert property ($past(
      tx_state
  ) == LinkRetrain |-> tx_state inside {LinkRetrain, LinkTrain, LinkAlign, LinkParam, LinkDown});
  assert property ($past(tx_state) == LinkDown |-> tx_state == LinkDown);

  // ACTIVE only after the far receiver reported ready on the epoch we switched to
  assert property (tx_state == LinkActive && $past(
      tx_state
  ) != LinkActive |-> $past(
      status_ok
  ) && $past(
      tx_map_epoch_applied
  ) == tx_map.epoch);

  // No flits while the map is changing
  assert property (tx_active |-> tx_mode == TxActive && tx_mode_applied == TxActive &&
                   tx_map_epoch_applied == tx_map.epoch);
  assert property (tx_state == LinkActive && $past(tx_state) == LinkActive |-> $stable(tx_map));

  assert property (replay_resume |-> tx_state == LinkActive);
  assert property (!(retrain_req && retrain_sw_req));

  // Registered mode matches the state
  assert property (tx_mode == mode_of(tx_state));
`endif

endmodule
