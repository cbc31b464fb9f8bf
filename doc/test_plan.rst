Link test plan
==============

The link bench runs two complete adapters back to back, A with die ID 0 and B
with die ID 1, on one clock with a reset each. Every lane of each direction
and both sideband wires pass through a PHY model in C++, so the bench can
delay, skew, slip, cut, stick and corrupt them. Traffic enters and leaves at
the AXI4, coherence and stream ports of both ends. A transaction-level reference
model predicts what each receive port delivers, and a monitor at the transmit
pins of each end decodes the lanes on its own and checks the flit layer. The
tests are written from the interface specification and the top-level ports
only, and no expected value is taken from the design.

We build the bench twice from the same sources: at the default configuration
(32 data lanes, 2 spares, 256-entry receive buffers) and at the small
configuration ``AgdSmallCfg`` (8 data lanes, 1 spare, 64-entry receive
buffers, 8 rows per flit), which is the one ``make pnr`` lays out.

Bench
-----

The bench lives in ``dv/link``. The default build goes to ``build/link`` and
runs as bench ``link``, the small build goes to ``build/link_small`` and runs
as bench ``link_small``.

.. list-table::
   :header-rows: 1

   * - Part
     - Files
     - Job
   * - Top
     - ``agd_link_tb.sv``
     - two ``agd_adapter`` instances with flat ports, the AXI4 channels as one port per field
   * - Configuration
     - ``agd_link_config.h``
     - lane count, spare count and receive buffer depth of the build
   * - PHY model
     - ``agd_link_phy.*``
     - per lane and direction: channel delay, skew, slip, cut, stuck-at, bit errors and their record; sideband delay, bit flips and frame drops
   * - Drivers
     - ``agd_link_bench.*``
     - four coherence VCs and the stream at both ends, random gaps and backpressure, saturating mode, APB, a reset of one end for a set number of cycles from a set cycle
   * - AXI4
     - ``agd_link_axi.*``
     - a manager driver on each subordinate, a memory behind each manager, a shadow of each memory, the AXI scoreboard and the AXI messages at the transmit pins
   * - Monitor
     - ``agd_link_monitor.*``, ``agd_link_format.*``
     - markers, retrain rows, map, descrambler, flit framing at x32, x16 and x8, CRC-32
   * - Checker
     - ``agd_link_check.*``
     - seq, replay, ACK, NAK, credit, slot and map-agreement rules from both monitors
   * - Reference model
     - ``agd_link_model.*``
     - expected delivery per source end and VC, scoreboard, latency
   * - Registers
     - ``agd_link_regs.*``
     - APB requester per end, the register table of the specification, stack tracker, delivery gaps
   * - Tests
     - ``agd_link_*_tests.cpp``, ``agd_link_format_test.cpp``
     - one test per ``+test=`` name, in files by kind (register, AXI4, reset, soak, link-down, fault, retrain, specification, plan and storm tests)

``make test ONLY=link`` builds the default bench and runs its tests, and
``ONLY=link_small`` does the same for the small one. One test runs as
``build/link/Vagd_link_tb +test=NAME +seed=N``, and ``+verbose`` adds a trace
of maps, receiver status, resets and sessions. ``+design_asserts_off`` lets a
run go past a failing design assertion, for diagnosis only.

The small bench is verilated with ``Small`` set on ``agd_link_tb``, which
selects ``AgdSmallCfg``, and its C++ is compiled with ``AGD_LINK_SMALL``. The
PHY model, the monitors, the checker and the payload figure then take 9
physical lanes, x8, 2 slots per beat and 64-entry buffers. The top also
reports the configuration it was built with, and the bench stops at once if
that differs from the one its C++ was compiled for. A test written around the
lane numbers of the other configuration prints ``TEST NOT APPLICABLE`` and
fails.

PHY model
~~~~~~~~~

Each lane is a delay line. The channel delay is set per direction (100
cycles each way gives the 200-cycle round trip) and each lane adds its own
skew in words. A skew change while words flow is a slip: the lane repeats or
drops one word. A cut lane has its valid low or carries random words, and a
stuck lane carries a constant word with valid high. Bit errors are drawn per
lane from a seeded generator with geometric gaps between errored bits, so a
rate of 1e-7 costs nothing per word. A word whose lane enable is low arrives
with valid low. The bench can also flip chosen bits of one row as it enters
the channel, which is how tests hit a given flit or marker. Each lane records
the errors it put on the last word that left it, so a test can tell which
marker words arrived hit. On request the channel also keeps a record of every
bit error drawn from the error rate, with the lane and the cycle at which the
word entered the channel, so a test can count the flits that were hit.

The sideband wire decodes the frames that enter it, sampled as the receiver
samples them. A test can name a message type, and the next frame of that type
then has one payload bit inverted for a whole bit time, so the far end drops
it on its CRC and the sender retransmits it. The wire can also rewrite chosen
message bits of every frame of a type and give the frame the CRC-8 of its new
contents, so the far end takes a good frame that differs from the one sent.

Traffic
~~~~~~~

Every message carries its source end and a per-VC index in its first payload
word and random content elsewhere. Stream beats get random TKEEP (all ones,
random, or a prefix), TUSER and TLAST. Sources leave random gaps, or none in
saturating mode, and hold valid and payload until taken. Sinks drop ready at
random and stall for 200 to 2,000 cycles at a time, and a test can hold them.
The bench checks at every receive port that valid and payload stay until
taken. Each stack acknowledges ``quiesce_req`` one cycle after it rises,
unless a test holds the acknowledgment of a stack low at one end.

Every enabled source presents a message in the first cycle after its end
leaves reset. The bench records these messages and fails the test if any of
them never reaches the far port, whether it was taken in that cycle or waited.

AXI4 traffic
~~~~~~~~~~~~

AXI4 traffic is off unless a test turns it on, so the tests of the other
stacks drive the AXI4 inputs low. When it is on, a manager driver at each end
issues transactions into the local subordinate, and a memory model answers
the remote manager of each end. A's driver therefore reaches B's memory and
B's driver reaches A's.

The driver draws FIXED (1 to 16 beats), INCR (1 to 256 beats, never across a
4 KB page) and WRAP (2, 4, 8 or 16 beats) bursts at every size from 1 to 64
bytes, with all 16 IDs, random cache, protection, QoS, region and user
fields, unaligned INCR and FIXED starts, narrow strobes and exclusive
accesses. The upper address word is one of three values, so all 64 address
bits travel. A fifth of the writes present their first W beat before the AW.
Such a write holds its AW until that beat is taken, or for 32 cycles in which
the beat is presented, and the count waits while one older burst drains its
W beats. Behind two or more bursts with W beats still to send, the write
waits for them to drain only if 128 AWs have been taken since the last such
wait, and otherwise its AW goes at once. Waiting every time would tie the AW
channel to the W channel and keep the writes outstanding far below 64.
BREADY and RREADY drop at random and stall for 20 to 300 cycles.

Address bits 29:28 choose the response, so that pass-through of every code is
checked:

.. list-table::
   :header-rows: 1

   * - Bits 29:28
     - Response
     - Contents
   * - 0, 3
     - OKAY, or EXOKAY when AxLOCK is set
     - memory
   * - 1
     - SLVERR
     - writes are dropped, reads return filler
   * - 2
     - DECERR
     - writes are dropped, reads return filler

Memory starts from a hash of the byte address. Byte lanes that a read beat
does not carry hold filler, a hash of the beat address and the lane. The
memory takes AW, W and AR with random ready and stalls, answers each
transaction after 2 to 60 cycles, keeps the order within an ID and reorders
across IDs, and interleaves R beats of different IDs. It can hold every
response for a test.

The driver keeps a shadow of the far memory. A write is applied to the shadow
when its B arrives with the expected response. A read is expected to return
the shadow bytes on the lanes it carries and filler elsewhere. AXI orders
nothing between a read and a write to the same bytes, so the driver never has
a write in flight that overlaps another transaction. Every outcome is then
fixed by the specification alone.

A reset or LINK_DOWN can cut a transaction. A transaction outstanding at a
reset of the far end, or taken before the new session carries flits both
ways, may end in SLVERR with any data. The same holds for a transaction
outstanding at LINK_DOWN or taken before the software retrain brings the link
up. Every byte such a write could touch becomes unknown in the shadow until
it is written again. A reset of an end drops every transaction of its own
driver, because its fabric is reset with it, and clears the in-flight state
of its memory. A write whose AW the surviving end takes after its pins carry
flits of the new session belongs to the new session, even when some of its W
beats were taken before, so its W messages are expected on the link.

Monitor
~~~~~~~

The monitor is an independent implementation of the lane formats. A marker
row is a cycle in which every live lane carries a word with the sync byte and
a good CRC-8. The logical lane numbers of its non-spare words give the map,
which must follow the ascending-lane rule with one epoch on every lane. The
descrambler is a PRBS31 written from the recurrence and reloaded with the
lane seeds after each marker row. Flits are framed from the rows after a
marker row, or, after ALIGN rows, by a sliding window that locks on the first
CRC-good flit. While the test expects a poisoned flit, the window also locks on
a flit that starts right after a run of two marker rows, because the first
flit after a retrain can be the poisoned one. A PRBS row on every map lane means the transmitter went back to
TRAIN, and so does a retrain row, in which more than half of the live lanes carry a retrain word with a good
CRC-8. A retrain row inside a flit is an error. Every flit at the pins must carry the CRC that zlib computes, except a
flit the test poisons on purpose and a poison repeat. The monitor gives each flit its CRC field XOR the computed CRC,
so a test tells a poisoned copy (all ones) from a repeat (0xFFFF0000) and from any other bad CRC. A repeat is counted
apart, framed on like a CRC-good flit and passed to the checker as a transmission like any other.

The monitor also counts the steps of the map epoch in the marker rows of each
transmitter. Each retrain of a direction moves its epoch by one, so the retrain
tests take the expected RETRAINS from these steps.

We watch the transmit pins rather than the receive pins, so bit errors and
cuts in the channel never reach the monitor and need no exemption.

APB and stack tracker
~~~~~~~~~~~~~~~~~~~~~

Each end has an APB requester that puts the setup phase on the pins for one
cycle and holds the access phase until PREADY, within a bound of 64 cycles
for a local access and 120,000 for one in the REMOTE window. A local access
must complete exactly three cycles after its setup phase (two wait states),
and PRDATA must be 0 on a write and on PSLVERR. The adapter leaves reset on
the second clock edge after ``rst_n`` rises, so an access phase that starts
before the cycle after that edge must see PREADY exactly four cycles after
the first cycle with ``rst_n`` high. The requester checks both rules on every
local access, and ``apb_after_reset`` places accesses around a reset on
purpose. No access may complete while its end is in reset.
The register table of the specification (address, access type, reset value
at both configurations, defined bits) is typed into the bench.

The stack tracker follows the ``cfg_epoch`` field of every sequenced flit at
both ends' transmit pins, together with the stack enables the test committed
for each epoch. It checks that:

- every switch, seen on the first transmission of a flit, goes to the next
  epoch modulo 4, and the two ends are never more than one switch apart;
- a port of a stack that the own transmitter has switched off never shows
  ready, and a port of a stack being enabled shows ready at most 48 cycles
  before its transmitter's switch reaches the pins;
- a flit whose epoch disables a stack carries none of its messages. The far
  end would drop such a message, so the reference model stops expecting
  what its source still has queued on that VC, and the flit is an error
  because a drained stack never leaves one behind.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Delivery
     - every message at the far port exactly once and in order within its VC
   * - Loss at reset
     - only messages in flight when an end is reset may be lost; a message the far end had acknowledged before the reset, and every message accepted after it, must arrive
   * - Credits
     - messages started per VC in new flits (an AXI B on VC 2 takes no credit and is not counted) never pass the last count the far end advertised, in a trailer or in slot 0 of a CRC-good idle flit; a count never goes back and never exceeds consumed plus the receive buffer depth
   * - Map agreement
     - a flit goes out only under the epoch the far receiver last reported ready on; a receiver never reports an older epoch after reporting ready on a newer one; marker rows carry one epoch on every map lane
   * - Replay
     - new flits take consecutive seqs from 0 each session; a replay resends an unacknowledged window entry with unchanged content; a NAKed seq is resent within the channel delay plus 400 cycles, counted while flits flow both ways and the receiver of the NAKed end is aligned to take the NAK; the oldest unacknowledged seq is acknowledged or resent within the replay timeout plus both channel delays plus 600 cycles
   * - ACK
     - an ACK never names a seq that was not sent and never moves back
   * - Slots
     - unused slots and their VC fields are zero, except slot 0 of an idle flit, whose bits 127:96 are zero; at most five VCs per beat and one message end per VC per beat; an idle flit carries seq 0
   * - Port protocol
     - valid and payload held until ready, at every AXI4 channel too
   * - AXI4 transactions
     - every transaction taken at a subordinate completes exactly once, a B only after all its W beats; R beats and B belong to the oldest outstanding transaction of their ID and leave in the order their messages arrived on VC 2; data, RLAST and response codes as the shadow and the address map give them; at most 64 reads and 64 writes outstanding
   * - AXI4 at the far manager
     - AW and AR issued in the order the far subordinate took them, with every field unchanged; W only after its AW, WLAST on the last beat of the burst, each beat equal to the one taken at the far subordinate or, for a cut burst, with WSTRB 0
   * - AXI4 messages
     - VC 0 headers carry the fields taken at the subordinate in order of each kind, and a tag not held by another outstanding transaction; VC 1 beats carry the tag of their burst, the data taken at the port, in AW order; VC 2 R and B name an allocated tag, one B per write and at most its burst length of R beats, with last on the final beat
   * - Reset
     - in every cycle of reset, no coherence, stream or AXI4 ready is high and no valid is presented; a message presented in the first cycle after reset is taken then or later, and arrives

The checker takes the eight counts of an idle flit and the trailer count
by the rule the far transmitter applies, from the flits it sees at the far
end's pins. Slot 0 and the trailer of one flit may be stamped in different
cycles, so both are compared with the counts held before the flit and the
newer one is kept.

A new session starts in both directions when either end is reset. Flits an
end sends count again only after its lanes have gone dark or back to PRBS,
which the reset end does at once and the far end does at its link reset.

The reset checks apply to every reset of every test, the bring-up reset
included. The five AXI4 readies are AW, W and AR of the subordinate and B and
R of the manager, and the valids are B and R of the subordinate and AW, W and
AR of the manager.

The AXI4 scoreboard takes no value from the design. The request fields and
W beats at the far manager are compared with what the driver presented, read
data with the shadow and the filler, and response codes with the address
map. The first sampled cycle of a run is not checked, because
an internal reset net can start at 0 from random initial state. The simulator
then sees no falling edge on it, and its asynchronous-reset flops clear only
at the first clock edge. Every later reset is checked from its first cycle.
For the same reason the bench gives one clock edge in reset before the PHY
model first samples the lanes, because a random lane valid from before that
edge would travel down the channel and arrive after reset as a valid-drop
error. From then on, a lane valid that is high at an end in reset is an
error.

Tests
-----

Every test runs from random initial state on a fixed seed, ends with a
drain in which every expected message must arrive, and fails on any error of
the checks above. ``make test`` runs every test at seed 1 and some at the
further seeds that ``dv/link/bench.mk`` lists, and prints the measured figures
as ``MEASURE`` lines. In the run of ``.ci/run`` at commit ``dd6f250`` that
the Coverage note reports under Results, every test of both benches passed at
the seeds of the suite. The status column adds the seeds run outside the
suite and, where a row explains a fix, the result on the RTL before it.

