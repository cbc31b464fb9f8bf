Protocol models
===============

We check the two protocols whose rules decide ordering and ownership with three
Murphi models in ``dv/model``. Each model runs at the smallest size at which
requests collide. A message that a state does not expect is a Murphi
``error``, and idle fields are cleared to ``undefined`` so that equal states
compare equal.

``make model`` translates each model with rumur (Debian package ``rumur``),
compiles the checker with ``cc -O2 -mcx16`` and runs it. A model fails when its
checker exits non-zero, reports an error, or does not print its closing
report, and a checker still running after 900 s also fails. The checkers
allocate their set of seen states at 256 MB from the start
(``MODEL_SET_BYTES``). The C sources, checkers and logs are placed in
``build/model``. The target is not part of CI.

Results
-------

The replay figures were measured by four runs of ``make model`` on an 8-core
machine that was running other builds at the same time (load average 7 to
17), so the times vary between runs. The state counts do not vary.

The reconfiguration model grew when stack traffic and drain were added, and
at 5,659,134 states its runs of ``make model`` took 326 s and 468 s on a
loaded machine, past the five-minute budget. We cut it in three steps and ran
the cut model once after each step, with the machine at a load average of 25
to 47 from other builds:

- A queue of one message behind the one in flight reached the same
  5,659,134 states (637 s at load 25), so the second queue entry was never
  used. The model keeps one.
- A sequenced flit without a stack message is sent only when it is the
  first flit of a new epoch. Other empty flits change no state at the
  receiver and only hold the one flit place in flight. This left 1,863,970
  states (253 s and 311 s of checking at load 30 to 35, 356 s for the whole
  ``make model`` run of this model with its build).
- Only die 1 resets. This left 1,503,671 states. With the checker's state
  set sized at start (256 MB) instead of grown from 16,384 slots, the check
  took 167 s and the whole ``make model`` run of this model 223 s, at a load
  average of 34 to 41.

A full run of ``make model`` after the cut, at a load average of 36 to 40,
passed all three models. Its checkers took 201 s (``agd_replay``), 143 s
(``agd_reconfig``) and 40 s (``agd_replay_pipe``), and the whole run took
409 s, of which the translation and compilation of the three checkers took
about 200 s. The reconfiguration model has not been timed on an idle
machine. The latest run of ``make model``, at commit ``d52988b`` and a load
average of 32 to 50, passed all three models, the replay models with the
state counts of the table, in 269 s (``agd_replay``), 233 s (``agd_reconfig``) and 66 s
(``agd_replay_pipe``) of checking. The deliberate faults listed below for
this model were run before the cut and not again. The proposer's wait before CFG propose was added to
the reconfiguration model after these runs. A run of ``make model`` with the
wait, at commit ``b297bb0`` and a load average of about 9, passed all three
models in 32 s (``agd_replay``), 26 s (``agd_reconfig``, 1,404,871 states
and 6,998,354 rules fired) and 9 s (``agd_replay_pipe``) of checking.
The table gives the reconfiguration model with the wait.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``agd_replay``
     - 2,478,496
     - 17,819,936
     - 24 to 52 s at load 7 to 17, 201 s at load 36 to 40
     - no error, liveness holds
   * - ``agd_reconfig``
     - 1,404,871
     - 6,998,354
     - 26 s at load 9
     - no error, liveness holds
   * - ``agd_replay_pipe``
     - 540,620
     - 3,420,762
     - 7 to 10 s at load 7 to 17, 40 s at load 36 to 40
     - no error, liveness holds

Deadlock detection is on in every model (rumur's default, which also reports a
state whose only moves lead back to itself). Each model also has one liveness
property. Rumur checks it as "from every reachable state a state satisfying it
can be reached", which shows that the protocol cannot get stuck. It does not
show that progress is made under every schedule.

Replay protocol (``agd_replay.m``)
----------------------------------

The model has a transmitter at end A and a receiver at end B. Payload flits go
from A to B, and trailers carrying ACK or NAK go back. Each direction is a
bounded FIFO that may lose the flit at its head. A forward flit may also arrive
with a CRC failure. Nothing is reordered.

