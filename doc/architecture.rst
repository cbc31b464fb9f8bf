Agusan-D2D microarchitecture
============================

The adapter is one clock domain at 400 MHz. Every unit moves one beat per
cycle, where a beat is one word per data lane (1,024 bits at 32 lanes). A flit
is 2 beats at 32 lanes and 8 beats in the 8-lane build. Units talk through
valid and ready handshakes of structs from ``agd_pkg``, and every width
derives from the one ``agd_cfg_t`` struct.

Block diagram
-------------

::

        stream     coherence    AXI4                 APB4
          |            |            |                     |
    +-----v------------v------------v------+      +-------v--------+
    | agd_str_port  agd_coh_port  agd_axi_* |      | agd_regs       |
    +-----+------------+------------+-------+      | agd_reconfig   |
          |  per-VC messages        ^              | agd_remote     |
          |                         |              +-------+--------+
    +-----v---------------------+   |                      |
    | agd_packer                |   |              +-------v--------+
    |  queues, credit check,    |<--+--------------| agd_credit     |
    |  allocation, crossbar     |   |              +-------^--------+
    +-----+---------------------+   |                      |
          | beats + flit header      |              +-------+--------+
    +-----v---------------------+   +--------------| agd_unpacker   |
    | agd_replay (transmit)     |                  |  receive bufs  |
    |  seq, replay RAM, stamp   |<-- ACK/NAK ---+  +-------^--------+
    +-----+---------------------+               |          |
    +-----v------+                      +-------+----------+--+
    | agd_crc_gen|                      | agd_replay (receive) |
    +-----+------+                      +-------^--------------+
    +-----v---------------------+       +-------+------+
    | agd_lane_dist             |       | agd_crc_chk  |
    |  rows, scramble, markers, |       +-------^------+
    |  PRBS, lane map           |       +-------+--------------------+
    +-----+---------------------+       | agd_deskew                 |
          | 34 lanes                    |  FIFOs, align, descramble  |
          v                             +-------^--------------------+
         PHY transmit                         PHY receive

    agd_link_mgr: states, training, maps, retrain, link reset
    agd_sideband: one wire each way, 64-bit messages with CRC-8

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Job
   * - stream port
     - ``agd_str_port``
     - AXI4-Stream beats to and from VC 7 messages, quiesce handshake
   * - coherence port
     - ``agd_coh_port``
     - four coherence VCs to and from messages, quiesce handshake
   * - AXI4 bridge
     - ``agd_axi_sub``, ``agd_axi_mgr`` and submodules
     - local subordinate (tags, VCs 0 and 1 out, R and B in), remote manager
       (VCs 0 and 1 in, R and B out under the VC 2 credit gate)
   * - packer
     - ``agd_packer`` and submodules
     - per-VC transmit queues, credit check, allocation of a flit at a time,
       slot crossbar
   * - replay engine
     - ``agd_replay``, ``agd_replay_tx``, ``agd_replay_buf``,
       ``agd_replay_rx``
     - seqs, ACK and NAK, timer, escalation, trailer stamping, receive seq
       check, and in ``agd_replay_buf`` the replay buffer banks, write queues
       and read prefetch
   * - CRC
     - ``agd_crc_gen``, ``agd_crc_chk``
     - CRC-32 of every flit, two stages each
   * - lane distributor
     - ``agd_lane_dist``
     - beats to rows to lanes, scramblers, marker rows, PRBS, lane map
   * - deskew and concentrator
     - ``agd_deskew`` and submodules
     - per-lane FIFOs, marker alignment, slip detection, descrambling, beats
   * - unpacker
     - ``agd_unpacker``, ``agd_unpacker_route``, ``agd_unpacker_asm``,
       ``agd_unpacker_rxbuf``
     - flit hold, slot decode and routing (``agd_unpacker_route``), message
       assembly, receive buffers, egress
   * - credit manager
     - ``agd_credit``
     - freed counts and their rotation, consumed and limit counts
   * - link manager
     - ``agd_link_mgr`` and submodules
     - bring-up, training, maps, retrain, link reset, lane error counters
   * - sideband
     - ``agd_sideband``
     - serial frames, tags, acknowledge and retransmit
   * - registers
     - ``agd_status``, ``agd_regs`` and submodules
     - APB4 register file, counters, interrupts, error log. It drives every
       control and takes the status and event pulses of the other units,
       which ``agd_status`` collects. ``agd_status`` also holds ``agd_remote``,
       so the top level only connects the units.
   * - reconfiguration and remote access
     - ``agd_reconfig``, ``agd_remote``
     - CFG handshake on sideband client 1, stack drain and enable, epoch
       switch at a flit seq; register access to the far end on client 2

