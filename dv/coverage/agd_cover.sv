// The encodings below repeat those of agd_pkg, because the cover file is read by benches that
// do not compile the package.

// LINK STATE ARCS, TRANSMIT DIRECTION
module agd_cover_link_tx (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state
);

  localparam logic [2:0] Reset = 3'd0;
  localparam logic [2:0] Param = 3'd1;
  localparam logic [2:0] Train = 3'd2;
  localparam logic [2:0] Align = 3'd3;
  localparam logic [2:0] Active = 3'd4;
  localparam logic [2:0] Retrain = 3'd5;
  localparam logic [2:0] Down = 3'd6;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // No arc from RESET to LINK_DOWN is listed. RESET ends within a few cycles of reset, and every
  // cause needs the parameter exchange, a TRAIN attempt or nine sideband frames. Nor is ACTIVE to
  // ALIGN: a MAP only follows a retrain request that the transmitter has already taken.
  reset_param: cover property ($past(state) == Reset && state == Param);
  param_train: cover property ($past(state) == Param && state == Train);
  param_down: cover property ($past(state) == Param && state == Down);
  train_align: cover property ($past(state) == Train && state == Align);
  train_param: cover property ($past(state) == Train && state == Param);
  train_down: cover property ($past(state) == Train && state == Down);
  align_active: cover property ($past(state) == Align && state == Active);
  align_retrain: cover property ($past(state) == Align && state == Retrain);
  align_param: cover property ($past(state) == Align && state == Param);
  align_down: cover property ($past(state) == Align && state == Down);
  active_retrain: cover property ($past(state) == Active && state == Retrain);
  active_param: cover property ($past(state) == Active && state == Param);
  active_down: cover property ($past(state) == Active && state == Down);
  retrain_train: cover property ($past(state) == Retrain && state == Train);
  retrain_align: cover property ($past(state) == Retrain && state == Align);
  retrain_param: cover property ($past(state) == Retrain && state == Param);
  retrain_down: cover property ($past(state) == Retrain && state == Down);

endmodule

// LINK STATE ARCS, RECEIVE DIRECTION
module agd_cover_link_rx (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state
);

  localparam logic [2:0] Reset = 3'd0;
  localparam logic [2:0] Param = 3'd1;
  localparam logic [2:0] Train = 3'd2;
  localparam logic [2:0] Align = 3'd3;
  localparam logic [2:0] Active = 3'd4;
  localparam logic [2:0] Retrain = 3'd5;
  localparam logic [2:0] Down = 3'd6;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // No arc from RESET to LINK_DOWN is listed. RESET ends within a few cycles of reset, and every
  // cause needs the parameter exchange, a TRAIN attempt or nine sideband frames.
  reset_param: cover property ($past(state) == Reset && state == Param);
  param_train: cover property ($past(state) == Param && state == Train);
  param_down: cover property ($past(state) == Param && state == Down);
  train_align: cover property ($past(state) == Train && state == Align);
  train_param: cover property ($past(state) == Train && state == Param);
  train_down: cover property ($past(state) == Train && state == Down);
  align_active: cover property ($past(state) == Align && state == Active);
  align_retrain: cover property ($past(state) == Align && state == Retrain);
  align_param: cover property ($past(state) == Align && state == Param);
  align_down: cover property ($past(state) == Align && state == Down);
  active_retrain: cover property ($past(state) == Active && state == Retrain);
  active_param: cover property ($past(state) == Active && state == Param);
  active_down: cover property ($past(state) == Active && state == Down);
  retrain_train: cover property ($past(state) == Retrain && state == Train);
  retrain_param: cover property ($past(state) == Retrain && state == Param);
  retrain_down: cover property ($past(state) == Retrain && state == Down);
  down_train: cover property ($past(state) == Down && state == Train);

endmodule

