-- SIZES
const
  SEQ_COUNT: 8;          -- 3-bit seq
  BUFFER_SIZE: 4;        -- replay entries, indexed by seq modulo BUFFER_SIZE
  WINDOW: 4;             -- unacknowledged flits at most
  FLIT_CYCLES: 2;        -- x32: two beats per flit
  FWD_DEPTH: 2;          -- flits in flight to the far receiver
  REV_DEPTH: 1;          -- trailers in flight back

type
  seq_t: 0..SEQ_COUNT-1;
  count_t: 0..WINDOW;
  entry_t: 0..BUFFER_SIZE-1;
  beat_t: 0..FLIT_CYCLES-1;
  flit_kind_t: enum { IDLE, NEW, REPLAY };

  trailer_t: record
    nak: boolean;
    ack: seq_t;
  end;

var
  -- ACK STATE (registered)
  ack_ptr: seq_t;                          -- oldest unacknowledged
  next_seq: seq_t;
  replay_ptr: seq_t;                       -- undefined unless replaying
  replaying: boolean;
  replay_request: boolean;                 -- NAK or timer, served at the next boundary

  -- ACK/NAK input register
  ack_reg_valid: boolean;
  ack_reg: trailer_t;                      -- undefined unless valid

  -- FLIT IN PROGRESS
  beat: beat_t;                            -- 0 is the boundary cycle
  cur_kind: flit_kind_t;
  cur_seq: seq_t;                          -- undefined for IDLE

  -- REPLAY BUFFER (ghost contents: the seq each entry holds)
  buffer: array [entry_t] of seq_t;

  -- FAR RECEIVER AND CHANNELS
  rx_expected: seq_t;
  rx_episode: boolean;
  rx_nak_pending: boolean;
  fwd: array [0..FWD_DEPTH-1] of seq_t;
  fwd_count: 0..FWD_DEPTH;
  rev: array [0..REV_DEPTH-1] of trailer_t;
  rev_count: 0..REV_DEPTH;

  -- GHOSTS
  last_taken: seq_t;                       -- newest ACK/NAK value taken from the far end
  restart_owed: boolean;                   -- NAK or timer took effect, replay not yet started

-- HELPERS
function seq_add(a: seq_t; b: 0..SEQ_COUNT): seq_t;
begin
  return (a + b) % SEQ_COUNT;
end;

function seq_dist(origin: seq_t; target: seq_t): seq_t;
begin
  return (target + SEQ_COUNT - origin) % SEQ_COUNT;
end;

function unacked(): count_t;
begin
  return seq_dist(ack_ptr, next_seq);
end;

function rx_has(s: seq_t): boolean;
var distance: seq_t;
begin
  distance := seq_dist(s, rx_expected);
  return distance >= 1 & distance <= WINDOW;
end;

procedure fwd_push(s: seq_t);
begin
  assert fwd_count < FWD_DEPTH "forward channel overflow";
  fwd[fwd_count] := s;
  fwd_count := fwd_count + 1;
end;

procedure fwd_pop();
begin
  for i: 0..FWD_DEPTH-1 do
    if i + 1 < fwd_count then
      fwd[i] := fwd[i+1];
    end;
  end;
  undefine fwd[FWD_DEPTH-1];
  fwd_count := fwd_count - 1;
end;

procedure rev_pop();
begin
  for i: 0..REV_DEPTH-1 do
    if i + 1 < REV_DEPTH then
      rev[i] := rev[i+1];
    end;
  end;
  undefine rev[REV_DEPTH-1];
  rev_count := rev_count - 1;
end;

procedure rx_open_episode();
begin
  if !rx_episode then
    rx_episode := true;
    rx_nak_pending := true;
  end;
end;

-- START
startstate "reset"
begin
  ack_ptr := 0;
  next_seq := 0;
  undefine replay_ptr;
  replaying := false;
  replay_request := false;
  ack_reg_valid := false;
  undefine ack_reg;
  beat := 0;
  cur_kind := IDLE;
  undefine cur_seq;
  undefine buffer;

  rx_expected := 0;
  rx_episode := false;
  rx_nak_pending := false;
  undefine fwd;
  fwd_count := 0;
  undefine rev;
  rev_count := 0;

  last_taken := SEQ_COUNT - 1;
  restart_owed := false;
end;

