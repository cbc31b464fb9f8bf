Formal proofs
=============

We prove with SymbiYosys the properties that simulation is most likely to
miss: the replay sequence window and its wrap on both sides of the link,
replay progress and escalation, credit conservation and credit return,
message order through the FIFOs, the transmit queues and the receive
buffers, AXI tag ownership and per-ID response order, and exactly-once
handling of sideband messages, and flit data through the replay buffer and
its write queues. Each proof is a harness in
``dv/formal`` that instantiates one RTL module, drives every input freely
apart from the assumptions listed below, and keeps its own model of the
specification. The harness states each property as an immediate assertion
that Yosys reads. Every property also exists as a concurrent assertion in the
ASSERTIONS section of the module, so Verilator checks it in every bench that
builds the module. The exceptions (two counted bounds, the token orders,
the replay data and the sideband timeout) are named below.

``make formal`` runs every task in turn through ``dv/formal/run.sh``, with the
work directories and logs placed in ``build/formal``. ``FORMAL="credit:prove"``
runs only the named tasks. A task passes only when SymbiYosys ends with
``DONE (PASS)``. A failed or undecided induction, an unreached cover
statement, a tool error, a missing ``sby`` and a task still running after
600 s (``FORMAL_TIMEOUT``) all fail the target.

Harnesses
---------

The RTL is read with ``SYNTHESIS`` defined, so the concurrent assertions and
the macro instances of the RAM wrappers are left out. At a replay depth of 4
the replay buffer is built from flops and takes part in the proof. At 128
entries the wrapper instantiates macros, and we read the port stubs of the
macros and cut their outputs to free inputs. That is sound because no window
property reads flit data. The data harness runs at 4 entries only.

.. list-table::
   :header-rows: 1

   * - Harness
     - Module
     - Configuration
     - Assumptions
   * - ``agd_replay_window_fv``
     - ``agd_replay_tx``
     - 32 lanes (2 beats per flit) with a 4-entry and a 128-entry replay
       buffer, 16 lanes (4 beats per flit) and 8 lanes (8 beats per flit)
       with 128 entries
     - ``beat_rows`` is 1, 2 or 4 and ``take_wait`` is below it
   * - ``agd_replay_data_fv``
     - ``agd_replay_tx``
     - 32 lanes with a 4-entry replay buffer. The packer beat carries an
       8-bit word and the rest is tied to 0, and the idle slot counts are
       tied to 0.
     - as ``agd_replay_window_fv``
   * - ``agd_replay_rx_fv``
     - ``agd_replay_rx``
     - the default configuration (the receiver has no size of its own)
     - at most one of ``rx_crc_ok``, ``rx_crc_poison``, ``rx_crc_repeat``
       and ``rx_cut`` on a last beat, as the CRC checker gives them
   * - ``agd_credit_fv``
     - ``agd_credit``
     - 16-entry receive buffers (the smallest the module allows), 32 lanes,
       all 8 VCs
     - ``take`` never exceeds ``avail``, ``free_entries`` never exceeds the
       depth, the far buffer frees only messages it holds
   * - ``agd_fifo_order_fv``
     - ``agd_fifo``, ``agd_skid``
     - 4-bit data, FIFO depths 3 and 4, the two-entry skid buffer
     - none
   * - ``agd_credit_return_fv``
     - ``agd_credit``
     - as ``agd_credit_fv``, one VC of the 8 chosen freely and then held
     - as ``agd_credit_fv``, and ``adv_taken`` never in two consecutive
       cycles (one trailer per flit of at least 2 beats)
   * - ``agd_packer_queue_fv``
     - ``agd_packer_queue``
     - 8 lanes (2 slots per beat), 4 entries, VC 2 (AXI responses of 1 or
       5 slots, emptied by a flush), VC 6 (5 slots) and VC 3 (1 slot)
     - ``release_msg`` only while a message is held, 4 free bits per slot
   * - ``agd_rxbuf_order_fv``
     - ``agd_unpacker_rxbuf``
     - 4-bit messages, 4 entries (flops behind the RAM wrapper)
     - none
   * - ``agd_axi_tags_fv``
     - ``agd_axi_sub_tags``
     - 8 tags
     - ``alloc`` only with ``pick_valid``, ``free_set`` only names held
       tags
   * - ``agd_axi_order_fv``
     - ``agd_axi_sub_order``
     - 4 tags, 2 IDs
     - ``remove`` only for an ID with tags listed, ``append`` only of a tag
       not in use
   * - ``agd_sideband_fv``
     - ``agd_sideband``
     - 8 clocks per bit (the default), received frames cut to free inputs
     - request messages of a known type