Shared primitives sit behind wrappers: ``agd_ram_1p`` and ``agd_ram_1r1w``
(behavioural in simulation, ASAP7 macros in synthesis for arrays over 4,096
bits), ``agd_sync``, ``agd_rst_sync``, ``agd_fifo`` and ``agd_skid``.

Transmit path
-------------

A message enters its port and waits in its VC's transmit queue. The packer
allocates a whole flit from registered state: the heads of the queues, the
slots left of a message already started, the credits and the arbitration
state. Snoops and responses go first up to the fast-path cap, then the other
VCs by weighted round-robin. At 32 lanes the packer has two cycles per flit,
so the allocation of the next flit overlaps the crossbar of the current one.

The allocation of one beat is a single-cycle loop through the turn holder,
the legal takes and the beat count, so we keep it shallow:

- each VC's legal take, its take within the weight and its take beyond the
  weight are registered as thermometer counts, computed from the tables of
  the beat before, so a saturating sum is an AND-OR and a minimum is an AND;
- the turn holder is one-hot, so a ring position reaches its VC in one
  AND-OR level;
- the five-VC limit can only hold back the last three candidates, so it is
  applied after the prefix sums instead of before them.

A beat on the packer output holds slots of the head message of each VC and
of the message after it only, because every message that ended in an earlier
beat has been released. The queues therefore read from those two entries,
and a one-slot VC, which puts at most one slot in a beat, serves all its read
ports from one read of its head.

A 5-slot VC sending alone ends at most one message per beat, so it reaches
one message per cycle at x32 only if both beats of every flit are full. The
first beat can hold just four slots of the message after the head, so it is
full only when the head still has four or five slots to go. The short last
beat of the specification gets it there. Beside its normal requests, each VC
registers the requests of a short last beat, and the beat count and the
registered legal takes choose between the two sets, one multiplexer level in
front of the fill.

At one message per cycle a four-entry queue holds the two messages that ended
in the beats before, which wait for the crossbar, and the head. The next
message is pushed in the cycle of the beat that needs it, one cycle after the
registered requests were made. Each VC therefore also registers its requests
for a full-length message arriving behind a lone head, and a push in the beat
cycle selects them. With both sets a lone stream or coherence data VC moves
one message per cycle in the packer bench at the default build, with a beat
taken every cycle as at x32.

In the small build the crossbar holds a flit for eight cycles while the next
one is filled, and a lone 5-slot VC waits for queue entries. It gets two
messages per flit, of the three that the slots allow.

The small build cannot spare the cycle that registered requests cost a
message pushed in the cycle of its beat, because the stream latency at x8 is
at its target. Each VC there registers the rest of its head, that rest plus
all but one slot of the next message, and whether each needs a credit. In the
beat cycle the number of queued messages (none, one or more), the push and
the credits left select the request from these. The queue pointers and
entries stay off the fill path, and a pushed message still joins the beat.

A flush clears all three sets of registered requests with the other state of
the fill, and in the cycle after it the fill stands still and every VC's
budget is zero. The first beat after a flush is therefore filled from
requests computed on the queues as the flush left them.

At x16 and x8 the replay engine takes a beat every 2 or 4 cycles. A flit that
is started as soon as the crossbar has room closes after its first beat when
only one message waits, so stream beats that arrive a few cycles apart each
get a flit of their own, and the third waits behind two whole flits (43
cycles at seed 5 of ``link:latency_x8`` before the second rule below). With
2-beat flits the allocator therefore starts no flit in two cases:

- while the crossbar offers the first beat of a flit and that beat was
  refused in the cycle before; the fill resumes when the last beat is
  offered, which still leaves a cycle per beat before the crossbar is free;
- while the crossbar holds a flit and at most one message waits over all
  queues. Each VC registers whether one, or two or more, of its messages are
  left after its beat, and a push behind a lone head counts as a second
  message.

