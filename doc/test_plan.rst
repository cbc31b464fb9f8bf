Link test plan
==============

The link bench runs two complete adapters back to back, A with die ID 0 and B
with die ID 1, on one clock with a reset each. Every lane of each direction
and both sideband wires pass through a PHY model in C++, so the bench can
delay, skew, slip, cut, stick and corrupt them. Traffic enters and leaves at
the coherence and stream ports of both ends. A transaction-level reference
model predicts what each receive port delivers, and a monitor at the transmit
pins of each end decodes the lanes on its own and checks the flit layer. The
tests are written from the interface specification and the top-level ports
only, and no expected value is taken from the design.

Bench
-----

The bench lives in ``dv/link`` and builds into ``build/link``.

.. list-table::
   :header-rows: 1

   * - Part
     - Files
     - Job
   * - Top
     - ``agd_link_tb.sv``
     - two ``agd_adapter`` instances with flat ports; AXI inputs tied off
   * - PHY model
     - ``agd_link_phy.*``
     - per lane and direction: channel delay, skew, slip, cut, stuck-at, bit errors; sideband delay and bit flips
   * - Drivers
     - ``agd_link_bench.*``
     - four coherence VCs and the stream at both ends, random gaps and backpressure, saturating mode, APB
   * - Monitor
     - ``agd_link_monitor.*``, ``agd_link_format.*``
     - markers, map, descrambler, flit framing at x32, x16 and x8, CRC-32
   * - Checker
     - ``agd_link_check.*``
     - seq, replay, ACK, NAK, credit, slot and map-agreement rules from both monitors
   * - Reference model
     - ``agd_link_model.*``
     - expected delivery per source end and VC, scoreboard, latency
   * - Tests
     - ``agd_link_tests.cpp``, ``agd_link_format_test.cpp``
     - one test per ``+test=`` name

``make test ONLY=link`` builds the bench and runs every test. One test runs
as ``build/link/Vagd_link_tb +test=NAME +seed=N``, and ``+verbose`` adds a
trace of maps, receiver status, resets and sessions. ``+design_asserts_off``
lets a run go past a failing design assertion, for diagnosis only.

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
the channel, which is how tests hit a given flit or marker.

Traffic
~~~~~~~

Every message carries its source end and a per-VC index in its first payload
word and random content elsewhere. Stream beats get random TKEEP (all ones,
random, or a prefix), TUSER and TLAST. Sources leave random gaps, or none in
saturating mode, and hold valid and payload until taken. Sinks drop ready at
random and stall for 200 to 2,000 cycles at a time, and a test can hold them.
The bench checks at every receive port that valid and payload stay until
taken, and during reset that no ready is high and no valid is presented.

Monitor
~~~~~~~

The monitor is an independent implementation of the lane formats. A marker
row is a cycle in which every live lane carries a word with the sync byte and
a good CRC-8. The logical lane numbers of its non-spare words give the map,
which must follow the ascending-lane rule with one epoch on every lane. The
descrambler is a PRBS31 written from the recurrence and reloaded with the
lane seeds after each marker row. Flits are framed from the rows after a
marker row, or, after ALIGN rows, by a sliding window that locks on the first
CRC-good flit. A PRBS row on every map lane means the transmitter went back to
TRAIN. Every flit at the pins must carry the CRC that zlib computes, except a
flit the test poisons on purpose.

We watch the transmit pins rather than the receive pins, so bit errors and
cuts in the channel never reach the monitor and need no exemption.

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
     - messages started per VC in new flits never pass the last count the far end advertised; a count never goes back and never exceeds consumed plus 256
   * - Map agreement
     - a flit goes out only under the epoch the far receiver last reported ready on; a receiver never reports an older epoch after reporting ready on a newer one; marker rows carry one epoch on every map lane
   * - Replay
     - new flits take consecutive seqs from 0 each session; a replay resends an unacknowledged window entry with unchanged content; a NAKed seq is resent within the channel delay plus 400 cycles; the oldest unacknowledged seq is acknowledged or resent within the replay timeout plus both channel delays plus 600 cycles
   * - ACK
     - an ACK never names a seq that was not sent and never moves back
   * - Slots
     - unused slots and their VC fields are zero; at most five VCs per beat and one message end per VC per beat; an idle flit carries seq 0
   * - Port protocol
     - valid and payload held until ready; nothing accepted or presented during reset

A new session starts in both directions when either end is reset. Flits an
end sends count again only after its lanes have gone dark or back to PRBS,
which the reset end does at once and the far end does at its link reset.

Tests
-----

Every test runs from random initial state with fixed seed 1, ends with a
drain in which every expected message must arrive, and fails on any error of
the checks above. The measured figures are printed as ``MEASURE`` lines. The
status column and the figures below come from one run of the whole suite at
seed 1 on the design as it stood when this plan was last updated, with the
passing tests also run at seeds 2, 3 and 7.