Every harness holds reset in the first cycle and leaves it free afterwards,
so resets and flushes can fall anywhere.

The transmit harness counts new flits from 0 after reset and flush, registers
each far ACK for the two cycles the transmitter takes to apply it, and keeps
the last ACK taken so that it knows which NAK starts a replay. It checks
``oldest_seq``, ``unacked_count``, ``new_seq`` and ``ack_out_of_window`` at
the ports, and the replay pointer inside the module. For the progress bound it
counts the cycles a NAK or timer replay with entries left has waited while
transmission ran. A cycle in which ``tx_enable`` or ``tx_ready`` is low, a
flush or resume is raised, or the packer drops valid inside a new flit
restarts the count.

The data harness picks a seq and a beat index with two free inputs that are
held from the first cycle, so one run stands for every seq and index. It
keeps the beat last written to the replay buffer for that seq and index,
and drops it when another seq writes the same entry and beat. The beat on the RAM output and the beat in the output
register are tagged with their seq and index, and the beats taken at
``tx_data`` are counted, so the harness knows which beat the port shows. A
beat of the chosen seq and index, first transmission or replay, must carry
the written packer word and the trailer fields fixed at packing (``seq``,
``cfg_epoch``, ``seq_empty``, ``slot_vc`` and ``used_slots``). The other
trailer fields are stamped at every transmission and are not compared. A
write to the entry of the chosen seq while that seq is unacknowledged must
be a write of that seq.

The data harness makes no assumption about ``resume`` or the timing of far
ACKs. ACK progress in two consecutive cycles moves the oldest entry twice,
and each move plans an urgent read of its first beat in the even bank. An
earlier buffer let such reads hold a queued write back until the next flit
wrote the bank again, and a bounded search overflowed the one-entry queue at
step 9. Now a write that has waited one cycle takes the bank, and the
sequencer holds back a planned beat whose read lost the bank to that write or
to another planned read (``late_flit``, ``late_replay`` and ``late_oldest`` of
``agd_replay_buf``). The receiver
sends one trailer per flit of at least 2 beats, so ``far_valid`` never comes
in two consecutive cycles. Both transmit harnesses keep a flag that stays set
while that has held since reset. At 32 lanes they assert that no planned read
is late while it is set. At 16 and 8 lanes a read of the oldest entry can
still lose its bank to the next replayed flit at a boundary, which holds
nothing back because only a resume starts from that entry. There the window
harness asserts that no replayed beat is held back while the flag is set and
``resume`` has come only in the first cycle of ``tx_enable``, as the link
manager raises it. So the hold-back costs no replay or new-flit cycle in
operation at any width.

The window harness also proves the write queues. It records the bank of the
last beat written and asserts that the next write goes to the other bank and
that the flit sequencer's beat index has the other parity. The buffer
properties then follow: a write that waited a cycle is issued, a bank write
always has its queue entry, and the queue never overflows. For the late read
check it also asserts that the two cache entries never hold the same tag,
because induction otherwise starts from a full cache with one beat twice,
and that the trailer flag with the resume condition implies the plain one.
The data harness needed no new invariant. Its induction failed before only
because a write could wait in the queue for any number of cycles, and with
the one-cycle bound it closes at depth 6.

The receive harness keeps the expected seq and the open episode as the
specification states them, classifies every flit end from its trailer, and
compares the registered verdict outputs with its own.

The credit harness models the far receiver of each VC. Its buffer holds
every message taken and not yet freed, and its cumulative count starts at the
depth less what a flush leaves in the buffer. A far count is honest when it
is one the far end has sent, at most 1,024 frees old. Counts in the restart
window may be anything. The conservation property that depends on the far
end is checked only while every count since the last flush has been honest,
and the one that does not is checked for any count.

The FIFO harness marks two pushes of its choice as tokens and tracks the
number of entries ahead of each. A token must leave at the pop that finds it
at place 0, with the data it was pushed with. Because the marks are free,
the two tokens stand for every pair of pushes.