// WIDTH AND SPARES IN ACTIVE
module agd_cover_link_map #(
    parameter int unsigned NumLanes  = 32,
    parameter int unsigned NumSpares = 2,
    parameter int unsigned MaskBits  = 40
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         2:0] tx_state,
    input logic [MaskBits-1:0] tx_mask,
    input logic [         1:0] tx_width
);

  localparam logic [2:0] Active = 3'd4;
  localparam logic [1:0] Width8 = 2'd0;
  localparam logic [1:0] Width16 = 2'd1;
  localparam logic [1:0] Width32 = 2'd2;

  logic active;

  assign active = tx_state == Active;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  width_x32: cover property (active && tx_width == Width32);
  width_x16: cover property (active && tx_width == Width16);
  width_x8: cover property (active && tx_width == Width8);
  degrade_x32_x16: cover property ($past(tx_width) == Width32 && tx_width == Width16);
  degrade_x16_x8: cover property ($past(tx_width) == Width16 && tx_width == Width8);
  widen_to_x32: cover property ($past(tx_width) != Width32 && tx_width == Width32);
  spare0_in_map: cover property (active && tx_mask[NumLanes]);

  if (NumSpares > 1) begin : g_second_spare
    spare1_in_map: cover property (active && tx_mask[NumLanes+1]);
    both_spares_in_map: cover property (active && tx_mask[NumLanes] && tx_mask[NumLanes+1]);
  end

endmodule

// REPLAY AT THE SEQ WRAP
module agd_cover_replay #(
    parameter int unsigned SeqBits = 10,
    parameter int unsigned Depth   = 128
) (
    input logic               clk,
    input logic               rst_n,
    input logic               new_valid,
    input logic [SeqBits-1:0] new_seq,
    input logic [SeqBits-1:0] oldest_seq,
    input logic [SeqBits-1:0] unacked_count,
    input logic               far_valid,
    input logic               far_nak,
    input logic               replay_started,
    input logic               retrain_req
);

  logic across_wrap;  // unacknowledged flits on both sides of seq 0

  assign across_wrap = {1'b0, oldest_seq} + {1'b0, unacked_count} > (1 << SeqBits);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  seq_wrap: cover property (new_valid && new_seq == '1);
  window_full: cover property (unacked_count >= SeqBits'(Depth));
  nak: cover property (far_valid && far_nak);
  nak_at_wrap: cover property (far_valid && far_nak && across_wrap);
  replay_at_wrap: cover property (replay_started && across_wrap);
  escalation: cover property (retrain_req);

endmodule

// STACK ENABLE CHANGES UNDER TRAFFIC
module agd_cover_stacks (
    input logic       clk,
    input logic       rst_n,
    input logic       tx_active,
    input logic       tx_new_valid,
    input logic [2:0] tx_stack_enable
);

  localparam int unsigned Recent = 16;  // clocks since the last new flit

  logic [4:0] quiet;
  logic       traffic;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet <= 5'(Recent);
    end else if (tx_new_valid) begin
      quiet <= '0;
    end else if (quiet < 5'(Recent)) begin
      quiet <= quiet + 5'd1;
    end
  end

  assign traffic = tx_active && quiet < 5'(Recent);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  axi_disabled: cover property (traffic && $fell(tx_stack_enable[0]));
  axi_enabled: cover property (traffic && $rose(tx_stack_enable[0]));
  coh_disabled: cover property (traffic && $fell(tx_stack_enable[1]));
  coh_enabled: cover property (traffic && $rose(tx_stack_enable[1]));
  stream_disabled: cover property (traffic && $fell(tx_stack_enable[2]));
  stream_enabled: cover property (traffic && $rose(tx_stack_enable[2]));

endmodule

// AXI4 SUBORDINATE PORT
module agd_cover_axi_port (
    input logic       clk,
    input logic       rst_n,
    input logic       aw_take,
    input logic [1:0] aw_burst,
    input logic       ar_take,
    input logic [1:0] ar_burst,
    input logic       b_take,
    input logic [1:0] b_resp,
    input logic       r_take,
    input logic [1:0] r_resp
);

  localparam logic [1:0] Fixed = 2'd0;
  localparam logic [1:0] Incr = 2'd1;
  localparam logic [1:0] Wrap = 2'd2;
  localparam logic [1:0] Okay = 2'd0;
  localparam logic [1:0] ExOkay = 2'd1;
  localparam logic [1:0] SlvErr = 2'd2;
  localparam logic [1:0] DecErr = 2'd3;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  aw_fixed: cover property (aw_take && aw_burst == Fixed);
  aw_incr: cover property (aw_take && aw_burst == Incr);
  aw_wrap: cover property (aw_take && aw_burst == Wrap);
  ar_fixed: cover property (ar_take && ar_burst == Fixed);
  ar_incr: cover property (ar_take && ar_burst == Incr);
  ar_wrap: cover property (ar_take && ar_burst == Wrap);
  b_okay: cover property (b_take && b_resp == Okay);
  b_exokay: cover property (b_take && b_resp == ExOkay);
  b_slverr: cover property (b_take && b_resp == SlvErr);
  b_decerr: cover property (b_take && b_resp == DecErr);
  r_okay: cover property (r_take && r_resp == Okay);
  r_exokay: cover property (r_take && r_resp == ExOkay);
  r_slverr: cover property (r_take && r_resp == SlvErr);
  r_decerr: cover property (r_take && r_resp == DecErr);

endmodule

// TAG POOL LIMITS
module agd_cover_read_tags #(
    parameter int unsigned Tags = 64
) (
    input logic            clk,
    input logic            rst_n,
    input logic [Tags-1:0] allocated
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  all_outstanding: cover property (&allocated);

endmodule

module agd_cover_write_tags #(
    parameter int unsigned Tags = 64
) (
    input logic            clk,
    input logic            rst_n,
    input logic [Tags-1:0] allocated
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  all_outstanding: cover property (&allocated);

endmodule

// B STORE LIMIT
// One B waits in the port register, so with every write tag answered the store holds one
// fewer than the tag count.
module agd_cover_b_store #(
    parameter int unsigned Tags      = 64,
    parameter int unsigned CountBits = 7
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [CountBits-1:0] count,
    input logic                 port_held
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  full: cover property (port_held && count == CountBits'(Tags - 1));

endmodule

// BINDINGS
bind agd_link_mgr_tx agd_cover_link_tx link_tx_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .state(tx_state)
);

bind agd_link_mgr_rx agd_cover_link_rx link_rx_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .state(rx_state)
);

bind agd_link_mgr agd_cover_link_map #(
    .NumLanes (Cfg.NumLanes),
    .NumSpares(Cfg.NumSpares),
    .MaskBits ($bits(tx_map.mask))
) link_map_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .tx_state(tx_state),
    .tx_mask (tx_map.mask),
    .tx_width(tx_map.width)
);

