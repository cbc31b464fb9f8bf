-- SIZES
const
  END_COUNT: 2;          -- die 0 wins a contest
  TAG_COUNT: 2;          -- sideband tags, smaller than the real 4 bits
  EPOCH_COUNT: 4;        -- 2-bit configuration epoch
  ID_COUNT: 2;           -- ghost message numbering, for duplicate detection
  QUEUE_DEPTH: 1;        -- messages waiting behind the one in flight
  WIRE_DEPTH: 1;         -- a frame outlasts the wire delay
  FLIT_DEPTH: 1;         -- sequenced flits in flight, per direction
  RESET_BUDGET: 1;       -- adapter resets
  RESET_END: 1;          -- the one end that may reset
  TRAFFIC_END: 1;        -- the one end whose stack sends messages

type
  end_t: 0..END_COUNT-1;
  tag_t: 0..TAG_COUNT-1;
  epoch_t: 0..EPOCH_COUNT-1;
  id_t: 0..ID_COUNT-1;
  session_t: 0..RESET_BUDGET;

  -- A configuration is named by the die that proposed it (or END_COUNT for the reset
  -- default) and holds the enable of one stack: cfg = owner * 2 + enable.
  cfg_t: 0..2*END_COUNT+1;

  kind_t: enum { HELLO, PARAM, PROPOSE, ACCEPT };

  message_t: record
    kind: kind_t;
    epoch: epoch_t;      -- PROPOSE and ACCEPT only
    cfg: cfg_t;          -- PROPOSE only
  end;

  frame_t: record
    is_ack: boolean;
    hello_ack: boolean;  -- ACK of a HELLO
    tag: tag_t;
    message: message_t;  -- undefined in an ACK
    id: id_t;            -- ghost: which message, or which message is acknowledged
    session: session_t;  -- ghost: sender's session
  end;

  flit_t: record
    epoch: epoch_t;
    cfg: cfg_t;          -- ghost: configuration the flit was packed under
    stack_msg: boolean;  -- carries a message of the stack
  end;

  node_t: record
    -- epoch state
    tx_epoch: epoch_t;
    tx_cfg: cfg_t;
    rx_epoch: epoch_t;
    rx_cfg: cfg_t;
    staged_epoch: epoch_t;       -- undefined when nothing is staged
    staged_cfg: cfg_t;
    switch_pending: boolean;     -- transmitter switches at its next flit
    switch_acked: boolean;       -- far receiver took our first flit of tx_epoch
    proposing: boolean;          -- own CFG propose not yet accepted
    landing: boolean;            -- own disable, CFG propose held until the local drain
    retry: boolean;              -- own proposal withdrawn, to be sent again
    own_drain: boolean;          -- own proposal disables the stack, draining after CFG accept
    far_drain: boolean;          -- far proposal disables the stack, draining before CFG accept

    -- stack traffic
    quiesce: boolean;            -- stack told to stop issuing
    rx_buffer_msg: boolean;      -- a stack message waits in the receive buffer

    -- sideband transmit
    out_valid: boolean;
    out: message_t;
    out_tag: tag_t;
    out_id: id_t;
    queue: array [0..QUEUE_DEPTH-1] of message_t;
    queue_count: 0..QUEUE_DEPTH;
    next_tag: tag_t;
    next_id: id_t;
    ack_valid: boolean;
    ack_tag: tag_t;
    ack_id: id_t;
    ack_hello: boolean;

    -- sideband receive
    last_tag: tag_t;             -- undefined after reset
    last_acted: id_t;            -- ghost, undefined after reset

    -- link
    session: session_t;          -- ghost: resets this end has taken part in
    gated: boolean;              -- reset, own HELLO not yet acknowledged
    param_rx: boolean;
  end;

var
  node: array [end_t] of node_t;
  wire: array [end_t] of array [0..WIRE_DEPTH-1] of frame_t;   -- indexed by sender
  wire_count: array [end_t] of 0..WIRE_DEPTH;
  flits: array [end_t] of array [0..FLIT_DEPTH-1] of flit_t;   -- indexed by sender
  flit_count: array [end_t] of 0..FLIT_DEPTH;
  link_up: boolean;
  resets_left: 0..RESET_BUDGET;