The transmit queue and receive buffer harnesses use the same two tokens. A
queue token must be read back through the crossbar ports, slot by slot, while
it is the head message or the one after it, and its length and free flag must
stay with it. The queue reads no payload bit other than the length flag in
bit 0 of the header, so the harness leaves 4 bits of each slot free and ties
the rest to 0. A flush of an AXI queue drops its tokens, because the queue
drops every message at a link reset. The receive buffer harness counts a
write as taken only while an entry is free and checks that a write to a full
buffer is reported as an overrun instead.

The credit return harness watches one VC chosen by a free input. A free of
that VC outside the restart window is pending until a trailer that was
stamped after the free, and so carries it, has been taken. The harness
counts the trailers taken in between. It also keeps the consumed count of
every VC and checks ``avail`` against the limit.

The tag harness keeps the set of held tags. The order harness keeps, per ID,
the list of tags in request order and ties it to the head, tail and link
registers of the module.

The sideband harness cuts ``frame_good`` and the received message register,
so a checked frame may arrive in any cycle with any content. Of the serial
receiver in front of them only the synchronizer and the bit timing of the
sampler remain. The harness gives each accepted
message the next tag, counts its transmissions and records whether an ACK
with its tag and HELLO flag has arrived since the first one started. At each
retransmit timer expiry it compares the transmissions made with the
``sb_retry_max`` of that cycle. ``ctrl`` is a free input, so the timeout and
the retry limit may change in any cycle, also below the retransmissions of
the message in flight. On the receive side it keeps the last tag taken.

For the timing after reset the sideband harness counts the cycles in a row
with ``sb_tx`` high, from the first cycle out of reset. A quiet run is due
from reset and from every good HELLO with ``out_of_step`` set, until the next
frame starts. The harness reads each frame from the shift register in the
cycle its start bit is on ``sb_tx``, so it knows the ``out_of_step`` bit
that was sent, and it counts the cycles the message has waited for its ACK.

For the far HELLO rule the harness keeps the last four cycles of ``sb_rx``.
When the receiver turns busy, it checks that ``sb_rx`` fell three cycles
earlier and takes that cycle as s, and from then on it counts the cycles from
s. It reads the last type bit and ``just_reset`` from ``sb_rx`` at the centres
of frame bits 4 and 9 (cycles s + 36 and s + 76). The other three type bits
are held only in the cut register, so the harness reads them there, in the
cycle the receiver reads the last one. From these it derives the span in
which own frames must wait and compares the hold of the design with it. It
also counts the cycles in a row in which the own message is due and only a
frame on the line keeps it. The harness thus shows where the hold begins and
ends relative to s, and that a clear ``just_reset`` on ``sb_rx`` ends it. It
cannot show that the three type bits in the register are the ones that
crossed ``sb_rx``, because that register is cut.