The transmitter keeps the oldest unacknowledged seq, the count of
unacknowledged entries, a replay table, a replay pointer, and an escalation
count. Every payload flit also carries a ghost payload id that wraps at twice
the seq range, so a flit that aliases an older one after a seq wrap shows up at
the receiver. The receiver follows the receive rules of the specification. It
accepts the expected seq, drops a CRC-good flit behind it
silently, drops a flit ahead of it or a CRC failure and opens an error episode
with one NAK of expected-1, and closes the episode when the expected seq
arrives.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Model
     - Design
   * - seq width
     - 3 bits
     - 10 bits
   * - window
     - 3
     - 128
   * - flits in flight A to B
     - 3 (a whole window)
     - about 100
   * - trailers in flight B to A
     - 2
     - about 100
   * - timer replays before retrain
     - 2
     - 4 (default)
   * - consecutive CRC failures before retrain
     - 2
     - 8
   * - retrains from outside, per direction
     - 1
     - unbounded

The replay timer is a rule that may fire at any time while entries are
unacknowledged and both directions are ACTIVE, so early expiry is covered as
well. A retrain of either direction is a pair of rules (down, then up). Going
down flushes that direction's channel, holds the timer and clears the
escalation count. When A to B comes back up, A replays every unacknowledged
flit from the oldest one, and B keeps its expected seq.

Checks:

- A flit is accepted only with the ghost payload id equal to the receiver's
  delivered count, so nothing is duplicated, skipped or reordered. The
  expected seq always equals the delivered count modulo 8.
- A replay entry is freed only after the receiver has accepted its flit, and
  the table holds exactly the unacknowledged window with the right payloads.
- A new flit never writes an entry in use, and a replay never reads a free
  entry or one outside the window.
- An ACK or NAK outside the window, or a flit seq outside both receive
  windows, is an error. Neither happens.
- Deadlock, and the liveness property that from every state all flits can be
  delivered and acknowledged with the payload count back at 0.

We ration retrains from outside to one per direction. Without this the
liveness check passes even with the replay timer removed, because a retrain
always recovers a lost NAK. With the ration, removing the timer fails the
liveness property, as it should. Retrains raised by the protocol itself
(escalation, consecutive CRC failures) are not rationed.

Decisions:

- When an ACK or NAK frees the entry under the replay pointer, the replay
  continues from the oldest remaining entry, or ends if none remains (see the
  counterexample below).
- A retrain of the A-to-B direction closes the receiver's error episode and
  drops a NAK not yet sent, because the resume replay covers what the episode
  was waiting for.
- A NAK not yet sent when the episode closes is dropped.
- The ACK and NAK value is stamped when the trailer is sent (expected-1 at that
  moment), not when the episode opened.
- Only timer expiries count toward escalation. A NAK-driven replay does not.

Counterexample, replay pointer passed by an ACK. The rules say where a replay
starts but not what happens when an ACK overtakes the replay pointer. Read
literally, with the pointer running on, the model fails. The shortest trace
found is seven rule firings:

#. A sends seq 0, and B accepts it.
#. The A-to-B direction retrains before B's ACK reaches A. On resume A
   starts to replay from its oldest unacknowledged flit, seq 0.
#. B's trailer with ACK 0 reaches A and frees entry 0.
#. A sends the replay of entry 0, which is free (``replay of a free entry``).

Fix: an ACK or NAK that frees the entry under the replay pointer moves the
pointer to the oldest entry left. Test: replay bench, a resume with an ACK
already in flight that covers the first entry of the resume replay; the
transmitter must not read or send a freed entry, and the receiver must see no
out-of-order flit.

Left out:

- Payload in the B-to-A direction. It is symmetric, and its ACK field reaches A
  the way the trailer stream does here, since the ACK fields of every CRC-good
  flit are used whatever its seq.
- Idle flits, credits and poison.
- Loss anywhere but at the head of a channel, and the duration of a retrain.
- Link reset after a far-end reset.
- The real sizes (table above). The escalation and CRC-failure thresholds are 2.

Replay transmit pipeline (``agd_replay_pipe.m``)
------------------------------------------------

This model runs the transmit side of the replay engine cycle by cycle. One
firing of the ``clock`` rule is one cycle. The inputs of a cycle are chosen
freely: a trailer may reach the ACK/NAK input register, the packer may offer a
complete new flit, and the replay timer may expire while entries are
unacknowledged. The far receiver and both channels are untimed and move
between cycles, with the receive rules of the replay model.

