-- SIZES
const
  SEQ_COUNT: 8;          -- 3-bit seq
  WINDOW: 3;             -- replay entries in use at most
  PAYLOAD_COUNT: 16;     -- payload ids wrap later than seqs, so aliasing shows
  FWD_DEPTH: 3;          -- flits in flight A to B, a whole window
  REV_DEPTH: 2;          -- trailers in flight B to A
  ESCALATE_LIMIT: 2;     -- timer replays without ACK progress before retrain
  CRC_RETRAIN_LIMIT: 2;  -- consecutive CRC failures before retrain
  RETRAIN_BUDGET: 1;     -- retrains from outside, per direction

type
  seq_t: 0..SEQ_COUNT-1;
  payload_t: 0..PAYLOAD_COUNT-1;
  count_t: 0..WINDOW;
  escalate_t: 0..ESCALATE_LIMIT;
  budget_t: 0..RETRAIN_BUDGET;

  flit_t: record
    seq: seq_t;
    payload: payload_t;
  end;

  trailer_t: record
    nak: boolean;
    ack: seq_t;
  end;

var
  -- TRANSMITTER (A)
  tx_base: seq_t;                         -- oldest unacknowledged seq
  tx_count: count_t;                      -- unacknowledged entries
  tx_next_payload: payload_t;
  tx_buffer: array [seq_t] of payload_t;  -- undefined when free
  tx_replaying: boolean;
  tx_replay: seq_t;                       -- undefined unless replaying
  tx_escalate: escalate_t;

  -- RECEIVER (B)
  rx_expected: seq_t;
  rx_delivered: payload_t;
  rx_episode: boolean;
  rx_nak_pending: boolean;
  rx_bad_run: 0..CRC_RETRAIN_LIMIT;

  -- CHANNELS
  fwd: array [0..FWD_DEPTH-1] of flit_t;
  fwd_count: 0..FWD_DEPTH;
  rev: array [0..REV_DEPTH-1] of trailer_t;
  rev_count: 0..REV_DEPTH;
  fwd_up: boolean;                        -- A to B direction ACTIVE
  rev_up: boolean;                        -- B to A direction ACTIVE
  fwd_budget: budget_t;
  rev_budget: budget_t;

-- HELPERS
function seq_add(a: seq_t; b: 0..SEQ_COUNT): seq_t;
begin
  return (a + b) % SEQ_COUNT;
end;

function seq_dist(origin: seq_t; target: seq_t): seq_t;
begin
  return (target + SEQ_COUNT - origin) % SEQ_COUNT;
end;

function payload_dist(origin: payload_t; target: payload_t): payload_t;
begin
  return (target + PAYLOAD_COUNT - origin) % PAYLOAD_COUNT;
end;

function base_payload(): payload_t;
begin
  return (tx_next_payload + PAYLOAD_COUNT - tx_count) % PAYLOAD_COUNT;
end;

-- The receiver has taken payload p when p lies in the window behind rx_delivered.
function rx_has(p: payload_t): boolean;
var distance: payload_t;
begin
  distance := payload_dist(p, rx_delivered);
  return distance >= 1 & distance <= WINDOW;
end;

procedure fwd_push(s: seq_t; p: payload_t);
begin
  assert fwd_count < FWD_DEPTH "forward channel overflow";
  fwd[fwd_count].seq := s;
  fwd[fwd_count].payload := p;
  fwd_count := fwd_count + 1;
end;

procedure fwd_pop();
begin
  for i: 0..FWD_DEPTH-1 do
    if i + 1 < FWD_DEPTH then
      fwd[i] := fwd[i+1];
    end;
  end;
  undefine fwd[FWD_DEPTH-1];
  fwd_count := fwd_count - 1;
end;

procedure rev_push(n: boolean; a: seq_t);
begin
  assert rev_count < REV_DEPTH "reverse channel overflow";
  rev[rev_count].nak := n;
  rev[rev_count].ack := a;
  rev_count := rev_count + 1;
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

procedure replay_from_oldest();
begin
  if tx_count > 0 then
    tx_replaying := true;
    tx_replay := tx_base;
  else
    tx_replaying := false;
    undefine tx_replay;
  end;
end;

procedure rx_open_episode();
begin
  if !rx_episode then
    rx_episode := true;
    rx_nak_pending := true;
  end;
end;

procedure fwd_drop();
begin
  fwd_up := false;
  undefine fwd;
  fwd_count := 0;
  tx_replaying := false;
  undefine tx_replay;
  tx_escalate := 0;

  -- The replay after the retrain covers whatever the episode was waiting for.
  rx_episode := false;
  rx_nak_pending := false;
  rx_bad_run := 0;
end;

-- START
startstate "reset"
begin
  tx_base := 0;
  tx_count := 0;
  tx_next_payload := 0;
  undefine tx_buffer;
  tx_replaying := false;
  undefine tx_replay;
  tx_escalate := 0;

  rx_expected := 0;
  rx_delivered := 0;
  rx_episode := false;
  rx_nak_pending := false;
  rx_bad_run := 0;

  undefine fwd;
  fwd_count := 0;
  undefine rev;
  rev_count := 0;
  fwd_up := true;
  rev_up := true;
  fwd_budget := RETRAIN_BUDGET;
  rev_budget := RETRAIN_BUDGET;
end;

-- TRANSMITTER RULES
rule "tx sends new flit"
  fwd_up & !tx_replaying & tx_count < WINDOW & fwd_count < FWD_DEPTH