-- HELPERS
function far(e: end_t): end_t;
begin
  return END_COUNT - 1 - e;
end;

function epoch_next(g: epoch_t): epoch_t;
begin
  return (g + 1) % EPOCH_COUNT;
end;

-- Two live epochs may differ by one reconfiguration at most.
function close(a: epoch_t; b: epoch_t): boolean;
begin
  return a = b | a = epoch_next(b) | b = epoch_next(a);
end;

function cfg_enabled(c: cfg_t): boolean;
begin
  return c % 2 = 1;
end;

function cfg_make(owner: 0..END_COUNT; enable: boolean): cfg_t;
begin
  if enable then
    return owner * 2 + 1;
  else
    return owner * 2;
  end;
end;

function stack_flit_in_flight(e: end_t): boolean;
begin
  return exists i: 0..FLIT_DEPTH-1 do i < flit_count[e] & flits[e][i].stack_msg end;
end;

-- Local drain: stack quiesced and every credit returned (nothing in flight to the far end
-- or held in its receive buffer). A message enters a flit as the stack issues it, so the
-- transmit queue is left out.
function drained(e: end_t): boolean;
begin
  return node[e].quiesce
       & !stack_flit_in_flight(e)
       & !node[far(e)].rx_buffer_msg;
end;

function idle(e: end_t): boolean;
begin
  return !node[e].proposing
       & !node[e].own_drain
       & !node[e].far_drain
       & isundefined(node[e].staged_epoch)
       & !node[e].switch_pending
       & node[e].switch_acked;
end;

function carries_epoch(m: message_t): boolean;
begin
  return m.kind = PROPOSE | m.kind = ACCEPT;
end;

procedure queue_message(e: end_t; k: kind_t; g: epoch_t; c: cfg_t);
begin
  assert node[e].queue_count < QUEUE_DEPTH "sideband queue overflow";
  node[e].queue[node[e].queue_count].kind := k;
  if k = PROPOSE | k = ACCEPT then
    node[e].queue[node[e].queue_count].epoch := g;
  end;
  if k = PROPOSE then
    node[e].queue[node[e].queue_count].cfg := c;
  end;
  node[e].queue_count := node[e].queue_count + 1;
end;

procedure queue_keep_param(e: end_t);
var keep: 0..QUEUE_DEPTH;
begin
  keep := 0;
  for i: 0..QUEUE_DEPTH-1 do
    if i < node[e].queue_count then
      if node[e].queue[i].kind = PARAM then
        node[e].queue[keep] := node[e].queue[i];
        keep := keep + 1;
      end;
    end;
  end;
  for i: 0..QUEUE_DEPTH-1 do
    if i >= keep then
      undefine node[e].queue[i];
    end;
  end;
  node[e].queue_count := keep;
end;

procedure queue_drop_propose(e: end_t);
var keep: 0..QUEUE_DEPTH;
begin
  keep := 0;
  for i: 0..QUEUE_DEPTH-1 do
    if i < node[e].queue_count then
      if node[e].queue[i].kind != PROPOSE then
        node[e].queue[keep] := node[e].queue[i];
        keep := keep + 1;
      end;
    end;
  end;
  for i: 0..QUEUE_DEPTH-1 do
    if i >= keep then
      undefine node[e].queue[i];
    end;
  end;
  node[e].queue_count := keep;
end;

procedure wire_push(e: end_t; f: frame_t);
begin
  assert wire_count[e] < WIRE_DEPTH "sideband wire overflow";
  wire[e][wire_count[e]] := f;
  wire_count[e] := wire_count[e] + 1;
end;

procedure wire_pop(e: end_t);
begin
  for i: 0..WIRE_DEPTH-1 do
    if i + 1 < WIRE_DEPTH then
      wire[e][i] := wire[e][i+1];
    end;
  end;
  undefine wire[e][WIRE_DEPTH-1];
  wire_count[e] := wire_count[e] - 1;
end;

procedure flit_pop(e: end_t);
begin
  for i: 0..FLIT_DEPTH-1 do
    if i + 1 < FLIT_DEPTH then
      flits[e][i] := flits[e][i+1];
    end;
  end;
  undefine flits[e][FLIT_DEPTH-1];
  flit_count[e] := flit_count[e] - 1;