The transmit window harness also follows the replay timer and the order of a
replay. A timer expiry, like a NAK that acts, makes a replay due from the
oldest entry, and the harness counts the expiries since the last ACK
progress. After each replayed flit it expects the next seq, until the
replay reaches the newest flit.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Concurrent assertion in the module
   * - Transmit window
     - The window never holds more flits than the replay buffer. The
       reported count equals the model's next seq less ``oldest_seq``.
     - ``unacked <= Depth`` and ``unacked_q == next_seq_q - oldest_q``
       (``agd_replay_tx``, freeing group)
   * - Transmit window
     - A new flit takes the previous seq plus one modulo 1,024, starting
       at 0.
     - ``start_sequenced && !flush |=> next_seq_q == $past(next_seq_q) + 1``
       and ``new_valid |-> new_seq == next_seq_q - 1``
   * - Transmit window
     - An entry is freed only by an ACK in the window that covers it.
       ``oldest_seq`` moves only to ``n + 1`` for an ACK ``n`` taken two
       cycles earlier.
     - ``!flush && oldest_d != oldest_q |-> ack_apply`` and
       ``ack_apply |-> oldest_d == ack_seq_q + 1 || flush``
   * - Transmit window
     - An ACK or NAK outside the window leaves ``oldest_seq`` unchanged and
       pulses ``ack_out_of_window``. One inside it is applied.
     - ``a_ack_outside_ignored``
   * - Transmit window
     - A NAK acts only when the previous ACK taken was not a NAK of the same
       seq. A NAK ``n`` that acts sets the replay pointer to ``n + 1``, and
       the first replay after it starts at the oldest entry. Every replay
       starts inside the window.
     - ``a_nak_replay_point`` and
       ``start_replay |-> replay_head - oldest_q < unacked``
   * - Transmit progress
     - A NAK or timer expiry replay with entries left waits at most 3 cycles
       of running transmission before it starts at 32 lanes, 7 cycles at 16
       lanes and 15 cycles at 8 lanes (the rest of the flit in progress and
       one idle flit), and it starts at the oldest unacknowledged seq.
     - none for the bound, see below. ``a_timer_replays_oldest``
       (``agd_replay_tx``)
   * - Replay order
     - After its first flit a replay starts the next seq at every flit
       boundary it uses, until it has sent the newest flit, and no new flit
       starts while it runs. A flush, a new request or an ACK that passes
       the pointer starts it again from the oldest entry.
     - ``start_sequenced |-> !replaying_q && !full`` and the replay pointer
       assertions (``agd_replay_tx``)
   * - Transmit escalation
     - The retrain request is raised exactly at the expiry that finds the
       escalation limit already counted since the last ACK progress, flush or
       drop of ``link_active``. At the port, more than ``replay_escalate``
       replays (``replay_started``) have started since ``oldest_seq`` last
       moved.
     - ``a_retrain_at_limit``, ``a_escalate_on_progress``
   * - Replay data
     - Every beat that leaves for a seq and beat index, first transmission
       or replay, carries the data written for that seq and index, across
       the seq wrap and for any ACK timing. No entry is written while an
       unacknowledged flit holds it. Every replay read has a source.
     - none for the data, see below. ``a_write_own_entry``
       (``agd_replay_tx``) for the entries, and the read source assertion
       in ``agd_replay_buf``
   * - Write queues
     - A bank gets a write at most every other cycle. A write that waited a
       cycle takes the bank, so no write waits two cycles and the one-entry
       queue never overflows. While far trailers come at most every other
       cycle (and resume follows the link manager), no replayed beat is
       held back, and at 32 lanes no planned read is late.
     - ``a_write_spacing``, ``a_aged_write_issued``, ``a_write_wait`` and
       ``queue_overflow == '0`` (``agd_replay_buf``). The late reads have
       none, because the trailer flag is a harness count.
   * - Receive order
     - Flits are accepted once each and in seq order modulo 1,024, and
       ``local_ack_seq`` is the last seq accepted.
     - ``last_accepted_q + 1 == expected_q``, ``a_accept_in_order``
       (``agd_replay_rx``)
   * - Receive order
     - A CRC-good flit 1 to 512 behind is a silent duplicate. A CRC failure
       or a flit 1 to 511 ahead opens an episode with exactly one NAK, and
       ``local_nak`` stays set until an in-order flit closes it.
     - ``a_duplicate_behind``, ``a_ahead_opens`` and the one-NAK-per-episode
       assertions
   * - Receive order
     - A cut flit counts nothing. A poisoned flit, or a repeat whose seq is
       neither the poisoned seq nor behind, counts one CRC error and sets the
       poisoned seq, and any other repeat is taken as a CRC-good flit. The
       poisoned seq clears when that seq is accepted.
     - the cut and poison assertions of ``agd_replay_rx``
   * - Credit
     - Credits used never exceed what the far end advertised. The far buffer
       never holds more than its depth, and the limit is never ahead of the
       far end's own count.
     - ``a_take_within_avail``, ``a_avail_within_limit``,
       ``a_limit_from_far``
   * - Credit
     - Credits returned never exceed what was taken, whatever the far counts.
       The limit stays within the depth of consumed, ``avail`` never exceeds
       the limit less consumed, and ``returned`` is set only when every
       credit is back.
     - ``a_consumed_behind_limit``, ``a_avail_within_limit``,
       ``a_returned_all``
   * - Credit
     - Outside the reload window the local counts grow by exactly the
       entries freed.
     - ``a_count_by_freed``
   * - Credit return
     - A freed entry of any VC is carried by the 8th trailer taken after it
       at the latest, with 7 other trailers at most in between (one per
       other VC). A count of any VC is advertised regardless of the others.
     - none for the bound, see below
   * - Credit availability
     - Every VC offers exactly ``min(16, limit - consumed)`` credits once it
       holds a far count and none before, so no VC waits while its credits
       are available, whatever the other VCs do.
     - ``a_avail_from_gap`` (``agd_credit``)
   * - Queue order
     - Nothing is lost, duplicated or reordered in a transmit queue. Every
       slot of a message is read back unchanged while it is the head or the
       next message, with its length and free flag. ``in_ready`` follows the
       occupancy, and a flush of an AXI queue empties it.
     - ``a_push_lands``, ``a_release_advances``, ``a_no_overflow``,
       ``a_flush_empties`` (``agd_packer_queue``)
   * - Receive buffer order
     - Nothing is lost, duplicated or reordered, the free count is the depth
       less the messages held, an overrun is reported exactly when a write
       finds the buffer full, and a held message is offered within 2 cycles.
     - ``a_entries_accounted``, ``a_no_silent_overflow``,
       ``a_stored_read``, ``a_read_offered`` (``agd_unpacker_rxbuf``)
   * - Tag ownership
     - The offered tag is never held, ``allocated`` is exactly the held set,
       and a free tag is offered the cycle after it is seen.
     - ``a_pick_is_free``, ``a_never_allocated_twice``,
       ``a_pick_offered`` (``agd_axi_sub_tags``)
   * - Per-ID order
     - The head of every ID is its oldest outstanding tag, and the head after
       a removal is the next oldest, so responses of one ID leave in request
       order.
     - ``a_append_at_tail``, ``a_append_linked``, ``a_remove_to_next``
       (``agd_axi_sub_order``)
   * - Sideband
     - One message is open at a time. It ends with exactly one ``req_done``
       for its client, after an ACK with its tag and HELLO flag or after a
       cancel of a cancellable type, or with ``failed``. A timer expiry
       that finds ``sb_retry_max`` retransmissions made, as the limit stands
       in that cycle, raises ``failed`` in the next cycle, and an earlier
       expiry sends the message again. No message is sent more than 16
       times. A received message of a known type is delivered once, and a
       repeat of the last tag is acknowledged but not delivered. The stop
       bit sent is 0 unless a cancel cut the frame, and no frame is received
       before the receiver is in step after reset.
     - ``a_fail_at_limit``, ``a_resend_below_limit``, ``a_send_limit``,
       ``a_new_frame_delivered``, ``a_duplicate_dropped`` and the client
       handshake assertions (``agd_sideband``)
   * - Sideband timing
     - A frame that starts while a quiet run is due has its start bit after
       at least 601 consecutive cycles of ``sb_tx`` high. An owed ACK that
       is due when the line is free waits no longer than that, whatever
       ``sb_rx`` carries, and so does an own message that the far HELLO hold
       does not keep. The first frame after reset therefore has its start
       bit in cycle 602 when an ACK or a message not held is waiting by
       then. Every own HELLO frame
       carries ``out_of_step`` set exactly when the receiver was out of step
       (``rx_in_step`` low) in the cycle the frame was started, one cycle
       before its start bit. The retransmit timer expires when the message
       has waited the sideband timeout, as it stands in that cycle, plus
       601 clocks if the frame sent was a HELLO with ``out_of_step`` set.
     - ``a_quiet_before_frame``, ``a_frame_after_quiet``,
       ``a_hello_out_of_step``, ``a_late_from_frame`` (``agd_sideband``)
   * - Sideband far HELLO
     - The receiver turns busy three cycles after the falling edge of
       ``sb_rx`` in cycle s. When the type reads HELLO, the hold is up from
       cycle s + 39 to s + 591, or only to s + 78 when ``just_reset`` reads
       0, and it is never up otherwise. It thus ends within the 592 cycles
       of the frame that began at s (74 bits of 8 clocks). No own frame
       starts while the hold is up or an ACK is owed, so no own start bit is
       on ``sb_tx`` from s + 40 to s + 592, or to s + 79. An own message
       that is due and not cancelled, and that no owed ACK, quiet run or
       hold keeps, starts at once when the line is free and within 600 such
       cycles in a row (one slot) in any case.
     - ``a_hold_for_reset_hello``, ``a_reset_hello_acked_first``,
       ``a_hold_within_frame``, ``a_hold_while_hello``,
       ``a_own_within_slot`` and ``a_frame_after_quiet`` (``agd_sideband``)
   * - FIFO ordering
     - Nothing is lost, duplicated or reordered. Ready and valid follow the
       occupancy, each token leaves at its place with its data, and a later
       token never leaves first.
     - ``a_ptr_range``, ``a_ptr_count`` and ``a_write_lands`` in
       ``agd_fifo``, and ``a_skid_capture``, ``a_skid_first`` and the
       pass-through assertion in ``agd_skid``