.. list-table::
   :header-rows: 1

   * - Register or table
     - Contents
   * - ``ack_ptr``, ``next_seq``
     - oldest unacknowledged seq, next new seq
   * - ``replay_ptr``, ``replaying``
     - next entry of a running replay
   * - ``replay_request``
     - NAK or timer expiry waiting for the next boundary
   * - ``ack_reg``
     - ACK/NAK registered from the receive side, applied the next cycle
   * - ``beat``, ``cur_kind``, ``cur_seq``
     - flit in progress (beat 0 is the boundary cycle)
   * - replay buffer
     - 4 entries, indexed by seq modulo 4, each holding the ghost seq written
       into it

.. list-table::
   :header-rows: 1

   * - Parameter
     - Model
     - Design
   * - seq width
     - 3 bits
     - 10 bits
   * - replay buffer and window
     - 4 and 4
     - 128 and 128
   * - cycles per flit
     - 2 (x32)
     - 2, 4 or 8
   * - flits in flight to the far receiver
     - 2
     - about 100
   * - trailers in flight back
     - 1
     - about 100

Only the stalls and bypasses that the microarchitecture states are modelled:

- An ACK or NAK is registered in one cycle and takes effect in the next. It
  then frees entries up to its seq and, for a NAK, raises a replay request.
- The boundary decision reads the registered state only. It picks a replay
  when a replay runs or a request is pending and entries are unacknowledged,
  else a new flit when one is offered and the window has room, else an idle
  flit.
- A request raised in the boundary cycle is seen at the next boundary. A NAK
  during a flit in progress therefore takes effect after that flit.
- New flits stop while a replay runs or a request is pending.

A trailer may reach the input in any cycle, which covers every reverse width
and several trailers within one forward flit.

Checks:

- A new flit never writes an entry that holds an unacknowledged seq, and a
  replayed entry is not overwritten during its own flit.
- The unacknowledged count never exceeds the buffer, and every unacknowledged
  seq is held in its entry.
- A replay reads only an entry that holds the seq it sends. A replay that
  follows a NAK or an expiry starts at the oldest unacknowledged seq, which is
  NAK+1 after the NAK has taken effect.
- No ACK is lost in the pipeline: once the input register is empty, the
  oldest unacknowledged seq is one past the last value taken in.
- No NAK or expiry is lost: after one takes effect, the next boundary starts
  a replay whenever entries are unacknowledged.
- An entry is freed only after the far receiver has accepted its seq.
- Deadlock, and the liveness property that from every state the engine can
  reach a boundary with everything acknowledged and both seqs back at 0. The
  clock rule is enabled in almost every state, so the liveness property is
  the real progress check here.

Decisions:

- A NAK or expiry only raises a request. The start of the replay is taken
  from the registered ack pointer at the boundary, so an ACK that lands
  between the NAK and the boundary is honoured (see the counterexample below).
- A running replay whose pointer has been passed by the ack pointer continues
  from the ack pointer. The boundary finds this with one modular compare of
  registered values (replay offset against the unacknowledged count).
- A request raised in the boundary cycle wins over the boundary's clear of
  the request.
- The ack pointer read at the boundary can be one cycle stale. The replay may
  then start at an entry that is freed at the end of the boundary cycle. That
  flit is a duplicate, which the receiver drops silently, and the entry cannot
  be rewritten before the flit ends because new flits start only at a later
  boundary.
- A flit leaves for the far end at the end of its last beat.

Counterexample, replay start latched before an ACK took effect. Written
literally, with the NAK or the timer loading the replay pointer at once, the
model fails in five cycles:

#. Cycle 1 (boundary) starts new flit 0, which leaves at the end of cycle 2.
   The far receiver accepts it and sends ACK 0.
#. In cycle 3 (boundary) ACK 0 is registered, and the replay timer expires in
   the same cycle and loads the replay pointer with the ack pointer, 0.
#. In cycle 4 ACK 0 takes effect and frees entry 0.
#. In cycle 5 (boundary) the replay starts at entry 0, which is free
   (``replay of a free entry``).