bind agd_replay_tx agd_cover_replay #(
    .SeqBits(SeqBits),
    .Depth  (Cfg.ReplayDepth)
) replay_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .new_valid     (new_valid),
    .new_seq       (new_seq),
    .oldest_seq    (oldest_seq),
    .unacked_count (unacked_count),
    .far_valid     (far_valid),
    .far_nak       (far_nak),
    .replay_started(replay_started),
    .retrain_req   (retrain_req)
);

bind agd_reconfig agd_cover_stacks stack_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .tx_active      (tx_active),
    .tx_new_valid   (tx_new_valid),
    .tx_stack_enable(tx_stack_enable)
);

bind agd_axi_sub agd_cover_axi_port axi_port_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .aw_take (axi_req.aw_valid && axi_rsp.aw_ready),
    .aw_burst(axi_req.aw.burst),
    .ar_take (axi_req.ar_valid && axi_rsp.ar_ready),
    .ar_burst(axi_req.ar.burst),
    .b_take  (axi_rsp.b_valid && axi_req.b_ready),
    .b_resp  (axi_rsp.b.resp),
    .r_take  (axi_rsp.r_valid && axi_req.r_ready),
    .r_resp  (axi_rsp.r.resp)
);

bind agd_axi_sub_rd agd_cover_read_tags #(
    .Tags(Tags)
) read_tags_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .allocated(allocated)
);

bind agd_axi_sub_wresp agd_cover_write_tags #(
    .Tags(Tags)
) write_tags_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .allocated(allocated)
);

bind agd_axi_sub_wresp agd_cover_b_store #(
    .Tags     (Tags),
    .CountBits(StoreBits + 1)
) b_store_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .count    (store_write_q - store_read_q),
    .port_held(b_valid && !b_ready)
);