The token properties have no single concurrent form inside a module. The
module assertions state the pointer and storage invariants they rest on, and
the harnesses prove those invariants as well. The replay progress bound and
the credit return bound need a harness count (of stall-free cycles and of
trailers), so they have no concurrent form in the module either. The
replay data property compares with a stored copy of the written beat, so
it has none as well. The module states the invariants it rests on
(``queue_overflow == '0`` and a source for every read in ``agd_replay_buf``,
and ``a_write_own_entry`` in ``agd_replay_tx``). The sideband timeout rests
on a harness count of the wait too. In the module only
``a_late_from_frame`` ties the longer timeout to the ``out_of_step`` bit of
the HELLO frame sent.

The induction proofs also assert that the model state matches the design
state (the next seq, the ACK stage, the last NAK taken, the replay request,
the consumed counts and the restart window, the FIFO pointers and entries).
These assertions make the properties inductive at a small depth and are
proved with them.

Results
-------

Every proof is unbounded: k-induction with smtbmc proves the property for
every reachable state, which includes the seq wrap from 1,023 to 0, so no
depth limits the result. The cover
tasks are bounded searches from reset and show that each harness reaches the states the proofs are about (a NAK replay
after ACK progress, a full window, an ignored ACK, a replay that waits the
full 3 cycles, a retrain request, three flits accepted, a NAK and a duplicate
after an accepted flit, a full far buffer, an over-grant, a free carried by
the last trailer the bound allows, a token leaving after the other from a
full FIFO, queue or receive buffer, an overrun, every tag held, an append
and a removal on one ID, a delivered and a duplicate sideband message, the
far HELLO hold raised, ended by a clear ``just_reset`` and keeping a due own
message, a replayed beat of the chosen seq and index at ``tx_data``, a
waiting write that takes its bank from a planned read, and a replay start
held back by it).

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Time
     - Result
   * - ``fifo_order:fifo3_prove``
     - smtbmc yices, k-induction
     - unbounded (k = 4)
     - 4 s
     - PASS
   * - ``fifo_order:fifo4_prove``
     - smtbmc yices, k-induction
     - unbounded (k = 4)
     - 3 s
     - PASS
   * - ``fifo_order:skid_prove``
     - smtbmc yices, k-induction
     - unbounded (k = 4)
     - 3 s
     - PASS
   * - ``fifo_order:*_cover`` (three tasks)
     - smtbmc yices, cover
     - reached at steps 5, 6 and 5 of 16
     - 3 s each
     - PASS
   * - ``credit:prove``
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 2)
     - 81 s
     - PASS
   * - ``credit:cover``
     - smtbmc yices, cover
     - both reached by step 6 of 24
     - 8 s
     - PASS
   * - ``credit_return:prove``
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 4)
     - 28 s
     - PASS
   * - ``credit_return:cover``
     - smtbmc yices, cover
     - reached at step 17 of 24
     - 8 s
     - PASS
   * - ``replay_window:depth4_prove`` (with the progress bound)
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 6)
     - 7 s
     - PASS
   * - ``replay_window:depth128_prove`` (with the progress bound)
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 6)
     - 30 s
     - PASS
   * - ``replay_window:lanes8_prove`` (with the progress bound)
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 18)
     - 96 s
     - PASS
   * - ``replay_window:lanes16_prove`` (with the progress bound)
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 10)
     - 53 s
     - PASS
   * - ``replay_window:depth4_cover``
     - smtbmc yices, cover
     - all five reached by step 8 of 24
     - 5 s
     - PASS
   * - ``replay_data:prove``
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 6)
     - 44 s
     - PASS
   * - ``replay_data:cover``
     - smtbmc yices, cover
     - all three reached by step 9 of 12
     - 14 s
     - PASS
   * - ``replay_rx:prove``
     - smtbmc yices, k-induction
     - unbounded (k = 2)
     - 2 s
     - PASS
   * - ``replay_rx:cover``
     - smtbmc yices, cover
     - all five reached by step 4 of 16
     - 2 s
     - PASS
   * - ``axi_order:tags_prove``
     - smtbmc yices, k-induction
     - unbounded (k = 2)
     - 2 s
     - PASS
   * - ``axi_order:order_prove``
     - smtbmc yices, k-induction
     - unbounded (k = 2)
     - 4 s
     - PASS
   * - ``axi_order:tags_cover``
     - smtbmc yices, cover
     - both reached by step 10 of 12
     - 2 s
     - PASS
   * - ``axi_order:order_cover``
     - smtbmc yices, cover
     - reached at step 4 of 12
     - 1 s
     - PASS
   * - ``queue_order:axi_rsp_prove``
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 2)
     - 56 s
     - PASS
   * - ``queue_order:coh_data_prove``
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 2)
     - 51 s
     - PASS
   * - ``queue_order:coh_req_prove``
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 2)
     - 8 s
     - PASS
   * - ``queue_order:rxbuf_prove``
     - smtbmc yices, k-induction
     - unbounded (k = 2)
     - 2 s
     - PASS
   * - ``queue_order:axi_rsp_cover``
     - smtbmc bitwuzla, cover
     - reached at step 7 of 16
     - 7 s
     - PASS
   * - ``queue_order:rxbuf_cover``
     - smtbmc yices, cover
     - both reached by step 6 of 16
     - 2 s
     - PASS
   * - ``sideband:prove``
     - smtbmc yices, k-induction
     - unbounded (k = 3)
     - 2 s
     - PASS
   * - ``sideband:cover``
     - smtbmc yices, cover
     - all five reached by step 81 of 90
     - 23 s
     - PASS