end;

procedure send_out(e: end_t);
var f: frame_t;
begin
  undefine f;
  f.is_ack := false;
  f.hello_ack := false;
  f.tag := node[e].out_tag;
  f.message := node[e].out;
  f.id := node[e].out_id;
  f.session := node[e].session;
  wire_push(e, f);
end;

procedure clear_out(e: end_t);
begin
  node[e].out_valid := false;
  undefine node[e].out;
  undefine node[e].out_tag;
  undefine node[e].out_id;
end;

procedure clear_ack(e: end_t);
begin
  node[e].ack_valid := false;
  undefine node[e].ack_tag;
  undefine node[e].ack_id;
  undefine node[e].ack_hello;
end;

procedure set_ack(e: end_t; t: tag_t; i: id_t; h: boolean);
begin
  node[e].ack_valid := true;
  node[e].ack_tag := t;
  node[e].ack_id := i;
  node[e].ack_hello := h;
end;

-- The staged values are spent once both own directions run under them.
procedure retire_staged(e: end_t);
begin
  if !isundefined(node[e].staged_epoch) then
    if node[e].tx_epoch = node[e].staged_epoch
     & node[e].rx_epoch = node[e].staged_epoch then
      undefine node[e].staged_epoch;
      undefine node[e].staged_cfg;
    end;
  end;
end;

procedure clear_epochs(e: end_t);
begin
  node[e].tx_epoch := 0;
  node[e].tx_cfg := cfg_make(END_COUNT, true);
  node[e].rx_epoch := 0;
  node[e].rx_cfg := cfg_make(END_COUNT, true);
  undefine node[e].staged_epoch;
  undefine node[e].staged_cfg;
  node[e].switch_pending := false;
  node[e].switch_acked := true;
  node[e].proposing := false;
  node[e].landing := false;
  node[e].retry := false;
  node[e].own_drain := false;
  node[e].far_drain := false;
  node[e].quiesce := false;
end;

procedure link_down();
begin
  link_up := false;
  for e: end_t do
    undefine flits[e];
    flit_count[e] := 0;
  end;
end;

-- Link reset at the end that did not reset. A PARAM already queued or in flight
-- is kept: dropping it and queueing a new one on every duplicate HELLO reuses
-- tags while ACKs of the dropped copies are still on the wire.
procedure link_reset(e: end_t);
var param_pending: boolean;
begin
  link_down();
  clear_epochs(e);
  node[e].param_rx := false;

  param_pending := false;
  if node[e].out_valid then
    if node[e].out.kind = PARAM then
      param_pending := true;
    else
      clear_out(e);
    end;
  end;
  queue_keep_param(e);
  if node[e].queue_count > 0 then
    param_pending := true;
  end;
  clear_ack(e);

  if !param_pending then
    queue_message(e, PARAM, 0, 0);
  end;
end;

function disabling(e: end_t): boolean;
begin
  return cfg_enabled(node[e].tx_cfg) & !cfg_enabled(node[e].staged_cfg);
end;

-- Every commit toggles the stack. A disable quiesces the stack at once and sends CFG propose
-- once this end's messages have landed, and drains again after CFG accept. The stack sends no
-- responses here, so both waits look at the same state.
procedure propose(e: end_t);
var g: epoch_t;
    c: cfg_t;
begin
  g := epoch_next(node[e].tx_epoch);
  c := cfg_make(e, !cfg_enabled(node[e].tx_cfg));
  node[e].staged_epoch := g;
  node[e].staged_cfg := c;
  node[e].proposing := true;
  if disabling(e) then
    node[e].quiesce := true;
    node[e].landing := true;
  else
    queue_message(e, PROPOSE, g, c);
  end;
end;