Default configuration
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 46 18 18

   * - Test
     - Stimulus and checks
     - Covers
     - Status
   * - ``format``
     - CRC-8, seeds, marker and trailer layout against the package functions; PRBS31 against the recurrence; monitor on encoded lanes at x32, x16 and x8 over 34 lanes and at x8 over 9 lanes; every checker and scoreboard rule made to fire once, at the buffer depth and beat size of both configurations
     - monitor self-check
     - passes
   * - ``bringup``
     - bring-up from reset with skew 0 to 8 words per lane, delays 37 and 61; both maps x32 on lanes 0 to 31; light traffic
     - bring-up, skew bound
     - passes
   * - ``traffic``
     - stream and coherence both ways for 30,000 cycles with random backpressure and long stalls, 200-cycle round trip
     - invariants 1 and 2
     - passes
   * - ``bit_errors``
     - bit-error rate 1e-5 per lane both ways and every 50th flit's trailer hit; NAKs and replays must occur
     - replay, invariant 3
     - passes
   * - ``nak_wrap``
     - saturated both ways past two wraps; first transmissions of seqs 1022, 1023, 0 and 1 corrupted; each must be resent
     - corner case NAK at sequence wrap
     - passes
   * - ``spare_bringup``
     - two dead lanes one way (valid low, garbage), two stuck the other (one a spare); maps must take the spares
     - repair at bring-up
     - passes
   * - ``stuck_zero``
     - one lane stuck at zero at bring-up; the map must leave it out
     - repair at bring-up
     - passes
   * - ``degrade_x16``
     - three dead lanes at bring-up give x16 on the lowest usable lanes
     - width degrade
     - passes
   * - ``degrade_x8``
     - 20 dead lanes one way give x8, three the other way give x16
     - width degrade
     - passes
   * - ``reset_a``, ``reset_b``
     - one adapter reset in mid-traffic while the far end holds every credit of it: the far sinks are held until no VC of the end to be reset has a credit left, so the far receive buffers are full; a valid beat in the first cycle after reset; far sinks stalled 3,000 cycles more
     - reset requirement, design review 7 and 8
     - passes
   * - ``reset_both``
     - both adapters reset at once in mid-traffic
     - reset requirement
     - passes
   * - ``reset_repeat``
     - A reset four times at random points under traffic, so the HELLO meets different sideband tags
     - design review 8
     - passes
   * - ``lane_cut``
     - one lane cut under saturated traffic both ways; repair onto a spare measured against 5,000 cycles
     - repair target, design review 5
     - passes
   * - ``lane_cut_both``
     - one lane cut in each direction in the same cycle
     - corner case repair at both ends, design review 14
     - passes
   * - ``degrade_marker_error``
     - three lanes cut under traffic give x16; the first marker row of the new map takes a bit error
     - corner case marker error during a width change, design review 3
     - passes
   * - ``cut_during_replay``
     - a lane cut while the first replayed flit goes out
     - corner case lane cut in a replay
     - passes
   * - ``slip``
     - one word inserted on a lane one way, then one dropped the other way, in ACTIVE; realignment, nothing lost, no NAK after it
     - slip detection, design review 1
     - passes
   * - ``skew_over_bound``
     - one lane 12 words late at bring-up; the map must leave it out
     - skew bound, design review 2
     - passes
   * - ``plan_skew_bound``
     - lane 13 of A's lanes 8 words behind the others at bring-up, then 9 behind, then 9 ahead of every
       other lane, then no skew, each from a reset of both ends; at 8 and with no skew the map keeps the
       lane and B marks, logs and retrains nothing; at 9 either way B marks the lane failed, logs exactly
       one code 7 entry naming it, raises ``lane_failed``, counts one retrain, and the map of A to B takes a
       spare one epoch past the map of B to A
     - skew bound of 8 words, overflow names the late or early lane
     - passes in both benches (lane 5 in the small one)
   * - ``sideband_errors``
     - six single-bit flips on the sideband wires during bring-up
     - sideband retransmit
     - passes
   * - ``marginal_lane``
     - lane 11 of A's lanes takes bit errors at 2e-3 in ACTIVE only, at the default lane threshold of 64 (see below); once more than 64 of its marker words have arrived hit, the direction must retrain with the lane out of the map and a spare in; two later retrains must keep it out
     - design review 16
     - passes
   * - ``payload_x32``
     - all three stacks saturated both ways, AXI4 with 64 reads and 64 writes in flight and no response delay beyond 8 cycles, no errors, 200-cycle round trip, 50,000-cycle window; AXI4 slots delivered count as payload, and each end must deliver some
     - payload target
     - passes
   * - ``payload_ber``
     - as above at 1e-7 per lane, 150,000-cycle window
     - payload target, design review 1
     - passes
   * - ``latency_x32``, ``latency_x16``, ``latency_x8``
     - single stream beats through a zero-delay, zero-skew channel; x16 and x8 from dead lanes at bring-up; every beat must meet the target, at seeds 1 to 8
     - latency target, design review 9 and 27
     - pass at seeds 1 to 8
   * - ``lone_stream_x32``
     - A's stream alone and saturated, every other source off, sinks always ready, 200-cycle round trip, 20,000-cycle window; B must deliver at least 98% of the rate that one message end per beat, two beats and two rows per flit, a marker row in 4,097 rows and the port rate of one message per cycle allow
     - lone 5-slot VC rate, design review 26
     - passes, 1.000 messages per cycle
   * - ``credit_start``
     - one stream beat held at A before the ports open, at bring-up, after a reset of A and after a reset of B, through a zero-delay, zero-skew channel; B sends nothing else, so slot 0 of each of its idle flits must give every VC the buffer depth, and the stream VC at most that plus the beats delivered; the beat must arrive within 40 cycles of B's first idle flit after link up; traffic both ways between the rounds
     - credits at session start, latency target
     - passes
   * - ``axi_model``
     - the AXI4 drivers and memories run for 40,000 cycles through a C++ stand-in for the two bridges while both adapters stay in reset, and must pass every AXI4 check; then five short runs, each with one fault in the stand-in (an R data bit, a B response, an AW address, a W strobe, an RLAST), must each be caught
     - AXI4 scoreboard self-check
     - passes
   * - ``axi_random``
     - random AXI4 traffic both ways with backpressure on all five channels at both ends, coherence and stream traffic, 15,000 cycles at 1e-5 per lane and lane 7 cut; every burst type, all 16 IDs, a 256-beat burst, every response code of reads and writes, a W before its AW, narrow strobes, an exclusive access and interleaved R beats must have occurred; seeds 1 to 8
     - AXI4 bridge, invariants 1 to 3
     - passes at seeds 1 and 3, and in the small bench at seeds 1, 2, 3, 6, 7 and 8; other seeds not run to the end
   * - ``axi_outstanding``
     - A issues while B's memory holds every response; 64 reads and 64 writes must be outstanding at A and at B's memory at once, the 65th of each kind waits (printed as ``MEASURE``), then all complete
     - 64 reads and 64 writes outstanding, tags exhausted
     - passes
   * - ``axi_b_under_r_stall``
     - four reads of 256 beats (1,024 beats) with RREADY held low at A, then writes with 64 outstanding; 128 writes must complete while RREADY is low, then every read
     - design review 15
     - passes
   * - ``axi_far_reset``
     - B reset while A has a write burst partly sent and reads outstanding, traffic both ways; every transaction at A completes, at least one with SLVERR, the far manager closes cut bursts with WSTRB 0, and traffic after the reset completes normally
     - design review 6, reset requirement
     - passes
   * - ``axi_reset_local``
     - A reset under AXI4 traffic both ways, in a write burst, with an AW or AR presented in the first cycle after reset; every transaction of B completes, and everything A takes afterwards completes normally
     - reset requirement, design review 6
     - passes
   * - ``axi_linkdown_retrain``
     - every lane from 7 up cut each way while A has a write burst partly sent and reads outstanding, so both directions reach LINK_DOWN with fewer than 8 usable lanes; transactions complete with SLVERR meanwhile; lanes restored, CMD ``clear_failed`` and ``retrain`` at both ends; every transaction taken before LINK_DOWN keeps its tag until its real response has left the far manager, a cut write is closed on VC 1 with its own beats followed by WSTRB 0 beats up to its full length and WLAST on the last, and the subordinate takes no AW or AR while such a response is still due; a new request must be taken within 5,000 cycles of the later of 15,000 cycles after link up and the last such response, and new transactions complete normally. The sideband is left up, because a failed sideband holds until reset and no software retrain can follow it.
     - design review 11
     - passes
   * - ``axi_stack_toggle``
     - AXI4 stack disabled with transactions outstanding both ways and enabled again, twice; the disable switches only once nothing is outstanding, and no request is taken while the stack is disabled
     - stack disable with drain
     - passes
   * - ``reset_first_cycle_all``
     - A and B each reset once, in random order, under traffic on every stack both ways and in an AXI4 write burst; in its first cycle with ``rst_n`` high the reset end presents a beat on the stream, a message on each coherence VC, AW together with its first W beat, and AR, and its APB setup phase comes one cycle later, so the access phase falls in the first cycle after the adapter leaves reset and PREADY must come exactly two cycles after it; no ready or valid in the two cycles after ``rst_n`` rises; no coherence, stream or AXI4 ready at the reset end before a flit of the far end's new session could have arrived, one channel delay after it left the far pins; the first-cycle AXI4 transactions complete normally within 6,000 cycles of link up
     - reset requirement
     - passes
   * - ``reset_during_replay``
     - four rounds: a flit of A is hit on the wire, and a random end is reset 0 to 99 cycles after the first replayed flit reaches A's pins; traffic on every stack
     - reset requirement, replay
     - passes
   * - ``reset_during_width_change``
     - B lowers ``max_width`` to x16 and A leaves ACTIVE; a reset of A and one of B, in random order, each 0 to 1,499 cycles later; after a reset of A the new bring-up must give x16 from A (B keeps its CTRL), after a reset of B it must give x32, and B's ``max_width`` must read accordingly
     - reset requirement, width change
     - passes
   * - ``reset_during_drain``
     - B's stream buffer filled with its sink held, then A commits the stream stack off, so the drain cannot end; a reset of A and one of B, in random order, 0 to 2,999 cycles after the commit; after the new link up both ends must read CFG_STATUS with nothing pending and epoch 0, ``quiesce_req`` must be low, and stream beats must arrive at both ends
     - reset requirement, link reset of a reconfiguration
     - passes
   * - ``poison``
     - CMD.poison under traffic: one bad CRC at the pins, its replay, one CRC error counted at the far end;
       the checker takes the poisoned flit as sent but not its trailer
     - poison
     - passes
   * - ``plan_poison_hold``
     - only A's stream, one beat at a time; three CMD.poison writes on a quiet link poison nothing for
       3,000 cycles, then exactly the flit of the next beat, the seq after the last one sent, and B counts 1;
       a request, a beat, a second request and a beat poison both flits and B counts 2; a request held when
       B is reset poisons none of the beats after the new link up. The monitor allows exactly the poisoned
       flits expected, so any other bad CRC at A's pins fails the test.
     - poison request held, merged and cancelled by a link reset
     - passes in both benches
   * - ``poison_retrain``
     - six rounds under saturated traffic, each a CMD.poison at A with a CMD.retrain at A: four in the same
       write, two in the write just after it. Each round must show exactly one bad CRC at the pins (zlib) and,
       once B's receiver has left ACTIVE and its count has been cleared, one CRC error at B if the poisoned
       flit went out after that point and none otherwise. At least one round of the first four must send its
       poisoned flit after the retrain.
     - poison
     - passes
   * - ``poison_far_retrain``
     - saturated both ways; CMD.poison at A, and CMD.retrain at B as soon as the poisoned flit has left
       A's pins, so B's receiver leaves ACTIVE before the flit arrives (checked through B's STATUS and the
       channel delay); once both directions are ACTIVE again and 4,000 cycles later, B's CRC_ERRORS must
       read exactly 1, A must have replayed flits, and every message must arrive exactly once
     - poison, design review 22
     - passes at seeds 1 and 2 (B counts 1 for the repeat of the flit it dropped unchecked, the poisoned flit and its repeat at A's pins); fails on the RTL before design review 22 (B counts 0, one poisoned flit)
   * - ``poison_near_retrain``
     - as ``poison_far_retrain`` with CMD.retrain at A, whose transmitter leaves ACTIVE with the poisoned
       flit on the lanes
     - poison, design reviews 22 and 36
     - passes at seed 1 (B counts 1, one poisoned flit and one repeat at A's pins; B counted the poisoned
       copy before its receiver retrained and takes the repeat as good)
   * - ``poison_both_retrain``
     - as ``poison_far_retrain`` with CMD.retrain at A written right after the one at B, while B's retrain
       request is still on the sideband (no retrain row at A's pins before A's write); B drops the flit
       unchecked and A takes its command while ACTIVE
     - poison, design review 36
     - passes at seed 1 (B counts 1 for the repeat of the flit it dropped unchecked, the poisoned flit and
       its repeat at A's pins); fails on the RTL before design review 36 (B counts 0, one poisoned flit and
       no repeat)
   * - ``poison_lane_cut``
     - as ``poison_far_retrain`` with no skew and the lane carrying logical lane 7 cut (valid low) at the
       channel output 20 cycles before the poisoned flit gets there, so B stops framing and drops it
       unchecked; the repair is measured as well
     - poison, design review 22, corner case lane cut in the middle of a replay
     - passes at seeds 1 and 2, repair 3,196 cycles; fails on the RTL before design review 22 (B counts 0)
   * - ``poison_far_retrain_checked``
     - saturated both ways; 23 rounds of CMD.poison at A and CMD.retrain at B, the write started 0 to 16
       cycles (one apart), then 20, 24, 32, 48, 64 and 80 cycles after the poisoned flit's last row reaches
       B's pins, and ended before the round trip; after each round B's CRC_ERRORS must read exactly 1, A's
       pins must show exactly one poisoned copy of the seq (CRC inverted), at most one repeat and no other
       bad CRC, and the seq must be resent; at least one round must end the write after the flit reached B
       with no NAK for it out of B before B's retrain rows; every message must arrive exactly once. The
       number of good copies is printed, not checked, because the NAK replay and the replay after the
       retrain may both resend the seq.
     - poison, one CRC error in every case, design review 29
     - passes at seed 1: B counts 1 in all 23 rounds; the writes ending 4 to 12 cycles after the flit reached B
       retrain B with its NAK unsent (9 rounds), and 7 of them send a repeat, which B counts only when it had not
       counted the poisoned copy. On the RTL
       before design review 29 B counted 2 at 5 to 12 cycles and A poisoned the flit twice at 11 and 12
   * - ``repair_after_commit``
     - saturated both ways; A writes SHADOW_CTRL and COMMIT and cuts logical lane 7 of A to B at once; the
       repair is measured against 5,000 cycles and the commit must complete
     - repair target, design review 23
     - passes at seeds 1 and 2, 3,335 cycles
   * - ``repair_remote_burst``
     - saturated both ways; both ends keep one remote read of the far ID register in flight at all times,
       and 3,000 cycles later logical lane 7 of A to B is cut; the repair is measured against 5,000 cycles
       and every remote read must return the ID
     - repair target, design review 23
     - passes at seeds 1 and 2, 3,937 cycles (3,935 at seed 1 since a REMOTE access is handed over in
       the cycle APB takes it)
   * - ``repair_commit_queued``
     - saturated both ways; B writes SHADOW_CTRL and COMMIT, and logical lane 7 of A to B is cut as B's CFG
       propose frame starts after B's wait before it, so the propose holds the sideband when B's link
       manager asks for RETRAIN, the case
       behind the worst repair of ``soak_mixed``; the repair is measured against 5,000 cycles, the
       sideband frames up to it are printed, and the commit must complete at both ends
     - repair target, design review 23
     - passes at seed 1, 4,391 cycles (RETRAIN waits about 1,200 cycles for the propose's ACK)
   * - ``review_spare_stuck_marker``
     - light traffic both ways; at a marker row of ACTIVE the PHY model holds A's first spare to B (lane 32)
       at the spare marker word A sent on it, from the cycle that word reaches B, so B sees a valid spare
       marker word with the lane's own number in every cycle; 3,000 cycles later B's LANE_ERR of the lane
       must read 1 to 8; logical lane 7 of A to B is then cut, no map of A to B at A's pins may hold lane
       32, and the repair, to the first flit striped over neither lane reaching B, is measured against
       5,000 cycles; the maps, B's RETRAIN and MAP frames and B's LANE_FAILED are printed
     - stuck spare, repair target, design review 53
     - fails at seed 1 (design review 53): LANE_ERR of lane 32 reads 0, B's MAP of epoch 2 holds lane 32, B
       marks the lane failed once A aligns on that map and retrains, and traffic resumes on lane 33 6,653
       cycles after the cut; every message arrives
   * - ``review_repair_remote_cross``
     - ``repair_commit_queued`` with one REMOTE read of B's ID register from A, in rounds on a fresh bench
       at the same seed: a round without the read gives the cycle in which B's RETRAIN frame reaches A, then
       the read is set up from the cut to two slots (1,200 cycles) after that cycle in steps of 96 cycles,
       in steps of 8 within 88 cycles of the worst and in single cycles after the best of those; every
       read must return the ID, every commit complete and every message arrive; the rounds with A's request
       frame on A's wire when the RETRAIN arrives and with B's response ahead of its MAP are counted, at
       least one round must have the latter, and the worst repair is measured against 5,000 cycles
     - repair target, design review 54
     - fails at seed 1 (design review 54): in no round is A's request frame on A's wire when B's RETRAIN
       arrives, because A's CFG accept and the ACK that ends it hold A's sideband until 2,389 cycles after
       the cut, but every read set up between 480 and 2,852 cycles after the cut sends B's register response
       ahead of B's MAP, which then waits for the response's ACK; the worst repair is 6,181 cycles with the
       read at 2,852 (4,391 without a read); every read returns the ID and every message arrives
   * - ``counters_saturate``
     - the valid of the last spare of A to B falls every other cycle; after 1,000 cycles B's LANE_ERR of
       that lane must read at least 400, after 1.25 times the cycles that its rate needs for 65,535 it must
       read 0xFFFF, and a second read right after it less than 64; with the fault removed it reads 0; then
       40 CMD.poison at A, 1,000 cycles apart, must read exactly 40 in B's CRC_ERRORS and 0 on the next read
     - counters saturate and clear on read
     - passes at seeds 1 and 2: 501 in the first 1,000 cycles, 0xFFFF, then 2; CRC_ERRORS 40, then 0
   * - ``stack_toggle``
     - stream stack disabled and enabled on an idle link and under load, and disabled while the far sink holds its credits
     - corner case stack disable with credits held, design review 4 and 13
     - passes
   * - ``repair_min_timer``
     - ``lane_cut`` with the replay timeout at 320 cycles, set between reset and bring-up; a flit replayed
       before the cut means that the timeout is below the round trip and fails the test
     - design review 5
     - passes
   * - ``width_change_marker_error``
     - CTRL.max_width to x16 and a software retrain, with a bit error in the first marker of the new map
     - corner case marker error during a width change, design review 3
     - passes
   * - ``reg_map``
     - every register of the table at both ends: reset value straight after reset (STATUS excepted), no bit set
       outside the fields; RW registers written with two patterns and restored; a write to an RO or RC register
       ends with PSLVERR and changes nothing; WO registers read 0; PSTRB 0x1 and 0 on WRR; CTRL.max_width 3
       ignored; paddr bits 1:0 ignored; unmapped addresses, LANE_ERR past the physical lanes included, end with
       PSLVERR both ways
     - register map, access types
     - passes
   * - ``irq``
     - CMD.retrain sets IRQ_STATUS.retrain with ``irq`` low while disabled, high once enabled; a written 0
       clears nothing, a written 1 clears the bit and ``irq``; a reset of B under saturated traffic sets
       ``lost_flits`` and LOST_FLITS at A
     - interrupts
     - passes
   * - ``counters``
     - bit errors at 1e-5 one way for 20,000 cycles: CRC_ERRORS between 1 and the bits injected, NAKS equal
       to the NAK episodes at the pins, REPLAYS above 0, each 0 on the next read; a write to a counter ends
       with PSLVERR and keeps the count; a spare stuck at zero adds 1 to 8 to its LANE_ERR in 20,000 cycles
       (its checker unlocks after 8 errored words), nothing in 5,000 more, and is not marked failed; then
       every marker word of lane 11 (3 at x8) sent in ACTIVE gets one bit flipped, and the lane must leave
       the map within 300,000 cycles with LANE_ERR between 65 and the words hit, its LANE_FAILED bit and
       ``lane_failed`` set; CMD.clear_failed clears the mark
     - counters clear on read, lane failure
     - passes
   * - ``plan_duplicates``
     - A's replay timeout written to 100 clocks, below the 200-cycle round trip, and only A's stream
       sending: 30 lone beats, then 10 bursts of 12 beats (6 at x8), so the timer resends every flit before
       its ACK returns; every copy after the first transmission reaches B behind its expected seq, so B's
       DUPLICATES must equal the copies at A's pins and A's REPLAYS the runs of copies there, and B's NAKS,
       CRC_ERRORS and REPLAYS, A's DUPLICATES and ACK_OUT_OF_WINDOW and RETRAINS at both ends read 0
     - DUPLICATES and REPLAYS exact, duplicates dropped silently, replay timer
     - passes in both benches: 180 copies in 80 replays (120 in 80 at x8)
   * - ``plan_replay_escalation``
     - A's replay timeout written to 100 clocks with an escalation limit of 1, then of 0, and one lone
       stream beat from A each time, so its flit sees expiries without ACK progress; A must send retrain
       rows of cause 1, and RETRAINS 1, ``retrain`` and one code 4 entry of cause 1 must show at each end,
       with only the map of A to B stepping by 1; the reset values are written back before the direction
       resumes. The copies of the flit sent before the retrain rows are printed, not checked, because the
       specification does not say whether the expiry that requests the retrain also replays.
     - replay escalation to a retrain, cause 1
     - passes in both benches, with 1 and 0 copies before the retrain rows
   * - ``plan_lane_threshold``
     - B's ``lane_threshold`` written to 5; one bit of lane 11's marker word (lane 3 at x8) flipped in the
       first row of a marker run under traffic, five times: 12,000 cycles later no retrain, no mark and no
       interrupt; the sixth: A to B leaves the lane out and takes a spare within 20,000 cycles, B's LANE_ERR
       of the lane reads 6, LANE_FAILED and ``lane_failed`` are set, RETRAINS is 1 at each end, each end
       logs one code 4 entry with cause 3 and B one code 7 entry naming the lane, and B to A keeps its map;
       after CMD ``clear_failed``, five hits, a CMD ``retrain`` at B and five more hits leave the lane in,
       and the sixth fails it again with LANE_ERR 11. LANE_ERR is read only before a count and after a
       failure.
     - lane error threshold, the count restarts when the direction enters ACTIVE
     - passes in both benches, the lane out of the map about 2,700 cycles after the sixth hit
   * - ``plan_lanes_failed_together``
     - B's ``lane_threshold`` written to 2; the same three marker rows hit lanes 20, 5 and 11 of A's lanes
       (6 and 3 at x8); the code 7 entries at B must name the lanes lowest first, one each, with one code 4
       entry of cause 3, LANE_FAILED exactly these lanes and LANE_ERR 3 on each; at x32 the map of A to B is
       x16 on the lowest 16 usable lanes, at x8 B's receive direction reaches LINK_DOWN with cause 2 and one
       code 3 entry of cause 2; CMD ``clear_failed`` with ``retrain`` at B brings the full map back
     - lanes marked failed together, error log order within a code, width degrade
     - passes in both benches
   * - ``plan_spare_errors``
     - CMD ``retrain`` at A, then at B, on clean lanes under traffic; every LANE_ERR at both ends must read 0
       after each; the commanding end's last spare is read every few cycles through the retrain and the
       cycles of its counts are printed with the marker and retrain rows of the far transmitter
     - spares checked continuously through a retrain
     - passes in both benches
   * - ``errlog_wrap``
     - 17 software retrains at B: ERRLOG_PTR moves by 17 from 0 and sets ``wrapped``; the 16 entries read
       oldest first all hold code 4 alone, each stamped within 400 cycles after the cycle-counter value at
       which its retrain was commanded
     - error log
     - passes
   * - ``reconfig_stall``
     - all stacks saturated both ways; each stack disabled and enabled again from A; the stall of the other
       stacks (see Measurements) against 64 cycles
     - stack reconfiguration target, design review 4
     - passes
   * - ``drain_far_buffer``
     - 100 stream beats wait in B's receive buffer with its sink held when A disables the stream stack; no
       switch at A's pins and CFG_STATUS.pending held at A for 4,000 cycles (B may switch once its own side
       has drained); once the sink opens every beat arrives exactly once, and A's switch reaches its pins
       after the last delivery
     - design review 13, corner case stack disabled while the far end holds its credits
     - passes
   * - ``drain_timeout``
     - as ``drain_far_buffer`` with DRAIN_CFG at 10,000 and the sink held: A's own beats stay in B's
       buffer, so A never sends CFG propose and B is not pending; ``drain_timeout`` and ``irq`` at A 0 to 8
       cycles after DRAIN_CFG from the COMMIT write, a log entry with code 6, no switch at A, not raised
       a second time in 20,000 more cycles; the disable completes once the sink opens
     - drain timeout
     - passes, ``irq`` 10,002 cycles after the COMMIT write
   * - ``plan_drain_timeout_ends``
     - DRAIN_CFG 5,000 at both ends and only ``drain_timeout`` enabled; A disables the stream stack while
       A's stream sink holds B's beats, so B's drain waits, and then while B's sink holds A's beats, so A's
       wait before CFG propose never ends and A sends no CFG propose; ``irq`` of the waiting end must rise
       between 5,000 and 5,032 cycles after the CFG propose left the far pins (far end) or after the
       COMMIT pulse (proposer), once, with one code 6
       entry stamped with the cycle counter of the cycle in which ``irq`` rose (0 in the second cycle after
       ``rst_n`` rises), the disable still pending and ``quiesce_req`` held; the other end raises and logs
       nothing
     - drain timeout at the far end and at the proposer, error log timestamp
     - passes in both benches, ``irq`` 8 cycles after the frame plus DRAIN_CFG at the far end and 3 after
       the COMMIT pulse plus DRAIN_CFG at the proposer
   * - ``enable_idle_link``
     - no traffic; each stack disabled and enabled again from A; every switch at both ends' pins rides a
       sequenced empty flit; CFG_STATUS epoch follows the commits, ``switch_seq`` equals the seq of the far
       end's switch flit and CTRL.stack_enable the committed value
     - design review 4
     - passes
   * - ``commit_back_to_back``
     - traffic both ways; three COMMIT writes at A back to back give exactly two switches, then one COMMIT at
       each end back to back gives two more, so the epoch wraps to 0; the tracker checks every switch
     - one reconfiguration in flight, epoch wrap
     - passes
   * - ``commit_both_ends``
     - with coherence and stream disabled, A commits coherence on and B stream on in the same cycle: A's
       proposal switches first, B's follows, and both ends end at epoch 3 with AXI and stream enabled
     - both ends commit at once
     - passes
   * - ``lane_disable_both``
     - traffic both ways; A disables lane 5 and B lane 9 in the same cycle, then both set CMD.retrain in the
       same cycle; both maps leave both lanes out and stay x32 on the lowest usable lanes
     - software lane disable at both ends
     - passes
   * - ``width_cycle``
     - saturated both ways; CTRL.max_width at both ends to x16, x8 and back to x32, each with a software
       retrain; both maps at the width on the lowest lanes, nothing lost
     - width change under load
     - passes
   * - ``remote_access``
     - from each end: remote reads of ID, FAST_CAP, WRR and RETRAINS and remote writes of FAST_CAP, checked
       against the far end's local reads; PSLVERR for an unmapped far address, a far RO write and the far
       REMOTE window, and at once for a REMOTE write with PSTRB 0x1, which has no effect
     - remote window
     - passes
   * - ``remote_sideband_errors``
     - ``remote_access`` with one sideband bit flipped at a random point of every access; every access must
       still succeed
     - remote access with sideband retransmission
     - passes
   * - ``remote_far_reset``
     - B held in reset while A reads B's ID: PSLVERR 6,400 to 6,408 cycles after the setup phase,
       ``remote_timeout`` and a log entry with code 8; after a reset of both, ``remote_access``
     - remote timeout
     - passes
   * - ``reset_remote_pending``
     - A's remote read in flight for 300 and for 1,000 cycles when A or B is reset for 50 cycles; a reset of
       B ends the access with PSLVERR before the remote timeout and without ``remote_timeout``; afterwards a
       remote read of FAST_CAP returns its own value
     - reset with a remote access outstanding
     - passes
   * - ``apb_after_reset``
     - at each end, ID read and IRQ_ENABLE write with the setup phase one cycle before and zero, one and two
       cycles after the release of ``rst_n``; PREADY comes four cycles after the release, or three after
       setup when that is later; a read held through reset completes four cycles after the release with the
       reset value; ID reads at both ends after a reset of both
     - reset requirement for APB
     - passes
   * - ``soak_mixed``
     - every stack saturated both ways, AXI4 included, random backpressure at every receive port and every
       AXI4 channel, 1e-7 per lane both ways; 200,000 cycles of seeded random events one at
       a time with 1,000 to 6,000 cycles between them, each kind at least once (see Soak); a watchdog fails
       the run when nothing is delivered for 30,000 cycles while messages or transactions are owed
     - invariants 1 to 3 across every kind of reconfiguration
     - passes at seed 1; before design review 30 five CMD retrains each read 1 in RETRAINS at the commanding
       end where both epochs moved by 1
   * - ``reconfig_stall_axi``
     - ``reconfig_stall`` with AXI4 saturated as well; the AXI4 stack is one of the other stacks watched
       when coherence or stream is reconfigured, and its fabric issues nothing while its own disable drains
     - stack reconfiguration target under AXI4 load
     - passes
   * - ``repair_both_same_cycle``
     - saturated both ways; A and B disable lane 5 in the same cycle with no other retrain trigger; both maps
       leave it out on the lowest usable lanes and each map epoch goes up by exactly 1; IRQ_STATUS.retrain at
       both ends; enabling the lane again changes no map for 10,000 cycles
     - corner case both ends requesting repair in the same cycle
     - passes at seed 1 (it failed with each epoch up by 2 before far retrain requests were dropped outside ACTIVE)
   * - ``drain_coh_credits``
     - sinks never stall; 60 messages on each coherence VC wait in B's held buffers when A disables the
       coherence stack, then 60 per VC from B wait in A's held buffers for a second disable from A; while
       the sinks hold, A never switches and in the second round B does not either (in the first round B
       may switch once its own side has drained); every message arrives, the end whose credits were held
       switches after the last one, and neither end raises ``disabled_drop``
     - corner case stack disabled while the far end holds its credits, for the coherence stack and both
       directions of the drain
     - passes
   * - ``storm_reconfig``
     - every stack saturated both ways, AXI4 included, random backpressure at every receive port and every
       AXI4 channel, skew up to 2 words, 1e-7 per lane both ways; 150,000 cycles of rounds of one to three
       random events that follow each other in the same cycle, within 400 cycles, or inside a repair, a
       stack drain or a replay, each round closed by a checkpoint (see Storms); a drain at the end
     - invariants 1 to 3 under overlapping reconfigurations, repair target, counters against the PHY model
     - passes at seeds 1 to 7 (1 to 3 in ``make test``), 13 to 19 rounds each, with repairs timed as in
       Storms; the worst repair is 4,919 cycles (seed 1); fails at seed 8 on a lost MAP (5,404 cycles, see
       Storms); seeds 9 and 10 passed under the old exemptions and were not run again
   * - ``storm_reset``
     - ``storm_reconfig`` with a reset of one adapter for 20 to 60 cycles among the events
     - the same across link resets
     - in ``make test`` passes at seeds 2 and 3 and fails at seed 1 on repairs met by a reset (7,009
       cycles from the end of the reset, in the known-issues file); of seeds 4 to 8 it passes at 6 and
       8, and fails at 4 on a cut of the other direction (6,555 cycles) and on a reset during a repair
       (6,226 cycles from the end of the reset), at 5 on a cut of the other direction (5,811 cycles) and
       at 7 on a reset of the receiving end during a repair (7,256 cycles), see Storms
   * - ``storm_align_retrain``
     - saturated both ways; the lane carrying logical lane 2 of A to B cut (valid low), and CMD.retrain at A
       20 cycles after A's pins show the repaired map in ALIGN, before B's ready reaches A (A's STATUS must
       read ALIGN then); A's pins must go back to TRAIN before the next map of A to B, and RETRAINS at each
       end must equal the map epoch steps of both directions
     - CMD.retrain at a transmitter that waits in ALIGN, a case an earlier ``storm_reset`` met
     - passes at seed 1 in both benches; failed there before the fix of finding 45 of the design review:
       A's transmitter stayed in ALIGN while B retrained on A's ALIGN rows, and RETRAINS read 2 at A and 3
       at B for 3 epoch steps
   * - ``storm_align_rx_retrain``
     - saturated both ways; the lane carrying logical lane 2 of A to B cut (valid low), and CMD.retrain at B as
       soon as B's STATUS shows its receive direction in ALIGN on the repaired map; within 40,000 cycles both
       maps must be renewed and flits must flow both ways, and RETRAINS at each end must equal the map epoch
       steps of both directions
     - CMD.retrain at a receiver that waits in ALIGN, the deadlock of ``link_small`` ``storm_reset`` seed 1
     - passes at seed 1 in both benches; failed there before the fix of finding 45 of the design review, when
       the link deadlocked with A's transmitter in TRAIN and B's in ALIGN
   * - ``down_sideband_reset``
     - the sideband cut both ways from reset under traffic on every stack, AXI4 included; both ends must
       reach LINK_DOWN in both directions with cause 3 and ``link_down`` in IRQ_STATUS, send no flit, keep
       every coherence and stream ready low for 3,000 cycles, take AXI4 requests and complete every one with
       SLVERR, and stay down with cause 3 after CMD ``clear_failed`` and ``retrain``; a reset of both ends with
       the wire mended brings the link up and traffic flows both ways
     - LINK_DOWN cause 3 before the first HELLO is acknowledged
     - passes at seeds 1 and 2
   * - ``plan_sideband_retry``
     - sideband from B to A cut from reset, so no HELLO is acknowledged; A's ``retry_max`` written to 2 with
       a 1,250-clock timeout and B's to 0 before the first frame: exactly 3 HELLOs from A and 1 from B, each
       a copy of the first but for ``out_of_step``, which must be set exactly when the sender's ``sb_rx`` has
       not yet been high for 592 cycles after reset, each starting between the timeout (601 clocks more after
       a HELLO with ``out_of_step``) and the timeout plus one slot after the one before ended; A's
       transmitter reads LINK_DOWN no earlier than 2 cycles before the expiry of its last HELLO and within a
       slot after it; B answers each HELLO of A with one ACK, after its own sideband has failed
       too; then from reset values, A's limit lowered to 2 once its fourth HELLO has started: exactly 4 from
       A and 9 from B; both ends in LINK_DOWN with cause 3, only code 3 entries with cause 3, still down after
       CMD ``clear_failed`` and ``retrain`` with RETRAINS 0; no port ready and no lane valid until the reset
       with the wire mended
     - sideband retry limit, the limit read at each expiry
     - passes in both benches at seed 1; LINK_DOWN read 13 cycles after the expiry; every HELLO has
       ``out_of_step`` clear, since the cut wire idles high, so the longer timeout is not reached here
   * - ``plan_sideband_order``
     - A queues three sideband messages behind one in flight, twice: COMMIT, CMD ``retrain`` and a remote
       read of B's ID, then CMD ``retrain``, COMMIT and the remote read; A's frames must carry the first
       message, then the other of CFG propose and RETRAIN (MAP and RETRAIN of the retrain may come
       between), and the register read after both; the read returns the ID
     - sideband message order by client
     - passes in both benches: CFG propose, RETRAIN, register read, MAP; then RETRAIN, CFG propose, MAP,
       register read
   * - ``plan_response_first``
     - three rounds: COMMIT at A, then A's remote read of B's ID and B's remote read of A's ID started in
       the same cycle, so that B's request reaches A while A's CFG propose is still in flight and A's own
       read waits; once the propose is acknowledged, A's register response must leave ahead of its register
       read; both reads return the ID; every frame of both ends is printed with its cycles
     - own responses ahead of own requests, both ends starting a remote access at once
     - passes in both benches (design review 42): in round 0 A's response goes from cycle 8855 (8836 in
       ``link_small``), after the propose and its ACK of B's read, and its read follows the response's ACK
   * - ``plan_stale_response``
     - B's register response to A's remote ID read renumbered on the wire with a good CRC-8: the read ends
       with PSLVERR exactly 4 x 1,600 + 3 cycles after its setup. Then, with B's FAST_CAP at 9, B's
       response to a second remote ID read is dropped on the wire four times, so that read times out in the
       same way and the fifth copy arrives long after; A's next remote read of FAST_CAP, under way when the
       old response arrives, must return 9 or time out in the same way, never the old data; a last read
       returns 9; ``remote_timeout`` and one code 8 entry per timeout
     - response with another access number dropped, remote timeout
     - passes in both benches: B answers the FAST_CAP read after the fifth copy of the old response, and
       it returns 9 after 5,402 cycles
   * - ``plan_link_reset_cancel``
     - A's remote read of B's ID on the sideband when B is reset, so A sends it again every timeout; B is
       released so that the third copy starts about 26 cycles after B's HELLO reaches A's ``sb_rx``, before
       A has read its type bits, and is on the wire when the HELLO arrives; the first two copies must be good
       frames, the third must not be (it ends with a stop bit of 1), no copy may follow, and the access must
       end with PSLVERR before the remote timeout and without ``remote_timeout``
     - own message cancelled by a link reset
     - passes in both benches: the third copy starts 20 cycles after the HELLO's start bit reaches A and
       carries a stop bit of 1, and the access ends one cycle after B's HELLO is due at A, 4,982 cycles
       after its setup
   * - ``plan_param_mismatch``
     - both sideband wires rewrite bit 0 of one PARAM field in every frame (lane count, spare count, seq
       width, replay depth, receive buffer depth, in turn) or bit 1 of the HELLO version, with a good
       CRC-8, from a reset of both ends; both ends reach LINK_DOWN in both directions with cause 1,
       ``link_down``, only code 3 entries with cause 1, no port ready and no lane valid, and no change after
       CMD ``clear_failed`` and ``retrain`` (RETRAINS 0); a reset with clean wires brings the link up
     - LINK_DOWN cause 1, parameter exchange
     - passes in both benches, one code 3 entry at each end in every round
   * - ``down_sideband_active``
     - under traffic on every stack, every frame from A has one bit inverted and A starts a remote read; the
       read ends with PSLVERR; A and then B (whose retrain request gets no acknowledgment) reach LINK_DOWN
       with cause 3; checks as in ``down_sideband_reset``, and a remote read on the failed sideband must end
       with PSLVERR at most one cycle later than a local read
     - LINK_DOWN cause 3 from ACTIVE at the transmitter and the receiver, and from RETRAIN at the receiver
     - passes at seed 1, the remote read on the failed sideband takes 3 cycles as a local read (6 before
       the register file handed the access over in the cycle APB takes it)
   * - ``down_sideband_train``
     - the sideband from B to A cut when A's transmitter is first seen in TRAIN at bring-up, so A gets no
       MAP and no acknowledgment of its own MAP; both ends reach LINK_DOWN with cause 3 in both directions,
       ready stays low, and a reset of both ends brings the link up
     - LINK_DOWN cause 3 from TRAIN and ALIGN at the transmitter, and from ALIGN and ACTIVE at the receiver
     - passes at seeds 1 and 2
   * - ``down_sideband_retrain``
     - under traffic, the sideband cut or corrupted both ways (by seed) and then CMD ``retrain`` at A; A's
       retrain request never arrives and B's receiver retrains on A's PRBS; both ends reach LINK_DOWN with
       the first cause they recorded (3, or 2 where the receiver ran out of lanes first), SLVERR completions
       and closed ports as above, then recovery by reset
     - LINK_DOWN cause 3 from RETRAIN at the transmitter and the receiver
     - passes at seeds 1 and 2
   * - ``down_reset_in_retrain``
     - twice: B held in reset while A retrains from software, then released; A's transmitter is still
       retraining when B's HELLO arrives and A performs a link reset; A keeps its coherence and stream ports
       closed until a credit of the new session can have reached it, the link comes up and every message
       owed is delivered
     - link reset from RETRAIN at the transmitter
     - passes at seeds 1 and 2
   * - ``down_reset_in_align``
     - three times: B retrains from software and is reset as soon as A's transmitter is seen in ALIGN, which
       it cannot leave without B's ready; A must still be in ALIGN when the link reset comes; ports, link up
       and delivery as in ``down_reset_in_retrain``
     - link reset from ALIGN at the transmitter
     - passes at seeds 1 and 2
   * - ``remap_before_ready``
     - lanes from B to A delayed by 1,500 cycles; three times, B lowers ``max_width`` to x16 and raises it to
       x32 again as soon as its receiver is ACTIVE on the first new map, so B's second request can reach A
       before the ready of the first map does; A and B must end ACTIVE on the epoch raised by 2 with A at
       x32, and nothing may be lost, duplicated or reordered
     - a second map change before the first completes
     - passes at seeds 1 and 2
   * - ``lane_disable_in_align``
     - B retrains from software and A disables lane 3 while its transmitter waits in ALIGN; the lane is in
       the new map, so A asks again once ACTIVE, and its flits must then flow under a map without lane 3;
       every message arrives
     - transmit lane disabled in ALIGN
     - passes at seeds 1 and 2
   * - ``retrain_command_x32``, ``retrain_command_x16``, ``retrain_command_x8``
     - saturated both ways with skew up to 2 words; both directions brought to the width by ``max_width``
       first; A writes CMD ``retrain``; both maps change, B's CRC_ERRORS stays 0 and A's is at most 1 (the
       flit its own receiver cuts when it leaves ACTIVE); every retrain entry of both error logs has cause 4;
       each map epoch steps by exactly 1 at the pins, and RETRAINS at each end equals the sum of the steps of
       both directions (2 here); the scoreboard checks delivery
     - retrain started at the transmitting end, design review 24
     - pass at seed 1 with RETRAINS 2 at each end and A's CRC_ERRORS 0; before design review 30 A read 1, and
       on the RTL before retrain rows B counted 9 or 10 CRC errors and logged CRC retrains
   * - ``retrain_lane_x32``, ``retrain_lane_x16``, ``retrain_lane_x8``
     - as above, A disables lane 5, which is in both maps; neither map keeps it; every retrain entry has
       cause 3
     - repair started at the transmitting end, design review 24
     - pass at seed 1, RETRAINS 2 at each end; before design review 30 A read 1, and on the RTL before
       retrain rows they failed on the logged cause alone
   * - ``retrain_width_x32``, ``retrain_width_x16``, ``retrain_width_x8``
     - as above, A writes ``max_width`` of x16, x8 and x16; A's receive direction changes width and its epoch
       alone steps by 1, so RETRAINS is exactly 1 at each end; every retrain entry has cause 3
     - software width change, design review 24
     - passes at seeds 1 and 2; on the RTL before retrain rows it failed on the logged cause alone
   * - ``retrain_command_ber``
     - ``retrain_command_x32`` at 1e-7 per lane both ways; the PHY model records the entry cycle and lane
       of every bit error it injects, and B's CRC_ERRORS must equal the number of A's flits with an
       injected error on a lane of the map in one of their rows; A's count must not exceed that of B's
       flits plus one
     - CRC count under errors across a retrain, design review 24
     - passes at seed 1, RETRAINS 2 at each end and B's count equal to the 4 flits hit; before design
       review 30 A read 1, and on the RTL before retrain rows B counted 14 CRC errors for 4 flits hit
   * - ``retrain_stale_request``
     - A's receive direction at x16 by ``max_width``, then A disables lane 20, which only its transmit map
       holds; the sideband model corrupts the first RETRAIN frame A sends, and the test checks that the
       retransmission ends after the direction carries flits again; RETRAINS 1 and one retrain entry with
       cause 3 at each end, no CRC error, the transmit map epoch up by exactly 1
     - stale far retrain request, design review 25
     - passes at seeds 1 and 2; on the RTL before the epoch check B retrained twice and the epoch went up by 2
   * - ``review_retrain_cross``, ``review_retrain_cross_lost_a``, ``review_retrain_cross_clean``
     - saturated both ways with skew up to 2 words; A and B write CMD ``retrain`` in the same cycle with every
       direction ACTIVE, and the sideband model corrupts the first RETRAIN frame of B, of A or of neither;
       within 40,000 cycles of the command both ends must read ACTIVE in both directions on renewed maps, and
       messages must arrive at both ends in the 8,000 cycles after; each map epoch steps by exactly 1 at the
       pins and in STATUS, RETRAINS reads 2 at each end and every retrain entry has cause 4; the scoreboard
       checks delivery
     - both ends retraining from software at once with a lost request, design review 46
     - pass at seeds 1 and 2; with B's frame lost, B's transmitter follows A's MAP into ALIGN about 2,390
       cycles after the command, before the ACK of its repeated request, and stays there, so both directions
       are ACTIVE again after 4,872 cycles (2,712 with no frame lost)
   * - ``review_remote_ack_lost``
     - A reads B's FAST_CAP (9) through the window and A's first ACK frame is corrupted on the wire, so B
       sends the response again one timeout later; A writes 6 to B's FAST_CAP through the window in the next
       cycle; the write must end without PSLVERR and after B's response with the write's access number, which
       follows the repeated read response; FAST_CAP then reads 6 at B, through the window and locally, and A
       raises no ``remote_timeout``
     - far request while the previous response waits for its ACK, design review 52
     - passes at seeds 1 and 2: B acknowledges the write's frame while its response is still unacknowledged,
       answers the write after the repeated read response, and the write ends 3,591 cycles after its setup
   * - ``review_remote_cross``
     - FAST_CAP at 5 in A and 9 in B, both sidebands idle for two slots, then both ends read the far FAST_CAP
       through the window in the same cycle; both reads must return the far value without PSLVERR or
       ``remote_timeout``; the frames of both wires are printed and their order is not checked
     - both ends starting a remote access at once, design review 51
     - passes at seeds 1 and 2: the requests cross, and each wire carries the own register read, the ACK of
       the far read, the own register response about 1,200 cycles after the read, and the ACK of the far
       response
   * - ``hazard_sideband_reset_cut``
     - A writes B's WRR through the window and is reset for 3 to 11 cycles inside the register write frame on
       its ``sb_tx``: at message bit 43 with 0x853B657D under each of the 16 tags, at every message and CRC
       bit with 0x853B657D, and at every third bit with 0x6A3FC2B9; B's WRR holds a known value before each
       write and must still hold it once the link is up again, because a cut frame ends in the idle wire and
       its stop bit reads 1; a write that is not cut must land
     - frame cut by a reset of its sender
     - passes in both benches; on the RTL before design review 58 it failed in both: at bit 43 under tag 1
       B wrote 0xFFFB657D (111 other cuts changed nothing)
   * - ``hazard_sideband_reset_map``
     - A retrains from software and is reset inside its MAP frame, within the mask, so every bit from the cut
       on reads 1; 16 rounds, each under the next tag; every marker row at B's pins must carry a map that A
       sent in a whole MAP frame
     - MAP cut by a reset of its sender
     - passes in both benches; on the RTL before design review 58 it failed in both: under tag 4, B took the
       all-ones MAP and sent marker rows of map x8 epoch 15 mask 0xff until A's HELLO
   * - ``hazard_reset_far_frame``
     - a quiet reset of A measures the bring-up from A's HELLO to link up; then A reads B's FAST_CAP or ID
       through the window and is reset for 3 to 12 cycles from 330 to 420 cycles after the start bit of B's
       register response on A's ``sb_rx``, 14 rounds; after every reset A must send one HELLO with
       ``just_reset``, starting in cycle 602 (cycle 1 follows the second clock edge with ``rst_n`` high),
       with ``out_of_step`` set exactly when A's ``sb_rx`` has not yet been high for 592 cycles from cycle 1;
       after a HELLO with ``out_of_step``, B's next frame must follow at least 601 cycles of B's ``sb_tx``
       high, exactly 601 when its ACK was owed before that run ended; A must acknowledge B's HELLO and be up
       within two slots of its HELLO plus the quiet figure
     - reset while a far frame arrives
     - passes in both benches at seed 1: every HELLO starts 603 cycles after ``rst_n`` rises with
       ``out_of_step`` set, the quiet reset included, because a frame of B is on A's wire in its first slot;
       B's next frame follows exactly 601 cycles of ``sb_tx`` high after the quiet reset and 945 to 1,037 in
       the rounds, and the link is up 5,211 cycles after the HELLO in every round (5,192 at x8), against 5,305
       (5,286) after the quiet reset; on the RTL with the earlier rule, where the transmitter waited for
       592 idle cycles on its ``sb_rx``, it fails in both benches on the cycle of every HELLO, which is 689
       cycles late after the quiet reset and 159 to 251 cycles late in the rounds, without ``out_of_step``

