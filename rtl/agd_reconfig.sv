// Reconfiguration controller: epoch agreement over the sideband, stack drain and the switch.
module agd_reconfig
  import agd_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The epoch protocol is the same in every configuration.
    parameter agd_cfg_t Cfg = AgdDefaultCfg
    // verilator lint_on UNUSEDPARAM
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [DieIdBits-1:0] die_id,
    input logic                 link_flush,
    input logic                 link_up,
    input logic                 tx_active,

    // Software
    input  logic [   NumStacks-1:0] shadow_stack_enable,
    input  logic                    commit,
    output logic [   NumStacks-1:0] tx_stack_enable,
    output logic [   NumStacks-1:0] rx_stack_enable,
    output logic                    cfg_pending,
    output logic [CfgEpochBits-1:0] cfg_epoch_status,
    output logic [     SeqBits-1:0] switch_seq,
    output logic                    drain_timeout,
    input  logic [            23:0] drain_limit,          // clocks, from DRAIN_CFG

    // Sideband client 1
    output logic        sb_tx_valid,
    input  logic        sb_tx_ready,
    output agd_sb_msg_t sb_tx_msg,
    input  logic        sb_tx_done,
    input  logic        sb_cancel,
    input  logic        sb_rx_valid,
    input  agd_sb_msg_t sb_rx_msg,

    // Flit layer, transmit
    output logic [CfgEpochBits-1:0] tx_cfg_epoch,
    output logic                    seq_empty_req,
    input  logic                    seq_empty_ack,
    input  logic                    tx_new_valid,
    input  logic [     SeqBits-1:0] tx_new_seq,
    input  logic [CfgEpochBits-1:0] tx_new_epoch,
    input  logic [     SeqBits-1:0] tx_oldest_seq,
    input  logic [     SeqBits-1:0] tx_unacked,

    // Flit layer, receive
    input logic                    rx_accept,
    input logic [     SeqBits-1:0] rx_accept_seq,
    input logic [CfgEpochBits-1:0] rx_accept_epoch,

    // Drain
    output logic [NumStacks-1:0] quiesce,
    input  logic [NumStacks-1:0] quiesced,
    input  logic [   NumVcs-1:0] queue_empty,
    input  logic [   NumVcs-1:0] credit_returned,
    input  logic                 axi_idle
);

  localparam int unsigned DrainTimerBits = 24;
  localparam int unsigned CfgValueBits = 32;

  typedef enum logic [2:0] {
    PhaseIdle,
    PhaseLanding,   // own disable staged, CFG propose waits until its ports' messages have landed
    PhaseProposed,  // own CFG propose queued or sent, waiting for CFG accept
    PhaseOwnDrain,  // CFG accept taken, waiting for the local drain before the switch
    PhaseFarDrain   // far CFG propose staged, waiting for the local drain before CFG accept
  } phase_e;

  // VC 2 carries the own manager's answers to far requests, which keep coming until the far end
  // has quiesced, so the wait before CFG propose leaves it out.
  localparam logic [NumVcs-1:0] LandingSkipVcs = NumVcs'(1) << VcAxiRsp;

  // VCs of each stack
  function automatic logic [NumVcs-1:0] stack_vcs(logic [NumStacks-1:0] stacks);
    logic [NumVcs-1:0] vcs;
    for (int vc = 0; vc < NumVcs; vc++) begin
      vcs[vc] = stacks[agd_vc_stack(VcBits'(vc))];
    end
    return vcs;
  endfunction

  function automatic logic [CfgEpochBits-1:0] epoch_next(logic [CfgEpochBits-1:0] epoch);
    return epoch + CfgEpochBits'(1);
  endfunction

  // STATE
  phase_e                           phase_q;
  logic                             commit_held_q;
  logic        [  CfgEpochBits-1:0] tx_epoch_q;
  logic        [  CfgEpochBits-1:0] rx_epoch_q;
  logic        [     NumStacks-1:0] tx_enable_q;
  logic        [     NumStacks-1:0] rx_enable_q;
  logic                             staged_valid_q;
  logic        [  CfgEpochBits-1:0] staged_epoch_q;
  logic        [     NumStacks-1:0] staged_value_q;
  logic                             switch_wait_q;  // transmitter marked, switch flit not started
  logic                             empty_acked_q;
  logic                             switch_acked_q;
  logic        [       SeqBits-1:0] own_switch_seq_q;
  logic        [       SeqBits-1:0] switch_seq_q;
  logic        [     NumStacks-1:0] drain_mask_q;
  logic                             drained_q;
  logic        [DrainTimerBits-1:0] drain_timer_q;
  logic                             drain_expired_q;
  logic                             drain_timeout_q;

  // Sideband client
  logic                             propose_due_q;
  logic                             accept_due_q;
  logic                             sb_valid_q;
  logic                             sb_wait_q;
  agd_sb_msg_t                      sb_msg_q;

  // RECEIVED CFG MESSAGES
  agd_sb_cfg_t                      rx_cfg;
  logic        [     DieIdBits-1:0] rx_die_id;
  logic                             rx_propose;
  logic                             rx_accept_msg;
  logic                             proposing;
  logic                             contest_won;
  logic                             propose_expected;
  logic                             epoch_follows;
  logic                             take_propose;
  logic                             take_accept;
  logic        [     NumStacks-1:0] far_value;
  logic        [     NumStacks-1:0] far_disable;

  assign rx_cfg = agd_sb_cfg_t'(sb_rx_msg.payload);
  assign rx_die_id = rx_cfg.reserved[DieIdBits-1:0];
  assign rx_propose = sb_rx_valid && sb_rx_msg.msg_type == SbCfgPropose;
  assign rx_accept_msg = sb_rx_valid && sb_rx_msg.msg_type == SbCfgAccept;
  assign far_value = rx_cfg.value[NumStacks-1:0];
  assign far_disable = tx_enable_q & ~far_value;

  // Lower die ID wins when both ends have proposed. An end still waiting to send its CFG propose
  // counts as proposing.
  assign proposing = phase_q == PhaseProposed || phase_q == PhaseLanding;
  assign contest_won = proposing && die_id < rx_die_id;

  // A propose is taken when nothing else is staged, apart from a proposal the contest withdraws.
  assign epoch_follows = rx_cfg.epoch == epoch_next(tx_epoch_q) && rx_epoch_q == tx_epoch_q;
  assign propose_expected = epoch_follows && !switch_wait_q && (proposing || !staged_valid_q);
  assign take_propose = rx_propose && !contest_won && propose_expected;
  assign take_accept = rx_accept_msg && phase_q == PhaseProposed &&
      rx_cfg.epoch == staged_epoch_q && rx_cfg.value[NumStacks-1:0] == staged_value_q;

  // DRAIN CHECK
  logic [NumVcs-1:0] drain_vcs;
  logic              drained_now;
  logic              draining;
  logic              landing;
  logic              drain_load;

  assign landing = phase_q == PhaseLanding;
  assign drain_vcs = stack_vcs(drain_mask_q) & ~(landing ? LandingSkipVcs : '0);
  assign drained_now = &(quiesced | ~drain_mask_q) && &(queue_empty | ~drain_vcs) &&
      &(credit_returned | ~drain_vcs) && (axi_idle || !drain_mask_q[StackAxi] || landing);
  assign draining = phase_q == PhaseOwnDrain || phase_q == PhaseFarDrain || landing;

  // COMMIT START
  logic                 idle;
  logic                 start_commit;
  logic [NumStacks-1:0] own_disable;
  logic                 landed;
  logic                 own_drain_done;
  logic                 far_drain_done;

  assign idle = phase_q == PhaseIdle && !staged_valid_q && !switch_wait_q && switch_acked_q;
  assign own_disable = tx_enable_q & ~shadow_stack_enable;
  assign start_commit = (commit_held_q || commit) && idle && link_up && !rx_propose;
  assign landed = landing && drained_q;
  assign own_drain_done = phase_q == PhaseOwnDrain && drained_q;
  assign far_drain_done = phase_q == PhaseFarDrain && drained_q;
  assign drain_load = take_accept || take_propose;

  // SWITCH AND APPLY
  logic                    mark;
  logic [CfgEpochBits-1:0] mark_epoch;
  logic                    switch_start;
  logic                    rx_apply;
  logic                    retire;
  logic [     SeqBits-1:0] switch_distance;
  logic                    switch_passed;

  // The far end marks its transmitter as soon as it queues CFG accept.
  assign mark = (take_accept && drain_mask_q == '0) || own_drain_done || far_drain_done ||
      (take_propose && far_disable == '0);
  assign mark_epoch = take_propose ? rx_cfg.epoch : staged_epoch_q;
  assign switch_start = switch_wait_q && tx_new_valid && tx_new_epoch == tx_epoch_q;
  assign rx_apply = rx_accept && staged_valid_q && rx_accept_epoch == staged_epoch_q &&
      rx_epoch_q != staged_epoch_q;
  assign retire = staged_valid_q && phase_q == PhaseIdle && !switch_wait_q &&
      tx_epoch_q == staged_epoch_q && rx_epoch_q == staged_epoch_q;

  // The oldest unacknowledged seq has passed the switch flit once it is 1 to 512 beyond it. The
  // window never exceeds 128 flits, so the sign of the distance decides.
  assign switch_distance = tx_oldest_seq - own_switch_seq_q - SeqBits'(1);
  assign switch_passed = !switch_distance[SeqBits-1];

  // PHASE AND STAGED VALUES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PhaseIdle;
      commit_held_q <= 1'b0;
      staged_valid_q <= 1'b0;
      staged_epoch_q <= '0;
      staged_value_q <= '0;
      drain_mask_q <= '0;
      propose_due_q <= 1'b0;
      accept_due_q <= 1'b0;
    end else if (link_flush) begin
      phase_q <= PhaseIdle;
      commit_held_q <= 1'b0;
      staged_valid_q <= 1'b0;
      drain_mask_q <= '0;
      propose_due_q <= 1'b0;
      accept_due_q <= 1'b0;
    end else begin
      if (commit) begin
        commit_held_q <= 1'b1;
      end

      // Own commit. Stacks it disables are quiesced at once, and CFG propose waits until what
      // their ports sent has landed. The full drain follows CFG accept, because under load from
      // the far end it cannot complete before the far end quiesces too.
      if (start_commit) begin
        commit_held_q  <= 1'b0;
        staged_valid_q <= 1'b1;
        staged_epoch_q <= epoch_next(tx_epoch_q);
        staged_value_q <= shadow_stack_enable;
        drain_mask_q   <= own_disable;
        if (own_disable != '0) begin
          phase_q <= PhaseLanding;
        end else begin
          phase_q <= PhaseProposed;
          propose_due_q <= 1'b1;
        end
      end

      if (landed) begin
        phase_q <= PhaseProposed;
        propose_due_q <= 1'b1;
      end

      // Far proposal. An own commit that loses the contest is held and starts again once the
      // end is idle.
      if (take_propose) begin
        if (proposing) begin
          commit_held_q <= 1'b1;
        end
        propose_due_q  <= 1'b0;
        staged_valid_q <= 1'b1;
        staged_epoch_q <= rx_cfg.epoch;
        staged_value_q <= far_value;
        drain_mask_q   <= far_disable;
        if (far_disable != '0) begin
          phase_q <= PhaseFarDrain;
        end else begin
          phase_q <= PhaseIdle;
          accept_due_q <= 1'b1;
        end
      end

      if (far_drain_done) begin
        phase_q <= PhaseIdle;
        accept_due_q <= 1'b1;
      end

      if (take_accept) begin
        phase_q <= (drain_mask_q != '0) ? PhaseOwnDrain : PhaseIdle;
      end

      if (own_drain_done) begin
        phase_q <= PhaseIdle;
      end

      if (switch_start) begin
        drain_mask_q <= '0;
      end

      if (retire) begin
        staged_valid_q <= 1'b0;
      end

      // Sideband client takes the due message
      if (sb_cancel) begin
        propose_due_q <= 1'b0;
        accept_due_q  <= 1'b0;
      end else if (!sb_valid_q && !sb_wait_q) begin
        if (accept_due_q) begin
          accept_due_q <= 1'b0;
        end else if (propose_due_q && !take_propose) begin
          propose_due_q <= 1'b0;
        end
      end
    end
  end

  // TRANSMIT AND RECEIVE EPOCHS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_epoch_q <= '0;
      rx_epoch_q <= '0;
      tx_enable_q <= '1;
      rx_enable_q <= '1;
      switch_wait_q <= 1'b0;
      empty_acked_q <= 1'b0;
      switch_acked_q <= 1'b1;
      own_switch_seq_q <= '0;
      switch_seq_q <= '0;
    end else if (link_flush) begin
      tx_epoch_q <= '0;
      rx_epoch_q <= '0;
      tx_enable_q <= '1;
      rx_enable_q <= '1;
      switch_wait_q <= 1'b0;
      empty_acked_q <= 1'b0;
      switch_acked_q <= 1'b1;
      own_switch_seq_q <= '0;
      switch_seq_q <= '0;
    end else begin
      if (mark) begin
        tx_epoch_q <= mark_epoch;
        switch_wait_q <= 1'b1;
        empty_acked_q <= 1'b0;
      end

      if (seq_empty_ack) begin
        empty_acked_q <= 1'b1;
      end

      if (switch_start) begin
        switch_wait_q <= 1'b0;
        tx_enable_q <= staged_value_q;
        own_switch_seq_q <= tx_new_seq;
        switch_acked_q <= 1'b0;
      end else if (!switch_acked_q && switch_passed) begin
        switch_acked_q <= 1'b1;
      end

      if (rx_apply) begin
        rx_epoch_q   <= staged_epoch_q;
        rx_enable_q  <= staged_value_q;
        switch_seq_q <= rx_accept_seq;
      end
    end
  end

  // DRAIN TIMER
  // The drain is judged a cycle after the mask loads, so a mask just replaced never passes.
  // The limit is compared with greater-or-equal because software may lower it during the wait.
  // A drain seen done ends the wait a cycle later, and neither cycle raises the timeout.
  logic drain_reached;

  assign drain_reached = {1'b0, drain_timer_q} + (DrainTimerBits + 1)'(1) >= {1'b0, drain_limit};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_q <= 1'b0;
      drain_timer_q <= '0;
      drain_expired_q <= 1'b0;
      drain_timeout_q <= 1'b0;
    end else begin
      drained_q <= drained_now && draining && !drain_load && !link_flush;
      drain_timeout_q <= 1'b0;
      if (link_flush || drain_load || !draining) begin
        drain_timer_q   <= '0;
        drain_expired_q <= 1'b0;
      end else if (!drain_expired_q) begin
        drain_timer_q <= drain_timer_q + DrainTimerBits'(1);
        if (drain_reached && !drained_now && !drained_q) begin
          drain_expired_q <= 1'b1;
          drain_timeout_q <= 1'b1;
        end
      end
    end
  end

  // SIDEBAND CLIENT
  agd_sb_cfg_t tx_cfg;
  logic        sb_take;
  logic        sb_raise;

  assign sb_take = sb_valid_q && sb_tx_ready;
  assign sb_raise = !sb_cancel && !sb_valid_q && !sb_wait_q &&
      (accept_due_q || (propose_due_q && !take_propose));

  always_comb begin
    tx_cfg = '0;
    tx_cfg.epoch = staged_epoch_q;
    tx_cfg.value = CfgValueBits'(staged_value_q);
    if (!accept_due_q) begin
      tx_cfg.reserved[DieIdBits-1:0] = die_id;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_valid_q <= 1'b0;
      sb_wait_q  <= 1'b0;
      sb_msg_q   <= '0;
    end else if (sb_cancel || link_flush) begin
      // A request not yet taken may be withdrawn in the cancel cycle.
      sb_valid_q <= 1'b0;
      sb_wait_q  <= 1'b0;
    end else begin
      if (sb_take) begin
        sb_valid_q <= 1'b0;
        sb_wait_q  <= 1'b1;
      end
      if (sb_tx_done) begin
        sb_wait_q <= 1'b0;
      end
      if (sb_raise) begin
        sb_valid_q <= 1'b1;
        sb_msg_q.msg_type <= accept_due_q ? SbCfgAccept : SbCfgPropose;
        sb_msg_q.tag <= '0;
        sb_msg_q.payload <= SbPayloadBits'(tx_cfg);
      end
    end
  end

  // OUTPUTS
  assign sb_tx_valid = sb_valid_q;
  assign sb_tx_msg = sb_msg_q;
  assign tx_stack_enable = tx_enable_q;
  assign rx_stack_enable = rx_enable_q;
  assign tx_cfg_epoch = tx_epoch_q;
  assign seq_empty_req = switch_wait_q && !empty_acked_q && tx_active;
  assign cfg_pending = commit_held_q || !idle;
  assign cfg_epoch_status = tx_epoch_q;
  assign switch_seq = switch_seq_q;
  assign drain_timeout = drain_timeout_q;
  assign quiesce = drain_mask_q | ~tx_enable_q;

  // The sideband filters duplicates by tag, so the tag is not needed here.
  logic unused_rx;
  assign unused_rx = ^{sb_rx_msg.tag, rx_cfg.reserved[$bits(
      rx_cfg.reserved
  )-1:DieIdBits], rx_cfg.value[CfgValueBits-1:NumStacks]};

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Sideband client handshake
  assert property (sb_tx_valid && !sb_tx_ready && !sb_cancel |=> sb_tx_valid && $stable(sb_tx_msg));
  assert property (sb_tx_valid |-> sb_tx_msg.msg_type inside {SbCfgPropose, SbCfgAccept});
  assert property (sb_tx_done |-> !sb_tx_valid);

  // One reconfiguration in flight: the live epochs differ by one step at most
  assert property (rx_epoch_q == tx_epoch_q || rx_epoch_q == epoch_next(
      tx_epoch_q
  ) || tx_epoch_q == epoch_next(
      rx_epoch_q
  ));
  assert property (staged_valid_q |-> staged_epoch_q == tx_epoch_q || staged_epoch_q == epoch_next(
      tx_epoch_q
  ));
  assert property (switch_wait_q |-> staged_valid_q && tx_epoch_q == staged_epoch_q);
  assert property (phase_q != PhaseIdle |-> staged_valid_q);
  assert property (phase_q == PhaseOwnDrain |-> tx_epoch_q != staged_epoch_q);

  // A received flit carries the applied or the staged epoch
  assert property (rx_accept |-> rx_accept_epoch == rx_epoch_q ||
                   (staged_valid_q && rx_accept_epoch == staged_epoch_q));

  // An unexpected CFG propose is ignored, and none occurs between two conforming ends. A stale
  // CFG accept can reach an end after a link reset and is ignored.
  assert property (rx_propose && !contest_won |-> propose_expected);
  assert property (rx_propose && proposing |-> die_id != rx_die_id);

  // CFG propose of a disable goes out only after the wait before it
  assert property (propose_due_q |-> phase_q == PhaseProposed);
  assert property (landing |-> drain_mask_q == (tx_enable_q & ~staged_value_q));

  // The switch flit stays in the window until it is acknowledged
  assert property (!switch_acked_q && $past(
      !switch_acked_q && !link_flush
  ) && !switch_passed && !link_flush |-> own_switch_seq_q - tx_oldest_seq < tx_unacked);

  // Drain: a stack is disabled only after its drain, and stays quiesced while disabled
  assert property (switch_start |-> ((tx_enable_q & ~staged_value_q) & ~drain_mask_q) == '0);
  assert property (draining |-> drain_mask_q != '0);
  assert property (drain_timeout |-> draining);

  // The timeout follows the limit in force, lowered or not, unless the drain is done
  a_drain_timeout_reached :
  assert property (draining && !drain_load && !link_flush && !drain_expired_q && drain_reached &&
                   !drained_now && !drained_q |=> drain_timeout);

  a_drain_done_no_timeout :
  assert property (drained_now || drained_q |=> !drain_timeout);

  a_drain_timeout_not_early :
  assert property (drain_timeout |-> $past(drain_reached));

  assert property (!$isunknown({commit, sb_rx_valid, tx_new_valid, rx_accept, link_flush}));
`endif

endmodule