-- A sequenced flit, switching first if a switch is due
procedure send_flit(e: end_t; stack_msg: boolean);
begin
  if node[e].switch_pending then
    node[e].tx_epoch := node[e].staged_epoch;
    node[e].tx_cfg := node[e].staged_cfg;
    node[e].switch_pending := false;
    node[e].switch_acked := false;
    node[e].quiesce := !cfg_enabled(node[e].tx_cfg);
    retire_staged(e);
  end;
  assert !stack_msg | cfg_enabled(node[e].tx_cfg) "stack message under a configuration that disables it";
  flits[e][flit_count[e]].epoch := node[e].tx_epoch;
  flits[e][flit_count[e]].cfg := node[e].tx_cfg;
  flits[e][flit_count[e]].stack_msg := stack_msg;
  flit_count[e] := flit_count[e] + 1;
end;

-- CFG PROPOSE, ACCEPT and PARAM at the receiving end
procedure act(e: end_t; m: message_t);
begin
  switch m.kind
  case PARAM:
    node[e].param_rx := true;

  case PROPOSE:
    if node[e].proposing & e < far(e) then
      -- contest won, the far end withdraws
      return;
    end;
    if node[e].proposing then
      -- contest lost: withdraw, still landing, queued or already sent
      node[e].proposing := false;
      node[e].landing := false;
      node[e].retry := true;
      node[e].quiesce := !cfg_enabled(node[e].tx_cfg);
      undefine node[e].staged_epoch;
      undefine node[e].staged_cfg;
      queue_drop_propose(e);
    end;
    if !isundefined(node[e].staged_epoch) then
      error "CFG propose while values are staged";
    end;
    if m.epoch != epoch_next(node[e].tx_epoch)
     | m.epoch != epoch_next(node[e].rx_epoch) then
      error "CFG propose for an unexpected epoch";
    end;
    node[e].staged_epoch := m.epoch;
    node[e].staged_cfg := m.cfg;
    if cfg_enabled(node[e].tx_cfg) & !cfg_enabled(m.cfg) then
      node[e].far_drain := true;
      node[e].quiesce := true;
    else
      node[e].switch_pending := true;
      queue_message(e, ACCEPT, m.epoch, 0);
    end;

  case ACCEPT:
    if !node[e].proposing then
      error "CFG accept without a proposal";
    end;
    if node[e].landing then
      error "CFG accept before CFG propose";
    end;
    if m.epoch != node[e].staged_epoch then
      error "CFG accept for another epoch";
    end;
    node[e].proposing := false;
    if disabling(e) then
      node[e].own_drain := true;
    else
      node[e].switch_pending := true;
    end;

  case HELLO:
    error "HELLO reached act";
  end;
end;

-- START
startstate "both ends up at epoch 0"
begin
  for e: end_t do
    undefine node[e];
    clear_epochs(e);
    clear_out(e);
    undefine node[e].queue;
    node[e].queue_count := 0;
    clear_ack(e);
    node[e].next_tag := 0;
    node[e].next_id := 0;
    undefine node[e].last_tag;
    undefine node[e].last_acted;
    node[e].session := 0;
    node[e].gated := false;
    node[e].param_rx := true;
    node[e].rx_buffer_msg := false;
  end;
  undefine wire;
  undefine flits;
  for e: end_t do
    wire_count[e] := 0;
    flit_count[e] := 0;
  end;
  link_up := true;
  resets_left := RESET_BUDGET;
end;