The latest run of ``make formal``, at commit ``d52988b``, passed all 31
tasks with the induction depths and cover steps of the table, in 745 s of
task time at a load average near 15 beside layouts and a bench build. The
times in the table come from one run of ``make formal``, 423 s in all for the
28 tasks, on an 8-core machine at a load average of 29 to 44 from other builds.
The rows of ``replay_window`` and ``replay_data`` come from a later run of
all 31 tasks, 366 s in all at a load average of 18 to 23, in which the other
tasks took about the same time as before. The 7 replay transmit tasks took
249 s of it. In a run of their own at a load average near 25,
``lanes16_prove`` took 178 s and ``lanes8_prove`` 256 s. The two sideband
tasks were timed again after the far HELLO hold was added to the sideband,
in a run of ``make formal FORMAL="sideband:prove sideband:cover"`` at a load
average of about 10. The other 29 tasks were not run again after that
change.
The tasks run one after another and each uses at most two solver processes,
so we expect about the same time on 4 cores, but we have not measured it
there. The times vary with the load. A run at a load average of 30 to 35,
with ``lanes8_prove`` still at induction depth 3 and without the progress
bound, took 118 s, and ``lanes8_prove`` alone took 106 s at depth 18. During
development, at a load average near 40, ``credit_return:prove`` took 70 s
and ``queue_order:axi_rsp_prove`` 27 s, and an earlier run of the first 14
tasks took 182 s. In the same conditions yices took 127 s on the earlier
``lanes8_prove`` (window only) where bitwuzla took 17 s,
332 s on a first version of ``credit_return:prove`` where bitwuzla took 13 s,
and 283 s on ``queue_order:axi_rsp_prove`` where bitwuzla took 27 s, so those
proofs use bitwuzla.