``poison``, ``poison_retrain``, ``stack_toggle``, ``repair_min_timer``,
``width_change_marker_error``, ``axi_linkdown_retrain`` and
``axi_stack_toggle`` read the ID register after bring-up and stop with
``TEST NOT RUNNABLE`` when the adapter answers PSLVERR. The other register
tests fail at their first register access when the register file does not
answer. Both count as failures. A stuck spare stops counting after 8 words,
and a lane of the map counts only marker errors, so ``counters_saturate``
makes the valid of a spare fall every other cycle instead. Each fall is one
valid-drop error, and LANE_ERR saturates in about 131,000 cycles.

Small configuration
~~~~~~~~~~~~~~~~~~~

The small bench runs the tests below. They are the tests of the same name
above, with the lane numbers moved into the 9 physical lanes and every map
expected at x8.

.. list-table::
   :header-rows: 1
   :widths: 18 46 18 18

   * - Test
     - Stimulus and checks
     - Covers
     - Status
   * - ``format``
     - as in the default bench
     - monitor self-check
     - passes
   * - ``bringup``
     - both maps x8 on lanes 0 to 7, the spare outside the map
     - bring-up, skew bound
     - passes
   * - ``traffic``
     - as in the default bench
     - invariants 1 and 2
     - passes
   * - ``bit_errors``
     - as in the default bench
     - replay, invariant 3
     - passes
   * - ``nak_wrap``
     - as in the default bench, 8 rows per flit
     - corner case NAK at sequence wrap
     - passes
   * - ``spare_bringup``
     - lane 5 dead (valid low) one way, lane 2 stuck the other way; the one spare must replace each
     - repair at bring-up
     - passes
   * - ``stuck_zero``
     - lane 3 stuck at zero
     - repair at bring-up
     - passes
   * - ``reset_a``, ``reset_b``
     - as in the default bench, with 64-entry buffers full at the far end
     - reset requirement, design review 7 and 8
     - passes
   * - ``reset_both``
     - as in the default bench
     - reset requirement
     - passes
   * - ``slip``
     - lanes 2 and 5
     - slip detection, design review 1
     - passes
   * - ``lane_cut``
     - lane 7 cut; the spare must take its place
     - repair target, design review 5
     - passes
   * - ``repair_min_timer``
     - as in the default bench, with lane 7 cut and the spare taking it
     - design review 5
     - passes at seeds 1, 2 and 3, repairs of 3,179 to 3,187 cycles
   * - ``degrade_marker_error``
     - no width below x8 exists, so lane 3 alone is cut and the spare takes it; the first marker row of
       the new map takes the bit error, on lane 6
     - corner case marker error during a map change, design review 3
     - passes at seeds 1, 2 and 3, repairs of 3,219 cycles
   * - ``poison_far_retrain``, ``poison_lane_cut``, ``poison_near_retrain``, ``poison_both_retrain``
     - as in the default bench
     - poison, design reviews 22 and 36
     - pass at seed 1, and ``poison_far_retrain`` and ``poison_lane_cut`` at seed 2 as well: B counts 1 in each. Before
       design review 28 the first two counted 2, the second for the flit B cut when it left ACTIVE
   * - ``poison_far_retrain_checked``
     - as in the default bench, at x8
     - poison, one CRC error in every case, design review 29
     - passes at seed 1: B counts 1 in all 23 rounds, 5 of them with the NAK unsent and a repeat; before design
       reviews 28 and 29 B counted 2 or 3 in 21 rounds
   * - ``repair_after_commit``, ``repair_remote_burst``, ``repair_commit_queued``, ``counters_saturate``
     - as in the default bench, LANE_ERR on lane 8
     - repair target, counters
     - pass at seed 1, repairs of 3,347, 3,941 and 4,379 cycles (``repair_remote_burst`` took 3,949
       before a REMOTE access was handed over in the cycle APB takes it)
   * - ``review_spare_stuck_marker``
     - as in the default bench on lane 8, the only spare; after the cut B's receive direction must reach
       LINK_DOWN with cause 2 with no map holding lane 8, and once the cut lane is mended, CMD
       ``clear_failed`` with ``retrain`` at B must bring A to B back without it
     - stuck spare, design review 53
     - fails at seed 1 (design review 53): LANE_ERR of lane 8 reads 0 and the map of epoch 2 holds lane 8;
       B marks it failed, retrains and reaches LINK_DOWN with cause 2 13,696 cycles after the cut, and the
       command brings A to B back at x8; every message arrives
   * - ``review_repair_remote_cross``
     - as in the default bench
     - repair target, design review 54
     - fails at seed 1 in the same way, worst 6,165 cycles with the read at 2,827 (4,379 without a read)
   * - ``marginal_lane``
     - lane 3 at 1e-3 in ACTIVE only, otherwise as in the default bench
     - design review 16
     - passes
   * - ``payload_x8``
     - as ``payload_x32`` without AXI4 traffic, at x8
     - payload, no target
     - passes
   * - ``payload_axi_x8``
     - as ``payload_x32``, AXI4 included, at x8
     - payload, no target
     - passes at seeds 1, 2 and 3
   * - ``latency_x8``
     - single stream beats through a zero-delay, zero-skew channel at x8; every beat must meet the target, at seeds 1 to 8
     - latency target, design review 9 and 27
     - passes at seeds 1 to 8
   * - ``credit_start``
     - as in the default bench, with 64-entry buffers
     - credits at session start, latency target
     - passes
   * - ``reg_map``
     - as in the default bench, with the small reset values (CTRL 0x0000_0007, CREDIT 0x0000_0040) and 9
       physical lanes
     - register map, access types
     - passes
   * - ``irq``
     - as in the default bench
     - interrupts
     - passes
   * - ``counters``
     - as in the default bench; the stuck spare is lane 8 and the map lane with hit markers is lane 3
     - counters, lane failure
     - passes
   * - ``drain_far_buffer``
     - as in the default bench, with 64 beats in the 64-entry buffer
     - design review 13
     - passes
   * - ``enable_idle_link``, ``remote_access``, ``apb_after_reset``
     - as in the default bench
     - reconfiguration, remote window, reset
     - passes
   * - ``commit_both_ends``
     - as in the default bench
     - both ends commit at once
     - passes at seed 1
   * - ``lane_disable_both``
     - both ends disable lane 5, and the one spare replaces it in both maps
     - software lane disable at both ends
     - passes
   * - ``axi_model``
     - as in the default bench
     - AXI4 scoreboard self-check
     - passes
   * - ``axi_random``, ``axi_outstanding``, ``axi_b_under_r_stall``, ``axi_far_reset``, ``axi_reset_local``
     - as in the default bench, with a 64-entry VC 2 buffer
     - AXI4 bridge
     - passes
   * - ``axi_linkdown_retrain``
     - as in the default bench, with lanes 7 and 8 cut each way
     - design review 11
     - passes at seeds 1, 2 and 3; the last response from before LINK_DOWN goes by 23,610 to 27,108
       cycles after link up
   * - ``axi_stack_toggle``
     - as in the default bench
     - stack disable with drain, design review 19
     - passes at seeds 1, 2 and 3
   * - ``reset_first_cycle_all``, ``reset_during_replay``, ``reset_during_drain``
     - as in the default bench
     - reset requirement
     - passes
   * - ``soak_mixed``
     - as in the default bench; the width event writes x32, which must change no map
     - invariants 1 to 3 across every kind of reconfiguration
     - passes
   * - ``reconfig_stall_axi``
     - as in the default bench
     - stack reconfiguration target under AXI4 load
     - passes
   * - ``repair_both_same_cycle``
     - as in the default bench; the one spare takes lane 5 in both maps
     - corner case both ends requesting repair in the same cycle
     - passes at seed 1
   * - ``drain_coh_credits``
     - as in the default bench, with 60 messages per VC in 64-entry buffers
     - corner case stack disabled while the far end holds its credits
     - passes
   * - ``storm_reconfig``, ``storm_reset``, ``storm_align_retrain``, ``storm_align_rx_retrain``
     - as in the default bench; at most one lane of a direction is cut or disabled at once, because the
       one spare is all the build has, and every width written caps at x8
     - invariants 1 to 3 under overlapping reconfigurations
     - with repairs timed as in Storms, at seeds 1 to 8 (1 and 2 in ``make test``): ``storm_reconfig`` passes
       at seeds 1, 2 and 4 to 8 and ``storm_reset`` at seeds 1, 3, 5 and 8, and the worst repair of those
       runs is 4,120 cycles (``storm_reset`` seed 8); the failing runs miss the repair target on the cases
       of Storms, among them ``storm_reset`` seed 2 of the suite (in the known-issues file)
   * - ``down_sideband_reset``, ``down_sideband_train``, ``down_sideband_retrain``, ``down_reset_in_retrain``,
       ``down_reset_in_align``, ``lane_disable_in_align``
     - as in the default bench; the lane disabled in ALIGN is replaced by the one spare
     - LINK_DOWN on a failed sideband, link reset in a retrain
     - pass at seeds 1 and 2
   * - ``down_sideband_active``
     - as in the default bench
     - LINK_DOWN cause 3 from ACTIVE
     - passes at seed 1, the remote read on the failed sideband takes 3 cycles as a local read
   * - ``retrain_command_x8``, ``retrain_lane_x8``, ``retrain_command_ber``
     - as in the default bench at x8, the width of this build; the spare takes lane 5
     - retrain started at the transmitting end, design review 24
     - pass at seed 1, RETRAINS 2 at each end
   * - ``errlog_wrap``
     - as in the default bench
     - error log
     - passes at seeds 1 to 4
   * - ``drain_timeout``
     - as in the default bench, with 64 beats in the 64-entry buffer
     - drain timeout
     - passes at seeds 1 to 4, ``irq`` 10,002 cycles after the COMMIT write at each seed
   * - ``reconfig_stall``
     - as in the default bench
     - stack reconfiguration target
     - passes at seeds 1 to 4 (see Measurements)
   * - ``remote_sideband_errors``, ``remote_far_reset``, ``reset_remote_pending``
     - as in the default bench
     - remote access with sideband retransmission, remote timeout, reset with a remote access outstanding
     - pass at seeds 1 to 4; PSLVERR 6,403 cycles after the setup phase with B in reset, and 1,551 and
       2,251 cycles after it across a reset of B
   * - ``remap_before_ready``
     - lanes from B to A delayed by 1,500 cycles; three times, B disables lane 3 and, as soon as its
       receiver is ACTIVE on the new map, enables lane 3 again and disables lane 5. Both lanes are in both
       of B's maps, so each change retrains both directions. A and B must end ACTIVE on the receive epoch
       raised by 2, both maps on lanes 0 to 4 and 6 to 8, and nothing may be lost, duplicated or reordered
     - a second map change before the first completes
     - passes at seeds 1 to 12; in every round A's transmitter was still in ALIGN on the first map when
       B's second change began