ruleset e: end_t do

  -- SOFTWARE
  rule "commit"
    link_up & !node[e].gated & idle(e) & !node[e].retry
  ==>
  begin
    propose(e);
  end;

  rule "retry withdrawn proposal"
    link_up & !node[e].gated & idle(e) & node[e].retry
  ==>
  begin
    node[e].retry := false;
    propose(e);
  end;

  -- FLIT TRANSMIT
  -- An empty flit matters only as the switch flit, so no other is sent.
  rule "send sequenced flit"
    link_up & flit_count[e] < FLIT_DEPTH & node[e].switch_pending
  ==>
  begin
    send_flit(e, false);
  end;

  -- STACK TRAFFIC
  -- The port is open while the transmitter runs a configuration that enables the stack, and
  -- a message needs the one credit (one receive buffer entry).
  rule "send stack message"
    e = TRAFFIC_END & link_up & flit_count[e] < FLIT_DEPTH
    & !node[e].quiesce & cfg_enabled(node[e].tx_cfg)
    & !stack_flit_in_flight(e) & !node[far(e)].rx_buffer_msg
  ==>
  begin
    send_flit(e, true);
  end;

  rule "stack takes a message"
    node[e].rx_buffer_msg
  ==>
  begin
    assert cfg_enabled(node[e].rx_cfg) "message of a disabled stack left in the receive buffer";
    node[e].rx_buffer_msg := false;
  end;

  -- DRAIN
  rule "own messages landed"
    node[e].landing & drained(e)
  ==>
  begin
    node[e].landing := false;
    queue_message(e, PROPOSE, node[e].staged_epoch, node[e].staged_cfg);
  end;

  rule "own drain done"
    node[e].own_drain & drained(e)
  ==>
  begin
    node[e].own_drain := false;
    node[e].switch_pending := true;
  end;

  rule "far drain done"
    node[e].far_drain & drained(e)
  ==>
  begin
    node[e].far_drain := false;
    node[e].switch_pending := true;
    queue_message(e, ACCEPT, node[e].staged_epoch, 0);
  end;

  -- FLIT RECEIVE (from the far end)
  rule "accept sequenced flit"
    flit_count[far(e)] > 0
  ==>
  var f: flit_t;
  begin
    f := flits[far(e)][0];
    flit_pop(far(e));

    if f.epoch = node[e].rx_epoch then
      -- current epoch
    elsif isundefined(node[e].staged_epoch) then
      error "flit under an epoch the receiver has not staged";
    elsif f.epoch = node[e].staged_epoch then
      node[e].rx_epoch := node[e].staged_epoch;
      node[e].rx_cfg := node[e].staged_cfg;
      retire_staged(e);
    else
      error "flit under an epoch the receiver has not staged";
    end;
    assert f.cfg = node[e].rx_cfg "ends disagree on the configuration of an epoch";
    if f.stack_msg then
      assert cfg_enabled(node[e].rx_cfg) "message for a disabled stack";
      assert !node[e].rx_buffer_msg "credit overrun";
      node[e].rx_buffer_msg := true;
    end;
  end;

  -- The replay ACK of the switch flit, abstracted: it comes back some time after
  -- the far receiver took the flit.
  rule "switch flit acknowledged"
    link_up & !node[e].switch_acked & node[far(e)].rx_epoch = node[e].tx_epoch
  ==>
  begin
    node[e].switch_acked := true;
  end;

  -- SIDEBAND TRANSMIT
  -- ACKs go first
  rule "send next message"
    !node[e].ack_valid & !node[e].out_valid & node[e].queue_count > 0
    & wire_count[e] < WIRE_DEPTH
  ==>
  begin
    node[e].out_valid := true;
    node[e].out := node[e].queue[0];
    node[e].out_tag := node[e].next_tag;
    node[e].out_id := node[e].next_id;
    node[e].next_tag := (node[e].next_tag + 1) % TAG_COUNT;
    node[e].next_id := (node[e].next_id + 1) % ID_COUNT;
    for i: 0..QUEUE_DEPTH-1 do
      if i + 1 < QUEUE_DEPTH then
        node[e].queue[i] := node[e].queue[i+1];
      end;
    end;
    undefine node[e].queue[QUEUE_DEPTH-1];
    node[e].queue_count := node[e].queue_count - 1;
    send_out(e);
  end;

  -- The timeout is longer than a frame, so a copy goes out only on a free wire.
  rule "retransmit on timeout"
    !node[e].ack_valid & node[e].out_valid & wire_count[e] = 0
  ==>
  begin
    send_out(e);
  end;

  rule "send ACK"
    node[e].ack_valid & wire_count[e] < WIRE_DEPTH
  ==>
  var f: frame_t;
  begin
    undefine f;
    f.is_ack := true;
    f.hello_ack := node[e].ack_hello;
    f.tag := node[e].ack_tag;
    f.id := node[e].ack_id;
    f.session := node[e].session;
    wire_push(e, f);
    clear_ack(e);
  end;

  -- SIDEBAND RECEIVE (from the far end)
  rule "take frame"
    wire_count[far(e)] > 0
  ==>
  var f: frame_t;
  begin
    f := wire[far(e)][0];
    wire_pop(far(e));

    if f.is_ack then
      if node[e].gated & !f.hello_ack then
        -- pre-reset ACK
      elsif node[e].out_valid & f.tag = node[e].out_tag
          & f.hello_ack = (node[e].out.kind = HELLO) then
        assert f.id = node[e].out_id "stale ACK completed a message";
        assert f.session = node[e].session "ACK from another session completed a message";
        if node[e].out.kind = HELLO then
          node[e].gated := false;
          queue_message(e, PARAM, 0, 0);
        end;
        clear_out(e);
      end;

    elsif f.message.kind = HELLO then
      -- always acts, whatever the tag
      node[e].last_tag := f.tag;
      node[e].last_acted := f.id;
      node[e].session := f.session;
      link_reset(e);
      set_ack(e, f.tag, f.id, true);

    elsif node[e].gated then
      -- pre-reset message, not acknowledged so that it is not taken as delivered

    elsif !isundefined(node[e].last_tag) & f.tag = node[e].last_tag then
      -- duplicate: acknowledge again, do not act
      set_ack(e, f.tag, f.id, false);

    else
      if !isundefined(node[e].last_acted) then
        assert f.id = (node[e].last_acted + 1) % ID_COUNT "stale duplicate acted on";
      end;
      assert f.session = node[e].session "message from another session acted on";
      node[e].last_tag := f.tag;
      node[e].last_acted := f.id;
      set_ack(e, f.tag, f.id, false);
      act(e, f.message);
    end;
  end;

  rule "frame lost (CRC drop)"
    wire_count[e] > 0
  ==>
  begin
    wire_pop(e);
  end;

  -- LINK
  rule "adapter reset"
    e = RESET_END & resets_left > 0
  ==>
  begin
    resets_left := resets_left - 1;
    link_down();
    clear_epochs(e);
    clear_out(e);
    undefine node[e].queue;
    node[e].queue_count := 0;
    clear_ack(e);
    node[e].next_tag := 0;
    undefine node[e].last_tag;
    undefine node[e].last_acted;
    node[e].session := node[e].session + 1;
    node[e].gated := true;
    node[e].param_rx := false;
    node[e].rx_buffer_msg := false;
    queue_message(e, HELLO, 0, 0);
  end;