The second case covers a flit whose beats were taken back to back because the
stages below the replay engine had room, which the first cannot see. A
saturated flow has more than one message waiting, so the x32 rate is kept.

The small build has 8-beat flits, and the next flit is filled while the
crossbar offers the current one. Without a hold, a lone stream message fills
three beats as soon as it arrives, and its last beat, with one slot, closes
the flit. A message that comes a few cycles later then waits behind two whole
flits (41 cycles at seed 4 of ``link_small:latency_x8`` before these rules). The small build
therefore has its own two rules:

- while the crossbar offers one of the first five beats of a flit and at most
  one message waits, counted as above, the allocator starts no flit. The
  three beats left are what a 5-slot message needs at two slots per beat, so
  a lone message still fills in time for the hand-over;
- the flit being filled closes in the cycle in which the last beat of the
  offered flit is accepted, with the beat filled in that cycle, and goes to
  the crossbar at once. A message that did not fit continues in the next
  flit.

The hold alone is not enough. When a second message ends it late, the two
messages need five beats, the fill runs past the hand-over, and the replay
engine sends an idle flit before the new one (42 and 45 cycles at seeds 5 and
8 of ``link_small:latency_x8`` with the hold alone). The forced close keeps the hand-over, and the second message finishes in
the following flit.

The crossbar reports the index of the beat it offers, and the packer turns
it into the hold input of the allocator. The hand-over is the crossbar's
ready for a plan while it holds a flit. That input arrives early, so the
forced close adds one OR term at the end of the fill, beside the beat-full
test.

The replay engine decides at each flit boundary between a replayed flit, a new
flit, a sequenced empty flit and an idle flit. A new flit gets its seq and is
written into the replay buffer as it passes. Every flit gets a fresh trailer
stamp. The CRC generator inserts the CRC into the last beat two cycles later,
inverted for a poisoned flit and with its upper half inverted for a poison
repeat. Only the first transmission of a new flit is poisoned. The replay
engine keeps the seq of the last poisoned flit and marks its replayed copy as
a repeat when the direction has retrained before the far receiver reported on
it, whatever started the retrain. When the distributor drops the poisoned last
beat outside ACTIVE, the adapter hands the request back (``poison_retry``)
and the engine gives up the kept seq, because the far receiver never saw that
CRC. The restored request then poisons a later new flit.
The distributor cuts beats into rows, scrambles each logical lane, inserts
marker rows between flits and drives the physical lanes through the lane
map. At x16 and x8 it takes a beat every 2 or 4 cycles and backpressures the
replay engine, which backpressures the packer. The replay engine starts an idle flit only
when the beats already below it would not keep the distributor busy until a
new flit arrives. For this the distributor reports the cycles until its next
beat and the rows per beat, and the CRC generator reports the beats it holds.
Outside ACTIVE the distributor drops every beat it is offered. When the
mode goes from ACTIVE to PRBS at a flit boundary it sends two retrain rows
first, with the cause that the link manager latched when the direction left
ACTIVE.

A new mode or map from the link manager is applied only between flits. The
link manager also gives the mode and map that its registers load at the next
clock. The distributor compares these with the mode and map it will have
applied by then and registers the result, and its lane table registers its
valid flag from the next map in the same way. The ready of the distributor
therefore starts at flops and not at a compare of the whole map.

Receive path
------------