The small bench also runs ``cut_during_replay``, ``poison``,
``stack_toggle``, ``sideband_errors``, ``reset_repeat`` and
``commit_back_to_back`` as in the default bench, with lane 4 cut in
``cut_during_replay``. All six pass at seed 1.

The fourteen ``plan_*`` tests run in both benches, with lane 3 for the
threshold, lanes 6 and 3 failed together, lane 5 for the skew bound and lane 8
as the spare. At x8 the two failed lanes leave 7 usable lanes, so that test
expects LINK_DOWN with cause 2 where the default bench expects x16. ``poison_retrain``
also passed once at seed 1 in the small bench, and is left out of it to keep
the suite short.

``axi_linkdown_retrain`` looked for new requests from 15,000 to 20,000 cycles
after link up and failed in the small bench at seed 1. The subordinate held AW
and AR through that window, as the interface specification requires after a
software retrain out of LINK_DOWN, because 43 of the 124 transactions from
before LINK_DOWN still waited for their response. The
last of them went by 27,108 cycles after link up, and 3,171 WSTRB 0 closing
beats had gone out on VC 1 by then. The window now starts at the later of
15,000 cycles and that response. In the default bench the last such response
goes by 7,928 to 10,284 cycles after link up at seeds 1 to 3, so its window
is unchanged there.

The register, drain, remote and ``remap_before_ready`` rows above each took
14 to 51 seconds of run time per seed, with other builds loading the machine,
and ``make test ONLY=link_small`` passed all 117 entries of the small bench
with them in the list. ``reconfig_stall`` gave the same figures at every seed,
because its saturated sources and open sinks leave nothing to the seed. The
timeouts that ``drain_timeout`` and the remote tests measure do not depend on
the traffic, and they too came out the same at every seed.
``remap_before_ready`` changes the maps through LANE_DISABLE, because this
build has the x8 width only. ``reset_during_width_change`` has no counterpart
here, since its stimulus lowers ``max_width`` below the width in use.

The five ``review_*`` tests run in both benches as in the default bench. They
pass in the small bench at seed 1 with the same sideband timing, and the two
directions are ACTIVE again 4,872 cycles after the command with a RETRAIN frame
lost and 2,604 cycles after it with none.

The three ``hazard_*`` tests also run in the small bench as in the default
bench, and they pass there at seed 1.

Specification checks
~~~~~~~~~~~~~~~~~~~~

These tests check outcomes that the interface specification states exactly
and that no other test compares: register fields read after traffic, byte
strobes on command bits, the sideband frames at the pins, the quiesce
handshake with the acknowledgment held back, the AXI4 request turns and W
beats ahead of AW at both bridges, the way out of LINK_DOWN, a CRC streak,
the remote timeout, the outputs in reset and the AXI4 quiesce. They are in
``agd_link_spec_tests.cpp`` and run in both benches, and every expected
value comes from the specification or from the bench's own record of the
pins and ports.