Fix: the request and start rule above. Test: replay bench, the replay timer
expiring in the cycle an ACK is registered, and a NAK registered in a boundary
cycle; no freed entry is read and the replay starts at the oldest
unacknowledged seq.

The checks were also seen to fail on deliberate faults: without the compare
of the replay pointer against the ack pointer (``replay of a free entry``),
with the window check one too loose (``replay entry overwritten while in
use``), with new flits allowed while a request is pending, and with a NAK
dropped when it takes effect in a boundary cycle (both ``NAK or timer expiry
lost before the boundary``). A run at 4 cycles per flit was clean as well
(1,320,580 states).

Left out:

- Backpressure from the distributor at x16 and x8, and widths other than
  x32 in the ``make model`` run.
- The CRC stages, the RAM read latency and the beat-level datapath. The
  buffer holds a ghost seq per entry.
- Escalation, resume after a retrain (it raises the same request as the
  timer), link reset and poison.
- The receive-side pipeline. Trailers reach the input register directly.

Reconfiguration handshake (``agd_reconfig.m``)
----------------------------------------------

The model has two ends, die 0 and die 1, each with a sideband transmitter and
receiver, and one flit direction each way. A sideband frame carries a message
(HELLO, PARAM, CFG propose, CFG accept) with a tag, or an ACK. One message is
in flight per sender, a pending ACK goes out before the next message, and a
message is retransmitted on timeout until acknowledged. A frame may be lost on
the wire, which stands for a CRC drop. Duplicates come from retransmission.

Each end keeps its transmit epoch and configuration, its receive epoch and
configuration, and the values staged for the next epoch. A configuration is
named by the die that proposed it (or the reset default) and holds the enable
of one stack. Every commit toggles that enable, so the model disables and
enables the stack in turn. Sequenced flits carry the epoch they were packed
under and a ghost of the configuration used. A flit without a stack message
is sent only as the switch flit, the first of a new epoch. The replay layer
under the flits is taken as delivering them in order and exactly once, which
the replay model checks.

Die 1's stack sends messages to die 0. A message travels in a sequenced flit,
needs the one credit (one receive buffer entry at die 0) and waits in die 0's
receive buffer until die 0's stack takes it, which may be at any later time.
Die 1's port is open while its transmitter runs a configuration that enables
the stack and its stack is not quiesced.

Normal operation:

#. Software commits at an idle end. It stages its values for the next epoch
   and sends CFG propose. If the commit disables the stack, the stack is
   quiesced at once and CFG propose waits for the local drain.
#. The far end stages the values, marks its transmitter to switch at its next
   sequenced flit and sends CFG accept. If the proposal disables the stack, it
   first quiesces the stack and waits for its local drain.
#. The proposer marks its transmitter to switch on CFG accept, after a
   second local drain if the stack is being disabled.
#. Each receiver applies the staged values on accepting the first flit of the
   new epoch. The staged values are retired once the end's own transmitter
   and receiver both run under them.
#. An end is idle again when its receiver has applied the new epoch and its
   own switch flit has been acknowledged. Only then may it commit again.

The acknowledgment of the switch flit (the seq both ends record) is a rule
that may fire once the far receiver has applied that epoch. The local drain
is done when the stack is quiesced, no flit with a stack message from this
end is in flight and the far receive buffer holds none (every credit
returned).

Contest: when both ends have proposed, die 0 drops die 1's CFG propose (it is
still acknowledged on the sideband). An end whose CFG propose still waits for
its drain counts as proposing. Die 1, on die 0's propose, withdraws its own
(unstages it, stops waiting and removes it from its queue if not yet sent),
accepts die 0's, and sends its proposal again once it is idle.

Reset: one adapter reset of die 1 is allowed in a run. The reset end
returns to epoch 0 with default values, restarts its tags at 0 and sends
HELLO. The other end acts on HELLO whatever its tag. It sets its receive tag
state from the HELLO, performs a link reset (epoch 0, default values, any
reconfiguration and its own pending message dropped, flit directions
flushed) and sends PARAM. The link comes up when both ends hold the other's
PARAM.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Model
     - Design
   * - sideband tag
     - 1 bit
     - 4 bits
   * - configuration epoch
     - 2 bits
     - 2 bits
   * - frames on the wire per direction
     - 1
     - 1 (a frame outlasts the wire delay)
   * - messages queued behind the one in flight
     - 1
     - per client
   * - sequenced flits in flight per direction
     - 1
     - about 100
   * - stacks, and ends whose stack sends
     - 1, die 1 only
     - 3, both
   * - stack messages in flight or buffered (credits)
     - 1
     - receive buffer depth per VC
   * - adapter resets
     - 1, die 1 only
     - unbounded