-- CLOCK
-- One firing is one cycle of the engine. The far receiver and both channels are
-- untimed and move between cycles. Inputs of the cycle: take (a trailer reaches
-- the input), ready (the packer offers a complete new flit), expire (replay timer).
ruleset take: boolean do
ruleset ready: boolean do
ruleset expire: boolean do
  rule "clock"
    (!take | rev_count > 0)
    & (!ready | beat = 0)
    & (!expire | unacked() > 0)
    & (beat != FLIT_CYCLES - 1 | cur_kind = IDLE | fwd_count < FWD_DEPTH)
  ==>
  var
    n_ack_ptr: seq_t;
    n_next_seq: seq_t;
    n_replay_ptr: seq_t;
    n_replaying: boolean;
    n_replay_request: boolean;
    freed: seq_t;
    start: seq_t;
  begin
    n_ack_ptr := ack_ptr;
    n_next_seq := next_seq;
    n_replaying := replaying;
    n_replay_request := replay_request;
    if replaying then
      n_replay_ptr := replay_ptr;
    else
      undefine n_replay_ptr;
    end;

    -- boundary decision on the registered state
    if beat = 0 then
      n_replay_request := false;
      if (replaying | replay_request) & unacked() > 0 then
        -- A request, or an ACK that passed the replay pointer, restarts from the oldest entry.
        if replay_request then
          start := ack_ptr;
        elsif seq_dist(ack_ptr, replay_ptr) >= unacked() then
          start := ack_ptr;
        else
          start := replay_ptr;
        end;
        assert !isundefined(buffer[start % BUFFER_SIZE]) "replay of a free entry";
        assert buffer[start % BUFFER_SIZE] = start "replay entry holds another seq";
        if restart_owed then
          assert start = ack_ptr "replay does not start at the oldest entry";
          restart_owed := false;
        end;
        cur_kind := REPLAY;
        cur_seq := start;
        n_replay_ptr := seq_add(start, 1);
        n_replaying := n_replay_ptr != next_seq;
      else
        assert !restart_owed | unacked() = 0 "NAK or timer expiry lost before the boundary";
        restart_owed := false;
        n_replaying := false;
        if ready & unacked() < WINDOW then
          assert isundefined(buffer[next_seq % BUFFER_SIZE]) "replay entry overwritten while in use";
          buffer[next_seq % BUFFER_SIZE] := next_seq;
          cur_kind := NEW;
          cur_seq := next_seq;
          n_next_seq := seq_add(next_seq, 1);
        else
          cur_kind := IDLE;
          undefine cur_seq;
        end;
      end;
      if !n_replaying then
        undefine n_replay_ptr;
      end;
    end;

    -- ACK/NAK registered last cycle takes effect. A request set here wins over the
    -- boundary's clear above, so a NAK in the boundary cycle waits for the next one.
    if ack_reg_valid then
      freed := seq_dist(seq_add(ack_ptr, SEQ_COUNT - 1), ack_reg.ack);
      if freed > unacked() then
        error "ACK or NAK outside the window";
      end;
      for i: 1..WINDOW do
        if i <= freed then
          assert rx_has(n_ack_ptr) "replay entry freed before the receiver accepted it";
          undefine buffer[n_ack_ptr % BUFFER_SIZE];
          n_ack_ptr := seq_add(n_ack_ptr, 1);
        end;
      end;
      if ack_reg.nak then
        n_replay_request := true;
      end;
    end;

    -- replay timer
    if expire then
      n_replay_request := true;
    end;

    -- ghost: a NAK or expiry that took effect owes a replay from the oldest entry
    -- at the next boundary
    if ack_reg_valid then
      if ack_reg.nak then
        restart_owed := n_ack_ptr != n_next_seq;
      end;
    end;
    if expire then
      restart_owed := n_ack_ptr != n_next_seq;
    end;

    -- ACK/NAK input register
    if take then
      ack_reg_valid := true;
      ack_reg := rev[0];
      last_taken := rev[0].ack;
      rev_pop();
    else
      ack_reg_valid := false;
      undefine ack_reg;
    end;

    -- last beat leaves for the far end
    if beat = FLIT_CYCLES - 1 then
      if cur_kind != IDLE then
        fwd_push(cur_seq);
      end;
      cur_kind := IDLE;
      undefine cur_seq;
    end;
    beat := (beat + 1) % FLIT_CYCLES;

    ack_ptr := n_ack_ptr;
    next_seq := n_next_seq;
    replaying := n_replaying;
    replay_request := n_replay_request;
    if n_replaying then
      replay_ptr := n_replay_ptr;
    else
      undefine replay_ptr;
    end;
  end;
end;
end;
end;

-- FAR RECEIVER
rule "rx takes CRC-good flit"
  fwd_count > 0
==>
var s: seq_t;
    ahead: seq_t;
begin
  s := fwd[0];
  fwd_pop();
  ahead := seq_dist(rx_expected, s);
  if ahead = 0 then
    rx_expected := seq_add(rx_expected, 1);
    rx_episode := false;
    rx_nak_pending := false;
  elsif ahead >= SEQ_COUNT - WINDOW then
    -- duplicate, dropped silently
  elsif ahead < WINDOW then
    rx_open_episode();
  else
    error "flit seq outside both windows";
  end;
end;

rule "rx takes CRC-bad flit"
  fwd_count > 0
==>
begin
  fwd_pop();
  rx_open_episode();
end;

rule "forward flit lost"
  fwd_count > 0
==>
begin
  fwd_pop();
end;

rule "rx sends trailer"
  rev_count < REV_DEPTH
==>
begin
  rev[rev_count].nak := rx_nak_pending;
  rev[rev_count].ack := seq_add(rx_expected, SEQ_COUNT - 1);
  rev_count := rev_count + 1;
  rx_nak_pending := false;
end;

rule "reverse trailer lost"
  rev_count > 0
==>
begin
  rev_pop();
end;

-- PROPERTIES
invariant "window within the buffer"
  unacked() <= BUFFER_SIZE
  & forall i: entry_t do
      isundefined(buffer[i])
      | seq_dist(ack_ptr, buffer[i]) < unacked()
      | (cur_kind = NEW & buffer[i] = cur_seq)
    end;

invariant "unacknowledged entries held"
  forall k: 0..WINDOW-1 do
    k < unacked() ->
      buffer[seq_add(ack_ptr, k) % BUFFER_SIZE] = seq_add(ack_ptr, k)
  end;

invariant "no ACK lost in the pipeline"
  ack_reg_valid | seq_add(ack_ptr, SEQ_COUNT - 1) = last_taken;

invariant "replayed entry not overwritten during its flit"
  cur_kind = REPLAY ->
    (isundefined(buffer[cur_seq % BUFFER_SIZE]) | buffer[cur_seq % BUFFER_SIZE] = cur_seq);

invariant "idle fields undefined"
  (replaying | isundefined(replay_ptr))
  & (ack_reg_valid | isundefined(ack_reg.ack))
  & (cur_kind != IDLE | isundefined(cur_seq));

liveness "flits keep going"
  rx_expected = 0 & unacked() = 0 & next_seq = 0 & beat = 0;
