// Link manager: parameter exchange, bring-up, retrain and link reset of both directions.
module agd_link_mgr
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    localparam int unsigned PhysLanes = agd_phys_lanes(Cfg)
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The flit-layer and arbitration controls belong to other units.
    input agd_ctrl_t ctrl,
    // verilator lint_on UNUSEDSIGNAL
    input logic [DieIdBits-1:0] die_id,

    // Sideband client
    output logic        sb_tx_valid,
    input  logic        sb_tx_ready,
    output agd_sb_msg_t sb_tx_msg,
    input  logic        sb_tx_done,
    output logic        sb_cancel,
    input  logic        sb_rx_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Received tags are the sideband's business.
    input  agd_sb_msg_t sb_rx_msg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        sb_failed,

    // Transmit direction
    output agd_link_state_e                    tx_state,
    output agd_tx_mode_e                       tx_mode,
    output agd_lane_map_t                      tx_map,
    output agd_tx_mode_e                       tx_mode_next,
    output agd_lane_map_t                      tx_map_next,
    input  agd_tx_mode_e                       tx_mode_applied,
    input  logic            [MapEpochBits-1:0] tx_map_epoch_applied,
    input  logic                               marker_far_valid,
    input  logic                               marker_far_rx_ready,
    input  logic            [MapEpochBits-1:0] marker_far_rx_epoch,
    input  logic                               flit_far_valid,
    input  logic                               flit_far_rx_ready,
    input  logic            [MapEpochBits-1:0] flit_far_rx_epoch,

    // Receive direction
    output agd_link_state_e                    rx_state,
    output agd_rx_mode_e                       rx_mode,
    output agd_lane_map_t                      rx_map,
    output logic                               deskew_flush,
    output logic                               rx_ready,
    output logic            [MapEpochBits-1:0] rx_map_epoch,
    input  logic                               aligned,
    input  logic                               overflow,
    input  logic            [   PhysLanes-1:0] overflow_lanes,
    input  logic                               misaligned,
    input  logic            [   PhysLanes-1:0] lane_marker_err,
    input  logic            [   PhysLanes-1:0] lane_prbs_err,
    input  logic            [   PhysLanes-1:0] lane_valid_drop,
    input  logic            [   PhysLanes-1:0] prbs_locked,

    // PHY controls
    output logic [PhysLanes-1:0] lane_en,
    output logic                 phy_loopback,

    // Flit layer
    input  logic               replay_retrain_req,
    input  agd_retrain_cause_e replay_retrain_cause,
    input  logic               crc_error,
    input  logic               far_retrain_row,        // retrain rows from the far transmitter
    input  agd_retrain_cause_e far_retrain_row_cause,
    output agd_retrain_cause_e tx_retrain_cause,       // carried by our retrain rows
    output logic               link_flush,
    output logic               replay_resume,
    output logic               tx_active,
    output logic               link_active,
    output logic               link_up,
    output logic               marker_req,

    // Status
    output logic                 link_down,
    output logic [          3:0] down_cause,
    output logic [          1:0] down_start,        // pulses, bit 0 receive, bit 1 transmit
    output logic [          3:0] down_start_cause,  // with down_start
    output logic [         15:0] retrain_count,
    output logic                 retrain_start,     // pulse, a direction entered RETRAIN
    output logic                 retrain_both,      // with retrain_start, both directions did
    output logic [          3:0] retrain_cause,     // with retrain_start
    output logic [PhysLanes-1:0] lane_failed
);

  localparam logic [3:0] HelloVersion = 4'd1;

  // LINK_DOWN causes as reported in down_cause
  localparam logic [3:0] DownNone = 4'd0;
  localparam logic [3:0] DownParam = 4'd1;
  localparam logic [3:0] DownLanes = 4'd2;
  localparam logic [3:0] DownSideband = 4'd3;

  typedef enum logic [2:0] {
    ReqHello,
    ReqParam,
    ReqRetrainSw,
    ReqRetrainRx,
    ReqRetrainTx,
    ReqMap
  } req_kind_e;

  // RECEIVED MESSAGES
  // verilator lint_off UNUSEDSIGNAL
  // Reserved payload fields are not checked, and the far die ID is not needed here.
  agd_sb_hello_t far_hello;
  agd_sb_retrain_t far_retrain_msg;
  agd_sb_map_t far_map_msg;
  // verilator lint_on UNUSEDSIGNAL
  agd_sb_param_t far_param;
  agd_sb_param_t own_param;
  agd_lane_map_t far_map;
  logic hello_in;
  logic param_in;
  logic retrain_in;
  logic map_in;
  logic far_retrain_tx;
  logic far_retrain_rx;

  assign far_hello = sb_rx_msg.payload;
  assign far_param = sb_rx_msg.payload;
  assign far_retrain_msg = sb_rx_msg.payload;
  assign far_map_msg = sb_rx_msg.payload;
  assign hello_in = sb_rx_valid && sb_rx_msg.msg_type == SbHello;
  assign param_in = sb_rx_valid && sb_rx_msg.msg_type == SbParam;
  assign retrain_in = sb_rx_valid && sb_rx_msg.msg_type == SbRetrain;
  assign map_in = sb_rx_valid && sb_rx_msg.msg_type == SbMap;

  always_comb begin
    own_param = '0;
    own_param.num_lanes = 8'(Cfg.NumLanes);
    own_param.num_spares = 8'(Cfg.NumSpares);
    own_param.seq_bits = 8'(SeqBits);
    own_param.replay_depth_log2 = 8'($clog2(Cfg.ReplayDepth));
    own_param.rx_buf_log2 = 8'($clog2(Cfg.RxBufDepth));

    far_map = '0;
    far_map.mask = far_map_msg.mask;
    far_map.width = far_map_msg.width;
    far_map.epoch = far_map_msg.epoch;
  end

  // A request for our receive direction made under a map that has been replaced since is
  // dropped. A far receiver waits for the acknowledgment of its own request before it trains, so
  // a request for our transmit direction never outlives its retrain.
  assign far_retrain_tx = retrain_in && far_retrain_msg.far_tx;
  assign far_retrain_rx = retrain_in && far_retrain_msg.far_rx &&
                          far_retrain_msg.tx_epoch == rx_map.epoch;

  // PARAMETER EXCHANGE
  logic far_hello_seen;
  logic far_param_seen;
  logic own_hello_done;
  logic own_param_done;
  logic just_reset;
  logic param_done;
  logic param_bad;
  logic in_param;
  logic past_param;
  logic link_reset;
  logic session_restart;
  logic force_down;

  logic owe_hello;
  logic owe_param;
  logic owe_retrain_sw;
  logic owe_retrain_rx;
  logic owe_retrain_tx;
  logic owe_map;
  logic req_wait;
  logic req_stale;
  req_kind_e req_kind;
  logic req_done;
  logic req_open;
  logic param_open;
  logic param_kept;
  logic req_withdraw;

  assign in_param = tx_state == LinkParam || rx_state == LinkParam;
  assign past_param = tx_state inside {LinkTrain, LinkAlign, LinkActive, LinkRetrain} ||
                      rx_state inside {LinkTrain, LinkAlign, LinkActive, LinkRetrain};
  assign param_done = far_hello_seen && far_param_seen && own_hello_done && own_param_done;

  // A HELLO with just_reset past PARAM means the far adapter was reset. In PARAM, such a HELLO
  // after our HELLO was acknowledged means the old far session took it, so HELLO and PARAM are
  // sent again. A HELLO still unacknowledged reaches the new session by retransmission.
  // Past PARAM, a HELLO without just_reset can only come from a far end that restarted on a
  // repeated copy of our HELLO. It is ignored there, because a second link reset would only start
  // the exchange over.
  assign link_reset = hello_in && past_param && far_hello.just_reset;
  assign session_restart = link_reset ||
                           (hello_in && in_param && far_hello.just_reset && own_hello_done);
  assign force_down = param_bad || sb_failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_hello_seen <= 1'b0;
      far_param_seen <= 1'b0;
      param_bad <= 1'b0;
    end else begin
      // Only a HELLO with just_reset clears the far PARAM. A far end that kept its PARAM in flight
      // across its link reset sends the next HELLO after it, and the PARAM values never change.
      if (hello_in) begin
        far_hello_seen <= 1'b1;
        if (far_hello.just_reset) far_param_seen <= 1'b0;
        if (far_hello.version != HelloVersion) param_bad <= 1'b1;
      end
      if (param_in && in_param) begin
        far_param_seen <= 1'b1;
        if (far_param != own_param) param_bad <= 1'b1;
      end
    end
  end

  // SIDEBAND REQUESTS
  agd_sb_hello_t hello_payload;
  agd_sb_retrain_t retrain_payload;
  agd_sb_map_t map_payload;
  agd_sb_msg_t next_msg;
  req_kind_e next_kind;
  logic issue;
  agd_retrain_cause_e rx_retrain_cause;
  logic [MapEpochBits-1:0] sw_epoch_q;  // transmit map epochs the owed requests were made under
  logic sw_far_rx_q;  // directions the owed software request asks for
  logic sw_far_tx_q;
  logic sw_keep;
  // verilator lint_off UNUSEDSIGNAL
  agd_sb_retrain_t sent_retrain;  // request in flight, held in sb_tx_msg until the next issue
  // verilator lint_on UNUSEDSIGNAL
  logic sw_rx_done;
  logic sw_tx_done;
  logic [MapEpochBits-1:0] tx_req_epoch_q;
  agd_retrain_cause_e tx_req_cause_q;

  always_comb begin
    hello_payload = '0;
    hello_payload.version = HelloVersion;
    hello_payload.die_id = die_id;
    hello_payload.just_reset = just_reset;

    map_payload = '0;
    map_payload.mask = rx_map.mask;
    map_payload.width = rx_map.width;
    map_payload.epoch = rx_map.epoch;

    retrain_payload = '0;
    next_msg = '0;
    next_kind = ReqHello;
    if (owe_hello) begin
      next_msg.msg_type = SbHello;
      next_msg.payload  = hello_payload;
    end else if (owe_param) begin
      next_kind = ReqParam;
      next_msg.msg_type = SbParam;
      next_msg.payload = own_param;
    end else if (owe_map) begin
      next_kind = ReqMap;
      next_msg.msg_type = SbMap;
      next_msg.payload = map_payload;
    end else if (owe_retrain_sw) begin
      next_kind = ReqRetrainSw;
      retrain_payload.cause = RetrainSoftware;
      retrain_payload.far_rx = sw_far_rx_q;
      retrain_payload.far_tx = sw_far_tx_q;
      retrain_payload.tx_epoch = sw_epoch_q;
      next_msg.msg_type = SbRetrain;
      next_msg.payload = retrain_payload;
    end else if (owe_retrain_rx) begin
      next_kind = ReqRetrainRx;
      retrain_payload.cause = rx_retrain_cause;
      retrain_payload.far_tx = 1'b1;
      next_msg.msg_type = SbRetrain;
      next_msg.payload = retrain_payload;
    end else if (owe_retrain_tx) begin
      next_kind = ReqRetrainTx;
      retrain_payload.cause = tx_req_cause_q;
      retrain_payload.far_rx = 1'b1;
      retrain_payload.tx_epoch = tx_req_epoch_q;
      next_msg.msg_type = SbRetrain;
      next_msg.payload = retrain_payload;
    end else begin
      next_kind = ReqMap;
      next_msg.msg_type = SbMap;
      next_msg.payload = map_payload;
    end
  end

  assign issue = !sb_tx_valid && !req_wait && !session_restart &&
                 (owe_hello || owe_param || owe_retrain_sw || owe_retrain_rx || owe_retrain_tx ||
                  owe_map);
  assign req_done = sb_tx_done && req_wait && !req_stale;
  assign sw_keep = owe_retrain_sw && !(issue && next_kind == ReqRetrainSw);
  assign sent_retrain = sb_tx_msg.payload;
  assign sw_rx_done = req_done && req_kind == ReqRetrainSw && sent_retrain.far_tx;
  assign sw_tx_done = req_done && req_kind == ReqRetrainSw && sent_retrain.far_rx;

  // LINK RESET OF REQUESTS
  // MAP and RETRAIN are cancelled in the sideband, or withdrawn if not yet taken, so that a resend
  // cannot reach the far end after its gate opens. A PARAM queued or in flight is kept, so a
  // repeated HELLO changes nothing and reuses no tag.
  assign sb_cancel = link_reset;
  assign req_open = sb_tx_valid || (req_wait && !sb_tx_done);
  assign param_open = req_open && req_kind == ReqParam;
  assign param_kept = owe_param || param_open;
  assign req_withdraw = sb_cancel && sb_tx_valid && !(req_kind inside {ReqHello, ReqParam});

  logic tx_retrain_req;
  logic tx_retrain_sw_req;
  logic rx_retrain_req;
  logic rx_retrain_sw_req;
  logic rx_map_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_tx_valid <= 1'b0;
      sb_tx_msg <= '0;
      req_kind <= ReqHello;
      req_wait <= 1'b0;
      req_stale <= 1'b0;
      owe_hello <= 1'b1;
      owe_param <= 1'b1;
      owe_retrain_sw <= 1'b0;
      owe_retrain_rx <= 1'b0;
      owe_retrain_tx <= 1'b0;
      owe_map <= 1'b0;
      own_hello_done <= 1'b0;
      own_param_done <= 1'b0;
      just_reset <= 1'b1;
      sw_epoch_q <= '0;
      sw_far_rx_q <= 1'b0;
      sw_far_tx_q <= 1'b0;
      tx_req_epoch_q <= '0;
      tx_req_cause_q <= RetrainReplay;
    end else begin
      // Issue one message and wait for its ACK
      if (issue) begin
        sb_tx_valid <= 1'b1;
        sb_tx_msg <= next_msg;
        req_kind <= next_kind;
        case (next_kind)
          ReqHello: begin
            owe_hello  <= 1'b0;
            just_reset <= 1'b0;
          end
          ReqParam: owe_param <= 1'b0;
          ReqRetrainSw: owe_retrain_sw <= 1'b0;
          ReqRetrainRx: owe_retrain_rx <= 1'b0;
          ReqRetrainTx: owe_retrain_tx <= 1'b0;
          default: owe_map <= 1'b0;
        endcase
      end
      if (sb_tx_valid && sb_tx_ready) begin
        sb_tx_valid <= 1'b0;
        req_wait <= 1'b1;
      end
      if (req_withdraw) sb_tx_valid <= 1'b0;
      if (sb_tx_done && req_wait) begin
        req_wait  <= 1'b0;
        req_stale <= 1'b0;
      end
      if (req_done && req_kind == ReqHello) own_hello_done <= 1'b1;
      if (req_done && req_kind == ReqParam) own_param_done <= 1'b1;

      // New requests from the direction state machines. The transmit map can move on before the
      // request is issued, so its epoch is taken now. A software request names only the directions
      // of this end that CMD retrain took into RETRAIN, because the far end acts on every direction
      // named and would otherwise wait for a MAP or PRBS rows that never come.
      if (tx_retrain_sw_req || rx_retrain_sw_req) begin
        owe_retrain_sw <= 1'b1;
        sw_far_rx_q <= tx_retrain_sw_req || (sw_keep && sw_far_rx_q);
        sw_far_tx_q <= rx_retrain_sw_req || (sw_keep && sw_far_tx_q);
      end
      if (tx_retrain_sw_req) sw_epoch_q <= tx_map.epoch;
      if (rx_retrain_req) owe_retrain_rx <= 1'b1;
      if (tx_retrain_req) begin
        owe_retrain_tx <= 1'b1;
        tx_req_epoch_q <= tx_map.epoch;
        tx_req_cause_q <= tx_retrain_cause;
      end
      if (rx_map_req) owe_map <= 1'b1;

      // A cancelled request still returns a done, which no longer counts
      if (session_restart) begin
        owe_hello <= 1'b1;
        own_hello_done <= 1'b0;
        if (!param_kept) begin
          owe_param <= 1'b1;
          own_param_done <= 1'b0;
        end
        if (req_open && !param_open && !req_withdraw) req_stale <= 1'b1;
      end
      if (link_reset) begin
        owe_retrain_sw <= 1'b0;
        owe_retrain_rx <= 1'b0;
        owe_retrain_tx <= 1'b0;
        owe_map <= 1'b0;
      end
    end
  end

  // SOFTWARE LANE CONTROL
  // A disabled lane leaves the receive map through a retrain of the receive direction. A disabled
  // lane of the transmit map stays enabled until this transmitter has left ACTIVE and its
  // distributor has finished the flit in progress, and it is off for the whole far PRBS test, so
  // the far receiver drops it from the next map. The transmit retrain asks the far receiver for it.
  logic [PhysLanes-1:0] lane_allowed;
  logic [PhysLanes-1:0] tx_map_lanes;
  logic tx_map_keep;
  logic tx_disable_hit;

  assign tx_map_lanes = tx_map.mask[PhysLanes-1:0];
  assign tx_map_keep = tx_state inside {LinkAlign, LinkActive} || tx_mode_applied == TxActive;
  assign tx_disable_hit = tx_state == LinkActive && |(tx_map_lanes & ~lane_allowed);

  // DIRECTION STATE MACHINES
  logic [PhysLanes-1:0] lane_over;
  logic lane_fail_in_map;
  logic count_train;
  logic rx_align_flush;
  logic rx_lanes_down;
  logic tx_retrain_start;
  logic rx_retrain_start;
  logic crc_retrain;
  logic replay_escalation;
  logic rx_far_retrain;
  agd_retrain_cause_e rx_far_cause;
  logic down_exit;  // receive direction leaves LINK_DOWN on a software retrain
  logic tx_sw_retrain;

  assign crc_retrain = replay_retrain_req && replay_retrain_cause == RetrainCrc;
  assign replay_escalation = replay_retrain_req && replay_retrain_cause != RetrainCrc;
  assign rx_far_retrain = far_retrain_rx || far_retrain_row;
  assign rx_far_cause = far_retrain_row ? far_retrain_row_cause : far_retrain_msg.cause;

  // A CMD retrain that takes the receive direction out of LINK_DOWN retrains that direction
  // alone. The transmit direction keeps its state and no SbRetrain goes out.
  assign down_exit = rx_state == LinkDown && ctrl.sw_retrain && !force_down;
  assign tx_sw_retrain = ctrl.sw_retrain && !down_exit;

  agd_link_mgr_tx u_tx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .param_done          (param_done),
      .link_reset          (link_reset),
      .force_down          (force_down),
      .far_map_valid       (map_in),
      .far_map             (far_map),
      .far_retrain         (far_retrain_tx),
      .far_cause           (far_retrain_msg.cause),
      .local_retrain       (replay_escalation || tx_disable_hit),
      .local_cause         (replay_escalation ? RetrainReplay : RetrainLaneErr),
      .sw_retrain          (tx_sw_retrain),
      .retrain_done        (req_done && req_kind == ReqRetrainTx),
      .retrain_sw_done     (sw_tx_done),
      .tx_mode_applied     (tx_mode_applied),
      .tx_map_epoch_applied(tx_map_epoch_applied),
      .marker_far_valid    (marker_far_valid),
      .marker_far_rx_ready (marker_far_rx_ready),
      .marker_far_rx_epoch (marker_far_rx_epoch),
      .flit_far_valid      (flit_far_valid),
      .flit_far_rx_ready   (flit_far_rx_ready),
      .flit_far_rx_epoch   (flit_far_rx_epoch),
      .tx_state            (tx_state),
      .tx_mode             (tx_mode),
      .tx_map              (tx_map),
      .tx_mode_next        (tx_mode_next),
      .tx_map_next         (tx_map_next),
      .tx_active           (tx_active),
      .replay_resume       (replay_resume),
      .retrain_req         (tx_retrain_req),
      .retrain_sw_req      (tx_retrain_sw_req),
      .retrain_start       (tx_retrain_start),
      .retrain_cause       (tx_retrain_cause)
  );

  agd_link_mgr_rx #(
      .Cfg(Cfg)
  ) u_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .prbs_test_clocks(ctrl.prbs_test_clocks),
      .sb_timeout      (ctrl.sb_timeout),
      .max_width       (ctrl.max_width),
      .lane_allowed    (lane_allowed),
      .param_done      (param_done),
      .link_reset      (link_reset),
      .force_down      (force_down),
      .far_retrain     (rx_far_retrain),
      .far_cause       (rx_far_cause),
      .sw_retrain      (ctrl.sw_retrain),
      .crc_retrain     (crc_retrain),
      .misaligned      (misaligned),
      .overflow        (overflow),
      .lane_fail       (lane_fail_in_map),
      .retrain_done    (req_done && req_kind == ReqRetrainRx),
      .retrain_sw_done (sw_rx_done),
      .map_done        (req_done && req_kind == ReqMap),
      .aligned         (aligned),
      .prbs_locked     (prbs_locked & ~lane_valid_drop),        // lock shows one cycle past a drop
      .candidates      (lane_allowed & ~lane_failed),
      .over            (lane_over),
      .rx_state        (rx_state),
      .rx_mode         (rx_mode),
      .rx_map          (rx_map),
      .rx_ready        (rx_ready),
      .rx_map_epoch    (rx_map_epoch),
      .align_flush     (rx_align_flush),
      .map_req         (rx_map_req),
      .retrain_req     (rx_retrain_req),
      .retrain_sw_req  (rx_retrain_sw_req),
      .retrain_cause   (rx_retrain_cause),
      .retrain_start   (rx_retrain_start),
      .count_train     (count_train),
      .lanes_down      (rx_lanes_down)
  );

  agd_link_mgr_lanes #(
      .Cfg(Cfg)
  ) u_lanes (
      .clk            (clk),
      .rst_n          (rst_n),
      .threshold      (ctrl.lane_err_threshold),
      .lane_en        (lane_allowed),
      .map_mask       (rx_map.mask[PhysLanes-1:0]),
      .count_train    (count_train),
      .count_active   (rx_state == LinkActive),
      .lane_marker_err(lane_marker_err),
      .lane_prbs_err  (lane_prbs_err),
      .lane_valid_drop(lane_valid_drop),
      .overflow_lanes (overflow_lanes),
      .count_overflow (rx_state inside {LinkAlign, LinkActive}),
      .clear_failed   (ctrl.clear_failed),
      .over           (lane_over),
      .failed         (lane_failed),
      .fail_in_map    (lane_fail_in_map)
  );

  // CRC STREAKS
  // The second CRC error in a row asks for a marker run, once per streak. A lone error is most
  // likely a bit error, but a streak can come from a lane slip that only the markers reveal.
  logic [1:0] crc_run_q;  // consecutive CRC errors, saturating at 2
  logic crc_streak;

  assign crc_streak = crc_error && crc_run_q == 2'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_run_q <= '0;
    end else if (rx_state != LinkActive || flit_far_valid) begin
      crc_run_q <= '0;
    end else if (crc_error && crc_run_q != 2'd2) begin
      crc_run_q <= crc_run_q + 1'b1;
    end
  end

  // LINK_DOWN ENTRIES
  // The cause is taken in the cycle before the entry. The transmit direction enters only when
  // forced, and the receive direction when forced or out of lanes, so directions entering in the
  // same cycle share one cause.
  logic tx_down_q;
  logic rx_down_q;
  logic [3:0] entry_cause_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_down_q <= 1'b0;
      rx_down_q <= 1'b0;
      entry_cause_q <= DownNone;
    end else begin
      tx_down_q <= tx_state == LinkDown;
      rx_down_q <= rx_state == LinkDown;
      if (sb_failed) entry_cause_q <= DownSideband;
      else if (param_bad) entry_cause_q <= DownParam;
      else entry_cause_q <= DownLanes;
    end
  end

  assign down_start = {tx_state == LinkDown && !tx_down_q, rx_state == LinkDown && !rx_down_q};
  assign down_start_cause = entry_cause_q;

  // OUTPUTS
  logic [16:0] retrain_sum;
  logic link_up_q;

  assign retrain_sum = 17'(retrain_count) + 17'(tx_retrain_start) + 17'(rx_retrain_start);
  assign deskew_flush = link_flush || rx_align_flush;
  assign retrain_start = tx_retrain_start || rx_retrain_start;
  assign retrain_both = tx_retrain_start && rx_retrain_start;
  assign retrain_cause = rx_retrain_start ? rx_retrain_cause : tx_retrain_cause;
  assign link_active = tx_state == LinkActive && rx_state == LinkActive;
  assign link_down = tx_state == LinkDown || rx_state == LinkDown;
  assign link_up = link_up_q && !link_down;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_allowed <= '0;
      lane_en <= '0;
      phy_loopback <= 1'b0;
      link_flush <= 1'b0;
      link_up_q <= 1'b0;
      marker_req <= 1'b0;
      down_cause <= DownNone;
      retrain_count <= '0;
    end else begin
      lane_allowed <= ~ctrl.lane_disable[PhysLanes-1:0];
      lane_en <= ~ctrl.lane_disable[PhysLanes-1:0] | (tx_map_lanes & {PhysLanes{tx_map_keep}});
      phy_loopback <= ctrl.loopback;
      link_flush <= link_reset;

      // Ports open once both directions are up and stay open through a retrain
      if (link_reset || link_down) link_up_q <= 1'b0;
      else if (link_active) link_up_q <= 1'b1;

      marker_req <= rx_state == LinkActive &&
          (|(lane_marker_err & rx_map.mask[PhysLanes-1:0]) || crc_streak);

      // The cause is kept until the receive direction leaves LINK_DOWN
      if (down_exit) down_cause <= DownNone;
      else if (down_cause == DownNone) begin
        if (sb_failed) down_cause <= DownSideband;
        else if (param_bad) down_cause <= DownParam;
        else if (rx_lanes_down) down_cause <= DownLanes;
      end

      retrain_count <= retrain_sum[16] ? '1 : retrain_sum[15:0];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // One sideband request at a time, held until taken
  assert property (sb_tx_valid && !sb_tx_ready && !sb_cancel |=> sb_tx_valid && $stable(sb_tx_msg));
  assert property (sb_tx_valid |-> !req_wait);
  assert property (issue |-> !sb_tx_valid && !req_wait);

  // Link reset
  assert property (sb_cancel |-> !(sb_tx_valid && sb_tx_ready));
  assert property (req_withdraw |=> !sb_tx_valid);
  assert property (session_restart && param_open |=> !owe_param && !req_stale);
  assert property (link_reset |=> !owe_map && !owe_retrain_sw && !owe_retrain_rx &&
                   !owe_retrain_tx);

  assert property (link_flush |-> tx_state inside {LinkParam, LinkDown} &&
                   rx_state inside {LinkParam, LinkDown});
  assert property (link_up |-> !link_down);
  assert property (link_down && !down_exit |=> down_cause != DownNone);
  assert property (|down_start |-> down_start_cause != DownNone);
  assert property (down_start[1] |-> down_start_cause != DownLanes);
  assert property (down_exit |=> rx_state == LinkTrain && down_cause == DownNone);

  // CMD retrain restarts every direction in ALIGN or ACTIVE, and its request names exactly those
  assert property (ctrl.sw_retrain && rx_state inside {LinkAlign, LinkActive} && !force_down &&
                   !link_reset |=> rx_state == LinkRetrain);
  assert property (tx_sw_retrain && tx_state inside {LinkAlign, LinkActive} && !map_in &&
                   !force_down && !link_reset |=> tx_state == LinkRetrain);
  assert property (tx_retrain_sw_req |-> tx_state == LinkRetrain);
  assert property (rx_retrain_sw_req |-> rx_state == LinkRetrain);
  assert property ($rose(sw_far_rx_q) |-> $past(tx_retrain_sw_req));
  assert property ($rose(sw_far_tx_q) |-> $past(rx_retrain_sw_req));
  assert property (issue && next_kind == ReqRetrainSw |-> sw_far_rx_q || sw_far_tx_q);
  assert property (owe_retrain_sw && sw_far_tx_q && !force_down |-> rx_state == LinkRetrain);

  // Leaving LINK_DOWN on CMD retrain sends no SbRetrain and leaves the transmit direction alone
  assert property (down_exit && !owe_retrain_sw |=> !owe_retrain_sw);
  assert property (down_exit && !far_retrain_tx && !replay_escalation && !tx_disable_hit |=>
                   !tx_retrain_start);
  assert property (replay_resume |-> tx_active);
  assert property (!(crc_error && flit_far_valid));

  // No lane of the transmit map is cut while flits can still be striped on it
  assert property (tx_state == LinkActive || tx_mode_applied == TxActive |=>
                   (tx_map_lanes & ~lane_en) == '0 || $changed(
      tx_map
  ));
`endif

endmodule