Checks:

- Both ends agree on the configuration of each epoch. Every accepted flit's
  ghost configuration equals the receiver's applied one, and a transmitter and
  the far receiver on the same epoch hold the same values.
- No flit is accepted under an epoch the receiver has neither applied nor
  staged.
- One reconfiguration in flight: within a session, every transmit, receive
  and staged epoch at both ends, every epoch on a flit, and every epoch in a
  CFG message on the wire lie within one step of each other. The 2-bit epoch
  therefore never wraps onto a live one.
- No stale duplicate is acted on. Messages carry a ghost number, and each
  message acted on must be the successor of the last one from that sender.
  An ACK completes only the message it was sent for.
- Nothing crosses a reset. Every frame carries the ghost session of its
  sender (an end enters a new session at its own reset, or on the HELLO of
  the other end), and a message is acted on, or an ACK completes a message,
  only in the session it was sent in.
- A CFG propose while values are staged, for an unexpected epoch, or a CFG
  accept without a matching proposal, is an error. None happens.
- No stack message is sent under a configuration that disables the stack, none
  is accepted by a receiver whose configuration disables it, and none is left
  in a receive buffer when the receiver disables the stack. A message never
  arrives at a full buffer.
- Deadlock, and the liveness property that from every state both ends can
  reach epoch 2 idle with the link up.

Decisions:

- The proposer stages its own values at commit, so the far end may switch its
  transmitter before the proposer has seen CFG accept.
- "Both ends have switched" is seen at one end as its own receiver on the new
  epoch plus the acknowledgment of its own switch flit. Without the second
  part an end commits again while the far receiver is still on the old epoch,
  and epochs two steps apart are live (the one-in-flight invariant fails in
  11 steps).
- The end that did not reset may act on a CFG message sent before the far
  end's reset, because it cannot know of the reset yet. This is harmless,
  because the HELLO that follows resets it.
- After a link reset the configuration restarts at epoch 0 with the reset
  values at both ends. Software commits again.
- A disable is drained at the proposer before CFG propose, at the far end
  before CFG accept and at the proposer again after CFG accept. The proposer
  quiesces at commit, so the far drain can complete. Each transmitter
  switches only after its own end has drained, and each receiver applies the
  disable only on the far end's switch flit, which follows the far end's
  drain. The stack sends no responses, so the model does not show the reason
  for the wait before CFG propose (a request of the proposer answered by the
  far end under the new epoch). The two drains of the proposer test the same
  state here, and the model checks that the wait keeps the handshake live.

Counterexample 1, pre-reset message acted on after the reset. It was found
while either end could reset. The cut model resets die 1 only and checks the
mirror of this trace, in which die 0 proposes and die 1 resets.

#. Die 1 commits and sends CFG propose.
#. Die 0 resets.
#. Die 0 receives die 1's CFG propose and acts on it
   (``message from another session acted on``).

Fix: after its own reset an end drops every frame other than HELLO and the
ACK of its HELLO until that ACK arrives, and acknowledges none of them. Die 1
sent everything that can arrive before that ACK before it handled the HELLO.

Counterexample 2, stale ACK taken for the HELLO:

#. Die 1 commits and sends CFG propose with tag 0. Die 0 acts and returns
   ACK 0.
#. Die 1 resets and sends HELLO, again with tag 0.
#. The ACK 0 of the old propose reaches die 1, which takes it as the ACK of
   its HELLO (``stale ACK completed a message``). Had the HELLO frame been
   lost, die 0 would never perform the link reset.

Fix: the ACK of a HELLO is marked as such, and an end waiting for its HELLO's
ACK takes no other ACK. This needs a bit in the sideband ACK message.