==>
var s: seq_t;
begin
  s := seq_add(tx_base, tx_count);
  assert isundefined(tx_buffer[s]) "replay entry overwritten while in use";
  tx_buffer[s] := tx_next_payload;
  fwd_push(s, tx_next_payload);
  tx_count := tx_count + 1;
  tx_next_payload := (tx_next_payload + 1) % PAYLOAD_COUNT;
end;

rule "tx replays flit"
  fwd_up & tx_replaying & fwd_count < FWD_DEPTH
==>
begin
  assert !isundefined(tx_buffer[tx_replay]) "replay of a free entry";
  assert seq_dist(tx_base, tx_replay) < tx_count "replay pointer outside window";
  fwd_push(tx_replay, tx_buffer[tx_replay]);
  tx_replay := seq_add(tx_replay, 1);
  if tx_replay = seq_add(tx_base, tx_count) then
    tx_replaying := false;
    undefine tx_replay;
  end;
end;

rule "tx takes trailer"
  rev_count > 0
==>
var t: trailer_t;
    freed: seq_t;
    replay_offset: seq_t;
begin
  t := rev[0];
  rev_pop();

  freed := seq_dist(seq_add(tx_base, SEQ_COUNT - 1), t.ack);
  if freed > tx_count then
    error "ACK or NAK outside the window";
  end;

  if tx_replaying then
    replay_offset := seq_dist(tx_base, tx_replay);
  end;

  -- free acknowledged entries
  for i: 1..WINDOW do
    if i <= freed then
      assert rx_has(tx_buffer[tx_base]) "replay entry freed before the receiver accepted it";
      undefine tx_buffer[tx_base];
      tx_base := seq_add(tx_base, 1);
      tx_count := tx_count - 1;
    end;
  end;
  if freed > 0 then
    tx_escalate := 0;
  end;

  -- A replay whose next entry was just freed skips ahead to the oldest one left.
  if tx_replaying then
    if replay_offset < freed then
      replay_from_oldest();
    end;
  end;

  if t.nak then
    replay_from_oldest();
  end;
end;

rule "replay timer expires"
  fwd_up & rev_up & tx_count > 0
==>
begin
  if tx_escalate + 1 = ESCALATE_LIMIT then
    fwd_drop();
  else
    tx_escalate := tx_escalate + 1;
    replay_from_oldest();
  end;
end;

-- RECEIVER RULES
rule "rx takes CRC-good flit"
  fwd_count > 0
==>
var f: flit_t;
    ahead: seq_t;
begin
  f := fwd[0];
  fwd_pop();
  rx_bad_run := 0;
  ahead := seq_dist(rx_expected, f.seq);

  if ahead = 0 then
    assert f.payload = rx_delivered "delivery out of order or duplicated";
    rx_delivered := (rx_delivered + 1) % PAYLOAD_COUNT;
    rx_expected := seq_add(rx_expected, 1);
    rx_episode := false;
    rx_nak_pending := false;
  elsif ahead >= SEQ_COUNT - WINDOW then
    -- behind expected, a duplicate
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
  if rx_bad_run + 1 = CRC_RETRAIN_LIMIT then
    fwd_drop();
  else
    rx_bad_run := rx_bad_run + 1;
  end;
end;

rule "rx sends trailer"
  rev_up & rev_count < REV_DEPTH
==>
begin
  rev_push(rx_nak_pending, seq_add(rx_expected, SEQ_COUNT - 1));
  rx_nak_pending := false;
end;

-- CHANNEL AND LINK RULES
rule "forward flit lost"
  fwd_count > 0
==>
begin
  fwd_pop();
end;

rule "reverse trailer lost"
  rev_count > 0
==>
begin
  rev_pop();
end;

-- Retrains from outside the protocol are rationed, so that the liveness check
-- cannot lean on them to recover from a lost NAK or ACK.
rule "forward retrain starts"
  fwd_up & fwd_budget > 0
==>
begin
  fwd_budget := fwd_budget - 1;
  fwd_drop();
end;

rule "forward retrain ends"
  !fwd_up
==>
begin
  fwd_up := true;
  replay_from_oldest();
end;

rule "reverse retrain starts"
  rev_up & rev_budget > 0
==>
begin
  rev_budget := rev_budget - 1;
  rev_up := false;
  undefine rev;
  rev_count := 0;
  tx_escalate := 0;
end;

rule "reverse retrain ends"
  !rev_up
==>
begin
  rev_up := true;
end;

-- PROPERTIES
invariant "expected seq tracks delivered count"
  rx_expected = rx_delivered % SEQ_COUNT;

invariant "receiver within the transmitter window"
  payload_dist(base_payload(), rx_delivered) <= tx_count;

invariant "replay table holds exactly the window"
  forall i: seq_t do
    (seq_dist(tx_base, i) < tx_count)
      = !isundefined(tx_buffer[i])
  end
  &
  forall i: seq_t do
    seq_dist(tx_base, i) < tx_count ->
      tx_buffer[i] = (base_payload() + seq_dist(tx_base, i)) % PAYLOAD_COUNT
  end;

invariant "flits in flight carry their own payload"
  forall i: 0..FWD_DEPTH-1 do
    i < fwd_count -> fwd[i].payload % SEQ_COUNT = fwd[i].seq
  end;

invariant "idle state is undefined"
  (tx_replaying | isundefined(tx_replay))
  &
  forall i: 0..FWD_DEPTH-1 do i >= fwd_count -> isundefined(fwd[i].seq) end
  &
  forall i: 0..REV_DEPTH-1 do i >= rev_count -> isundefined(rev[i].ack) end;

liveness "delivery and acknowledgment go on"
  rx_delivered = 0 & tx_count = 0 & tx_next_payload = 0;
