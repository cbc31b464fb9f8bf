Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and worked from the requirements and the plan alone. Each finding below was
shown with a failing case and the plan was fixed. A second reading of the plan
later added findings 11 to 16. Findings 17 to 19 came from the AXI bridge and
reconfiguration plans, before their RTL was written or while it was tested,
findings 20 and 21 from the soak tests at the top, and findings 22 and 23 from
later work on poison and on the repair target, findings 24 and 25 from the
retrain tests at the top, findings 26 and 27 from the packer rate tests and
the latency tests at eight seeds, findings 28 to 30 from the poison and
retrain tests at x8, finding 31 from the formal notes, finding 32 from the
link-down tests and finding 33 from the formal data check of the replay
buffer, finding 34 from a reset test run with the fix of
finding 26, finding 35 from the layout of the packer allocator, findings
36 and 37 from a review of the poison, cut-flit, counter, sideband, remote
access, replay buffer and packer changes, findings 38 and 39 from the
specification tests at the top, findings 40 and 41 from a review of the
AXI bridge, the credit unit and the reconfiguration controller against the
specification, findings 42 and 43 from the plan tests at the top, finding 44
from a count of spare marker words in the PRBS patterns of the spares,
finding 45 from the storm tests at the top, and findings 46 to 55 from a
review of the specification changes of findings 40 to 45. Of findings 46 to
55, findings 47, 50 and 53 changed the RTL, the others the specification
only, and finding 54 is left open. Findings 56 to 61 came from tests at the
top of two adapters back to back and finding 62 from a lint run of the 8-lane
top. Finding 63 came from tests at the top of a repair met by a reset,
findings 64 to 66 from a review of its fix and finding 67 from the tests of
the fix. Finding 68 came from a review of the rule of finding 67, and
findings 71 and 72 from a review and the unit tests of the shorter lock wait
that mends it.
The last column names the test or run that covers each finding.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - After a retrain the transmitter resumes behind the receiver. Every
       accepted flit that comes again is NAKed as out of order, the
       transmitter rewinds again, and goodput halves for good. Counting these
       drops as bad flits also retrains on every bit error.
     - high
     - A CRC-good flit behind the expected seq is dropped silently. Only CRC
       failures count toward the retrain trigger.
     - ``replay:resume_dup`` (passes); ``link:payload_ber`` (passes)
   * - 2
     - With ALIGN markers 8 rows apart, a lane 6 words late cannot be told
       from one 2 words early, and lanes lock a marker period apart.
     - high
     - ALIGN markers every 32 rows. A lane holding its marker more than 8
       words while another has none is an overflow that flushes and realigns.
     - ``align:skew_sweep``, ``align:skew_overflow`` (pass); ``link:skew_over_bound`` (passes)
   * - 3
     - ``rx_ready`` without an epoch lets the transmitter leave ALIGN on a
       stale ready after one marker of the new map is hit by a bit error, so
       flits go out under a map the receiver does not hold.
     - high
     - ``rx_ready`` travels with the receiver's map epoch in markers and
       trailers. The transmitter leaves ALIGN only on its own new epoch.
     - ``link:degrade_marker_error``, ``link_small:degrade_marker_error``,
       ``link:width_change_marker_error`` (pass); the PHY monitor checks
       map agreement on every flit of every link test
   * - 4
     - A stack enable on an otherwise idle link never switches, because the
       switch needs a payload flit. Four commits can wrap the 2-bit epoch.
     - high
     - A sequenced empty flit carries the switch. One reconfiguration is in
       flight at a time.
     - ``link:enable_idle_link``, ``link:commit_back_to_back``,
       ``link:commit_both_ends``, ``reconfig:quiet_switch`` (pass); Murphi
       reconfiguration model (``make model``)

   * - 5
     - The replay timer runs while the forward direction retrains, escalates
       four times, and each new retrain outlasts the timer.
     - high
     - The timer is held and the escalation count cleared while either
       direction is not ACTIVE.
     - ``replay:link_hold``, ``link:lane_cut``, ``link:repair_min_timer``,
       ``link_small:repair_min_timer`` (pass)
   * - 6
     - After a far-end reset the surviving AXI manager takes the next burst's
       data as the rest of a cut burst, and an old B response completes a new
       write.
     - high
     - The manager closes partial bursts with WSTRB 0 and WLAST, drains the
       responses of older transactions and reports drained before new
       requests flow.
     - ``link:axi_far_reset``, ``link:axi_reset_local``,
       ``axi_mgr:flush_write``, ``axi_mgr:flush_read`` (pass)

   * - 7
     - Link reset restarts the credit counts at the full buffer size while the
       far buffer still holds 200 messages, so 200 are dropped.
     - high
     - Each receiver restarts its counts at the entries free at that moment.
       Each transmitter has no credit until the first count of the new
       session.
     - ``unpack:flush`` (passes); ``link:reset_a``, ``link:reset_b`` with the
       far sink stalled (pass)
   * - 8
     - A HELLO after a reset carries the tag of the sender's last message
       before it and is filtered as a duplicate, so no link reset happens.
     - high
     - HELLO always acts and resets the receiver's tag state.
     - ``sideband:hello_after_reset``, ``sideband:stale_ack`` (pass);
       ``link:reset_repeat`` (passes)
   * - 9
     - At x8 the waits for the flit boundary and for the last beat add 12
       cycles, and latency reaches 44 cycles.
     - medium
     - Fixed stages are budgeted at 21 cycles, so x8 totals 36.
     - ``link:latency_x32``, ``link:latency_x16``, ``link:latency_x8``,
       ``link_small:latency_x8`` (pass at seeds 1 to 8, see finding 27)
   * - 10
     - The packer's per-beat allocation is about 31 gate levels, 3.7 ns
       against 2.5 ns.
     - medium
     - The packer allocates a flit at a time with two cycles per flit and
       per-VC takes precomputed from registered state.
     - ``make synth-unit UNIT=agd_packer SYN_CORES=2
       SYNTH_HIERARCHICAL=1``: 240.8 ps of setup slack at the slow corner
       before placement, under the 250 ps kept for placement at three
       endpoints (see the timing note)
   * - 11
     - After LINK_DOWN and a software retrain, an old AXI read response
       completes a new read that reused its tag, and a cut write burst takes
       the next burst's data.
     - high
     - After LINK_DOWN new AXI requests wait until every older response has
       returned and been discarded. Cut bursts are closed with WSTRB 0 beats.
     - ``link:axi_linkdown_retrain``, ``link_small:axi_linkdown_retrain``,
       ``axi_sub:linkdown``, ``link_mgr:down_retrain`` (pass)

   * - 12
     - MAP carried the receiver's expected seq. It is about 300 flits stale on
       arrival, or wrapped after a resend, and frees live replay entries.
     - high
     - MAP carries no seq. On resuming the transmitter replays every
       unacknowledged flit and the receiver drops duplicates silently.
     - ``replay:resume_dup`` (passes); Murphi replay model (``make model``)
   * - 13
     - Disable with drain completes while the far receive buffer still holds
       messages of the stack, and they are dropped as messages of a disabled
       stack.
     - high
     - Drain also waits, in both directions, until every credit of the
       stack's VCs has been returned.
     - ``link:drain_far_buffer``, ``link:drain_timeout``,
       ``reconfig:far_holds_credits`` (pass); Murphi reconfiguration model
       (``make model``); every ``unpack`` test checks the ``returned`` flag

   * - 14
     - The marker had one epoch field. With the two directions on different
       epochs and both changing maps at once, neither end can report ready for
       the other's epoch, and both hang in ALIGN.
     - high
     - The marker carries the transmit map epoch and, separately, the
       receiver's map epoch with ``rx_ready``. The width field was dropped.
     - ``link:lane_cut_both``, ``link_mgr:retrain_both_ends``
   * - 15
     - R and B responses share VC 2. Stalled read data fills the VC 2 buffer,
       B responses wait behind it, no write tag is freed, and AXI deadlocks.
     - high
     - B responses take no VC 2 credit and land in a 64-entry B store at the
       subordinate, bounded by the write tags. The manager hands an R beat
       to the VC 2 queue only with a credit reserved for it, so a B never
       waits behind an R without credit.
     - ``link:axi_b_under_r_stall``, ``axi_mgr:b_under_r_stall`` (pass)

   * - 16
     - A lane with a bit-error rate of 1e-5 crosses its marker error threshold
       but passes the 512-clock PRBS test about 85% of the time, so the
       retrain keeps it and the spare stays unused.
     - medium
     - A lane over its threshold is marked failed before the map is computed
       and stays out of every map until software or reset clears it.
     - ``link:marginal_lane``, ``link_small:marginal_lane``,
       ``link_mgr:lane_fail`` (pass)

   * - 17
     - At a link reset the surviving end's AXI requests still queued restart
       from their first slot, reach the reset end's manager after it came
       back, and their responses complete new transactions that reused the
       tags.
     - high
     - At a link reset the transmit queues and receive buffers of VCs 0 to 2
       and the B store are emptied at both ends. The subordinate completes
       its transactions with SLVERR, and the manager drains the old ones
       before it takes a new request.
     - ``link:axi_far_reset``, ``link:axi_reset_local``,
       ``axi_mgr:flush_write``, ``axi_sub:flush`` (pass)

   * - 18
     - A disable commits at an end whose own manager keeps answering
       requests from the far end. With the drain done before CFG propose,
       the proposer's drain never completes under far-end load.
     - high
     - The proposer quiesces at commit and sends CFG propose once its own
       messages of the disabled stacks have landed, without waiting for
       VC 2 or its manager. The far end drains before CFG accept, and the
       proposer drains fully after it.
     - ``reconfig:far_load``, ``reconfig:under_load`` (pass); Murphi
       reconfiguration model

   * - 19
     - After an AXI stack enable, the subordinate sends requests at once,
       and the far manager answers under the old epoch, which the own
       receiver still treats as disabled, so the responses are dropped.
     - high
     - The AXI subordinate opens only when the stack is enabled in both the
       transmit and the receive enables.
     - ``link:axi_stack_toggle``, ``link_small:axi_stack_toggle`` (pass)

   * - 20
     - Both ends disable the same lane in one cycle. Each receiver retrains
       for its own map, and the far transmitter's retrain request, queued
       behind other sideband messages, arrives while the receiver is in
       ALIGN on the new map. It starts a second retrain, and the epoch moves
       by 2 where the specification says 1.
     - medium
     - The receiver takes a far retrain request only in ACTIVE. A request
       that meets a retrain in progress was made under the map being
       replaced. A disabled lane still in the new map triggers again from
       ACTIVE.
     - ``link:repair_both_same_cycle``, ``link_small:repair_both_same_cycle``,
       ``link:soak_mixed`` (pass)

   * - 21
     - An AXI stack is disabled while the fabric keeps issuing. The
       subordinate keeps taking AW and AR until its stack acknowledges, so
       the drain never ends.
     - medium
     - The subordinate closes AW and AR in the cycle ``quiesce_req`` rises.
       A request already waiting and an AW whose W beats came first are
       still taken, and everything taken completes.
     - ``axi_sub:close``, ``axi_sub:quiesce``, ``axi_sub:toggle`` (pass)
   * - 22
     - CMD.poison at A, and a retrain started at B while the poisoned flit is
       on the wire. B has left ACTIVE and drops the flit unchecked, the
       replay after the retrain sends a clean copy, and the request is lost:
       B counts no CRC error. A lane cut under the flit can do the same.
     - low
     - The transmitter keeps the seq of the poisoned flit until the far
       receiver NAKs the seq before it or frees it with an ACK. If the
       direction resumes after a retrain with neither seen, the request is
       restored and poisons the first replayed flit. A software retrain at
       A settles the request, because B checks the flit before it learns of
       the retrain.
     - ``link:poison_far_retrain``, ``link:poison_lane_cut`` (pass);
       ``link:poison_near_retrain`` (passes since finding 36);
       ``link:poison``, ``link:poison_retrain``, ``replay:random_errors`` (pass)
   * - 23
     - A lane cut in the cycle in which the end that receives on the cut
       direction commits. Its CFG propose is taken by the sideband 4 cycles
       before the link manager asks for RETRAIN, so RETRAIN waits about
       1,200 cycles for the propose's ACK, and the receiver starts training
       only after RETRAIN is acknowledged. The repair takes 4,395 cycles
       (4,397 to 4,409 in the soak) against the 5,000-cycle target. The MAP
       itself is not delayed in that case. Where the committing end is the
       transmitter, the MAP waits about 130 cycles behind the CFG accept.
     - medium
     - None in the RTL. The arbiter already grants the link manager first
       whenever it asks, so no grant rule helps a message that was taken
       before the request. A hold of the other clients from the ACK of a
       receive RETRAIN until the MAP is taken (ended by the grant of the
       MAP, because a hold ended on the link state let the held message take
       the slot a cycle before the MAP request, which is why the earlier
       attempt cost about 1,000 cycles) gained 130 cycles in both measured
       repairs, but held a far register response for 2,200 cycles and
       failed ``link:repair_remote_burst``, so it was not kept. Cutting the
       frame of a first copy before its stop bit and sending it again after
       the link-manager message would save about 600 cycles in this case,
       and a slot of their own for link-manager messages about 1,200.
     - ``link:repair_commit_queued`` (passes, 4,395 cycles),
       ``link:repair_after_commit`` (passes, 3,335 cycles),
       ``link:repair_remote_burst`` (passes, 3,935 cycles)

   * - 24
     - A retrain starts at the transmitting end (CMD ``retrain``, a disabled
       lane of the transmit map, replay escalation). The transmitter sends
       PRBS at once while the far receiver is still ACTIVE and frames the
       PRBS rows as flits until ``SbRetrain`` arrives about 600 cycles later.
       It counts 8 to 10 CRC errors, reaches its own CRC retrain trigger and
       logs a CRC retrain.
     - medium
     - The transmitter sends two retrain rows (marker layout, sync 0x4B, the
       cause in place of ``rx_map_epoch``) at the flit boundary before its
       first PRBS row. The far receiver stops framing on a retrain row taken
       by majority and enters RETRAIN with the cause it carries. The error
       log entry of a retrain gives its cause.
     - ``link:retrain_command_x32``, ``_x16``, ``_x8``,
       ``link:retrain_lane_x32``, ``_x16``, ``_x8``,
       ``link:retrain_width_x32``, ``_x16``, ``_x8``,
       ``link:retrain_command_ber``, ``link_small:retrain_command_x8``,
       ``link_small:retrain_lane_x8``, ``link_small:retrain_command_ber``

   * - 25
     - The first transmission of a transmitter's ``SbRetrain`` is lost. The
       far receiver retrains by other means, and the retransmission arrives
       after the direction is ACTIVE again on the new map, so a second
       retrain follows.
     - low
     - ``SbRetrain`` names the directions it asks for and the map epoch of
       each at the sending end when the retrain was triggered. A request
       whose epoch is not the current one is dropped for that direction.
     - ``link:retrain_stale_request``

   * - 26
     - A stream or coherence data VC sends alone at x32. Its next message is
       not yet queued when the first beat of a flit is filled, so that beat
       holds 5 slots, is not full and closes the flit. The VC gets 0.5
       messages per cycle where its port and the flit format allow 1.
     - medium
     - A VC alone in taking more than one slot starts its next message with
       one slot at most in the last beat of a flit, and a message pushed in
       the cycle of the beat behind a lone head counts as queued. The
       allocator registers both sets of requests beside the normal ones.
       The ``link:apb_after_reset`` failure seen with this fix was the
       model's (finding 34).
     - ``packer:lone_stream``, ``packer:lone_data``,
       ``link:lone_stream_x32``, ``packer:lone_flush`` (flushes and resets
       while the fill runs)

   * - 27
     - At x8 three stream beats arrive a few cycles apart. Each flit is
       filled as soon as the crossbar has room, so each beat closes a flit
       of its own, and the third waits for two whole flits (41 cycles at
       seed 4).
     - medium
     - With 2-beat flits no new flit is started while the replay engine
       holds back the first beat of the previous flit, nor while the
       previous flit is offered and at most one message waits. The next
       flit then takes every beat queued by then. At seed 5 the first
       flit's beats were taken back to back, so only the second rule
       holds the second beat back. With 8-beat flits no new flit is
       started while the previous flit is offered at one of its first
       five beats and at most one message waits, and the flit being
       filled closes when the last beat of the previous flit is accepted,
       so two messages that end the hold late still make the hand-over.
     - ``link:latency_x32``, ``link:latency_x16``, ``link:latency_x8`` and
       ``link_small:latency_x8`` at seeds 1 to 8,
       ``packer:hand_over_small`` at seeds 1 and 2 (every flit of a lone
       stream against the rule, with and without backpressure)
   * - 28
     - A receiver leaves ACTIVE (CMD ``retrain`` at B, a lane cut) while a
       flit is coming in. The deskew unit completes the flit with zero beats,
       it fails its CRC and B counts a CRC error for a flit it never
       checked. At x8 B counts 2 in ``poison_far_retrain`` and
       ``poison_lane_cut``, where the poison gives 1.
     - low
     - The padding beats are flagged as cut by the deskew unit, and by the
       CRC checker when it pads at a flush. A cut flit gets its own verdict
       and is dropped unchecked, with no CRC error, no NAK and no change to
       the count of consecutive failures. The replay recovers it as any lost
       flit.
     - ``link_small:poison_far_retrain``, ``link_small:poison_lane_cut``,
       ``codec:crc_gen_x32``, ``codec:crc_gen_x8`` (cut verdicts),
       ``replay:random_cut``
   * - 29
     - CMD.poison at A. B checks the poisoned flit, and CMD ``retrain`` at B
       inside the round trip retrains both directions before B's NAK gets
       back. A cannot tell this from a flit dropped unchecked, poisons the
       first replayed flit again and B counts 2 CRC errors for one request.
     - low
     - A poisoned flit carries its CRC inverted and B keeps its seq when it
       counts it. After a retrain with no report A sends the replayed copy
       of that seq as a repeat (CRC XOR 0xFFFF0000), and B takes a repeat
       of a seq it has counted, or one behind its expected seq, as good.
       Copies sent on a NAK or a timer keep their good CRC.
     - ``replay:poison_retrain``, ``replay:poison``, ``codec:crc_gen_x32``,
       ``codec:crc_gen_x8``, ``link:poison_far_retrain``,
       ``link:poison_near_retrain``, ``link:poison_lane_cut``,
       ``link:poison``, ``link:poison_retrain`` and the small-bench poison
       tests
   * - 30
     - Both directions of an end start a retrain in the same cycle (CMD
       ``retrain``, or a receive retrain meeting a transmit retrain). The
       event counter adds 1 to RETRAINS, where each direction's retrain
       counts.
     - low
     - The link manager flags a cycle in which both directions start, and
       the counter adds 2 in that cycle, saturating as before.
     - ``regs:counters``, ``regs_small:counters`` (2 per event with both
       directions); ``link:retrain_command_x32``, ``_x16``, ``_x8`` and
       ``link_small:retrain_command_x8`` require 2 at each end
   * - 31
     - Software lowers ``SB_CFG.retry_max`` while a sideband message is being
       retransmitted, below the retransmissions already made. The retry count
       is compared for equality, so it passes the new limit and wraps, and up
       to 16 more copies go out before the sideband fails.
     - low
     - The retry limit is read at each retransmit timer expiry and compared
       with greater-or-equal, so the first expiry after the change fails the
       sideband. The specification says so under Reliability, and the
       sideband proof now lets ``ctrl`` change in any cycle.
     - ``sideband:retry_limit_lowered``, ``sideband:prove``
   * - 32
     - A REMOTE read is started after the sideband has failed. It ends with
       PSLVERR 6 cycles after its setup phase, 3 more than a local read,
       because the register file hands the access to the remote controller
       from a register a cycle after taking it, and the controller spends a
       busy cycle before it sees the failure. The specification did not say
       when the access is handed over.
     - low
     - The specification now gives the cycles. The register file hands the
       access over straight from the bus in the cycle it takes it from APB,
       and the remote controller ends an access taken on a failed sideband
       in the next cycle, so PREADY comes in the third cycle of the access
       phase, as for a local access.
     - ``link:down_sideband_active``, ``link_small:down_sideband_active``,
       ``regs:remote``

   * - 33
     - ACK progress in two consecutive cycles moves the oldest entry twice,
       and each move reads its first beat from the even bank ahead of the
       write queued there. The next flit writes the bank again while the
       one-entry queue is still full, and the queued beat is lost
       (``queue_overflow`` in the replay buffer, reached by a bounded search
       at step 9). Flits of at least 2 beats never produce such ACKs, but
       nothing in the buffer relied on that.
     - medium
     - A write that has waited one cycle takes its bank ahead of every read,
       so no write waits longer and the queue cannot overflow. A planned read
       that loses its bank this way is reported to the sequencer, which holds
       that beat back for a cycle.
     - ``replay_data:prove`` (no overflow, and every beat that leaves is the
       beat written for its seq, across the seq wrap, for any ACK timing),
       ``replay_window`` proofs (a write waits one cycle at most, no replayed
       beat is held back while trailers are spaced), ``replay`` bench and
       seven link tests
   * - 34
     - With the fix of finding 26, ``link:apb_after_reset`` at seed 1
       reported coherence response 806 delivered where 621 was due. B's
       responses 621 to 805 were lost as the specification allows, in
       flight at a reset of A or taken by B before its link reset, and A's
       response sink then stalled for 1,023 cycles of the next session, so
       the model never matched past them. At the following reset, of B, the
       model made every message up to the newest one A had acknowledged
       (1063) due, which revived the lost ones.
     - medium
     - The link checker records the oldest and the newest message index
       acknowledged in the current session, and a reset makes only that
       range due. No RTL change.
     - ``link:format`` (model check of a message lost at an earlier
       reset), ``link:apb_after_reset``
   * - 35
     - In the small build the allocator takes its requests from the legal
       takes of the cycle. Laid out alone, it misses setup at WC by 15.3 ps
       after routing. Before placement its worst path runs from the
       ``wr_ptr`` port through the per-VC tables, the fill and the merged
       plan to ``plan_ends`` (-56.1 ps).
     - medium
     - Each VC registers the rest of its head and that rest plus all but
       one slot of the next message, with their credit needs. The queued
       count, the push and the credits select the request in the cycle, so
       a pushed message still joins its beat.
     - ``make synth-unit UNIT=agd_packer_alloc SYN_CFG=small SYN_CORES=2``
       (328.3 ps before placement), the ``_small`` packer tests (the
       selected request is checked against the tables),
       ``link_small:latency_x8`` at seeds 1 to 8
   * - 36
     - CMD.poison at A, then CMD.retrain at B and, before B's retrain request
       reaches A, CMD.retrain at A, all while the poisoned flit is on the
       wire. B has left ACTIVE and drops the flit unchecked. A takes its
       command while still ACTIVE, which settled the poisoned flit, so the
       copy after the retrain went out with its good CRC and B counted no
       CRC error (0 for 12 requests in ``replay:poison_both_retrain``).
     - low
     - Only a NAK of the seq before it, or an ACK or NAK that frees it,
       settles a poisoned flit. A software retrain at the transmitting end is
       treated like any other retrain, so the replayed copy goes out as a
       repeat, which B counts if it never checked the poisoned copy and takes
       as good if it did. This replaces the software-retrain exception of
       findings 22 and 29.
     - ``replay:poison_both_retrain``, ``replay:poison_both_retrain_small``,
       ``link:poison_both_retrain``, ``link_small:poison_both_retrain``
       (pass, B counts 1 for the repeat), ``link:poison_near_retrain``
       (passes, B takes the repeat as good)
   * - 37
     - CMD.poison at A twice, the second request taken as A starts the NAK
       replay of the first poisoned seq, so it poisons the replayed copy of
       that seq. B repeats its NAK of the seq before it in every trailer
       until it accepts the seq, and A settles the seq on the first such NAK
       after the second copy has left, though B sent it earlier. A retrain of
       both directions then cuts the second copy before B checks it, and the
       seq is sent again with its good CRC. B counts one CRC error for two
       poisoned flits (12 for 24 in ``replay:poison_same_seq``). Likewise a
       request taken at a resume poisons the replayed copy of a flit that B
       has already accepted. When a second retrain cuts it, its repeat is
       behind B's expected seq and B takes it as good (0 for 12 in
       ``replay:poison_duplicate``).
     - low
     - A request poisons only the first transmission of a new flit, never a
       replayed copy. With that rule alone ``link:poison_retrain`` counted 2
       CRC errors at B in rounds 0 and 2 of 6 (CMD.poison and CMD.retrain in
       one write). The distributor dropped the poisoned last beat of the flit
       in progress and the request was restored (``poison_retry``), but the
       seq stayed kept, so A sent a repeat of it that B counted and then
       poisoned a new flit as well. A poisoned flit dropped by the distributor
       now gives up its kept seq, so no repeat is sent for it, and the
       restored request poisons a later new flit. The
       replay testbench drives ``poison_retry`` from its model of the
       distributor drop. With the new rule a request waits through a replay
       for a new flit, more than 1,300 cycles at 8 lanes in the random tests,
       which therefore send no request while one is held.
     - ``replay:poison_same_seq`` (B counts 24 for 24),
       ``replay:poison_duplicate`` (12 for 12),
       ``replay:poison_retrain_write`` (12 for 12, 6 poisoned flits dropped
       and handed back), their ``_small`` forms and the rest of the replay
       bench pass. ``link:poison_retrain`` passes with 1 CRC error at B in
       each of its 6 rounds, and the other poison tests of ``link`` and
       ``link_small`` pass at seed 1
   * - 38
     - ``link:spec_down_cause_two`` at seed 1: A's lanes to B are cut to 7,
       B's receive direction goes to LINK_DOWN with cause 2, the lanes are
       restored and B writes CMD ``clear_failed`` and ``retrain`` (setup
       phase in cycle 19036). B's receive direction enters TRAIN as
       specified, but the same command pulse reached B's transmit state
       machine, which was ACTIVE and took it as a software retrain. B sent
       RETRAIN with cause 4 and both far directions 8 cycles after the
       write, its transmit map changed in cycle 20843 and RETRAINS read 2.
     - medium
     - The link manager passes CMD ``retrain`` to the transmit direction
       only when it does not take the receive direction out of LINK_DOWN.
       A transmit direction that is down (cause 1 or 3) or already
       retraining ignores the command, as before. The replay engine no
       longer reads the command (finding 36).
     - ``link:spec_down_cause_two`` and ``link_small:spec_down_cause_two``
       (RETRAINS 1, no RETRAIN frame, no map change from B to A), link
       manager assertions on the LINK_DOWN exit, ``link_mgr`` benches
   * - 39
     - ``link:spec_remote_timeout``: with B held in reset, A's remote read
       with its setup phase in cycle 5673 was taken in cycle 5674, but
       PREADY with PSLVERR came in cycle 12077, 6,404 cycles after the
       setup phase where the specification gives 6,403 (5,004 against
       5,003 at SB_CFG ``timeout`` 1,250). The remote timer was cleared in
       the take cycle and reached the limit one cycle after the timeout.
     - low
     - The timer starts at 1 in the take cycle, so it reaches 4 x
       ``timeout`` in the cycle of the timeout and the access ends in the
       next cycle. The remote block asserts that the timer counts the
       cycles since the take.
     - ``link:spec_remote_timeout`` and ``link_small:spec_remote_timeout``,
       ``link:remote_far_reset``, ``reconfig:remote_timeout``, ``regs``
       benches
   * - 40
     - A stack disable waits on a stack that never acknowledges its
       quiesce. After 5,000 clocks of the drain software lowers
       ``DRAIN_CFG.timeout`` from 65,536 to 1,000. The controller compared its
       timer with the limit for equality, so the timer had already passed the
       new limit and ``drain_timeout`` would come only after the 24-bit timer
       wrapped, about 16.8 million clocks later (none in the 2,000 clocks
       after the write).
     - low
     - The timer is compared with greater-or-equal in every cycle, so a limit
       lowered at or below the clocks waited raises ``drain_timeout`` in the
       next cycle. The specification says so under Drain timeout.
     - ``reconfig:drain_timeout_lowered`` (the timeout 1 cycle after the
       write), ``reconfig:drain_timeout``, ``reconfig:drain_timeout_far``
   * - 41
     - Every write tag is in use and an AW waits. The B of one write is taken
       at the port in cycle h. The specification said that the tag returns to
       its list then and that AWREADY drops only while no tag is free, but
       AWREADY stayed low in cycles h+1 and h+2 and rose in h+3. The tag
       state sees the return a cycle late and the next tag is picked a cycle
       ahead, so reads behave the same after their last R beat.
     - low
     - None in the RTL. The pick from registered state keeps the AW and AR
       ready paths short, and two cycles per returned tag cost nothing
       measurable at 64 outstanding. The specification now says that a
       returned tag can be taken from the third cycle after the handshake.
     - ``axi_sub:tag_return`` (the request taken in cycle h+3 in all eight
       rounds), ``axi_sub:tags``
   * - 42
     - ``link:plan_response_first``: COMMIT at A, then a remote read at
       both ends in the same cycle. A's CFG propose is on the sideband from
       cycle 7654, and A's remote read, set up in cycle 7651, is offered to
       the sideband while the propose waits for its ACK. B's read of A
       ends at B's ``sb_tx`` in cycle 8247 and A's response is due a few
       cycles later, but the client offers one
       message at a time and raised a response only when nothing was
       offered. When B's ACK of the propose (cycle 8847) freed the
       sideband, A sent its read from cycle 8855 and the response only from
       cycle 10057, after the read's ACK, about 1,200 cycles late. The
       arbiter was not at fault, because both messages come from client 2.
     - medium
     - A response that falls due while the client offers a request not yet
       taken replaces it in the same cycle, on ``sb_tx_msg`` and in the
       client register, and the request is offered again after it if its
       access still waits. A request already taken is not pre-empted, and
       the link manager keeps its place ahead of both. The client handshake
       assertions of ``agd_sideband`` and ``agd_remote`` allow a waiting
       register request to change into a register response and nothing
       else, and ``agd_remote`` asserts that a message offered while a
       response is due is that response.
     - ``reconfig:remote_response_first`` (failed in all 4 rounds on the
       RTL before the fix, passes at seeds 1 to 3),
       ``link:plan_response_first`` and ``link_small:plan_response_first``
       (pass, A's response from cycle 8855 and 8836),
       ``link:repair_commit_queued`` and ``link:repair_remote_burst``
       (pass, 4,395 and 3,935 cycles as before), mutant rows m23, m24 and
       m64 (killed) and m65 (proved equivalent)
   * - 43
     - ``link:plan_spare_errors`` at seed 1: after CMD ``retrain`` at B
       (PREADY in cycle 14198) B's receive direction is in RETRAIN. A's
       marker run reaches B's pins from cycle 14601 and A's retrain rows in
       cycles 14903 and 14904, and B's LANE_ERR[32] and LANE_ERR[33] count
       3 for each, 6 in all. A counts the same for B's retrain rows after
       CMD ``retrain`` at A, and ``link_small`` the same on spare lane 8.
       The deskew skipped spare marker words in the spare PRBS check only
       in the ALIGN and ACTIVE receive modes. TRAIN and RETRAIN use the
       TRAIN receive mode, where the lanes outside the map are still
       counted, so the two spare marker words and the word after them
       counted as PRBS errors.
     - low
     - Spare marker words are skipped in every receive mode other than
       off, which covers every mode in which a lane reports PRBS errors.
       A real bit error on a spare still counts in each mode. The deskew
       asserts that a reporting mode always skips, and each lane asserts
       that a skipped word reports no error.
     - ``align:spare_skip`` and ``align:spare_skip_small`` (clean spares
       and single bit errors with the receiver in TRAIN while the far end
       sends flits, marker runs and retrain rows, in TRAIN with the far end
       in ALIGN, in ALIGN and in ACTIVE) pass at seeds 1 and 2 and fail on
       the RTL before the fix. ``link:plan_spare_errors`` and
       ``link_small:plan_spare_errors`` pass at seed 1 with every LANE_ERR
       at 0.
   * - 44
     - A clean spare in ACTIVE counts PRBS errors. About one PRBS31 word
       in 2^23 is a valid spare marker word with the lane's own number
       (23 fixed bits), and the checker skipped every such word and held
       its history, so the next word was checked against a prediction one
       word old and counted as an error. That is about 48 counts a second
       per spare at 400 MHz, and with counts restarting only when the
       direction enters ACTIVE, a clean spare passes the default lane error
       threshold of 64 after about 1.4 s and is marked failed, so the
       adapter loses its spares within seconds of link-up.
     - medium
     - A spare marker word is skipped only when it also differs from the
       checker's prediction. A clean PRBS word always equals the
       prediction, so a lookalike is checked as PRBS. A real spare marker
       word equals the prediction only when the next PRBS word is that
       same word (below 1 in 2^23), and then costs one counted error, on
       the first PRBS word after the marker run. The
       specification states the rule under Scrambler and PRBS, and each
       lane asserts that a matching spare marker word is checked and
       passes.
     - ``align:spare_lookalike`` and ``align:spare_lookalike_small``
       place such a word on every spare a few hundred words after the
       checkers lock, in TRAIN with the far end sending PRBS and twice from
       ALIGN into ACTIVE with flits and marker runs, the second time with
       single bit errors. They fail on the RTL before the fix with one
       error per clean spare in each clean phase, and pass at seeds 1 and
       2. The other align tests pass at seed 1. ``plan_spare_errors``,
       ``spare_bringup``, ``spec_spare_disable``, ``marginal_lane``,
       ``lane_cut``, ``counters`` and the ``retrain_lane`` and
       ``retrain_command`` tests of both link benches pass at seed 1.
       Mutant rows m59, m60, m80 and m81 of the two changed files are
       killed.
   * - 45
     - CMD ``retrain`` meets a direction in ALIGN after a repair. In
       ``link:storm_align_rx_retrain`` at seed 1, B writes the command in
       cycle 8930 while its receive direction waits in ALIGN on the repaired
       map. B's receive direction ignores the command and goes ACTIVE, but
       B's ``SbRetrain`` still names A's transmitter, which leaves ALIGN for
       TRAIN and waits for a MAP that never comes. B's transmitter waits in
       ALIGN for a ready that A cannot send, so no flit moves, ``link_up``
       stays high and no LINK_DOWN follows. In ``link:storm_align_retrain``
       A writes the command while its transmitter waits in ALIGN. The
       transmitter stays in ALIGN, B's receiver retrains on the ALIGN rows,
       which pass the PRBS test, and RETRAINS reads 2 at A and 3 at B for 3
       epoch steps.
     - high
     - The specification gives the rule under Map change, repair and
       retrain. CMD ``retrain`` now retrains a direction in ALIGN as well as
       in ACTIVE, the software request keeps one bit per direction and names
       exactly the far directions that pair with the retrained ones, each
       retrained direction waits for the ACK of a request naming it, and a
       MAP already owed is sent before the software request. A first version
       without that order failed ``link:storm_reconfig`` at seed 2: at B the
       request went out in cycle 118993 ahead of a MAP owed since cycle
       117157, A's transmitter took it in TRAIN and ignored it, and later
       followed two MAPs from ALIGN without a retrain (RETRAINS 3 at A for
       4 epoch steps).
     - ``link_mgr:sw_retrain_rx_align``, ``sw_retrain_tx_align`` and
       ``sw_retrain_tx_train`` in both link manager benches,
       ``link:storm_align_rx_retrain``, ``link:storm_align_retrain``, their
       ``link_small`` forms, ``link_small:storm_reset`` at seed 1 (all
       failed before the fix), ``storm_reconfig`` and ``storm_reset`` at
       seeds 1 to 3 (default) and 1 to 2 (small), the retrain, repair,
       link-down, ``lane_cut`` and ``soak_mixed`` tests of both link
       benches, mutant rows m28, m30, m31, m78 and m79

   * - 46
     - CMD ``retrain`` at A and B in the same cycle with every direction
       ACTIVE, and B's ``SbRetrain`` hit by a bit error at A. A's request is
       acknowledged about 1,200 cycles after the command, A's receive
       direction trains on B's PRBS, and its MAP reaches B about 2,330
       cycles after the command. B sends its request again one sideband
       timeout after the first copy, so B's transmitter has its ACK only
       about 3,390 cycles after the command. Bring-up step 4 takes a
       transmitter into ALIGN on MAP, and the CMD rule lets a retrained
       direction train only after the ACK, but the text does not say which
       holds for a transmitter that gets the MAP first. If it enters ALIGN
       and then trains on the ACK, it leaves ALIGN for PRBS after A's
       receiver has aligned. A's receiver in ACTIVE then frames no flit,
       sees no marker row and counts no error, so nothing retrains it. B's
       transmitter waits in TRAIN for a MAP, A's transmitter later waits in
       ALIGN for a ready that B can only send in markers or trailers of the
       direction stuck in TRAIN, and no flit moves while ``link_up`` stays
       high. If the transmitter ignores the MAP instead, A's receiver
       retrains again at its alignment timeout, and one command costs two
       epoch steps and several thousand cycles.
     - high (hang)
     - The design already does this. A transmit direction in RETRAIN that
       receives a MAP enters ALIGN on it whether or not the ACK of its own
       request has come, and in ALIGN the later ACK changes nothing. Map
       change, repair and retrain now states the rule, and says that a
       retrained transmitter sends PRBS from the cycle it enters RETRAIN, after
       its two retrain rows when it leaves ACTIVE.
     - ``link_mgr:sw_retrain_cross_lost`` in both link manager benches (CMD
       ``retrain`` at both ends in one cycle with every direction ACTIVE and
       B's ``SbRetrain`` corrupted once on the wire: B's transmitter enters
       ALIGN once, from RETRAIN on A's MAP, both ends count 2 retrains and each
       epoch moves by 1) passes at seed 1. The link tests
       ``review_retrain_cross``, ``review_retrain_cross_lost_a`` and
       ``review_retrain_cross_clean`` cover the case at the top and were not
       run with this change.

   * - 47
     - B lowers ``max_width`` and A's transmitter enters ALIGN on B's new
       map. The first marker row reaches B with a bit error on one lane, B's
       deskew overflows and waits for the next marker row, and CMD
       ``retrain`` at A within those 32 rows retrains A's transmitter from
       ALIGN. If it leaves the ALIGN rows at once, as the second reason given
       for the rule requires, B never aligns. A's ``SbRetrain`` (``far_rx``,
       ``tx_epoch`` the new epoch) follows A's ACK of the MAP and reaches B
       about 1,200 cycles after the command, with B's receive direction
       still in ALIGN. A request for a receive direction is taken only in
       ACTIVE, so B drops it. The reason given for that rule, that any other
       request was made under a map that a retrain has replaced or is
       replacing, does not hold here, because the request was made under the
       map B is aligning on. B leaves ALIGN only at its alignment timeout,
       one sideband timeout after the ACK of its MAP, retrains with cause 2
       where the software cause 4 is due, and traffic resumes about 2,000
       cycles later than with the request taken.
     - low (wrong status, delay)
     - Fixed as proposed. The receive direction now takes a request for itself
       in ALIGN as well as in ACTIVE when ``tx_epoch`` equals the epoch of its
       map, and retrains at once with the request's cause and without waiting
       for an ACK. A stale request carries an older epoch and is still dropped.
       Map change, repair and retrain states the rule, and the receive state
       machine asserts it.
     - ``link_mgr:sw_retrain_far_align`` in both link manager benches (B's
       receiver retrains on CRC errors and is held in ALIGN with a 20,000-clock
       sideband timeout at B, then CMD ``retrain`` at A: B's receiver must
       leave ALIGN for RETRAIN within 4,000 cycles, on the new epoch, and each
       end counts 3 retrains) passes at seed 1, leaving ALIGN after 1,123
       cycles, and fails on the RTL before the fix, where the receiver stays in
       ALIGN until its alignment timeout. The other link manager tests pass at
       seed 1 and the listed seeds. The default link bench passes every listed
       run (157) on a model verilated from this RTL before the last change to
       the assertions of the drain timer. The link_small bench was not run.
       Mutant rows m28 and m30 are killed.

   * - 48
     - Both receive directions are in LINK_DOWN with cause 2 after a cut,
       and the lanes are mended. A writes CMD ``clear_failed`` and
       ``retrain``, A's receive direction trains and sends MAP, and B's
       transmitter enters ALIGN. It stays there, because A's ready can
       travel only in markers of A's transmit direction, which is still in
       TRAIN. B then writes the same command, as Leaving LINK_DOWN requires.
       Map change, repair and retrain says that the command retrains every
       direction in ALIGN or ACTIVE, so B's transmitter retrains, B sends
       ``SbRetrain`` with ``far_rx``, and A's receive direction, aligned on
       that epoch, retrains as well. Leaving LINK_DOWN says that no
       ``SbRetrain`` is sent and the transmit direction is not retrained
       (finding 38). RETRAINS at B reads 2 or 1, and the epoch from B to A
       moves by 2 or 1, depending on the section read.
     - low (wrong count, spec ambiguity)
     - The design already has the exception. A CMD ``retrain`` that takes the
       receive direction out of LINK_DOWN retrains that direction alone, and
       the transmit direction keeps its state, ALIGN included, with no
       ``SbRetrain``. The CMD rule under Map change, repair and retrain now
       names the exception, so RETRAINS at B reads 1 and the epoch from B to A
       moves by 1.
     - ``link_mgr:down_retrain`` (B's transmitter in ALIGN when B writes the
       command: one retrain and one epoch step at each end) passes at seed 1 in
       both link manager benches.

   * - 49
     - B's CFG propose has just been taken by the sideband when B's receive
       direction finishes TRAIN, so its MAP is owed for about 1,200 cycles,
       with B's receiver in ALIGN and A's transmitter in TRAIN. Software at B
       then disables a lane of the new map, or writes ``max_width``, which
       retrains the receive direction. The order of an owed MAP and the new
       ``SbRetrain`` is given only for CMD ``retrain``, and the text does not
       say whether a software map change retrains a receive direction in
       ALIGN at all. If the request goes first, A's transmitter ignores it in
       TRAIN and then follows the MAP into ALIGN, B's receiver trains on
       ALIGN rows, which pass the PRBS test, and A follows the next MAP from
       ALIGN without a retrain. That is the failure of the first version of
       the fix of finding 45 (RETRAINS 3 at A for 4 epoch steps).
     - low (wrong count)
     - The design already sends an owed MAP first for every retrain, because
       the link manager sends its messages in the order HELLO, PARAM, MAP, the
       request of CMD ``retrain``, the request of a receive retrain, the
       request of a transmit retrain. A software map change retrains a
       direction only from ACTIVE, so a change made in TRAIN, RETRAIN or ALIGN
       retrains it once it is ACTIVE, unless the map computed in TRAIN already
       satisfies it. Map change, repair and retrain now gives the order for a
       retrain of any cause and the states.
     - Specification only. ``link_mgr:max_width_live``, ``lane_disable_live``
       and ``sw_retrain_rx_align`` pass at seed 1 in both link manager benches.

   * - 50
     - B drains for a stack disable with ``DRAIN_CFG.timeout`` at 65,536.
       After 5,000 clocks software writes 1,000, and the PREADY of the write
       falls in the cycle in which the last credit of the stack returns, so
       the drain completes in that cycle. The new paragraph raises
       ``drain_timeout`` in the next cycle, because the compare is made in
       every cycle, while the paragraph before raises it only without the
       drain completing. The same holds when the timer reaches an unchanged
       limit in the cycle of completion. That paragraph also says that after
       the timeout only a link reset or a reset ends the wait, so a drain
       that completes at or after the timeout would never send CFG accept
       and the commit would stay pending at both ends. ``link:drain_timeout``
       expects the disable to complete once the sink opens.
     - low (spec ambiguity, a hang in one reading)
     - The design already ended the wait on a drain that completes after
       ``drain_timeout`` (CFG accept or the switch follows as usual), but it
       raised the timeout when the compare passed in the cycle in which the
       drain completed or in the next, before the wait ended. The drain timer
       now raises nothing in those two cycles, and the assertion of the compare
       takes the same exception. Drain timeout states both rules and that only
       a link reset or a reset ends a wait whose drain never completes.
     - ``reconfig:drain_done_at_timeout`` (the stuck end's drain completes in
       the cycle in which a limit of 1,000 arrives after 5,000 clocks of
       waiting: no ``drain_timeout`` and the disable completes) fails on the
       RTL before the fix with one timeout and passes at seed 1.
       ``reconfig:drain_after_timeout`` (the drain completes 500 clocks after
       the timeout and the disable completes, with one timeout) passes at seed
       1, and so do the other reconfig tests. The default link bench passes
       every listed run (157) on a model verilated from this RTL before the
       last change to the assertions of the drain timer. The link_small bench
       was not run. Mutant rows m35, m36 and m37 are killed.

   * - 51
     - Both ends set up a REMOTE read in the same cycle with both sidebands
       idle. Each request is taken at once and the frames cross, so each end
       receives the far request while its own waits for its ACK, and each
       response goes out after that ACK, about 1,200 cycles after its own
       request. Who meets whom says that each end sends its response ahead
       of its own request, and Remote register access says the same of every
       response, but a message once taken is never pre-empted, so the
       request goes first. The text does not say in port terms when the
       sideband takes a message, nor in which cycle after the request frame
       a response falls due, so a model cannot order the two frames on
       ``sb_tx`` when they fall close together (finding 42).
     - low (spec ambiguity)
     - Specification only, the design matches the proposal. Reliability under
       Sideband now gives the take as a port event: an own message ends in
       cycle t + 592 after the ACK's start bit is first low at ``sb_rx`` in
       cycle t, and the next message can be taken from t + 593. Remote register
       access says that a response goes ahead of an own request only while the
       sideband has not taken it, that a request already taken is sent and
       acknowledged first, with the response offered from t + 595, and gives a
       + 2 (offered) and a + 4 (start bit on ``sb_tx``) for a request handed
       over in cycle a and s + 596 for the response to a request frame starting
       in cycle s. Who meets whom says that the requests cross and each
       response follows its end's request. Each cycle figure was seen in a
       simulation of two sideband controllers with their remote controllers,
       wired back to back, and a register file model that answers two cycles
       after its handshake. That simulation is not part of the suite.
     - ``reconfig:remote_cross`` (both ends read at once with idle sidebands,
       three rounds: each end receives the far request before the far response
       and both reads return the far register) passes at seed 1. The link test
       ``review_remote_cross`` covers the case at the top and was not run with
       this change.

   * - 52
     - A's REMOTE read ends with B's response arriving in cycle r. A's ACK
       of the response takes a bit error, so B keeps the response in flight
       and sends it again one sideband timeout later, about r + 1,600.
       Software at A issues a REMOTE write at once, and its frame reaches B
       about r + 1,200. B drops a far request that arrives while an earlier
       one is still being answered, but the text does not say whether
       answering ends when the response is handed to the sideband or when
       it is acknowledged. In the second reading B acknowledges the write's
       frame, never answers it, and A's write ends with PSLVERR and
       ``remote_timeout`` 6,400 cycles after the take without having been
       performed, after a single lost ACK that the retransmission should
       absorb.
     - medium (wrong status, write lost)
     - The design already ends answering when the response is offered to the
       sideband. The remote controller clears its busy flag in the cycle it
       raises the response, so a later far request is served, and its response
       is raised once the older one has been acknowledged. Remote register
       access now says so, and says that the requester acknowledges the
       repeated copy as a sideband duplicate without acting on it.
     - ``reconfig:remote_ack_lost`` (A's wire cut for the whole ACK frame of
       B's read response, then a REMOTE write from A that reaches B before the
       repeated copy: the write is performed, ends without PSLVERR more than
       one sideband timeout after the read response, and each end acts on
       exactly two register messages) passes at seed 1, as it does on the RTL
       without the changes of findings 47, 50 and 53. The link test
       ``review_remote_ack_lost`` covers the case at the top and was not run
       with this change.

   * - 53
     - A spare goes stuck while it carries a spare marker word, so its
       receiver sees that valid word with the lane's own number in every
       cycle (the PHY model's stuck lane holds a constant word with valid
       high). The checker skips every copy, because each differs from the
       prediction, and keeps its history and its lock, so the lane counts
       no error in any mode. Deskew and alignment says that a stuck lane
       never passes the PRBS test and that a stuck lane outside the map adds
       at most 8 errors, but this lane stays locked with a count of 0 and is
       usable at the next TRAIN. If it is the first spare, the next repair
       puts it in the map, it shows no map marker in ALIGN, two overflows
       name it and mark it failed, and the direction retrains a second time,
       about 2,400 cycles more than one repair and past the 5,000-cycle
       target.
     - medium (dead spare reported healthy, missed target)
     - Fixed without a bound on marker runs, which the specification cannot
       give for ACTIVE, where a flit boundary with no flit is filled with
       marker rows. While the receive direction is in TRAIN or RETRAIN, each
       lane counts the spare marker words skipped in a row, and after 8 it
       holds its checker unlocked without counting errors. During the PRBS test
       the far transmitter sends at most its two retrain rows in a row, so a
       spare stuck on its own spare marker word is never locked at the end of
       the test, is not usable and never enters a map, and the repair takes the
       next spare. The lock wait of each TRAIN then runs to its limit (512
       clocks by default), as for any candidate lane that never locks, because
       nothing marks the stuck spare failed. In ALIGN and ACTIVE the stuck
       spare still keeps its lock and counts nothing, so LANE_ERR stays 0 and
       it is found only at the next TRAIN of its direction. A clean spare that meets a longer marker run in
       RETRAIN locks again on the next 8 PRBS words. Deskew and alignment
       states the rule, and each lane asserts that the checker is unlocked
       after such a run.
     - ``align:spare_stuck`` and ``align:spare_stuck_small`` (a spare stuck on
       its own spare marker word from a marker row in ACTIVE with flits, then
       retrain rows and 300 rows of PRBS with the receiver in TRAIN: the stuck
       spare is never locked from the 28th row on and no spare counts an error,
       then a 40-row marker run in RETRAIN after which every spare is locked
       again) pass at seed 1 and fail on the RTL before the fix. The other
       align tests pass at seed 1. The default link bench passes every listed
       run (157) on a model verilated from this RTL before the last change to
       the assertions of the drain timer. The link_small bench was not run.
       Mutant rows m14, m15, m18, m59 and m60 are killed. The link test
       ``review_spare_stuck_marker`` covers the case at the top. With this
       change its repair takes 3,195 cycles and the stuck spare stays out of
       the map, and it still fails in both benches, listed as a known issue,
       because the spare counts no error while ACTIVE (``make test`` at
       ``051a2d1``).

   * - 54
     - The case of finding 23 (B's CFG propose taken just before B asks for
       RETRAIN, 4,395 cycles) with a REMOTE read from A whose request frame
       is on A's wire when B's RETRAIN arrives. A's ACK of the RETRAIN waits
       for that frame to end, up to 592 clocks. B's response falls due
       meanwhile and is taken as soon as the RETRAIN's ACK frees B's
       sideband, because the link manager has nothing queued until the PRBS
       test ends. The MAP is ready about 530 clocks later and waits for the
       response's ACK, about 670 clocks more. The repair then takes about
       4,395 + 592 + 670 = 5,660 cycles against the 5,000-cycle target. A
       REMOTE request of B taken just before the RETRAIN delays it like the
       propose, so two ends polling each other's registers during a cut are
       enough. ``link:repair_remote_burst`` measured 3,935 cycles, so it did
       not hit this phase.
     - medium (missed target)
     - Not made. A second message in flight needs its own tag space, retransmit
       timer and retry count in the sideband, a second ACK state at the far
       end, changes to the duplicate and done rules of Reliability and to every
       client, and new proofs and tests, which is an architecture change. The
       row's arithmetic stands: 4,395 + 592 + 670 = 5,657 cycles, 657 over the
       5,000-cycle repair target. With the proposed slot the MAP would still
       wait for the response frame already on the wire, about 600 - 530 = 70
       clocks, and the RETRAIN for A's request frame (592), so the case would
       take about 4,395 + 592 + 70 = 5,057 cycles unless the wait for the CFG
       propose of finding 23 shrinks as well. The finding stays open with the
       repair target at risk whenever REMOTE traffic meets a repair.
     - The link test ``review_repair_remote_cross`` covers the case at the top
       and fails in both benches, listed as a known issue (worst repair 6,183
       cycles in the default bench and 6,165 in the small bench).

   * - 55
     - Every write tag is in use when the link goes down, the link comes
       back after CMD ``retrain``, and the last old B is discarded in cycle
       d. Or, after a link reset, the fabric takes the last SLVERR B in cycle
       h, after the link is up, while every tag was freed at the reset. The
       rule of finding 41 gives the third cycle after a handshake at the
       port for a tag returned by its last R beat or its B. A discarded
       response has no handshake and the tags freed at a link reset were not
       returned by one, so the first cycle in which AWREADY may rise is not
       given in either case. In LINK_DOWN the B handshake of an SLVERR
       completion also meets two rules, one returning the tag at the
       handshake and one keeping the tags of outstanding transactions.
     - low (spec ambiguity)
     - Specification only. Subordinate gives the rule the design implements: a
       tag returns once its response has arrived, delivered or discarded, and
       its last R beat or B, real or SLVERR, has been taken at the port, and it
       can be taken from the third cycle after the later of the two. Link down,
       link reset and stack disable says that an SLVERR completion in LINK_DOWN
       returns no tag by itself, that AWREADY and ARREADY rise no earlier than
       the third cycle after the last discard or completion after a retrain out
       of LINK_DOWN, and no earlier than the second cycle after the last SLVERR
       completion after a link reset, where the tags were freed at once. A
       monitor added to the AXI subordinate bench outside the suite saw the
       hold end exactly 3 cycles after the last discard in ``linkdown`` at seed
       1 and 2 cycles after the last completion in the first link reset of
       ``flush`` at seed 1. In the third link reset of that test the hold
       lasted until 4 cycles after the write data side had no burst left owed
       at the port, 334 cycles after the last completion. The specification
       does not name that wait yet.
     - ``axi_sub:tag_return`` covers the handshake case (passes, not rerun
       here). No test of the suite measures the cycle after a discard or after
       a link reset.

   * - 56
     - FAST_CAP is written with 0 at both ends, and snoops and responses are
       offered every cycle. The fast path serves VCs 4 and 5 only while the
       count is below the cap, and they have no place in the ring, so no slot
       of either is ever packed. The port takes 4 or 5 messages of each, then
       holds ``snp_ready`` and ``rsp_ready`` low for good.
     - high (hang)
     - A cap of 0 counts as 1, as a weight of 0 already does. The allocator
       stores 1 when 0 is written (Arbitration, FAST_CAP row).
     - ``packer:fast_cap_zero`` and ``packer:fast_cap_zero_small``,
       ``link:hazard_fast_cap_zero`` and ``link_small:hazard_fast_cap_zero``
   * - 57
     - End P disables the AXI stack while one of its lanes is cut and its
       subordinate has just taken a read. The read's flit waits in P's replay
       buffer for the retrain. F takes CFG propose, finds its own drain
       complete because its manager has nothing from P yet, accepts and
       switches. The read then reaches F's manager, and its R beats travel in
       flits of the epoch that disables the stack and are dropped at P. P's
       drain never completes and both ends stay pending until a link reset.
       A write loses its B the same way.
     - high (lost response, hang)
     - The proposer sends CFG propose only once every message that the ports
       of the disabled stacks took has reached the far port: the quiesce
       handshake done, the queues of VCs 0 and 1 (AXI), 3 to 6 (coherence)
       and 7 (stream) empty and all their credits back. VC 2 and the manager
       are left to the drain after CFG accept. The far drain then waits for
       the responses, which travel under the old epoch. The wait is timed
       like a drain and takes part in the contest of both ends committing
       (Stack enable and disable, Drain timeout, Both ends committing).
     - ``reconfig:propose_axi_credit``, ``reconfig:propose_coh_stream_credit``,
       ``reconfig:propose_skips_vc2``, ``reconfig:propose_wait_timeout``,
       ``reconfig:propose_wait_link_reset``, ``reconfig:contest_waiting``,
       ``reconfig:contest_waiting_loses``, ``hazard_axi_disable_read`` and
       ``hazard_axi_disable_write`` in both link benches. The Murphi
       reconfiguration model has the new rule but no responses, so it cannot
       show the fault.
   * - 58
     - End R is reset while its REMOTE write of 0x853B657D to the far WRR is
       on ``sb_tx``, at message bit 43. The far receiver reads the first 43
       bits followed by ones through the CRC and the stop bit. The CRC-8 of
       that message is 0xFF, so the frame is good and the far end writes
       0xFFFB657D. About one write in eight has such a cut point, and any
       message type can be hit, a MAP with an all-ones payload among them.
     - high (acts on a message never sent)
     - The stop bit is 0, so a tail of ones never forms a good frame. A frame
       cancelled by a link reset ends with a stop bit of 1 (Sideband).
     - ``sideband:cut_frame``, ``hazard_sideband_reset_cut`` and
       ``hazard_sideband_reset_map`` in both link benches
   * - 59
     - A lane gets 13 errors in the counting window of the PRBS test with a
       threshold of 4. The map leaves it out, as it should, but the counts
       are cleared one cycle after the direction enters ACTIVE, and in that
       cycle the lane is over its threshold, so it is marked failed with an
       interrupt and a code-7 entry, and stays out after a clean retrain.
       Any burst in the PRBS test of a retrain retires a lane or spare.
     - medium (lane lost until software clears it)
     - The lane counts count only in the PRBS test and in ACTIVE, and start
       from 0 in both, so only errors counted in ACTIVE can mark a lane (Map
       change, repair and retrain).
     - ``link_mgr:prbs_count_active`` and ``link_mgr_small:prbs_count_active``,
       ``hazard_prbs_burst`` in both link benches
   * - 60
     - The receive direction of end Y enters LINK_DOWN with cause 2, software
       clears IRQ_STATUS, and then Y's sideband fails, so its transmit
       direction enters LINK_DOWN with cause 3. The event was the rising edge
       of the OR of both directions, so the second one sets no interrupt and
       writes no log entry.
     - medium (event lost)
     - The link manager signals each direction entering LINK_DOWN with the
       cause it entered with, and the log keeps a waiting flag per direction
       (Interrupts, Error log).
     - ``link_mgr:down_each``, ``link_mgr:down_both``, ``regs:down_events``
       and their small-configuration runs, ``hazard_second_down`` in both
       link benches
   * - 61
     - End R is reset for 3 to 12 cycles while a far frame is on its
       ``sb_rx``, 330 to 420 cycles after its start bit. R hunted for a start
       bit from the first cycle after reset, so a falling edge inside the far
       frame started a frame, and the receiver could stay busy past the start
       bits of the far frames that follow at the minimum spacing.
     - medium (bring-up delayed by a sideband timeout)
     - After reset the receiver takes no start bit until ``sb_rx`` has been
       high for 592 consecutive cycles, which no frame with a 0 stop bit
       contains (Sideband, Framing and timing). Finding 63 gives the timing
       of the first frame.
     - ``sideband:reset_in_frame`` and ``sideband:in_step`` (fail on the
       earlier RTL), ``hazard_reset_far_frame`` in both link benches. The
       link test did not see the repeated HELLO on the earlier RTL, because
       R's HELLO reached the far end before its response was due again, and
       it failed there only on the cycle of the first frame.
   * - 62
     - ``make lint`` and ``make elab`` read the default top alone. slang stops
       on the 8-lane top (the build of the layouts and the gate-level tests)
       with "sequence can never be matched" on an assertion of the allocator
       whose condition is a constant 0 in that configuration.
     - low (check not run)
     - Both lint tools and elaboration read both shipped tops. The assertion
       is built only where its condition can hold, and the 8-beat build keeps
       its own start-hold check.
     - ``make lint elab``
   * - 63
     - One lane of end X's transmit map is cut, and within 3,500 cycles end R
       is reset for 2 to 21 cycles while the far wire is idle. The far end
       then starts a queued frame (the RETRAIN of the repair) in R's first
       slot. R's transmitter waited for 592 idle cycles on its ``sb_rx``, so
       its HELLO started 595 cycles after that frame instead of in its fixed
       cycle, and traffic on the repaired map resumed up to 8,084 cycles after
       the end of the reset, above the 7,844 cycles listed for that case.
     - medium (bring-up after a reset delayed by 590 to 1,190 cycles)
     - The first frame starts in cycle 602 whatever ``sb_rx`` carries. A HELLO
       carries ``out_of_step`` while its sender's receiver is out of step, the
       end that takes it starts its next frame only after 601 cycles of
       ``sb_tx`` high, so the reset end is in step when the ACK comes, and
       such a HELLO waits 601 clocks longer for its ACK (Sideband, Framing and
       timing, Reliability).
     - ``sideband:hello_fixed_cycle``, ``sideband:out_of_step_hold``,
       ``sideband:late_timeout`` and ``hazard_reset_quiet_wire`` in both
       link benches (fail on the earlier RTL); ``hazard_reset_repair`` and
       ``hazard_reset_repair_any`` at seeds 1 to 32 in both benches, in
       which a reset of the receiving end stays within 7,844 cycles (see
       finding 67)
   * - 64
     - The two ends leave reset 10 or more cycles apart, plus the wire delay.
       The earlier end's first HELLO starts before the later end's receiver
       is in step and is lost, and it goes again only after the sideband
       timeout. Meanwhile its gate drops the far PARAM, and the later end then
       sends HELLO and PARAM again, so the two ends finish PARAM about 2,800
       and 4,500 cycles later than after resets in the same cycle. The text
       said that each end acts on exactly one HELLO whenever both are reset
       at once.
     - low (bring-up delayed, nothing lost)
     - The specification states when the HELLOs cross and that the first
       HELLO is otherwise lost and sent again after the timeout (Link reset,
       Who meets whom). The loss predates finding 63, and no faster recovery
       is built.
     - none, worked through the specification only
   * - 65
     - The Who meets whom entry for frames sent in the same cycle put every
       ACK at the next frame boundary, which the quiet run after a HELLO with
       ``out_of_step`` contradicts. The text also did not say whether a HELLO
       sent again in PARAM carries ``just_reset``. Read as set, such a HELLO
       reaching a far end past PARAM makes it perform a link reset and clear
       the far PARAM it holds, and both ends then wait for good.
     - medium (hang under one reading of the text)
     - Who meets whom names the quiet run. Bring-up says that a HELLO sent
       again in PARAM or at a link reset has ``just_reset`` clear, and that a
       sideband retransmission repeats a HELLO unchanged but for
       ``out_of_step``.
     - none, text only
   * - 66
     - Both ends leave reset in the same cycle after a reset of L cycles, with
       frames on both wires and a wire delay above L + 9 cycles. Each
       receiver is still out of step when its own HELLO starts, so both
       HELLOs carry ``out_of_step`` and both ACKs wait for the quiet run,
       about 570 cycles longer than needed.
     - low (bring-up delayed once by about 570 cycles)
     - None. The flag is taken when the frame starts, because its CRC is
       formed then. The cost is listed in the README.
     - none, worked through the specification only
   * - 67
     - A lane of end X's transmit map is cut and end X, the transmitting end
       of the cut direction, is reset within 3,500 cycles. Where the reset
       cuts X's ACK of the far RETRAIN or MAP, the far end sends that message
       again one sideband timeout later, and the copy is on its wire when
       X's HELLO arrives, so the ACK of the HELLO waits for the end of that
       frame. Where a far frame falls in X's first slot, the far end holds
       its ACK of the out-of-step HELLO for the quiet run. The repair then
       takes up to 8,395 cycles from the end of the reset, over the 7,844
       cycles listed for a repair met by a reset.
     - low (repair met by a reset delayed by up to 600 cycles)
     - Own messages wait while a far frame that reads as a HELLO arrives
       (Sideband, Reliability). The far copy then waits, the ACK of the
       HELLO starts in s + 593 and the link reset cancels the copy. The hold
       of the ACK after a far frame in the first slot is not mended (finding
       68).
     - ``hazard_reset_far_resend`` in both link benches and
       ``sideband:reset_hello_hold`` (fail on the earlier RTL);
       ``hazard_reset_repair`` and ``hazard_reset_repair_any`` at seeds 1
       to 32 in both benches, in which the first position no longer occurs
   * - 68
     - The far end sends a frame that reaches the reset end's ``sb_rx`` in
       its cycle X of the first slot, before its receiver is in step. The
       HELLO then carries ``out_of_step``, and the far end holds its ACK
       until its ``sb_tx`` has been high for 601 cycles, X - 10 cycles after
       the HELLO arrives. The frame is the far MAP of the repair, the far
       RETRAIN sent when the reset end's lanes go dark one channel delay
       after the reset, or a far frame that waits for the slot boundary
       behind the far ACK of the reset end's last message, which puts X near
       590. The bring-up had less than 50 cycles to spare below the 7,844
       cycles listed for a repair met by a reset, because its lock wait ran
       512 + 1,600 clocks for the cut lane, so the repair took up to 8,374
       cycles.
     - low (repair met by a reset delayed by up to about 580 cycles)
     - The hold stays, because the reset end takes a start bit only after
       592 high cycles that follow the far frame. The long lock wait of a
       bring-up now ends 512 clocks after the first lock of any candidate
       lane (Bring-up, step 2), which takes 1,584 cycles off a bring-up with
       a cut lane when the far transmitter is already sending PRBS. A reset
       of the transmitting end takes 6,212 cycles, 6,790 with X at 588, and
       a reset of the receiving end up to 7,479.
     - ``hazard_reset_first_slot`` and ``hazard_reset_late_far_frame`` in
       both link benches (fail on the earlier RTL) and ``link_mgr``
       ``lock_wait_*``; ``hazard_reset_repair`` and
       ``hazard_reset_repair_any`` at seeds 1 to 32 in both benches, none
       over 7,844 cycles
   * - 69
     - End X is reset twice, and the far end Y is past PARAM. Y's ACK of
       X's first HELLO waits for the quiet run after an own frame of Y, and
       X's second reset comes before it. X's second HELLO has the same tag 0,
       and the old ACK, with ``acked_hello`` set, reaches X once its receiver
       is in step and ends the second HELLO, which Reliability rules out.
     - low (rule broken, no loss shown)
     - None. In the case worked Y still takes the second HELLO, and when it
       is lost both ends still finish PARAM, because Y acted on the first
       one. An ACK of a HELLO could be taken only when its start bit arrives
       at least 592 cycles after the HELLO's start bit left, which is not
       built.
     - none, worked through the specification only
   * - 70
     - The text said that a REMOTE access on an idle sideband has its start
       bit out from cycle a + 4, which the hold of own messages while a far
       HELLO arrives contradicts. The new rule gave the link reset as its
       reason, which does not hold in PARAM, and did not name the hold for a
       HELLO without ``just_reset`` or with a bad CRC. Who meets whom had no
       entry for it.
     - low (text)
     - Remote register access names the exception, the Reliability item
       covers PARAM and bad frames, and Who meets whom has the entry.
     - none, text only
   * - 71
     - A first lock of the long wait after clock 1,600 of TRAIN. The text
       gave two ends for the wait, the PRBS test time after the lock and the
       PRBS test time plus the sideband timeout, and the first version of the
       rule took the later one. With the two ends leaving reset apart
       (finding 64) and the cut lane toward the earlier end, its MAP then
       missed its slot, about 890 cycles later than under the old wait.
     - medium (bring-up longer than before the rule)
     - The PRBS test time plus the sideband timeout bounds every long wait,
       and a lock only ends it earlier (Bring-up, step 2). The timer keeps
       its 17 bits.
     - ``link_mgr:lock_wait_first_lock`` with the first lock in clocks 1,601
       and 2,000 (failed on the first version of the rule)
   * - 72
     - A retrain in which 27 of 34 lanes die fails its first attempt, and
       the text counted the long wait of the next attempt from the clocks of
       TRAIN, which the direction entered 1,024 clocks earlier. A model of
       the text could then end the wait at once, up to 1,584 clocks before
       the design.
     - low (text)
     - Each attempt counts the clocks of its wait from 0, in TRAIN as in
       RETRAIN (Bring-up, step 2).
     - ``link_mgr:lock_wait_retry``