Each physical lane enters a 16-word FIFO. The deskew unit aligns the lanes on
marker rows, maps physical to logical lanes, descrambles and assembles beats.
Logical lane ``i`` is the ``i``-th lane of the map, so it can only sit on a
physical lane from ``i`` to ``i`` plus the physical lane count minus the
narrowest width that has lane ``i``. The lane concentrator selects from that
span only (27 lanes for logical lanes 0 to 7, 19 for 8 to 15 and 3 above, at
34 physical lanes).
Each lane's FIFO entry carries two flags besides the word, a valid marker and
a valid retrain word, both with the lane's logical number. A row with a
majority of retrain words stops the framing and passes the voted cause to
the link manager, which takes the receive direction from ACTIVE to RETRAIN
two cycles after the row leaves the FIFOs.
Each lane also has a PRBS checker on its input register, ahead of the FIFO.
A valid spare marker word with the lane's own physical number skips the
checker in every receive mode but off, because the far generator holds while
it sends that word. A word of that form that equals the checker's
prediction is still checked, because a clean PRBS word has that form about
once in 2^23 words. In the TRAIN receive mode each lane counts the spare
marker words skipped in a row, and after eight it holds its checker
unlocked, so a spare stuck on such a word fails the PRBS test. The count is
a flop compared in the next cycle, which keeps it off the prediction path. A lane outside the map reports checker errors in every
mode but off, and a lane of the map only in the TRAIN receive mode, which
TRAIN and RETRAIN share. The status block drops the errors of map lanes while
the direction is in RETRAIN.
When framing is lost inside a flit, the deskew unit completes the flit with
zero beats flagged as cut, so the stages below always see whole flits.
The CRC checker gives the last beat one of five verdicts: good, poisoned,
repeat, cut or bad. The three CRC compares run side by side in its second
stage. The replay engine's receive side drops a cut flit without counting it,
keeps the seq of the last poisoned flit it counted so that a repeat of it is
taken as good, checks the seq and passes ACK, NAK, credit and status fields to
the local transmitter. The unpacker holds the beats of a flit until its verdict, then
routes slots by VC into message assembly registers and writes finished
messages into the receive buffers. The ports read the buffers.

Latency budget
--------------

The budget below is for a zero-delay, zero-skew channel, from a stream beat at
``str_tx_req`` of one adapter to ``str_rx_req`` of the other. The link
testbench measures it at x32, x16 and x8 against the 40-cycle target
(``latency_x32``, ``latency_x16`` and ``latency_x8`` in ``make test``), and
the Link test plan gives the figures under Measurements.

.. list-table::
   :header-rows: 1

   * - Stage
     - x32
     - x8
   * - stream port in to packer output
     - 4
     - 4
   * - replay engine and CRC to distributor input
     - 3
     - 3
   * - distributor to PHY pins
     - 2
     - 2
   * - PHY pins to the first beat of the flit framed
     - 4
     - 4
   * - waiting for the last beat of the flit
     - 1
     - 7
   * - CRC check and seq check
     - 3
     - 3
   * - unpacker, buffer write and read, port out
     - 5
     - 5
   * - waiting for the next flit boundary, worst
     - 2
     - 8
   * - total
     - 24
     - 36

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Kind
     - Size at 32 lanes
   * - replay buffer
     - one port
     - 256 entries of 1,024 bits (128 flits of 2 beats)
   * - receive buffers, VCs 1, 2, 6, 7
     - one read, one write
     - 256 entries of 640 bits each
   * - receive buffers, VCs 0, 3, 4, 5
     - one read, one write
     - 256 entries of 128 bits each
   * - deskew FIFOs
     - flops
     - 34 lanes of 16 words

The replay buffer needs one port because new flits stop while a replay reads
it. It is split into an even and an odd bank, and every bank pin is driven by a
register. The beats the sequencer may take in the next cycle are planned one
cycle early from next-state values: the beat of the replay in progress, and at
a flit boundary the first beat at the replay pointer and the first beat of the
oldest entry, which a resume starts from. A planned beat that is not taken at
once stays in a two-entry cache. A replay therefore starts and runs with the
same timing as with unregistered bank pins.

Writes wait in a one-entry queue per bank. A write that has just arrived
yields its bank to a planned read, and a write that has already waited a cycle
takes the bank ahead of every read. Beats alternate between the banks, so a
bank gets a write at most every other cycle, and the queue is free again before
the next write to it arrives. A planned read that loses its bank, to a waiting
write or to another planned read, is flagged to the sequencer, which holds
that beat back for one cycle instead of taking it from a stale bank output.
The far receiver sends one ACK per flit of at least 2 beats, so ACKs are
never taken in two consecutive cycles, and then no replayed beat is held
back. New flits go straight to the output and are never held back.

256 receive entries per VC cover a 225-cycle credit loop at the port's
full rate (the 200-cycle round trip plus the credit rotation).

Clocking and reset
------------------

There is one clock. ``rst_n`` is asserted asynchronously and released through
``agd_rst_sync``. The sideband receive wire is the only asynchronous input and
passes through ``agd_sync``. A reset of one adapter while the far one keeps
running is seen by the far end as a HELLO with ``just_reset`` set, and the far
end performs a link reset.