Counterexample 3, tag reuse on repeated link resets. An earlier version of
the model allowed two frames on a wire and a retransmission while the first
copy was still on it, and did not send ACKs first. There, duplicate HELLOs
each caused a link reset at the surviving end. Each reset dropped the PARAM in
flight and queued a new one under the next tag, and with 1-bit tags a frame
belonging to a dropped PARAM was matched against a later one. One trace ended
with the ACK of a dropped copy completing a later PARAM (``stale ACK completed
a message``), another with a stale copy acted on (``stale duplicate acted
on``). Fix: a link reset keeps a PARAM that
is already queued or in flight, so a duplicate HELLO changes nothing. The
final model (one frame per wire, ACK first) does not reach this state without
the fix at these sizes. We keep the rule because it makes a repeated link
reset idempotent whatever the frame timing.

Tests:

- Reset one adapter while the far end has a CFG propose unacknowledged. The
  reset end must not stage it, and the link reset must complete with both
  ends at epoch 0 (``sideband:pre_reset_frame`` drops a propose that reaches
  the reset end once its receiver is in step, without an ACK until the HELLO
  is acknowledged).
- Reset one adapter after its tag 0 message has left and before the ACK of
  it arrives over long wires, and drop its first HELLO frame. The HELLO must
  be sent again and the far end must perform a link reset
  (``sideband:stale_ack``).
- The far end sees HELLO twice. The link must come up once, with one PARAM
  accepted each way (``link_mgr:hello_twice``, which loses the ACK of the
  HELLO).
- Both ends committing in the same cycle, and die 1's proposal completing
  after die 0's (``reconfig:contest``, ``link:commit_both_ends``).

Deliberate faults that the checks caught: without contest handling (``CFG
propose while values are staged``), with both ends treating themselves as
winner (liveness fails), and with a commit that does not wait for the switch
flit's acknowledgment (one-in-flight invariant). On a variant limited to one
stack message per run, three faults in the drain were caught as well: the far
end accepting a disable without draining (``stack message under a
configuration that disables it``), the proposer switching on CFG accept
without draining, and a drain that does not wait for the credit held in the
far receive buffer (both ``message of a disabled stack left in the receive
buffer``).

Before stack traffic was added, a run with 2-bit ghost message numbers instead
of 1-bit was clean (12,232,462 states, 228 s). It is left out of ``make
model`` for its run time.

Drain order found in the unit bench. We first had the proposer drain before
CFG propose. The model cannot show what goes wrong with that order, because
its stack only sends. The reconfiguration unit bench found it with random
load (``reconfig:under_load`` at seed 2): end 0 disabled the AXI stack while
end 1 kept issuing AXI requests, so end 0's manager always had transactions
outstanding, its local drain never completed, and CFG propose never went out.
The fix is the order above. Tests: ``reconfig:far_load``, in which the far
end issues AXI and coherence traffic at full rate while this end disables both
stacks, and the same case at the top level, where the far AXI manager and
coherence stack must keep answering until the far end quiesces. The disable
must complete without a drain timeout, and every message must be delivered
exactly once.

Left out:

- Every stack but one, the configuration values other than its enable, and
  request and response traffic between the stacks (the order above rests on
  it and is argued, not model-checked).
- Stack messages from die 0, and more than one stack message in flight or
  buffered at a time. A message enters a flit as the stack issues it, so the
  transmit queue is left out, and its rule (empty before the switch) is
  covered by the quiesce check on the flit.
- A reset of die 0, which is the end that wins a contest and holds the
  stack's receive buffer. A reset that drops a buffered stack message, or
  one at the winning end, is not checked.
- Sequenced flits without a stack message other than the switch flit. They
  change no state at the receiver, so only the states in which such a flit
  holds the one place in flight are lost.
- A second reset in one run. In particular, a second reset of the same end
  before its HELLO is acknowledged is not checked. A HELLO ACK from the first
  HELLO could then open the gate for the second.
- The retry limit, sideband failure and LINK_DOWN. Retransmission is
  unbounded.
- The rest of bring-up (TRAIN, ALIGN), MAP, retrain requests and remote
  register access. Parameter exchange stands for all of bring-up.
- The replay layer under the flits (one flit in flight, never lost), and the
  timing of the switch flit's acknowledgment.