end;

rule "parameter exchange done"
  !link_up & node[0].param_rx & node[1].param_rx
==>
begin
  link_up := true;
end;

-- PROPERTIES
invariant "one reconfiguration in flight"
  forall a: end_t do forall b: end_t do
    node[a].session = node[b].session ->
      close(node[a].rx_epoch, node[b].tx_epoch)
      & close(node[a].rx_epoch, node[b].rx_epoch)
      & close(node[a].tx_epoch, node[b].tx_epoch)
      & (isundefined(node[b].staged_epoch) | close(node[a].rx_epoch, node[b].staged_epoch))
  end end;

invariant "epochs in flight are live"
  forall e: end_t do
    (forall i: 0..FLIT_DEPTH-1 do
       i < flit_count[e] ->
         close(flits[e][i].epoch, node[e].tx_epoch)
         & close(flits[e][i].epoch, node[far(e)].rx_epoch)
     end)
    &
    (forall i: 0..WIRE_DEPTH-1 do
       i < wire_count[e] & wire[e][i].session = node[far(e)].session ->
         (wire[e][i].is_ack | !carries_epoch(wire[e][i].message)
          | close(wire[e][i].message.epoch, node[far(e)].rx_epoch))
     end)
  end;

invariant "both ends agree per epoch"
  forall e: end_t do
    node[e].session = node[far(e)].session & node[e].tx_epoch = node[far(e)].rx_epoch
      -> node[e].tx_cfg = node[far(e)].rx_cfg
  end;

invariant "idle fields undefined"
  forall e: end_t do
    (node[e].out_valid | isundefined(node[e].out_tag))
    & (node[e].ack_valid | isundefined(node[e].ack_tag))
    & (!isundefined(node[e].staged_epoch) | isundefined(node[e].staged_cfg))
  end;

liveness "reconfiguration goes on"
  link_up & idle(0) & idle(1)
  & node[0].rx_epoch = 2 & node[1].rx_epoch = 2;
