// Shared configuration, formats and message types of the adapter.
package agd_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned NumLanes;         // data lanes, 32 or 8
    int unsigned NumSpares;        // spare lanes, 2 or 1
    int unsigned ReplayDepth;      // replay buffer, flits
    int unsigned RxBufDepth;       // receive buffer entries per VC
    int unsigned TxQueueDepth;     // transmit queue messages per VC
    int unsigned DeskewDepth;      // deskew FIFO words per lane
    int unsigned SkewMax;          // skew bound, words
    int unsigned MarkerRows;       // rows between marker rows in ACTIVE
    int unsigned AlignMarkerRows;  // rows between marker rows in ALIGN
    int unsigned SbBitClocks;      // sideband bit time, clocks
    int unsigned BRespDepth;       // B response store entries
    int unsigned AxiTags;          // read tags and write tags each
  } agd_cfg_t;

  localparam agd_cfg_t AgdDefaultCfg = '{
      NumLanes: 32,
      NumSpares: 2,
      ReplayDepth: 128,
      RxBufDepth: 256,
      TxQueueDepth: 4,
      DeskewDepth: 16,
      SkewMax: 8,
      MarkerRows: 4096,
      AlignMarkerRows: 32,
      SbBitClocks: 8,
      BRespDepth: 64,
      AxiTags: 64
  };

  // 8 data lanes and 1 spare, used by make pnr
  localparam agd_cfg_t AgdSmallCfg = '{
      NumLanes: 8,
      NumSpares: 1,
      ReplayDepth: 128,
      RxBufDepth: 64,
      TxQueueDepth: 4,
      DeskewDepth: 16,
      SkewMax: 8,
      MarkerRows: 4096,
      AlignMarkerRows: 32,
      SbBitClocks: 8,
      BRespDepth: 64,
      AxiTags: 64
  };

  // FIXED SIZES
  localparam int unsigned WordBits = 32;
  localparam int unsigned SlotBits = 128;
  localparam int unsigned FlitSlots = 16;
  localparam int unsigned MsgSlots = 15;  // slots 0 to 14 carry messages
  localparam int unsigned FlitBits = FlitSlots * SlotBits;
  localparam int unsigned FlitWords = FlitBits / WordBits;
  localparam int unsigned NumVcs = 8;
  localparam int unsigned VcBits = 3;
  localparam int unsigned MaxMsgSlots = 5;
  localparam int unsigned MsgBits = MaxMsgSlots * SlotBits;
  localparam int unsigned SeqBits = 10;
  localparam int unsigned CreditBits = 12;
  localparam int unsigned CfgEpochBits = 2;
  localparam int unsigned MapEpochBits = 4;
  localparam int unsigned MaxPhysLanes = 40;  // widest lane mask in messages and controls
  localparam int unsigned LaneIdBits = 6;
  localparam int unsigned DieIdBits = 4;
  localparam int unsigned NumStacks = 3;

  // DERIVED SIZES
  function automatic int unsigned agd_phys_lanes(agd_cfg_t cfg);
    return cfg.NumLanes + cfg.NumSpares;
  endfunction

  function automatic int unsigned agd_beat_bits(agd_cfg_t cfg);
    return cfg.NumLanes * WordBits;
  endfunction

  function automatic int unsigned agd_beat_slots(agd_cfg_t cfg);
    return cfg.NumLanes * WordBits / SlotBits;
  endfunction

  function automatic int unsigned agd_flit_beats(agd_cfg_t cfg);
    return FlitWords / cfg.NumLanes;
  endfunction

  // VIRTUAL CHANNELS
  typedef enum logic [VcBits-1:0] {
    VcAxiReq  = 3'd0,
    VcAxiWr   = 3'd1,
    VcAxiRsp  = 3'd2,
    VcCohReq  = 3'd3,
    VcCohSnp  = 3'd4,
    VcCohRsp  = 3'd5,
    VcCohData = 3'd6,
    VcStream  = 3'd7
  } agd_vc_e;

  typedef enum logic [1:0] {
    StackAxi    = 2'd0,
    StackCoh    = 2'd1,
    StackStream = 2'd2
  } agd_stack_e;

  // Stack that owns each VC
  function automatic agd_stack_e agd_vc_stack(logic [VcBits-1:0] vc);
    if (vc <= 3'd2) return StackAxi;
    if (vc <= 3'd6) return StackCoh;
    return StackStream;
  endfunction

  // Message length in slots, from the VC and the header slot
  function automatic logic [2:0] agd_msg_len(logic [VcBits-1:0] vc, logic [SlotBits-1:0] header);
    case (vc)
      VcAxiReq, VcCohReq, VcCohSnp, VcCohRsp: return 3'd1;
      VcAxiRsp: return header[0] ? 3'd1 : 3'd5;
      default: return 3'd5;
    endcase
  endfunction

  // A message as carried in slots; slot 0 is the header, one-slot messages use slot 0 only
  typedef logic [MaxMsgSlots-1:0][SlotBits-1:0] agd_msg_t;

  // MESSAGE HEADERS
  typedef struct packed {
    logic [30:0] reserved;
    logic        last;
    logic [31:0] user;
    logic [63:0] keep;
  } agd_str_hdr_t;

  typedef struct packed {
    logic [23:0] user;
    logic [3:0]  region;
    logic [3:0]  qos;
    logic [2:0]  prot;
    logic [3:0]  cache;
    logic        lock;
    logic [1:0]  burst;
    logic [2:0]  size;
    logic [7:0]  len;
    logic [63:0] addr;
    logic [3:0]  id;
    logic [5:0]  tag;
    logic        is_write;
  } agd_axi_req_hdr_t;

  typedef struct packed {
    logic [56:0] reserved;
    logic [63:0] strb;
    logic        last;
    logic [5:0]  tag;
  } agd_axi_wr_hdr_t;

  typedef struct packed {
    logic [117:0] reserved;
    logic         last;
    logic [1:0]   resp;
    logic [5:0]   tag;
    logic         is_b;
  } agd_axi_rsp_hdr_t;

  // FLIT TRAILER
  typedef struct packed {
    logic [31:0]                     crc;
    logic [1:0]                      reserved;
    logic                            seq_empty;
    logic                            marker_req;
    logic [MapEpochBits-1:0]         rx_map_epoch;
    logic                            rx_ready;
    logic [CfgEpochBits-1:0]         cfg_epoch;
    logic [CreditBits-1:0]           credit_count;
    logic [VcBits-1:0]               credit_vc;
    logic                            nak;
    logic [SeqBits-1:0]              ack_seq;
    logic [SeqBits-1:0]              seq;
    logic [MsgSlots-1:0][VcBits-1:0] slot_vc;
    logic [3:0]                      used_slots;
  } agd_trailer_t;

  // CRC field masks of a poisoned flit and of its repeat
  localparam logic [31:0] CrcPoisonMask = 32'hFFFF_FFFF;
  localparam logic [31:0] CrcRepeatMask = 32'hFFFF_0000;

  // Fields fixed when a flit is packed
  typedef struct packed {
    logic                            seq_empty;
    logic [CfgEpochBits-1:0]         cfg_epoch;
    logic [MsgSlots-1:0][VcBits-1:0] slot_vc;
    logic [3:0]                      used_slots;
  } agd_flit_hdr_t;

  // Fields stamped at every transmission
  typedef struct packed {
    logic                    marker_req;
    logic [MapEpochBits-1:0] rx_map_epoch;
    logic                    rx_ready;
    logic [CreditBits-1:0]   credit_count;
    logic [VcBits-1:0]       credit_vc;
    logic                    nak;
    logic [SeqBits-1:0]      ack_seq;
  } agd_stamp_t;

  // LANES
  typedef enum logic [1:0] {
    Width8  = 2'd0,
    Width16 = 2'd1,
    Width32 = 2'd2
  } agd_width_e;

  function automatic int unsigned agd_width_lanes(agd_width_e width);
    case (width)
      Width32: return 32;
      Width16: return 16;
      default: return 8;
    endcase
  endfunction

  localparam logic [7:0] MarkerSync = 8'hB4;
  localparam logic [7:0] RetrainSync = 8'h4B;  // retrain word, every bit apart from MarkerSync
  localparam logic [7:0] Crc8Poly = 8'h07;

  typedef struct packed {
    logic [7:0]              crc;
    logic                    rx_ready;
    logic [MapEpochBits-1:0] rx_map_epoch;
    logic [MapEpochBits-1:0] tx_map_epoch;
    logic                    spare;
    logic [LaneIdBits-1:0]   lane;
    logic [7:0]              sync;
  } agd_marker_t;

  // CRC-8, polynomial 0x07, initial 0, most significant bit first
  function automatic logic [7:0] agd_crc8(logic [63:0] data, int unsigned bits);
    logic [7:0] crc;
    crc = 8'h00;
    for (int i = 63; i >= 0; i--) begin
      if (i < int'(bits)) begin
        logic feedback;
        feedback = crc[7] ^ data[i];
        crc = {crc[6:0], 1'b0} ^ (feedback ? Crc8Poly : 8'h00);
      end
    end
    return crc;
  endfunction

  function automatic agd_marker_t agd_marker_make(
      logic [LaneIdBits-1:0] lane, logic spare, logic [MapEpochBits-1:0] tx_map_epoch,
      logic [MapEpochBits-1:0] rx_map_epoch, logic rx_ready);
    agd_marker_t marker;
    marker.sync = MarkerSync;
    marker.lane = lane;
    marker.spare = spare;
    marker.tx_map_epoch = tx_map_epoch;
    marker.rx_map_epoch = rx_map_epoch;
    marker.rx_ready = rx_ready;
    marker.crc = agd_crc8(64'(marker[23:0]), 24);
    return marker;
  endfunction

  function automatic logic agd_marker_ok(agd_marker_t marker);
    return marker.sync == MarkerSync && marker.crc == agd_crc8(64'(marker[23:0]), 24);
  endfunction

  // Retrain word: the cause rides in the rx_map_epoch field and rx_ready is 0
  function automatic agd_marker_t agd_retrain_word_make(
      logic [LaneIdBits-1:0] lane, logic [MapEpochBits-1:0] tx_map_epoch, logic [3:0] cause);
    agd_marker_t word;
    word.sync = RetrainSync;
    word.lane = lane;
    word.spare = 1'b0;
    word.tx_map_epoch = tx_map_epoch;
    word.rx_map_epoch = cause;
    word.rx_ready = 1'b0;
    word.crc = agd_crc8(64'(word[23:0]), 24);
    return word;
  endfunction

  function automatic logic agd_retrain_word_ok(agd_marker_t word);
    return word.sync == RetrainSync && word.crc == agd_crc8(64'(word[23:0]), 24);
  endfunction

  // Scrambler seed of a logical lane, or of a physical lane outside the map
  function automatic logic [30:0] agd_prbs_seed(logic [LaneIdBits-1:0] lane);
    logic [30:0] seed;
    seed = 31'h2B5C_3A17 ^ (31'(lane) * 31'h0135_7B9D);
    return (seed == '0) ? 31'h0000_0001 : seed;
  endfunction

  // Link state of one direction
  typedef enum logic [2:0] {
    LinkReset   = 3'd0,
    LinkParam   = 3'd1,
    LinkTrain   = 3'd2,
    LinkAlign   = 3'd3,
    LinkActive  = 3'd4,
    LinkRetrain = 3'd5,
    LinkDown    = 3'd6
  } agd_link_state_e;

  // What the distributor puts on the lanes
  typedef enum logic [1:0] {
    TxOff    = 2'd0,
    TxPrbs   = 2'd1,
    TxAlign  = 2'd2,
    TxActive = 2'd3
  } agd_tx_mode_e;

  // What the deskew unit looks for
  typedef enum logic [1:0] {
    RxOff    = 2'd0,
    RxTrain  = 2'd1,
    RxAlign  = 2'd2,
    RxActive = 2'd3
  } agd_rx_mode_e;

  typedef struct packed {
    logic [MaxPhysLanes-1:0] mask;
    agd_width_e              width;
    logic [MapEpochBits-1:0] epoch;
  } agd_lane_map_t;

  // SIDEBAND
  typedef enum logic [3:0] {
    SbNone       = 4'd0,
    SbHello      = 4'd1,
    SbParam      = 4'd2,
    SbRetrain    = 4'd3,
    SbMap        = 4'd4,
    SbCfgPropose = 4'd5,
    SbCfgAccept  = 4'd6,
    SbRegRead    = 4'd7,
    SbRegWrite   = 4'd8,
    SbRegResp    = 4'd9,
    SbAck        = 4'd10
  } agd_sb_type_e;

  localparam int unsigned SbPayloadBits = 56;
  localparam int unsigned SbTagBits = 4;

  typedef struct packed {
    logic [SbPayloadBits-1:0] payload;
    logic [SbTagBits-1:0]     tag;
    agd_sb_type_e             msg_type;
  } agd_sb_msg_t;

  typedef struct packed {
    logic [39:0]          reserved;
    logic [3:0]           version;
    logic [DieIdBits-1:0] die_id;
    logic [5:0]           reserved_low;
    logic                 out_of_step;   // set by the sideband, receiver not yet in step
    logic                 just_reset;
  } agd_sb_hello_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  rx_buf_log2;
    logic [7:0]  replay_depth_log2;
    logic [7:0]  seq_bits;
    logic [7:0]  num_spares;
    logic [7:0]  num_lanes;
  } agd_sb_param_t;

  typedef enum logic [3:0] {
    RetrainCrc      = 4'd0,
    RetrainReplay   = 4'd1,
    RetrainAlign    = 4'd2,
    RetrainLaneErr  = 4'd3,
    RetrainSoftware = 4'd4,
    RetrainFarEnd   = 4'd5
  } agd_retrain_cause_e;

  // Directions asked for, and the sending end's transmit map epoch when it asked
  typedef struct packed {
    logic [45:0]             reserved;
    logic                    far_tx;    // the receiving end's transmit direction
    logic                    far_rx;    // the receiving end's receive direction
    logic [MapEpochBits-1:0] tx_epoch;
    agd_retrain_cause_e      cause;
  } agd_sb_retrain_t;

  typedef struct packed {
    logic [9:0]              reserved;
    logic [MapEpochBits-1:0] epoch;
    agd_width_e              width;
    logic [MaxPhysLanes-1:0] mask;
  } agd_sb_map_t;

  typedef struct packed {
    logic [21:0]             reserved;
    logic [31:0]             value;
    logic [CfgEpochBits-1:0] epoch;
  } agd_sb_cfg_t;

  typedef struct packed {
    logic [7:0]  reserved;
    logic [31:0] data;
    logic [15:0] addr;
  } agd_sb_reg_t;

  typedef struct packed {
    logic [22:0] reserved;
    logic        error;
    logic [31:0] data;
  } agd_sb_reg_resp_t;

  typedef struct packed {
    logic [50:0]          reserved;
    logic                 acked_hello;  // answers a HELLO
    logic [SbTagBits-1:0] acked_tag;
  } agd_sb_ack_t;

  // Sideband clients, lowest index first
  typedef enum logic [1:0] {
    SbClientLink   = 2'd0,
    SbClientConfig = 2'd1,
    SbClientRegs   = 2'd2
  } agd_sb_client_e;

  localparam int unsigned SbClients = 3;

  // RUN-TIME CONTROL, driven from the register file
  typedef struct packed {
    logic [15:0]             replay_timeout;      // clocks without ACK progress
    logic [3:0]              replay_escalate;     // replays without progress before retrain
    logic [3:0]              crc_fail_retrain;    // consecutive CRC failures before retrain
    logic [15:0]             prbs_test_clocks;
    logic [15:0]             lane_err_threshold;
    logic [NumVcs-1:0][3:0]  wrr_weight;          // slots per round
    logic [3:0]              fast_cap;            // fast-path slots per flit
    logic [15:0]             sb_timeout;          // clocks before a retransmit
    logic [3:0]              sb_retry_max;
    agd_width_e              max_width;
    logic [MaxPhysLanes-1:0] lane_disable;        // kept out of every map
    logic                    sw_retrain;          // pulse
    logic                    poison;              // pulse, corrupts one transmission
    logic                    clear_failed;        // pulse, drops every failed-lane mark
    logic                    loopback;
    logic [23:0]             drain_timeout;       // clocks before a stack drain gives up
  } agd_ctrl_t;

  function automatic agd_ctrl_t agd_ctrl_default(agd_cfg_t cfg);
    agd_ctrl_t ctrl;
    ctrl = '0;
    ctrl.replay_timeout = 16'd1024;
    ctrl.replay_escalate = 4'd4;
    ctrl.crc_fail_retrain = 4'd8;
    ctrl.prbs_test_clocks = 16'd512;
    ctrl.lane_err_threshold = 16'd64;
    for (int vc = 0; vc < NumVcs; vc++) ctrl.wrr_weight[vc] = 4'd5;
    ctrl.fast_cap = 4'd4;
    ctrl.sb_timeout = 16'd1600;
    ctrl.sb_retry_max = 4'd8;
    ctrl.max_width = (cfg.NumLanes >= 32) ? Width32 : Width8;
    ctrl.drain_timeout = 24'd65536;
    return ctrl;
  endfunction

  // STATUS AND EVENTS, read by the register file
  typedef struct packed {
    agd_link_state_e                   tx_state;
    agd_link_state_e                   rx_state;
    logic                              link_up;
    logic [3:0]                        down_cause;
    agd_lane_map_t                     tx_map;
    agd_lane_map_t                     rx_map;
    logic [NumStacks-1:0]              stack_enable;       // applied by the own transmitter
    logic                              cfg_pending;
    logic [CfgEpochBits-1:0]           cfg_epoch;
    logic [SeqBits-1:0]                switch_seq;
    logic [MaxPhysLanes-1:0]           lane_failed;
    logic [NumVcs-1:0][CreditBits-1:0] credit_advertised;  // this end's freed counts
    logic [NumVcs-1:0][CreditBits-1:0] credit_limit;       // far end's counts as taken
  } agd_status_t;

  // One-cycle pulses
  typedef struct packed {
    logic                    crc_error;
    logic                    nak_sent;
    logic                    replay_started;
    logic                    duplicate;
    logic                    retrain;
    logic                    retrain_both;       // with retrain, both directions started
    logic [3:0]              retrain_cause;      // with retrain
    logic                    lost_flits;
    logic [7:0]              lost_count;         // unacknowledged flits dropped, with lost_flits
    logic                    ack_out_of_window;
    logic [NumVcs-1:0]       overrun;
    logic [NumVcs-1:0]       disabled_drop;
    logic [1:0]              link_down;          // entered LINK_DOWN, bit 0 receive, bit 1 transmit
    logic [3:0]              down_cause;         // with link_down, the cause it was entered with
    logic                    drain_timeout;
    logic [MaxPhysLanes-1:0] lane_failed;        // newly marked failed
    logic                    remote_timeout;
    logic [MaxPhysLanes-1:0] lane_error;         // PRBS, marker or valid-drop error
  } agd_event_t;

  // DEFAULT PORT STRUCTS
  localparam int unsigned AxiDataBits = 512;
  localparam int unsigned AxiAddrBits = 64;
  localparam int unsigned AxiIdBits = 4;
  localparam int unsigned AxiUserBits = 24;
  localparam int unsigned StreamUserBits = 32;
  localparam int unsigned CohHdrBits = 128;

  typedef struct packed {
    logic [AxiIdBits-1:0]   id;
    logic [AxiAddrBits-1:0] addr;
    logic [7:0]             len;
    logic [2:0]             size;
    logic [1:0]             burst;
    logic                   lock;
    logic [3:0]             cache;
    logic [2:0]             prot;
    logic [3:0]             qos;
    logic [3:0]             region;
    logic [AxiUserBits-1:0] user;
  } agd_axi_ax_t;

  typedef struct packed {
    logic [AxiDataBits-1:0]   data;
    logic [AxiDataBits/8-1:0] strb;
    logic                     last;
  } agd_axi_w_t;

  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    logic [1:0]           resp;
  } agd_axi_b_t;

  typedef struct packed {
    logic [AxiIdBits-1:0]   id;
    logic [AxiDataBits-1:0] data;
    logic [1:0]             resp;
    logic                   last;
  } agd_axi_r_t;

  typedef struct packed {
    agd_axi_ax_t aw;
    logic        aw_valid;
    agd_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    agd_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } agd_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    agd_axi_b_t b;
    logic       b_valid;
    logic       ar_ready;
    agd_axi_r_t r;
    logic       r_valid;
  } agd_axi_rsp_t;

  // Coherence: request, snoop and response headers, and data with a header and a beat
  typedef struct packed {
    logic [CohHdrBits-1:0]  req;
    logic                   req_valid;
    logic [CohHdrBits-1:0]  snp;
    logic                   snp_valid;
    logic [CohHdrBits-1:0]  rsp;
    logic                   rsp_valid;
    logic [CohHdrBits-1:0]  data_hdr;
    logic [AxiDataBits-1:0] data;
    logic                   data_valid;
  } agd_coh_req_t;

  typedef struct packed {
    logic req_ready;
    logic snp_ready;
    logic rsp_ready;
    logic data_ready;
  } agd_coh_rsp_t;

  typedef struct packed {
    logic [AxiDataBits-1:0]    tdata;
    logic [AxiDataBits/8-1:0]  tkeep;
    logic                      tlast;
    logic [StreamUserBits-1:0] tuser;
    logic                      tvalid;
  } agd_str_req_t;

  typedef struct packed {logic tready;} agd_str_rsp_t;

endpackage