.. list-table::
   :header-rows: 1
   :widths: 18 46 18 18

   * - Test
     - Stimulus and checks
     - Covers
     - Status
   * - ``format``
     - CRC-8, seeds, marker and trailer layout against the package functions; PRBS31 against the recurrence; monitor on encoded lanes at x32, x16 and x8; every checker and scoreboard rule made to fire once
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
     - one adapter reset in mid-traffic after the far sinks stalled long enough to use every credit; a valid beat in the first cycle after reset; far sinks stalled 3,000 cycles more
     - reset requirement, design review 7 and 8
     - fails, listed
   * - ``reset_both``
     - both adapters reset at once in mid-traffic
     - reset requirement
     - passes
   * - ``reset_repeat``
     - A reset four times at random points under traffic, so the HELLO meets different sideband tags
     - design review 8
     - fails, listed
   * - ``lane_cut``
     - one lane cut under saturated traffic both ways; repair onto a spare measured against 5,000 cycles
     - repair target, design review 5
     - passes
   * - ``lane_cut_both``
     - one lane cut in each direction in the same cycle
     - corner case repair at both ends, design review 14
     - fails, listed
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
     - fails, listed
   * - ``sideband_errors``
     - six single-bit flips on the sideband wires during bring-up
     - sideband retransmit
     - passes
   * - ``payload_x32``
     - all stacks saturated both ways, no errors, 200-cycle round trip, 50,000-cycle window
     - payload target
     - passes
   * - ``payload_ber``
     - as above at 1e-7 per lane, 150,000-cycle window
     - payload target, design review 1
     - passes
   * - ``latency_x32``, ``latency_x16``, ``latency_x8``
     - single stream beats through a zero-delay, zero-skew channel; x16 and x8 from dead lanes at bring-up
     - latency target, design review 9
     - x32 and x16 pass, x8 fails, listed
   * - ``poison``
     - CMD.poison under traffic: one bad CRC at the pins, its replay, one CRC error counted at the far end
     - poison
     - not runnable yet
   * - ``stack_toggle``
     - stream stack disabled and enabled on an idle link and under load, and disabled while the far sink holds its credits
     - corner case stack disable with credits held, design review 4 and 13
     - not runnable yet
   * - ``repair_min_timer``
     - ``lane_cut`` with the replay timeout at 320 cycles
     - design review 5
     - not runnable yet
   * - ``width_change_marker_error``
     - CTRL.max_width to x16 and a software retrain, with a bit error in the first marker of the new map
     - corner case marker error during a width change, design review 3
     - not runnable yet

A test that is not runnable yet first reads the ID register and stops with
``TEST NOT RUNNABLE`` while the adapter answers PSLVERR. It runs as written
once the register file exists.

Measurements
------------

Payload is message slots delivered at the far ports over the raw capacity of
32 lanes (8 slots a cycle). Latency is counted from the cycle a stream beat
is taken at A to the cycle B's sink takes it. Repair time is counted from the
cut to the arrival at the far pins of the first sequenced flit striped without
the cut lane.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Test
   * - payload, no errors, A to B and B to A
     - at least 93%
     - 93.71% and 93.71%
     - ``payload_x32``
   * - payload at 1e-7 per lane, A to B and B to A
     - at least 88%
     - 91.82% and 91.53%
     - ``payload_ber``
   * - stream latency at x32, x16 and x8, worst of about 200 beats
     - at most 40 cycles
     - 21, 29 and 47
     - ``latency_*``
   * - repair of a cut lane
     - at most 5,000 cycles
     - 2,704
     - ``lane_cut``
   * - repair of a cut lane in each direction at once
     - at most 5,000 cycles
     - 3,236 and 3,236
     - ``lane_cut_both``
   * - three lanes cut, degrade to x16 with a marker bit error
     - at most 5,000 cycles
     - 2,738
     - ``degrade_marker_error``
   * - repair with a lane cut during a replay
     - at most 5,000 cycles
     - 3,219
     - ``cut_during_replay``

The payload run at 1e-7 sees 14 to 23 errored bits per direction in its
window. Each costs a go-back-N replay of about 120 flits, and over seeds 1 to
3 the figure lies between 90.8% and 91.8%.

Known failures
--------------

- ``skew_over_bound``: a lane 12 words late is never left out of the map. The
  direction retrains with the same mask under a new epoch about every 2,960
  cycles, and neither direction carries a flit in 60,000 cycles.
- ``reset_a``, ``reset_b``, ``reset_repeat``: the assertion at line 92 of
  ``agd_crc_gen`` fires in the surviving adapter when its lanes leave ACTIVE
  for the link reset, about 1,250 cycles after the far reset. With design
  assertions switched off these tests pass.
- ``lane_cut_both``: after both directions retrain at once, the first trailer
  each end sends carries its receiver's old status (not ready, old epoch)
  after its markers already reported ready on the new one.
- ``latency_x8``: 47 cycles against 40 (minimum 34, mean 37.7).

Not covered yet
---------------

- AXI traffic, far-end reset during AXI bursts and LINK_DOWN recovery
  (design review 6, 11 and 15), until the AXI bridge exists.
- A marginal lane whose error counter crosses its threshold (design review
  16).
- The small configuration. The bench is built at the default configuration
  only.