The sideband cover cuts the HELLO gate as well, because the gate opens only
after a whole frame each way (about 1,200 cycles at 8 clocks per bit). It
also cuts the idle count by which the receiver comes in step, which takes a
frame of idle wire after reset. Its covers show the receive side and the far
HELLO hold. No cover reaches a transmission, which takes at least 602 cycles
from reset, so the transmit and timing properties rest on the induction
alone. For the same reason the due own message that the hold keeps in the
cover is kept by the quiet run after reset as well. A cover of a message
kept by the hold alone, with the line otherwise free, was started at a depth
of 640 and stopped at step 121 after 4.5 minutes. A cover of an own HELLO
sent out of step, at a depth of 610, was stopped after 15 minutes without a
result.

The cover tasks cannot reach a seq wrap, which needs 1,024 flits from reset.
That the proofs do see it was checked on temporary copies of the RTL: a copy
whose seq counter skips 0 after 1,023 and one that compares ACK seqs without
the modulo fail the transmit proof, and copies that tell ahead from behind by
a plain compare of seqs fail the receive proof. Copies that accept an ACK one
past the window, free one entry past the ACKed seq, keep the ACKed entry,
mark the buffer full one entry late, restart a NAK replay from the old oldest
entry, resume from the entry after the oldest, act on every repeated NAK,
open a second NAK in an open episode, widen the over-grant check by one,
grant one credit too many, store a push at the read pointer, drop the FIFO
pointer wrap or take the skid output from the input first each fail their
proof with a counterexample within 10 cycles.