.. list-table::
   :header-rows: 1
   :widths: 18 46 18 18

   * - Test
     - Stimulus and checks
     - Covers
     - Status
   * - ``spec_credit_registers``
     - traffic both ways, the stream saturated until every freed count has wrapped past 4,096, then a
       quiet link; CREDIT[v] at each end must read the buffer depth plus the messages its port delivered
       on VC ``v``, modulo 4,096, as ``advertised``, and the far end's freed count as ``limit``, for all
       eight VCs, after bring-up, after the wrap, after the stream stack is disabled and enabled again, and
       after a reset of B on a quiet link, where both counts restart at the depth
     - Credits, CREDIT register
     - passes in both benches
   * - ``spec_pstrb_commands``
     - at each end, SHADOW_CTRL written with PSTRB 0, then CMD with ``retrain``, ``poison`` and
       ``clear_failed`` and COMMIT with ``commit``, each with PSTRB 0 and 0xE; for 6,000 cycles no retrain
       (RETRAINS 0, no map step at the pins), no poisoned flit, no commit (CFG_STATUS 0, no switch, no
       ``quiesce_req``); then CMD ``retrain`` with PSTRB 0x1, and its IRQ_STATUS bit survives W1C writes
       with PSTRB 0 and 0xE and clears with 0x1
     - Transfers, byte strobes on command and W1C bits
     - passes in both benches
   * - ``spec_lost_flits``
     - B reset with A saturated, then again with A quiet and five lone stream beats sent by A while B is in
       reset and just after; A's LOST_FLITS must equal the new seqs at A's pins past the newest ACK in B's
       last trailers, B's must read 0, ``lost_flits`` set at A only, and A must log exactly one code 5 entry
       with that number as ``detail``
     - Link reset, LOST_FLITS, error log code 5
     - passes in both benches: 128 and 5 (52 and 5 at x8)
   * - ``spec_quiesce_hold``
     - stream disable from A with A's ``quiesce_ack`` of the stream held low for 4,000 cycles, then
       coherence disable from A with B's acknowledgment held; A must raise ``quiesce_req``, and B only in
       the second round, because A's CFG propose waits for A's acknowledgment; no end
       whose drain waits on the held acknowledgment may switch (B may switch in the first round) and A must
       stay pending with all stacks applied; every port of the stack takes at most one message from the
       cycle it raises ``quiesce_req``; once the acknowledgment comes both ends switch, ``quiesce_req`` stays
       high while the stack is disabled and falls when it is enabled again, and the waiting message is then
       taken
     - Stack enable and disable, quiesce handshake
     - passes in both benches
   * - ``spec_sideband_frames``
     - both ``sb_tx`` pins decoded from reset: every bit held 8 clocks, start bit, CRC-8, stop bit, starts
       600 clocks apart, no reserved type or payload bit (HELLO bit 1 is ``out_of_step``), ACK tag field 0;
       the first frame after each reset is HELLO with ``just_reset``, the die ID and version 1, starting in
       cycle 602 (cycle 1 follows the second clock edge with ``rst_n`` high), with ``out_of_step`` set
       exactly when the sender's ``sb_rx`` has not yet been high for 592 cycles from cycle 1; an end that
       takes a HELLO with ``out_of_step`` starts its next frame after at least 601 cycles of its ``sb_tx``
       high, exactly 601 when its ACK was owed before that run ended, and the test fails if no such HELLO
       comes; PARAM fields of the build; every message acknowledged once before its sender's next message
       unless the far end was reset and drops it, in which case no ACK may come, and every ACK answers the
       message just received; tags step by 1; the last MAP of each end equals the map at the far transmitter's pins; CMD ``retrain`` at
       A gives RETRAIN with cause 4, A's transmit epoch and both far directions; a commit gives CFG propose
       and accept of epoch 1; remote accesses carry the address, data and one access number more each time,
       and the response carries the same number, the data and the error flag; frames that both ends
       start in the same cycle are acknowledged at the next frame boundary, 600 clocks later, unless the
       frame is a HELLO with ``out_of_step``; the same checks across a reset of B on a quiet link
     - Sideband, bring-up, remote register access
     - passes in both benches at seed 1; every first frame starts 603 cycles after ``rst_n`` rises; after
       B's later reset A's RETRAIN is on B's wire, B's receiver comes in step 1,257 cycles after the
       release, B's HELLO carries ``out_of_step`` and A's ACK follows exactly 601 cycles of its ``sb_tx``
       high; on the RTL with the earlier rule it fails in both benches, because B's HELLO after that reset
       starts 1,260 cycles after ``rst_n`` rises, without ``out_of_step``
   * - ``spec_axi_request_turns``
     - A's subordinate offered AW and AR every cycle, at most 48 of each outstanding, 10-cycle channel;
       AW and AR never taken in one cycle, and neither kind taken twice while the other waits
     - AXI4 subordinate, AW and AR on VC 0
     - passes in both benches, 1,916 takes with the other kind waiting (584 at x8)
   * - ``spec_axi_w_ahead``
     - bursts of 8, 5, 4, 2, 1 and 16 beats with their AW held back; exactly the first 4 W beats (all of
       a shorter burst) are taken before the AW, then the burst completes
     - AXI4 subordinate, W before AW
     - passes in both benches
   * - ``spec_down_cause_two``
     - A's lanes to B cut to 7, so B's receive direction reaches LINK_DOWN: ``down_cause`` 2, ``link_down``,
       one code 3 entry with cause 2, B's coherence and stream ports closed; lanes restored and CMD
       ``clear_failed`` and ``retrain`` at B; the next STATUS read shows TRAIN and ``down_cause`` 0; once up,
       RETRAINS 1, one code 4 entry with cause 4, the map of A to B up by one epoch on the lowest lanes, no
       RETRAIN frame from either end and no map change from B to A; every message arrives
     - Leaving LINK_DOWN
     - passes in both benches (RETRAINS 1, no map step from B to A)
   * - ``spec_spare_disable``
     - A disables the last spare, outside both maps; its lane enable must fall within 4 cycles of PREADY,
       no direction retrains for 5,000 cycles, B's LANE_ERR of the lane reads exactly 1 (the valid-drop)
       and the lane is not marked failed; enabling it again changes no map
     - Map change, repair and retrain; Deskew and alignment
     - passes in both benches, the enable falls 2 cycles after PREADY
   * - ``spec_loopback_pin``
     - CTRL.loopback set and cleared at each end; ``phy_loopback`` changes once, in the PREADY cycle or
       the one after, and the far end's pin never moves
     - CTRL, ``phy_loopback``
     - passes in both benches, one cycle after PREADY
   * - ``spec_crc_streak``
     - one bit of logical lane 0 flipped in every row of eight flits of A back to back; B must count 8
       CRC errors and one NAK episode, set ``marker_req`` in one trailer, and retrain; RETRAINS 1 and one
       code 4 entry with cause 0 at each end; only the map of A to B steps, by 1
     - Receiver, Marker rows, Counters, Error log
     - passes in both benches
   * - ``spec_remote_timeout``
     - B held in reset while A reads B's ID through the REMOTE window, at SB_CFG ``timeout`` 1,600 and
       1,250; PSLVERR with PREADY exactly 3 cycles after the timeout of 4 x ``timeout`` clocks counted from
       the setup phase (taken one cycle after it, ended one cycle after the timeout, PREADY one cycle
       later), ``remote_timeout`` and one code 8 entry
     - Remote register access, timeout
     - passes in both benches, 6,403 and 5,003 cycles from the setup phase to PREADY; ``irq`` rises one
       cycle after PREADY
   * - ``spec_axi_manager_w``
     - writes from A only; four times, with the W channel of B's manager idle, B's fabric holds AWREADY
       low for 1,500 cycles; the manager must present the AW and every W beat of its burst, which the
       fabric takes, and no W beat of the next burst; throughout the test no WVALID of a burst comes
       before the AWVALID of that burst
     - AXI4 manager, W before AW
     - passes in both benches, 50 W beats taken ahead of their AW
   * - ``spec_commit_before_link_up``
     - A writes SHADOW_CTRL and COMMIT in its first accesses after a reset of both ends and polls
       STATUS; A's CFG propose must start after the last read with ``link_up`` low, and the commit then
       switches both ends
     - One reconfiguration in flight, commit while the link is not up
     - passes in both benches, the propose about 360 cycles after ``link_up`` rises
   * - ``spec_reset_outputs``
     - A with ``irq`` high, a stream disable pending on a held far sink and CTRL.loopback set, then reset
       for 50 cycles; from the first cycle of reset to the second cycle with ``rst_n`` high ``irq``,
       ``quiesce_req`` and ``phy_loopback`` are low and ``sb_tx`` is high; the link then comes up again
     - Ports, reset values, Link reset
     - passes in both benches
   * - ``spec_axi_quiesce``
     - AXI4 traffic both ways, no W ahead of AW; A disables the AXI4 stack with A's AXI ``quiesce_ack``
       held low for 4,000 cycles, then again with B's held; A raises ``quiesce_req``, and B only with B's
       acknowledgment held, because A's CFG propose waits for A's acknowledgment; no end whose
       drain waits on the held acknowledgment switches, each subordinate takes at most one AW and one AR
       from the cycle it raised ``quiesce_req``, and once the acknowledgment comes the disable switches
       with nothing outstanding at either end
     - AXI4 bridge, stack disable
     - passes in both benches
   * - ``hazard_fast_cap_zero``
     - FAST_CAP written 0 at both ends (reads back 0); A offers a snoop and a response every cycle with every
       other source off and every sink open for 4,000 cycles, then every source of both ends saturated for
       4,000 more; B (both ends in the second phase) must receive at least 62 snoops and 62 responses with no
       wait over 1,000 cycles for either, and no new flit may carry more than one snoop or response slot
     - Arbitration, a fast-path cap of 0
     - passes in both benches; fails in both on the RTL before design review 56: A's snoop and response
       ports take 6 and 7 messages (2 and 5 at x8) after the write, then stay low, and VCs 4 and 5 deliver
       nothing in either phase
   * - ``hazard_axi_disable_read``, ``hazard_axi_disable_write``
     - A writes DRAIN_CFG 20,000 and SHADOW_CTRL 6; lane 5 of A to B is cut, A's subordinate takes one INCR
       read (or write) of four 64-byte beats, and COMMIT follows 20, 50 and 80 cycles after the handshake,
       one round each after a reset of both ends; A's CFG propose must start after A to B resumes on the
       spare, the transaction must complete with B's memory data and OKAY (its B OKAY), both ends must end
       with ``pending`` clear and stack_enable 6, with no ``drain_timeout``, ``disabled_drop`` or code 2 or
       6 entry, and ``link_up`` high
     - Stack enable and disable, a request waiting for replay
     - pass in both benches; fail in both on the RTL before design review 57: A's CFG propose starts 3
       cycles after COMMIT, B switches at once, and the four R beats (or the B) are dropped at A with code 2 entries; A logs code
       6 and both ends stay pending with stack_enable 7 at A and 6 at B
   * - ``hazard_prbs_burst``
     - B's TRAIN_CFG written right after reset with ``lane_threshold`` 4 and ``prbs_clocks`` 512; in the first
       PRBS test one bit of every 25th word of lane 5 (lane 2 at x8) is flipped 13 times, reaching B from 120
       cycles after the later of B's TRAIN entry and the arrival of A's PRBS, and lane 9 (lane 6) is hit once
       in the middle of that burst; B's LANE_ERR must read at least 13 and 1 to 4; the first map of A to B
       must leave out the first lane and keep the second, at the pins and in TX_MAP and RX_MAP; at link up B
       must show no LANE_FAILED bit, no ``lane_failed`` and no code 7 entry; after a clean CMD ``retrain`` at
       B the map is the lowest lanes again, still with no failed mark
     - Bring-up step 2, failed marks counted from ACTIVE
     - passes in both benches; fails in both on the RTL before design review 59: B counts 26 and 2 errors,
       marks lane 5 (lane 2)
       failed with ``lane_failed`` and a code 7 entry at link up, and the lane stays out after the retrain
   * - ``hazard_second_down``
     - A to B cut to 7 lanes, so B's receive direction enters LINK_DOWN with cause 2; IRQ_STATUS cleared at B,
       SB_CFG ``retry_max`` 0 and ``timeout`` 1,300 at both ends, the A to B sideband wire cut and a REMOTE
       read started at B; the read must end with PSLVERR, B must read both directions in LINK_DOWN with
       ``down_cause`` 2, ``link_down`` set again and one new code 3 entry with ``detail`` 3
     - Interrupts, Error log, a second direction entering LINK_DOWN
     - passes in both benches; fails in both on the RTL before design review 60: B's transmit direction
       enters LINK_DOWN, but IRQ_STATUS reads 0 and no entry is written
   * - ``hazard_reset_quiet_wire``
     - traffic on every stack; lane 17 of A's transmit map (lane 5 in the small bench) is cut, and B is
       reset for 3 cycles 38 cycles after A's first frame since the cut has left B's ``sb_rx``, so the wire
       is idle; A's next frame (its RETRAIN, once B's lanes go dark at A) must start in B's first slot.
       B's first frame must be HELLO with ``just_reset``, its start bit in cycle 602 counted from the first
       cycle after B leaves reset (two cycles after ``rst_n`` rises), and ``out_of_step`` set exactly when
       B's synchronized ``sb_rx`` (the pin two cycles late, counted from cycle 1) was not high for 592
       consecutive cycles before that start bit; A's first frame that starts after the HELLO arrives must
       follow at least 601 cycles of ``sb_tx`` high; B sends one HELLO; the first sequenced flit of A on a
       map without the cut lane must reach B's pins at most 7,844 cycles after B's ``rst_n`` rises (the
       measured figure given for a repair met by a reset of one end), and no flit of the new session may
       use the cut lane; the scoreboard checks delivery
     - Sideband, Framing and timing, a far frame in the first slot after a reset during a repair
     - passes in both benches: B's HELLO has ``out_of_step`` set, A's ACK follows 601 idle cycles, and the
       repair takes 6,994 cycles (6,989 in the small bench); fails in both on the RTL of ``5231532``, where
       B's HELLO starts in cycle 1,296 without ``out_of_step`` and the repair takes 7,890 (7,885) cycles
   * - ``hazard_reset_repair``
     - the input of ``hazard_reset_quiet_wire`` drawn again in each of 16 rounds, each from its own
       bring-up: any lane of either end's transmit map, either end reset for 2 to 21 cycles, 0 to 3,500
       cycles after the cut. A first run of the round's seed records the far frames, and the reset is
       placed in a cycle drawn from those whose reset and release cycles find no far frame on the reset
       end's ``sb_rx``. The second run must show the same frames up to the reset and an idle far wire
       there. Each round has the checks of ``hazard_reset_quiet_wire`` and prints a line with its repair
       figure, and the worst is printed as ``reset_repair_worst``; ``+round=N`` runs round N alone
     - a repair met by a reset of one end, far wire idle at the reset
     - passes at seeds 1 to 32 in both benches, 512 rounds each. A reset of the transmitting end of the
       cut direction takes 6,212 cycles (6,205 in the small bench), and up to 6,329 (6,304) with a far
       frame in its first slot. A reset of the receiving end takes up to 6,995 (6,990). At seed 1 it
       failed on the RTL of ``56a27ff`` with 7,895 (7,888)
   * - ``hazard_reset_repair_any``
     - as ``hazard_reset_repair``, with the reset in the drawn cycle whatever the far wire carries, so
       that about a third of the rounds reset inside a far frame; the worst is printed as
       ``reset_repair_any_worst``
     - a repair met by a reset of one end, at any point of the far wire
     - passes at seeds 1 to 32 in both benches, 512 rounds each. The worst is 7,479 cycles (7,474 in
       the small bench), a reset of the receiving end inside a far frame. A reset of the transmitting end
       takes at most 6,332 (6,304)
   * - ``hazard_reset_far_resend``
     - traffic on every stack; lane 17 of A's transmit map (lane 5 in the small bench) is cut, B sends its
       RETRAIN for the repair, and A is reset for 4 cycles inside its ACK of that RETRAIN, before the stop
       bit, so B drops the ACK. A probe run of the same seed gives the RETRAIN and the cycle in which B's
       retransmission falls due (the end of the idle bit after the frame plus the timeout of 1,600), and the
       reset is placed so that this cycle lies 390 cycles after s + 40, where s is the first cycle of A's
       HELLO at B's ``sb_rx``. The run must show the probe's frames up to the reset, the ACK cut, no frame
       of B between the RETRAIN and s + 40, and a HELLO due without ``out_of_step``. B must start no frame
       from s + 40 to s + 592, its next frame must be the ACK of the HELLO (``acked_hello`` set) in cycle
       s + 593, and it must never send the RETRAIN again; A sends one HELLO, with ``just_reset``, in cycle
       602 and with ``out_of_step`` clear; no flit of the new session may use the cut lane, and the first
       sequenced flit of A on a map without it must reach B's pins at most 7,844 cycles after A's ``rst_n``
       rises; the scoreboard checks delivery
     - Sideband, Reliability, a repair met by a reset of one end
     - passes in both benches: s is cycle 9,416 (9,397 in the small bench), B's RETRAIN falls due in
       s + 430, B's ACK of the HELLO starts in s + 593, and the repair takes 6,212 (6,205) cycles; fails in
       both on the RTL before own messages waited for an arriving HELLO (``c54ce00``): B starts the RETRAIN
       again in s + 433, the ACK of the HELLO follows that frame in s + 1,033, and the repair takes 8,236
       (8,229) cycles
   * - ``hazard_reset_first_slot``
     - traffic on every stack; lane 5 of B's transmit map is cut, and B is reset so that a frame of A
       has its start bit on B's ``sb_rx`` in B's first slot, in three rounds from their own bring-ups.
       In the first, A's MAP of the repair reaches B in B's cycle 105, with ``rst_n`` low for 12
       cycles placed by a probe run of the same seed. In the second, B is reset for 12 cycles once the
       repaired map is in use and both wires have been idle for a slot, and A's RETRAIN follows when
       B's lanes go dark at A. In the third, A reads B's ID through its REMOTE window and B is reset
       for 4 cycles inside A's ACK of the response, so that the RETRAIN waits for the slot boundary
       and reaches B in its cycle 586. Each round must show the planned frame with a falling edge on
       B's ``sb_rx`` in cycles 1 to 600, counted from the first cycle after B leaves reset. B must
       send one HELLO, with ``just_reset`` and ``out_of_step`` set, in cycle 602, and A's next frame
       must be the ACK of it after at least 601 cycles of ``sb_tx`` high. No flit of the new session
       may use the cut lane, the first sequenced flit of B on a map without it must reach A's pins at
       most 7,844 cycles after B's ``rst_n`` rises, and the scoreboard checks delivery. The worst
       round is printed as ``reset_first_slot_worst``
     - Sideband, Framing and timing, Bring-up, a far frame in the first slot after a reset of the
       transmitting end during a repair
     - passes in both benches: A's ACK of the HELLO starts 96, 91 and 577 cycles after the HELLO
       arrived, and the repair takes 6,307, 6,302 and 6,788 cycles (6,300, 6,295 and 6,781 in the
       small bench); fails in both on the RTL of ``56a27ff``, before a lock ended the long wait of a
       bring-up, with 7,891, 7,886 and 8,372 cycles (7,884, 7,879 and 8,365)
   * - ``hazard_reset_late_far_frame``
     - traffic on every stack; lane 17 of A's transmit map (lane 5 in the small bench) is cut, and in each of
       two rounds, each from its own bring-up, one end of that direction is reset for 3 cycles from 8 cycles
       after the far end's ACK of its last own message has reached its ``sb_rx``. B is reset inside A's ACK
       of B's RETRAIN for the repair. A sends no message of its own in a repair, so it starts a REMOTE read of
       B's ID register as its ACK of that RETRAIN goes out, and it is reset inside B's ACK of the read. A
       probe run of the same seed gives the ACK. The run must show the probe's frames up to the reset, no flit
       of A on a map without the cut lane before the reset, the own message as the reset end's last, the ACK
       on its ``sb_rx`` from before the reset to cycle 0, the far end's next frame reaching that ``sb_rx`` in
       cycle X of the first slot with X from 501 to 600, and a HELLO with ``out_of_step``. The checks of
       ``hazard_reset_quiet_wire`` follow, the repair within 7,844 cycles of the rise of ``rst_n`` among them.
       Each round prints X and its figure as ``reset_late_far_frame_rx`` or ``reset_late_far_frame_tx``
     - Sideband, Framing and timing, and Bring-up step 2, a far frame late in the first slot after a reset
       during a repair
     - passes in both benches: the far frame (A's RETRAIN once B's lanes go dark, B's register response)
       starts 600 cycles after the ACK and reaches the reset end in its cycle 588, the ACK of the HELLO
       follows 601 idle cycles, and the repair takes 7,473 cycles with B reset and 6,790 with A reset (7,468
       and 6,783 in the small bench); fails in both on the RTL before a lock ended the long wait of a bring-up
       (``56a27ff``), where the same positions give 7,774 and 8,374 cycles (7,769 and 8,367), the reset of A
       over 7,844

The ``hazard_*`` tests of this table are in ``agd_link_hazard_tests.cpp``,
the three sideband ones above in ``agd_link_sideband_tests.cpp``, the four
reset and repair ones before the last two in ``agd_link_reset_repair_tests.cpp``,
``hazard_reset_first_slot`` in ``agd_link_reset_slot_tests.cpp`` and
``hazard_reset_late_far_frame`` in ``agd_link_reset_late_tests.cpp``.

A far frame whose start bit reaches the reset end's ``sb_rx`` in its cycle X
of the first slot makes the HELLO carry ``out_of_step``. The far end then
holds its ACK of the HELLO until its ``sb_tx`` has been high for 601 cycles,
which adds X - 10 cycles to the repair. The far frame is the far MAP of the
repair, the far RETRAIN that follows when the far receiver loses the reset
end's lanes one channel delay (100 cycles) after the reset, or a far frame
that waits for the slot boundary behind the far ACK of the reset end's last
message. X is 586 in the third round of ``hazard_reset_first_slot`` and 588
in ``hazard_reset_late_far_frame``.

In the bring-up that follows, the cut lane never locks, and the long lock
wait ends 512 clocks after the first lock of the other lanes (Bring-up, step
2). A reset of the transmitting end of the cut direction then takes
6,212 cycles (6,205 in the small bench) from the rise of ``rst_n``, and 6,790
(6,783) with X at 588. A reset of the receiving end takes 6,995 (6,990),
because its MAP waits one slot behind its ACK of the far MAP, and up to 7,479
(7,474) with a far frame late in its first slot. The runs at seeds 1 to 32
were made through the test runner of ``make test`` on the RTL of
``d423382``, which ends the wait as ``f7fb9c6`` does whenever the first lock
comes before clock 1,600.

Marginal lane
~~~~~~~~~~~~~

A lane of the map sees errors in ACTIVE only in marker rows, so its error
counter grows with the marker words it loses. At 1e-5 a marker word is lost
about once in 3,000 marker rows, and with a marker run every 4,096 rows the
counter would pass 64 after some 4 x 10^8 cycles. The test therefore raises
the rate on the lane to 2e-3 (1e-3 at x8, where the lane carries a quarter of
every flit), and holds the lane free of errors whenever its direction is not
carrying flits. The lane passes every PRBS test for certain, which is the case
the finding describes: a lane at 1e-5 passes the 512-clock test about 85% of
the time. At these rates 12 to 23% of the flits fail their CRC, and marker
rows reach the pins every 80 to 100 cycles. The 65th hit marker word then
arrives between cycles 75,000 and 93,000 of the run at x32 and between
182,000 and 418,000 at x8, so the default threshold is reached without the
register file.

The bench counts, for each ACTIVE period, the lane's marker words that arrive
hit. A retrain that comes before the count passes 64 (a run of eight CRC
failures, for instance) must keep the lane in the map, and the count starts
again. Within 20,000 cycles of the 65th hit marker word the direction must
retrain, and the new map must be x32 (x8) on the lowest usable lanes without
the marginal lane. Two later retrains, each started by ten flits in a row
failing their CRC while the lane trains cleanly, must leave it out again. In
every run the retrain reached the pins 612 or 613 cycles (615 or 616 at x8)
after the 65th hit marker word arrived, which shows the design counting the
same words.

Soak
~~~~

``soak_mixed`` runs the events below one after another, in an order drawn
from the seed. Each event waits until both directions carry flits again and
then checks its own outcome. Bit errors at 1e-7 per lane run in the
background throughout. A third of the stack events start a CMD.retrain, and
another third a lane cut, right after their COMMIT write, so the drain and
the switch run through a retrain. Both outcomes are checked as in their own
rows once both ends have switched, because a reconfiguration carries on
through a retrain. Half of the remaining stack events and of the remote
events get a short burst of flipped words (1 to 8 rows) while they are in
progress. The delivery, credit, replay, map and AXI4 checks of the bench run
over the whole test, and the drain at the end must deliver every message.

.. list-table::
   :header-rows: 1

   * - Event
     - Stimulus
     - Checked
   * - burst
     - 1 to 4 lanes of one direction flipped for 3 to 12 rows (9 to 12 at x8)
     - CRC_ERRORS of the far end above 0, a replay at the pins
   * - cut
     - one map lane of one direction cut (valid low), fed garbage or stuck;
       healed 1,000 to 4,000 cycles after the repair, then
       CMD.clear_failed at the receiving end
     - repair within 5,000 cycles, the map on the lowest usable lanes at
       the same width, LANE_FAILED 0 after the clear
   * - width
     - CTRL.max_width written at both ends, stepping x16, x8 and x32 (x32
       on the x8 build, which must change no map)
     - both maps at the new width on the lowest lanes, CTRL.max_width read
       back
   * - stacks
     - SHADOW_CTRL with a new random value and COMMIT at a random end; the
       AXI4 fabric issues nothing while its stack drains or stays disabled;
       after a commit that turns every stack off, one that turns a stack on
       comes before any other event, because nothing else has a sequenced
       flit to act on
     - both ends switch, CTRL.stack_enable, CFG_STATUS and STATUS.cfg_epoch
       at the expected epoch, ``switch_seq`` equal to the seq of the far
       switch flit
   * - remote
     - remote ID read, remote WRR write with random weights and read back,
       remote write to STATUS and remote read of 0x03C
     - ID value, WRR at both ends, PSLVERR for the last two
   * - retrain
     - CMD.retrain at a random end
     - each map epoch up by exactly 1, maps on the lowest lanes,
       IRQ_STATUS.retrain, and RETRAINS equal to the epoch steps of both
       directions since the command
   * - poison
     - CMD.poison at a random end, with the background errors of that
       direction off meanwhile
     - exactly one CRC error at the far end, one bad CRC at the pins and
       its replay

After every event STATUS, TX_MAP and RX_MAP of both ends must match the maps
the monitors decode. At the end of the run OVERRUNS, ACK_OUT_OF_WINDOW and
LOST_FLITS must read 0 at both ends, and IRQ_STATUS must show no
``link_down``, ``overrun``, ``disabled_drop``, ``lost_flits``,
``drain_timeout`` or ``remote_timeout``.

Storms
~~~~~~

``storm_reconfig`` and ``storm_reset`` run the traffic of ``soak_mixed`` while events arrive in
rounds rather than one at a time. A round has one to three events. Every kind of event opens one
round, in an order drawn from the seed, before kinds are drawn at random, and the run goes on past
its 150,000 cycles until every kind has opened a round. Each event after the first comes in the
same cycle as the one before it, 1 to 400 cycles later, or inside the repair, stack drain or replay
that an earlier event of the round started (a burst of one to three flipped rows on one lane
provokes the replay). Register writes of one cycle at the two ends go out in the same cycle.
Background bit errors at 1e-7 per lane run throughout, except around checkpoints.

.. list-table::
   :header-rows: 1

   * - Event
     - Stimulus
     - Checked
   * - cut
     - one map lane of one direction cut (valid low), fed garbage or stuck; at most 4 lanes of a
       direction are cut or disabled at once (1 at x8 with one spare)
     - repair time against 5,000 cycles
   * - tx_disable
     - LANE_DISABLE at one end of a lane of its transmit map, a repair started at the transmitting end
     - the lane leaves every map
   * - width
     - CTRL.max_width at one end or at both in one cycle, x32, x16 or x8
     - map width, CTRL.max_width read back
   * - retrain
     - CMD.retrain at one end or at both in one cycle
     - RETRAINS
   * - crc_streak
     - one map lane flipped on every row for more than ten flits
     - the direction retrains; alone in its round, both ends log a retrain with cause 0
   * - escalation
     - every copy of the next sequenced flit of one direction gets one map lane replaced by garbage on
       its way, so the far receiver never accepts it and the replay timer expires again and again
     - the direction retrains within 12,240 cycles (five expiries, each after a replay of up to 128
       flits at x8, plus 2,000); alone in its round, both ends log a retrain with cause 1
   * - stacks
     - SHADOW_CTRL and COMMIT with random nonzero enables at one end, or at both in the same cycle, in
       which case die 0 switches first and die 1's held commit follows; the AXI4 fabric issues nothing
       while its stack drains or stays disabled
     - both ends switch once per commit, in epoch order
   * - reset
     - one adapter reset for 20 to 60 cycles, in ``storm_reset`` only; no commit follows a reset in
       its round, because the far end drops or keeps it depending on when the HELLO arrives
     - the link comes up again
   * - ber
     - 1e-6 or 1e-5 per lane on one or both directions for 2,000 to 6,000 cycles
     -
   * - sideband
     - one bit flipped on a sideband wire, or the next RETRAIN, MAP, CFG propose, CFG accept or ACK
       frame dropped on its CRC
     -
   * - poison
     - CMD.poison at one end
     - a poisoned flit at the pins

After each round the bench waits until every effect of the round has ended, the link has carried
flits both ways for 3,000 cycles without bit errors, and CFG_STATUS.pending is clear at both ends.
It then checks:

- STATUS, TX_MAP and RX_MAP of both ends against the maps the monitors decode;
- that each map leaves out every cut or disabled lane, lies on the lowest usable lanes and is as wide
  as these lanes and the receiver's max_width allow. A lane mended or enabled again may stay out until
  its direction has retrained since;
- CTRL.stack_enable, CTRL.max_width and CFG_STATUS at both ends, one switch per commit since the last
  link reset, and ``switch_seq`` against the far switch flit;
- the counters read since the last checkpoint against the pins and the PHY model: CRC_ERRORS at most
  the flits at the pins that the channel hit (error rate, flips, lane faults) plus the poisoned copies
  and repeats, and at least one per poisoned copy whose direction did not retrain; NAKS at least the
  NAK episodes at the pins; DUPLICATES at most the flits resent; RETRAINS equal to the map epoch steps
  of both directions, with IRQ_STATUS.retrain set exactly when they moved; OVERRUNS and
  ACK_OUT_OF_WINDOW 0; LOST_FLITS 0, or at most 128 in a round with a reset; LANE_ERR of a lane the
  PHY model left alone at most twice its words hit, when its direction stayed ACTIVE;
- IRQ_STATUS without ``link_down``, ``overrun``, ``disabled_drop``, ``drain_timeout`` or
  ``remote_timeout``, and without ``lost_flits`` unless there was a reset.

A reset clears the counters of its end, so in a round with a reset the counter checks are limited to
CRC_ERRORS, DUPLICATES, OVERRUNS, ACK_OUT_OF_WINDOW and LOST_FLITS. Cut lanes are then mended and disabled lanes enabled
again, each with even chance, and CMD.clear_failed is written at both ends, after which LANE_FAILED
must read 0. At the end every lane is mended, every stack enabled and every message drained. The
delivery, credit, replay, map-agreement, stack and AXI4 checks of the bench run over the whole test,
and so does the watchdog of ``soak_mixed``.

Every lane cut starts a repair, which is timed from the cut to the arrival at the far pins of the
first sequenced flit striped without the lane and held to the 5,000-cycle target. Another event of
the round that meets a running repair is sorted by what the specification says it does to the
repaired direction:

- A reset of either end, a cut of a second lane of the direction, a LANE_DISABLE of a lane in the
  direction's map at the pins, a new effective max_width at the receiving end and CMD.retrain at an
  end whose side of the direction can be in ALIGN start the training of the direction again. The
  repair is then timed from that event.
- Every other event only delays the repair, which stays timed from the cut. These are a flipped or
  dropped sideband frame, a commit, a poison, a burst of bit errors, a CRC streak, an escalation,
  CMD.retrain while the direction trains or before its transmitter reaches ALIGN, and every event on
  the other direction.

The bench takes a transmitter to be in ALIGN once the markers of a new map appear at its pins, and
a receiver from 528 cycles (the shortest PRBS test) after the far end acknowledged its RETRAIN. A
width change or a lane disable restarts the clock even while the direction already trains, because
the specification does not say whether the training in progress takes it in, so those repairs are
timed generously. Each repair is printed with the events that met it, and a repair that another
event met or that missed the target is also printed with a trace of the pins and both sideband
wires. A miss fails the test through ``storm_repair_worst`` at the end of the run, so the storm goes
on. ``storm_repair_restarted_from_cut`` prints the longest restarted repair from its first cut and
has no target.

The old rule left out of the target every repair that another retrain trigger, a reset or a
sideband event met. We ran both storm tests at seeds 1 to 8 in the default bench with the new
measure, with the binary of the ``link`` bench and the arguments that ``make test`` gives it. The
runs had 63 repairs, and 28 of them met another event. The 20 that the old rule left out are below
(A is end 0, B end 1). The other 8 met a commit, a poison, or a width change, lane disable or
CMD.retrain written in the cycle of the cut, and they were held to the target before as they are
now.

.. list-table::
   :header-rows: 1

   * - Test, seed, round
     - Cut (lane, transmitting end, cycle)
     - Events that met it
     - Cycles from the cut
     - Cycles from the restart
     - Class
   * - ``storm_reconfig`` 1, 10
     - 31, B, 83,418
     - poison, then CMD.retrain at B 151 cycles after the cut, before B's transmitter reached ALIGN
     - 3,360
     -
     - delay only
   * - ``storm_reconfig`` 4, 15
     - 2, B, 132,029
     - CMD.retrain at A about 160 cycles before the cut, max_width x8 at B (A to B) 797 cycles after it
     - 4,829
     -
     - other direction
   * - ``storm_reconfig`` 6, 7
     - 16, A, 64,518
     - max_width x8 at both ends 114 cycles later, LANE_DISABLE at B of a lane of the A to B map 1,966 cycles after the cut
     - 3,313
     - 1,347
     - restart
   * - ``storm_reconfig`` 6, 15
     - 5, B, 145,512
     - commit, then CMD.retrain at B 163 cycles after the cut, before B's transmitter reached ALIGN
     - 4,062
     -
     - delay only
   * - ``storm_reconfig`` 7, 13
     - 0, A, 105,045
     - LANE_DISABLE at B of a lane of B to A 3,154 cycles later
     - 3,254
     -
     - other direction
   * - ``storm_reconfig`` 7, 14
     - 14, B, 115,645
     - a bit of B's sideband flipped 316 cycles before the cut, on no frame, max_width x32 at B (A to B)
     - 3,197
     -
     - delay only
   * - ``storm_reconfig`` 8, 7
     - 27, A, 66,025
     - B's next MAP dropped, which was the MAP of the repair, sent again 2,202 cycles later
     - 5,404
     -
     - delay only, misses the target
   * - ``storm_reconfig`` 8, 11
     - 4, A, 102,802
     - LANE_DISABLE at A 177 cycles before the cut had started a retrain of A to B, B's MAP dropped and sent again 2,398 cycles later
     - 4,359
     -
     - delay only
   * - ``storm_reset`` 1, 1
     - 29, B, 10,383
     - A's next ACK to be dropped, none dropped before the traffic resumed
     - 3,219
     -
     - delay only
   * - ``storm_reset`` 1, 3
     - 27, B, 29,614
     - a reset of A 4,000 cycles before, with PARAM still running, max_width x8 at A and x16 at B
     - 3,271
     - 2,854
     - restart
   * - ``storm_reset`` 1, 16
     - 1, A, 146,199
     - CMD.retrain at A 890 cycles later, with A's transmitter in TRAIN
     - 3,855
     -
     - delay only
   * - ``storm_reset`` 2, 11
     - 3, B, 123,301
     - B's next MAP to be dropped, while the repair needed A's MAP
     - 3,217
     -
     - delay only
   * - ``storm_reset`` 3, 3
     - 5, A, 28,466
     - lane 1 of A to B cut 2,925 cycles later, as A's transmitter entered ALIGN
     - 6,665
     - 3,740
     - restart
   * - ``storm_reset`` 3, 14
     - 15, A, 133,929
     - a bit of A's sideband flipped 240 cycles before the cut, on no frame, poison
     - 3,237
     -
     - delay only
   * - ``storm_reset`` 4, 12
     - 17, A, 117,379
     - max_width x16 at B 105 cycles later
     - 4,157
     - 4,052
     - restart
   * - ``storm_reset`` 5, 13
     - 4, A, 107,970
     - escalation on B to A 148 cycles later
     - 3,239
     -
     - other direction
   * - ``storm_reset`` 5, 17
     - 0, B, 147,828
     - poison, and a reset of B 2,877 cycles later as A's MAP for the repair arrived
     - 10,721
     - 7,844
     - restart, misses the target
   * - ``storm_reset`` 6, 10
     - 32, B, 79,293
     - lane 21 of B to A cut 297 cycles later
     - 3,218
     - 2,921
     - restart
   * - ``storm_reset`` 8, 5
     - 29, B, 49,463
     - max_width x16 at A 4 cycles later, lane 16 of B to A cut 132 cycles after the first
     - 3,201
     - 3,069
     - restart
   * - ``storm_reset`` 8, 7
     - 20, A, 68,644
     - a commit at both ends just before the cut, whose CFG propose frames went out ahead of RETRAIN, A's next CFG accept to be dropped, none dropped before the traffic resumed
     - 4,086
     -
     - delay only

The worst repair by the new measure is 4,829 cycles (``storm_reconfig`` seed 4) in every run except
two that miss the target, ``storm_reset`` at seed 5 with 7,844 cycles and ``storm_reconfig`` at
seed 8 with 5,404. These runs predate the proposer's wait before CFG propose, which moves the
commits of the storms. With the wait, the worst repair at the suite seeds is 4,919 cycles
(``storm_reconfig`` seed 1), and the other seeds have not been run again. Of the
20 exemptions only the reset at seed 5 and the lost MAP at seed 8 covered a repair over the target.
The others were not needed, because those repairs meet 5,000 cycles from the cut or from their
restart.

Three kinds of event can keep a repair from the target by the specification's own figures, so the
target cannot be met there whatever the design does:

- A reset of one end while a lane is cut. After the reset the wire idles for 601 cycles, and the
  reset end's HELLO and PARAM each take a 592-cycle frame and a 592-cycle ACK with one message in
  flight, so PARAM completes no earlier than 2,969 cycles after the reset ends. In TRAIN the
  receiver of the cut direction then waits for a lock that a cut lane never reaches, until 512
  cycles after the first lock of the other lanes (at least 528 cycles), counts for 512 cycles and
  sends MAP (592), which is at least 4,601 cycles before ALIGN. The far end's own HELLO and PARAM
  after its link reset add to this in practice, and every such repair in the reset tests takes
  at least 6,205 cycles from the end of the reset. In ``storm_reset`` seed 5 round 17, on the RTL
  before the lock ended the long wait, B was reset in
  cycle 150,705, the last ACK of PARAM went out near cycle 154,854, A's MAP for B to A followed near
  158,118 and the traffic resumed in cycle 158,549. A lane cut during the bring-up that follows a
  reset is in the same position, and it is still timed from the cut.
- A lost RETRAIN, ACK of the RETRAIN or MAP. The sender repeats it after the sideband timeout, which
  adds at least 1,600 + 592 = 2,192 cycles. A repair of a cut lane takes at least 2,816 cycles of its
  own at zero channel delay (8 failed flits at x32, the three frames of 592 cycles, 512 cycles of
  waiting for lock and 512 of counting), and 3,116 with the bench's 100-cycle channel, so one such
  loss gives at least 5,008 cycles (5,308 in the bench). In ``storm_reconfig`` seed 8 round 7, B's
  MAP for the repair was dropped and sent again 2,202 cycles later, and the repair took 5,404
  cycles.
- A retrain of the other direction. A transmitter leaves ALIGN only on the receiver's ready, which
  travels in the markers and trailers of the other direction, and that direction carries PRBS while
  it trains. A cut of the other direction at the moment the repaired receiver aligns (about 2,950
  cycles after the first cut by the figures above) holds the ready until the other direction's MAP
  (its RETRAIN, ACK and MAP frames and 1,024 cycles of PRBS test, 2,800 cycles), so the repair
  resumes after about 5,950 cycles in the bench and 5,650 at zero channel delay. In
  ``storm_reconfig`` seed 4 round 15, a max_width write at B retrained A to B just as A aligned on
  the repaired map of B to A, the ready reached B about 1,700 cycles late and the repair took 4,829
  cycles.

Both storm tests of both benches at seeds 1 to 8 were run through the test runner of ``make
test`` on the RTL of ``d423382``, whose long lock wait moves the events after every reset. Each
repair over the target is one of the cases above:

.. list-table::
   :header-rows: 1

   * - Run
     - Repair
     - Event
   * - ``link`` ``storm_reset`` 1
     - 7,009 and 6,176
     - a reset of end 1 as lane 15 of end 0 was cut, with end 0's RETRAIN in end 1's first slot and
       an owed ACK ahead of end 1's MAP (round 5), and lane 12 of end 0 cut during a reset of end 0
       (round 12)
   * - ``link`` ``storm_reset`` 4
     - 6,555 and 6,226
     - a cut of the other direction (round 8), and a reset of end 0 during a repair, timed from the
       end of the reset (round 15)
   * - ``link`` ``storm_reset`` 5
     - 5,811
     - a cut of the other direction (round 7)
   * - ``link`` ``storm_reset`` 7
     - 7,256
     - a reset of the receiving end during a repair, with a far frame near cycle 320 of its first
       slot (round 18)
   * - ``link`` ``storm_reconfig`` 8
     - 5,404
     - a lost MAP (round 7)
   * - ``link_small`` ``storm_reset`` 1
     - 6,206
     - a reset of end 0 during a repair, with end 1's RETRAIN in its first slot (round 17)
   * - ``link_small`` ``storm_reset`` 2
     - 6,197 and 5,371
     - a lane cut 343 cycles after a reset (round 4), and a cut of the other direction (round 13)
   * - ``link_small`` ``storm_reset`` 4
     - 6,726
     - a lane cut during the bring-up after a reset (round 1)
   * - ``link_small`` ``storm_reset`` 6
     - 6,853
     - a lane cut during the bring-up after a reset, with CMD.retrain at end 0 (round 2)
   * - ``link_small`` ``storm_reconfig`` 3
     - 5,372
     - a cut of the other direction 10 cycles before its MAP (round 6)

The other 22 runs pass, and ``storm_align_retrain`` and ``storm_align_rx_retrain`` pass at seed 1
in both benches. The suite runs seeds 1 to 3 of the default bench and 1 and 2 of the small one, so
``link:storm_reset:1``, ``link_small:storm_reset:1`` and ``link_small:storm_reset:2`` are listed
known issues.

We do not check LANE_ERR of unharmed lanes in a window in which their direction retrained, and print
their sum instead. Over seeds 1 to 10 it was 69 to 2,565 per run in the default bench and at most 61
in the small one. In the runs we traced, a spare of the small build counted 3 errors for each marker
run or pair of retrain rows that reached its receiver in RETRAIN, because its checker took the spare
marker words for PRBS errors. The specification says that lanes outside the
map still count in RETRAIN because they carry the PRBS pattern throughout, which the spare marker
words of marker and retrain rows contradict. Remote register access, LINK_DOWN and slips are not
among the events. A run takes 40 to 60 seconds of CPU time in the default bench and 15 to 25 in the
small one.

Measurements
------------

Payload is message slots delivered at the far ports over the raw capacity of
the data lanes (8 slots a cycle at x32, 2 at x8). Latency is counted from the
cycle a stream beat is taken at A to the cycle B's sink takes it. In
``credit_start`` it is counted from the later of that cycle and the arrival at
A of B's first idle flit after link up, because A holds no stream credit
before a count from B arrives. Repair time
is counted from the cut to the arrival at the far pins of the first sequenced
flit striped without the cut lane.

The stall of a stack reconfiguration is measured per receiving end and per
saturated stack other than the one reconfigured (the coherence and stream
stacks in ``reconfig_stall``, and the AXI4 stack as well in
``reconfig_stall_axi``). For each we take the
longest run of cycles in which none of the stack's VCs delivers a message at
that end's ports, from the COMMIT write to 1,000 cycles after both ends have
switched. The stall is the largest of these runs less the longest run of the
same end and stack over 6,000 cycles of the same test without a
reconfiguration. Sinks are always ready, so a gap comes from the link alone.

Each figure below is a ``MEASURE`` line of the test named, printed by ``make
test`` at seed 1 unless the row names seeds. The rows of the default bench were run again at commit ``d52988b``, each test at seed
1 on the binary that ``make test ONLY=link COVERAGE=0`` builds, and gave the
figures shown. The rows of the small bench and the storm rows were not run
again.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Test
   * - payload, no errors, A to B and B to A, AXI4 included
     - at least 93%
     - 93.706% and 93.705%
     - ``payload_x32``
   * - payload at 1e-7 per lane, A to B and B to A, AXI4 included
     - at least 88%
     - 91.82% and 91.53%
     - ``payload_ber``
   * - AXI4 reads and writes outstanding at once, with every tag taken
     - 64 and 64
     - 64 and 64
     - ``axi_outstanding``
   * - stream latency at x32, x16 and x8, worst of about 200 beats
     - at most 40 cycles
     - 22, 25 and 38
     - ``latency_*``
   * - first stream beat after bring-up, after a reset of A and after a reset of B
     - at most 40 cycles
     - 20, 19 and 20
     - ``credit_start``
   * - repair of a cut lane
     - at most 5,000 cycles
     - 3,199
     - ``lane_cut``
   * - repair of a cut lane in each direction at once
     - at most 5,000 cycles
     - 3,235 and 3,235
     - ``lane_cut_both``
   * - three lanes cut, degrade to x16 with a marker bit error
     - at most 5,000 cycles
     - 3,233
     - ``degrade_marker_error``
   * - repair of a cut lane right after a COMMIT
     - at most 5,000 cycles
     - 3,335
     - ``repair_after_commit``
   * - repair of a cut lane with remote reads in flight both ways
     - at most 5,000 cycles
     - 3,935
     - ``repair_remote_burst``
   * - repair of a cut lane as the receiving end's COMMIT is queued
     - at most 5,000 cycles
     - 4,395
     - ``repair_commit_queued``
   * - the same with one remote read from the other end, worst over the read's start
     - at most 5,000 cycles
     - 6,183
     - ``review_repair_remote_cross``
   * - repair of a cut lane with the first spare stuck at its spare marker word, to the first flit striped
       over neither lane
     - at most 5,000 cycles
     - 6,653
     - ``review_spare_stuck_marker``
   * - repair with a lane cut during a replay
     - at most 5,000 cycles
     - 3,218
     - ``cut_during_replay``
   * - stall of the other stacks when each stack is disabled and enabled under full load
     - at most 64 cycles
     - 0 for every stack
     - ``reconfig_stall``
   * - the same with AXI4 saturated as well
     - at most 64 cycles
     - 1 or less for every stack (1 when the coherence stack is disabled)
     - ``reconfig_stall_axi``
   * - worst repair of the lane cuts in the soak
     - at most 5,000 cycles
     - 3,372
     - ``soak_mixed``
   * - worst repair of a lane cut in the storms, timed from the cut or from an event that restarts the
       training (see Storms), seeds 1 to 8
     - at most 5,000 cycles
     - 4,829, and 7,844 and 5,404 in the two runs that miss
     - ``storm_reconfig``, ``storm_reset``
   * - small configuration: payload, no errors, A to B and B to A
     - none
     - 93.70% and 93.70%
     - ``link_small`` ``payload_x8``
   * - small configuration: payload, no errors, A to B and B to A, AXI4 included
     - none
     - 93.703% and 93.705%
     - ``link_small`` ``payload_axi_x8``
   * - small configuration: stream latency at x8, worst of about 200 beats
     - at most 40 cycles
     - 38
     - ``link_small`` ``latency_x8``
   * - small configuration: first stream beat after bring-up, after a reset of A and after a reset of B
     - at most 40 cycles
     - 28, 35 and 32
     - ``link_small`` ``credit_start``
   * - small configuration: repair of a cut lane
     - at most 5,000 cycles
     - 2,689
     - ``link_small`` ``lane_cut``
   * - small configuration: stall of the other stacks when each stack is disabled and enabled under full load
     - at most 64 cycles
     - 20 (stream, while the coherence stack is disabled)
     - ``link_small`` ``reconfig_stall``
   * - small configuration: worst repair of a cut lane as the receiving end's COMMIT is queued, with one
       remote read from the other end
     - at most 5,000 cycles
     - 6,165
     - ``link_small`` ``review_repair_remote_cross``
   * - small configuration: stall of the other stacks with AXI4 saturated
     - at most 64 cycles
     - 1 or less for every stack
     - ``link_small`` ``reconfig_stall_axi``
   * - small configuration: worst repair of a lane cut in the storms, as above, seeds 1 to 8
     - at most 5,000 cycles
     - 4,212 in the 11 runs that pass, up to 8,012 in the 5 that miss (see Storms)
     - ``link_small`` ``storm_reconfig``, ``storm_reset``

In an earlier run over seeds 1 to 8, a lane cut alone was repaired in the
soak in 3,220 to 3,279 cycles. At commit ``d52988b`` the worst of the three
cuts at seed 1, one of them inside a stack drain, took 3,372 cycles. A cut
started right after a COMMIT write took 4,397 to 4,409 cycles at seeds 2, 3
and 4. In those events the end that receives on the cut direction
had committed, and its CFG propose was taken by the sideband a few cycles
before its link manager asked for RETRAIN, so RETRAIN waited for the
propose's ACK. That is within the target by about 600 cycles, and
``repair_commit_queued`` reproduces it.

The payload target is stated for x32 at full size, so the small bench prints
its payload figures with target ``none`` and fails only on the bench's own
checks. At x8 the figure equals the marker bound of 93.7%, as it does at x32,
at every seed run, with or without AXI4. In ``payload_axi_x8`` AXI4 messages
take about 36% of the slots delivered at seeds 1 to 3.

The payload run at 1e-7 sees 11 to 23 errored bits per direction in its
window. Each costs a go-back-N replay of about 120 flits, and over seeds 1,
2, 3 and 7 the figure lies between 90.8% and 92.3%. Over the same seeds the
worst latency at x8 lies between 35 and 39 cycles in the default bench and
between 38 and 39 in the small one, and ``credit_start`` gives the same
figures at every seed.

The ports open only once a credit count has arrived for every VC of their
stack, so the first beat in ``credit_start`` is taken after the far end's
first idle flit of the new session and is measured from the take.

``counters`` passes at seeds 1, 2 and 3 with LANE_ERR of lane 11 at 66 for
68 hit marker words. The two words hit after the lane was marked failed reach
a receiver that has left ACTIVE and frames no marker rows. ``poison_retrain``
passes at seeds 1, 2 and 3. At seed 1, rounds 0 and 2 have their poisoned flit
dropped by the distributor and sent again after the retrain.

Known failures
--------------

The eight AXI4 tests of each bench pass at seed 1 in ``make test``, and
``axi_random`` at seed 3 in both. ``axi_linkdown_retrain`` also passed at
seeds 2 and 3 in both benches, and ``axi_stack_toggle`` at seeds 2 and 3 in
the small bench. Other seeds of the AXI4 tests were run only where their rows
say so.

The retrain tests were also run on the RTL before retrain rows and the epoch
in ``SbRetrain``. Only the CMD ``retrain`` cases showed the CRC errors there.
With a disabled lane the far receiver counted no CRC error (the lane goes off
when the transmitter enters RETRAIN), and a width change retrains the
receiving end first. Those cases failed on the missing cause in the error log
alone.

``soak_mixed`` and ``repair_both_same_cycle`` failed before the receiver
dropped far retrain requests outside ACTIVE. A request that arrived while the
direction was in ALIGN started a second retrain and moved the map epoch by 2.
Both pass now at seed 1 in ``make test``.

The design assertion ``a_quiet_in_reset`` of the AXI subordinate failed in
cycle 0 from the random initial state of seed 5, and ``reg_map`` read a
LANE_ERR of 1 after reset at seeds 2 and 3. Both came from the internal reset
net starting at 0, so that its flops cleared only at the first clock edge and
the PHY model read a random lane valid before it. The assertion skips the
first sampled cycle, and the bench now gives one clock edge in reset before
the PHY model reads the lanes. ``bringup`` at seed 5 and ``reg_map`` at seeds
2 and 3 pass.

``link:axi_random`` at seed 3 saw no W ahead of its AW, because the driver's
32-cycle AW hold ran out while older bursts drained. Counting only the cycles
in which the W beat is presented gave the seed 201 such writes, but the hold
then waited for every older burst to drain, and
``link_small:axi_b_under_r_stall`` never had more than 17 writes outstanding.
With the wait behind two or more bursts limited to one per 128 AWs, both
benches reach 64 writes outstanding in that test, and ``axi_random`` sees 12
early-W writes at seeds 1 and 3 of the default bench and 5 and 8 in the small
bench.

With the packer fix for the lone 5-slot VC rate (design review 26),
``link:apb_after_reset`` at seed 1 reported coherence response 806 delivered
where 621 was due. The responses before 806 had been lost as allowed at an
earlier reset, and the model made them due again at the next one (design
review 34). The model now makes due only what was acknowledged in the
session that the reset ends, and ``link:format`` checks this on the model
alone. With the fix and the start hold of design review 27,
``link:lone_stream_x32`` delivers 1.000 messages per cycle at seed 1, and
``latency_x8`` takes 35 to 38 cycles at seeds 1 to 8 of the default bench
(37 at seed 5, where it took 43 before the second hold rule).

In the small bench, ``latency_x8`` took 41 cycles at seed 4 before the 8-beat
rules of design review 27, because three close stream beats got an 8-beat
flit each. With the rules it passes at seeds 1 to 8 in ``make test
ONLY=link_small``:

.. list-table:: ``link_small:latency_x8``, worst cycles
   :header-rows: 1

   * - Seed
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - before
     - 38
     - 39
     - 39
     - 41
     - 40
     - 39
     - 36
     - 38
   * - with the 8-beat rules
     - 38
     - 38
     - 39
     - 39
     - 40
     - 39
     - 36
     - 38

Every other test of the small bench passes with the rules. ``payload_x8``
gives 93.70% each way, and ``credit_start`` 28, 35 and 32 cycles at seed 1,
as it does without the rules.

``plan_spare_errors`` failed in both benches before the deskew skipped spare
marker words in the TRAIN receive mode. An end whose receive direction was
already in RETRAIN counted 3 errors on every spare for each marker run and for
the pair of retrain rows of the far transmitter that reached it (the two spare
marker words and the word after them). It passes now in both benches at seed 1.

The ``plan_*`` tests were run at seed 1 only.
Before the fix of finding 45 of the design review, ``storm_align_retrain`` failed at seed 1 in both
benches as follows, and so did ``storm_align_rx_retrain`` as described after it. The default
bench's ``storm_reset`` ran into the same case at seed 1 in a bench version that drew another storm
from the seed. A CMD.retrain at an end whose transmit direction waits in ALIGN for the far ready does
not take that direction back through TRAIN. The far receiver, ACTIVE on the new map by then, takes the request for its receive direction,
runs its PRBS test on the ALIGN rows (scrambled zeros are PRBS31, and the marker words stay below the
error threshold) and sends MAP. The transmitter follows the MAP from ALIGN, so its pins show no PRBS
row, the two ends of the direction do not move through the same states, and RETRAINS at the
commanding end reads one less than the epoch steps at the pins while the far end counts them all.
With the command written 400 cycles later, once the transmitter is ACTIVE, both ends count 3.

In ``storm_align_rx_retrain`` the link did not recover. B writes
CMD.retrain while its receive direction waits in ALIGN on the map that replaces a cut lane. B's
receive direction does not retrain and goes ACTIVE on that map, but B's request still takes A's
transmitter from ALIGN back to TRAIN. A's transmitter then waits in TRAIN for a MAP that B, ACTIVE,
never sends, and B's transmitter, retraining for the command as well, waits in ALIGN for a ready that
A can only send in markers and trailers of the direction stuck in TRAIN. No flit moves either way,
``link_up`` stays high and no LINK_DOWN follows. ``link_small`` ``storm_reset`` fails at seed 1 on
this deadlock in its second round and is in the known-issues file with the two directed tests. In the
runs traced, B's
CMD.retrain in ALIGN and A's transmitter in ALIGN (``storm_align_retrain``) both leave the two ends of
one direction in different states, and the specification's rule that a request for the transmit
direction is taken in ALIGN assumes that the far receiver trains after its acknowledgment, which B's
receiver does not.

The link manager benches have three tests of CMD ``retrain`` against
directions in TRAIN and ALIGN (``sw_retrain_rx_align``,
``sw_retrain_tx_align``, ``sw_retrain_tx_train``), with expected values from
Map change, repair and retrain. All three failed at seed 1 in both benches
before the fix of finding 45 of the design review, and pass with it, as do
the directed storm tests and the storm tests at every seed of the suite under
the old repair exemptions. With repairs timed as in Storms, ``link``
``storm_reset`` at seed 2 misses the repair target on a reset during a repair
and is in the known-issues file.

Findings 46 to 55 of the design review added unit tests:
``sw_retrain_cross_lost`` and ``sw_retrain_far_align`` in both link manager
benches, ``spare_stuck`` in both align configurations, and
``drain_done_at_timeout``, ``drain_after_timeout``, ``remote_cross`` and
``remote_ack_lost`` in the reconfig bench. ``sw_retrain_far_align``,
``spare_stuck`` and ``drain_done_at_timeout`` fail at seed 1 on the RTL before
the changes of findings 47, 53 and 50 and pass with them. The others check
behaviour the design already had and the specification now states, and pass
on both. The runs on the RTL before the changes used the default
configuration, and both configurations for ``spare_stuck``.

The storms also showed two false reports of the bench, both fixed. The AXI4 scoreboard counted a
write whose AW the surviving end took in the cycles between its link up and the monitor's lock on
the new session as cut, and matched its W messages to later writes. The replay timer check counted
while a receiver had left ACTIVE but the far transmitter, whose retrain request was held up by a lost
sideband frame, still sent flits, although the specification stops the timer whenever either
direction is not ACTIVE.

Not covered yet
---------------

- At the small configuration: the width tests (``degrade_x16``,
  ``degrade_x8``, ``latency_x16``, ``latency_x32``,
  ``width_change_marker_error``, ``width_cycle``,
  ``reset_during_width_change``), which have no counterpart at x8 with one
  spare. ``degrade_marker_error`` runs there as a repair onto the spare.
- The 32-bit saturation of the flit counters through the link, which would
  take 2^32 events. The link checks saturation on a 16-bit LANE_ERR counter
  in ``counters_saturate``. The register unit bench saturates LANE_ERR and,
  in ``counter_saturate``, LOST_FLITS at 255 lost flits a cycle, which takes
  about 16.8 million cycles.

Packer unit bench
-----------------

The bench in ``dv/packer`` drives ``agd_packer`` at the default and at the
small configuration (test names ending in ``_small``), and the stream and
coherence ports alone in ``ports``. Every source makes messages with its VC,
index and slot number in each slot, and a credit model grants and counts
credits as the credit unit reports them. Each beat taken is checked slot by
slot against the messages sent, in order per VC, with at most one message end
per VC and five VCs per beat, zero in unused slots and in the trailer slot,
a credit for every message started and a stable beat under backpressure. A
flush loses the messages that ended in beats of the cut flit already taken,
every other message comes again from its first slot, and the AXI queues are
emptied.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``random``, ``credit``, ``flush``, ``reset``
     - random weights, cap and backpressure; scarce credits; a flush about
       every 250 cycles, one of which must find an AXI message queued; three
       resets in traffic
   * - ``lone``, ``latency``, ``b_free``, ``fast_cap``
     - VC 2 alone with one- and five-slot messages; one message at a time
       into an idle packer, at the output within 3 cycles; B responses
       without VC 2 credit; the fast-path cap changed every 7 cycles
   * - ``saturate``, ``saturate_mixed``, ``wrr``
     - every VC saturated and 15 slots in every flit; the fast-path cap
       reached and the WRR shares within 5% except in ``saturate_mixed``
   * - ``fast_cap_zero``
     - as ``saturate`` with the cap at 0, one snoop or response in every
       flit and both VC 4 and VC 5 served
   * - ``lone_stream``, ``lone_data``
     - VC 7 or VC 6 alone and saturated, a beat taken every cycle; at least
       98% of one message per cycle (default build only)
   * - ``lone_flush``
     - VC 7 alone at full rate, a flush about every 60 cycles and three
       resets, so that flushes land between the registered requests of a
       short last beat or an arrival and the beat that would use them; every
       message once and in order, and at the default build at least 90% of
       beats end a message (design review 26)
   * - ``hand_over``
     - VC 7 alone with messages mostly 1 to 9 cycles apart and sometimes 12
       to 30, a beat taken every cycle at seed 1 and in 80% of cycles at
       seed 2; the offered beat of every cycle and the used slots of every
       flit against a model of the arbitration rules for 8-beat flits, in
       which the start hold and the close at the hand-over must each occur
       (small build only, design review 27)

``lone_flush`` passes at seeds 1 and 2 in both builds. With the allocator as
it was before the fill of design review 26, the default build ends a message
in 53% of the beats at seeds 1 and 2, and the last check fails.

``hand_over`` passes at seeds 1 and 2. The model holds a lone message for
971 and 1,098 cycles and closes 133 and 108 flits at the hand-over. Run
against the allocator without the 8-beat rules, the test fails at the first
flit that the rules change (cycle 28 at seed 1, 70 at seed 2). With the hold
but without the close at the hand-over, the assertion ``a_hand_over_close``
fails at both seeds.

Unpacker unit bench
-------------------

The bench in ``dv/unpack`` drives ``agd_unpacker`` and ``agd_credit`` side by
side, at the default and at the small configuration (test names ending in
``_small``). A transmitter model splits per-VC messages into flits under its
own credit count and drives them beat by beat, with a verdict after the last
beat. Flits are corrupted or rejected at random, and rejected flits come
again go-back-N.
The receiver model keeps the messages of every accepted flit in order per VC.
Every message taken at a port is checked slot by slot against it, with zero
past its length, and so are the B responses on their own path, ``freed``,
``free_entries``, the overruns and the disabled drops. A message that enters
an empty buffer must be valid 2 cycles after the verdict plus the beat of its
last slot, and a B response 1 cycle after it plus that beat. The credit model
checks ``adv_vc``, ``adv_count``, ``adv_counts``, the far limits, ``avail``,
``returned`` and ``tx_overgrant`` every cycle, by the rules of the interface
specification.

A message is written into its buffer 1 cycle after the verdict plus the beat
of its last slot, and the model decides in that cycle whether it overruns. It
does when the buffer has no free entry, even if a message leaves in the same
cycle. In every overrun phase the held port is made ready in the cycle of the
first write to the full buffer, and at random at later ones, so the message
that leaves is checked and the write must overrun.

The far end of the credit model starts at the buffer depth and frees a held
entry in a fifth of the cycles. The first five cycles of every test are
directed. An idle flit brings the depth for every VC, so every VC has all its
credits returned, and 4 credits of each VC are then taken and freed again.
One VC then gets a trailer count and an idle flit count that both load with
the idle flit count newer, and the next VC the same with the trailer count
newer. A random far count that would grant entries the far end still holds is
drawn again, because the far end's later counts would trail the limit for the
rest of the session.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``random``
     - 60 phases of random weights, ready rates, drops, corruption, gaps,
       idle flits and flushes. From the third phase on, 15% of the phases
       overfill one buffer with its port held, and the last phase does if
       none did.
   * - ``flush``
     - A flush at 3% of the flit boundaries, one of which must find an AXI
       message to empty.
   * - ``reset``
     - A reset of the bench's side at 0.3% of the flit boundaries. A reset
       drawn while a buffer is being overfilled waits until it is full.
   * - ``overrun``
     - Half the phases overfill a buffer.
   * - ``disable``
     - A stack enable changed at every quiet point.
   * - ``backpressure``
     - Every port ready in 2% to 22% of the cycles.
   * - ``counts``
     - Far idle flits in half the cycles, 30 phases.

Every test must reach an overrun, a disabled drop, a flush, a B response, an
over-grant, a VC with all its credits returned, an idle flit with newer,
stale and over-grant counts at once, a trailer and an idle flit count of one
VC that both load with each of them newer, and a full buffer popped in the
cycle of a write.

The 20 runs of the suite pass, and so do ``counts`` and ``counts_small`` at
seeds 1 to 100 and every other test of both builds at seeds 1 to 20
(``make test ONLY=unpack`` and the binary at each seed). Run against a receive
buffer that takes the write when a message leaves in the same cycle (applied
to a copy of the design), ``random``, ``overrun``, ``counts`` and
``random_small`` fail at seed 1. The bench without the write-cycle pop passed
``random``, ``random_small``, ``overrun``, ``overrun_small``, ``flush`` and
``reset`` at seed 1 with that buffer.

Before the far end started at the depth, it advertised 0 until the first
flush, and random counts within the depth were taken as grants of entries it
still held. Its counts then trailed the limit, so ``counts`` missed the
returned VC at seed 58 and an idle flit count newer than the trailer count at
seed 34.

AXI subordinate unit bench
--------------------------

The bench in ``dv/axi_sub`` drives ``agd_axi_sub`` alone, as bench
``axi_sub``. A manager model issues AXI4 bursts of random ID, length and
fields, presents W beats ahead of their AW when it can, and checks every R
beat and B at the port against its own record of what it issued. A far-end
model written from the message formats and the AXI4 bridge rules takes the
VC 0 and VC 1 messages, checks every request field and W beat, and answers
with R messages and B headers in request order per ID, interleaving IDs at
random. Data, strobes and response codes are functions of the address that
both models compute, so no expected value comes from the design. The readies
of the VC 0 and VC 1 queues and of the R and B channels are random. While
``stack_quiesce_req`` is high the manager model checks every AW, AR and W
beat taken against the closing rule of the quiesce request.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``random``
     - 1,500 mixed reads and writes with random backpressure and late AWs;
       per-ID order, data, strobes, response codes and RLAST; some W beats
       are taken ahead of their AW; ``idle`` never high with a transaction
       outstanding.
   * - ``quiesce``
     - ``quiesced`` stays low until the stack acknowledges and every
       transaction taken has completed, then rises. Requests still presented
       are taken once ``quiesce_req`` falls.
   * - ``toggle``
     - Four rounds of quiesce with B held at the port, then the stack
       disabled for 200 cycles. No request is taken while disabled.
   * - ``close``
     - Eight rounds in which the fabric keeps issuing after ``quiesce_req``,
       some with W beats ahead of an AW that is not presented at closing.
       Only the AW and AR waiting at closing and AWs whose W beats came first
       are taken, no W beat runs ahead after closing, ``quiesced`` rises with
       requests still presented and stays high for 100 cycles, and all
       requests complete once ``quiesce_req`` falls.
   * - ``tags``
     - The far end holds every response. Exactly 64 reads and 64 writes are
       taken, AWREADY and ARREADY stay low, and all complete once released.
   * - ``tag_return``
     - Every tag of both kinds in use with an AW and an AR waiting, then one
       B or one last R beat taken at the port, eight times. The request of
       that kind is taken in the third cycle after the handshake, and the
       other stays waiting.
   * - ``bstall``
     - BREADY is held low while the far end returns 64 B headers. No B is
       lost, no 65th write is taken, and the B responses leave in order.
   * - ``rate``
     - All readies high and 16-beat bursts. W and R each move at least 0.9
       beats per cycle over 2,000 cycles.
   * - ``linkdown``
     - Three LINK_DOWN episodes (400, 30 and 1 cycles) with R and B held at
       the port when they start. Outstanding and new transactions complete
       with SLVERR (real beats may precede SLVERR beats), no request taken in
       LINK_DOWN reaches the link, cut bursts are closed with WSTRB 0 beats,
       and no AW or AR is taken while a response of an older transaction is
       still on its way back.
   * - ``flush``
     - Three link resets, one right after LINK_DOWN. The far end forgets its
       state at each. Outstanding transactions complete with SLVERR, and no
       request or W message of the old session reaches the far end
       afterwards.
   * - ``reset``
     - Reset in mid-traffic. No ready or valid in reset or in the first cycle
       after it, and AR, AW and W presented in that first cycle complete.

Every test passed at seeds 1 to 60, and ``make test`` runs ``random``,
``linkdown`` and ``flush`` at seeds 1 and 2 and the others at seed 1.
``rate`` measures 1.0 beats per cycle on W and on R. The subordinate inside
the adapter is tested by the AXI4 tests of the link benches (see AXI4
traffic).

Other unit benches
------------------

The units below have benches of their own. The table gives where each bench
takes its expected values, and the tests of ``make test`` with their seeds.
A name ending in ``_small`` or in a width runs the same test at that
configuration or width, and ``link_mgr_small`` and ``regs_small`` are the
small builds of their benches.

.. list-table::
   :header-rows: 1
   :widths: 12 22 30 36

   * - Bench
     - Units
     - Expected values from
     - Tests (seeds)
   * - ``prim``
     - ``agd_fifo``, ``agd_skid``, ``agd_ram_1p``, ``agd_ram_1r1w``, ``agd_sync``, ``agd_rst_sync``
     - a queue or array model per instance, the stage count of the synchronizers
     - ``fifo_random``, ``fifo_reset``, ``skid_random``, ``skid_throughput``, ``skid_flush``,
       ``ram_1p_random``, ``ram_1r1w_random``, ``sync_delay``, ``rst_sync`` (1 to 3)
   * - ``codec``
     - ``agd_crc_gen``, ``agd_crc_chk``, ``agd_crc_core``, ``agd_scrambler``, ``agd_prbs_chk``
     - zlib's ``crc32``, the examples in ``dv/tests/cases/crc_examples.txt``, PRBS31 from its
       recurrence
     - ``crc_examples``, ``scrambler_examples``, ``reset_valid`` (1); ``crc_gen_*``,
       ``crc_gen_flush_*``, ``crc_chk_*`` at x32 and x8, ``scrambler_random``, ``prbs_lock``,
       ``prbs_errors``, ``prbs_hold``, ``prbs_unlock`` (1 and 2)
   * - ``align``
     - ``agd_lane_dist``, ``agd_lane_map``, ``agd_deskew``
     - a row source and a transmit monitor written from the lane format, flits with a serial
       number and zlib's CRC, words driven per lane through a channel with skew and slips
     - 40 tests of skew, overflow, slip, marker errors, majority, PRBS training, hot-redundant
       spares, spare marker words, maps, epochs, latency and loops (1)
   * - ``replay``
     - ``agd_replay`` with its transmit, receive and buffer modules, two ends back to back
     - transmit and receive models of the replay rules, a record of every sequenced flit
     - 20 directed tests (1) and ``random_errors``, ``random_slow``, ``random_mix``,
       ``random_cut`` (1 to 3), each at both configurations
   * - ``sideband``
     - ``agd_sideband``, two ends
     - a per-side model of framing, tags, acknowledge, retransmit and the hold of own messages
       while a far HELLO arrives, with lost and corrupted frames on the wire, and frames written
       onto a wire by the test, whole or cut by a reset
     - 26 tests (1 to 3)
   * - ``link_mgr``
     - ``agd_link_mgr`` with ``agd_sideband``, two ends
     - a model of the distributor, lanes and deskew of each direction, the map rule of the
       specification and invariants that join both ends
     - 46 tests (1), and ``bringup``, ``spare``, ``reset_random``, ``retrain_both_ends`` (2,
       default build only)
   * - ``regs``
     - ``agd_regs`` and its counter and log modules
     - the register table of ``sw/agd_regs.h``, counter and interrupt rules
     - ``reset``, ``access``, ``errors``, ``counters``, ``irq``, ``errlog``, ``remote``,
       ``down_events`` (1), ``counter_saturate`` (1, default build only)
   * - ``reconfig``
     - ``agd_reconfig``, ``agd_remote``, ``agd_sideband``
     - models of the flit layer, the stacks, the far register file and the link client
     - 28 tests (1), ``under_load``, ``contest``, ``remote_basic``, ``remote_response_first`` (2)
   * - ``axi_mgr``
     - ``agd_axi_mgr``
     - a memory subordinate whose data and response codes follow from the request, and a VC 2
       sink with credits
     - ``random``, ``one_id``, ``rate``, ``b_under_r_stall``, ``flush_write``, ``flush_twice``,
       ``flush_read``, ``reset`` (1); ``random`` and the ``flush_*`` tests (2 and 3)

The reconfiguration bench checks the proposer's wait before CFG propose with
seven tests. Each fails at seed 1 on the RTL without the wait and passes with
it.

- ``propose_axi_credit`` and ``propose_coh_stream_credit`` hold back the
  credits of VC 0 and then VC 1, or of each of VCs 3 to 7 in turn, and
  disable that VC's stack. No CFG propose may reach the far end for 3,000 cycles, and it
  must follow within 2,000 cycles of the credit's return.
- ``propose_skips_vc2`` holds VCs 1 and 2. CFG propose must wait for VC 1
  only, and the proposer must not switch while VC 2 is held.
- ``propose_wait_timeout`` holds the proposer's AXI ``quiesce_ack`` and its
  manager busy with DRAIN_CFG at 3,000. ``drain_timeout`` must come once,
  2,998 to 3,004 cycles after the commit, with no CFG propose, and once more
  as long after CFG accept when the acknowledgment comes.
- ``propose_wait_link_reset`` resets the link during the wait. Both ends
  must be at epoch 0 with nothing pending and no ``quiesce_req``, and no CFG
  propose may follow.
- ``contest_waiting`` and ``contest_waiting_loses`` let both ends commit
  while end 0 waits on a VC 0 credit. As winner it keeps waiting and the far
  end takes its proposal afterwards. As loser it drops its AXI
  ``quiesce_req``, takes the far proposal and commits again, waiting once
  more.

The sideband bench checks the hold of own messages while a far HELLO arrives
with a directed test. Offsets count from s, the first cycle in which the far
start bit is low at A's ``sb_rx``. A message due in s + n is taken in
s + n - 2, so on an idle sideband its start bit would be on ``sb_tx`` in s + n.

.. list-table::
   :header-rows: 1
   :widths: 18 46 18 18

   * - Test
     - Stimulus and checks
     - Covers
     - Status
   * - ``reset_hello_hold``
     - the bench writes a far frame onto A's ``sb_rx`` while A has a message due. After a HELLO with
       ``just_reset`` set, a message due in s + 39 or a random cycle from s + 1 to s + 38 starts as due
       and the ACK of the HELLO takes the slot after it. One due in s + 40, s + 41, a random cycle inside,
       s + 591 or s + 592 waits, A's next frame is that ACK with its start bit in s + 593, and the
       message follows in s + 1193, as does one due in s + 593 or a random cycle up to s + 1193.
       After a HELLO with ``just_reset`` clear, a message due in s + 40 or s + 79 starts in s + 80
       and one due in s + 80 starts as due. After a HELLO with ``just_reset`` set and a bad CRC, the
       message starts in s + 593 and no ACK follows. A frame of another type with bit 8 set holds
       nothing. A copy sent again after the timeout, due in s + 300, waits as a new message does
       behind both HELLOs with ``just_reset`` set. The message must be taken in the cycle it is
       offered, and the far frame acted on unless its CRC is bad.
     - Sideband, Reliability
     - passes at seeds 1 to 3; fails on the RTL before the hold (every message due from s + 40 to
       s + 592 starts as due, also after a bad HELLO, so the one due in s + 40 goes out in s + 40 and
       the ACK of the HELLO in s + 640; with ``just_reset`` clear the message due in s + 40 or s + 79
       starts then; the copy due in s + 300 starts in s + 302 and the ACK of the HELLO in s + 902)

The link manager bench checks the lock wait of TRAIN with six directed tests,
each in both builds. Each test drives the lock and PRBS error inputs of end 1's
receiver in place of the lane model. Clock 0 is the first clock in which
``rx_state`` shows TRAIN. The wait ends in clock W, and the PRBS test counts
the P clocks from W + 1 on, where P is the PRBS test time (512) and T the
sideband timeout (1,600) unless the table gives others. The Interface
specification (Link states, Bring-up) does not say whether the clock in which
the wait ends is itself counted. We take it as the last clock of the wait,
because the plain waits of 16 clocks and of the PRBS test time count from
clocks 17 and P + 1 on the RTL both before and after the first-lock rule.

The test window is probed with the lane error threshold at 0. A guard lane errs
in every clock of TRAIN outside the window while it is locked and must stay
usable. In the default build a second lane errs in the first and the last clock
of the window and must fail. The map must follow the map rule with both
outcomes, and the receiver must stay in TRAIN until the window has ended. Lane
2 is the cut lane, which never locks. Where other lanes lock after a first one,
they do so within 41 clocks.

.. list-table::
   :header-rows: 1
   :widths: 18 46 18 18

   * - Test
     - Stimulus and checks
     - Covers
     - Status
   * - ``lock_wait_first_lock``
     - bring-up with lane 2 cut and the first lock in clock t, for t = 16, 17, 300, 1,500, 1,599,
       1,601 and 2,000, and for t = 700 with P = 256 and T = 1,300. W is the smaller of t + P and
       P + T. One more bring-up has no cut lane and the first lock in clock 300, and W is the clock in
       which the last lane locks.
     - Bring-up
     - passes in both builds. It failed at t = 1,601 and 2,000 on the first version of the rule
       (``d423382``), where the window ran from t + P + 1 (2,114 and 2,513) and not from P + T + 1
       (2,113). On the RTL before the rule it fails in every case with lane 2 cut and t below T,
       where the wait runs to P + T
   * - ``lock_wait_early_lock``
     - bring-up with lane 2 cut and the other lanes locked before TRAIN, or one lane locked from
       clock 5 and the others from clock 200. W is 16 + P
     - Bring-up
     - passes; fails on the RTL before the rule, where the window starts at 2,113
   * - ``lock_wait_no_lock``
     - bring-up with no lane into end 1 ever locked. The receive direction must reach LINK_DOWN
       with cause 2 no earlier than 4 attempts of 2P + T + 1 clocks, allowing 64 clocks per attempt
       to decide, and send no MAP
     - Bring-up
     - passes, also on the RTL before the rule
   * - ``lock_wait_retry``
     - bring-up with lane 2 cut. In the first attempt every lane errs in the test and then loses its
       lock. In the second the lanes lock 300 clocks after the first test ended, and W is that clock
       plus P. One MAP only
     - Bring-up
     - passes; fails on the RTL before the rule, where the first attempt waits to P + T
   * - ``lock_wait_link_down``
     - end 1's receive direction goes to LINK_DOWN with cause 2 after a CRC retrain with no lane
       locked, and CMD ``retrain`` with ``clear_failed`` brings it back. Lane 2 is cut and the
       others lock from clock 400, so W is 400 + P. Cause 0 and the next epoch afterwards
     - Leaving LINK_DOWN
     - passes; fails on the RTL before the rule, where the window starts at 2,113
   * - ``lock_wait_retrain``
     - four CRC retrains of end 1's receive direction. With lane 2 cut and the others locked at
       entry or from clock 300, W is P. With every lane locked by clock 241, W is the clock of the
       last lock, and with every lane locked at entry, W is 16
     - Map change, repair and retrain
     - passes, also on the RTL before the rule

Coverage
--------

The cover points of this plan are listed in the Coverage note, under Cover
points, together with the line and branch figures of the whole suite. They are
counted in every bench that contains the module they are bound into.