The new harnesses were checked the same way, each copy against a bounded
search of 12 to 24 cycles. Copies that leave the offered tag free for the
next pick, move a list head to its tail on removal, read the second message
of a queue from the head entry, bypass the receive RAM while a read is in
flight, leave the displayed VC out of the credit search, or raise the
retrain request one expiry late each fail within 6 cycles. A sideband copy
that fails one transmission late and one that drops a repeated HELLO as a
duplicate pass the bounded search, because a transmission takes longer than
the search, and fail the induction instead. The sideband controller as it was
before its retry limit became a greater-or-equal compare fails the induction
in the same way (``failed`` not raised at an expiry over a lowered limit).

The sideband timing properties were checked on copies as well, each against
``sideband:prove``. Copies that send ``out_of_step`` inverted or as the
client handed it over fail the ``out_of_step`` property, and one that also
holds every frame until the receiver is in step, as before the change,
fails the property that a due frame is not held. Copies that end the quiet
run one cycle early, skip the hold after a HELLO with ``out_of_step`` set,
add 600 clocks to the timeout of such a HELLO instead of 601, or keep the
timer 16 bits wide as before each fail the induction. The early run and the
missing hold first fail a model state assertion, and with that assertion
adapted to the copy they fail a quiet run property itself. The narrow timer
fails the timeout property. The unchanged design passes at k = 3.

The far HELLO properties were checked against ``sideband:prove`` in the same
way. Copies that start own frames while the hold is up, keep the hold past a
clear ``just_reset``, end it at a set one instead, raise it one bit late, or
keep own frames back for one cycle after it each fail the induction.

Three copies of the replay buffer and transmitter were run against
``replay_data:prove``. A buffer that lets reads hold a write back for any
number of cycles fails the queue overflow assertion, and a transmitter that
starts a replay whose first beat was not read fails the read source
assertion. A transmitter that writes seq 1,023 to the entry of another seq,
so only the wrap is wrong, fails the data assertions. Each fails the
induction, and the unchanged design passes it at the same depth.

Not proved
----------

- The data harness compares an 8-bit packer word and the fixed trailer
  fields. The other payload bits are tied to 0 and the stamped trailer
  fields are not compared. The data path of the buffer treats every bit
  alike, but the wider word itself is left to the replay and link benches.
- The data property is proved at 32 lanes with a 4-entry buffer only. At 128
  entries the buffer is built from macros, which the harnesses cut. The
  write queue properties are proved at every width and depth of the window
  harness.
- At 16 and 8 lanes the no-hold-back property assumes that ``resume`` comes
  only in the first cycle of ``tx_enable``. A resume while transmission runs,
  which the link manager never raises, can be held back by one cycle there.
- The escalation properties are proved against the transmitter's own timer
  expiry. The timer itself (its clear and expiry conditions) is not in a
  harness.
- The credit return bound counts trailers, not cycles, and assumes that
  trailers are taken at most every other cycle. With a trailer in every
  cycle the VC stamped in one cycle is stamped again in the next, and a
  bounded search reaches 11 trailers taken while a free is still waiting. The transport of the count to the far end is not in a harness.
- The receive buffers behind the credit counts are not in the credit
  harnesses, so the free entries that the credit unit reloads from are
  assumed to lie within the depth. The receive buffer harness proves that
  ``free_entries`` equals the depth less the messages held.
- The sideband quiet run is counted from the first cycle in which the
  sideband's own ``rst_n`` is high. That this is cycle 1 of the adapter
  (the cycle in which an APB access is taken at once) rests on the reset
  wiring of the top level, which is not in a harness. The 592-cycle rule
  by which the receiver comes in step is not modelled either, and the
  ``out_of_step`` property compares with the receiver's own ``rx_in_step``.
- The sideband proof covers one end, with its received message register and
  frame check cut away. Delivery exactly once between two ends rests on it
  together with the one-message-in-flight and tag rules that the
  reconfiguration model checks.
- That a good far HELLO is reported in cycle s + 591, so that its ACK is owed
  from s + 592, rests on the frame check, which no proof covers. The proof
  shows that the hold lasts through s + 591 and that every good frame of a
  known type owes an ACK in the next cycle.
- The sideband controller registers a received ACK and matches it a cycle
  later against the message in flight. An ACK that ends in the cycle the
  first copy of a message starts is therefore matched against a message
  already marked sent, although it arrived before the message went out.
  The harness accepts ACKs from that cycle on, so the proof does not
  exclude it. It needs a stale ACK with the tag of the new message, which
  one message in flight on an in-order wire does not produce.
