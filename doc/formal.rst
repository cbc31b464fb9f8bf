Formal proofs
=============

We prove with SymbiYosys the properties that simulation is most likely to
miss: the replay sequence window and its wrap on both sides of the link,
credit conservation, and FIFO ordering. Each proof is a harness in
``dv/formal`` that instantiates one RTL module, drives every input freely
apart from the assumptions listed below, and keeps its own model of the
specification. The harness states each property as an immediate assertion
that Yosys reads. Every property also exists as a concurrent assertion in the
ASSERTIONS section of the module, so Verilator checks it in every bench that
builds the module.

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
property reads flit data.

.. list-table::
   :header-rows: 1

   * - Harness
     - Module
     - Configuration
     - Assumptions
   * - ``agd_replay_window_fv``
     - ``agd_replay_tx``
     - 32 lanes (2 beats per flit) with a 4-entry and a 128-entry replay
       buffer, and 8 lanes (8 beats per flit) with 128 entries
     - ``beat_rows`` is 1, 2 or 4 and ``take_wait`` is below it
   * - ``agd_replay_rx_fv``
     - ``agd_replay_rx``
     - the default configuration (the receiver has no size of its own)
     - none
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

Every harness holds reset in the first cycle and leaves it free afterwards,
so resets and flushes can fall anywhere.

The transmit harness counts new flits from 0 after reset and flush, registers
each far ACK for the two cycles the transmitter takes to apply it, and keeps
the last ACK taken so that it knows which NAK starts a replay. It checks
``oldest_seq``, ``unacked_count``, ``new_seq`` and ``ack_out_of_window`` at
the ports, and the replay pointer inside the module. For the progress bound it
counts the cycles a NAK replay with entries left has waited while
transmission ran. A cycle in which ``tx_enable`` or ``tx_ready`` is low, a
flush or resume is raised, or the packer drops valid inside a new flit
restarts the count.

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
     - A NAK replay with entries left waits at most 3 cycles of running
       transmission before it starts at 32 lanes (the rest of the flit in
       progress and one idle flit).
     - none, see below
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
   * - FIFO ordering
     - Nothing is lost, duplicated or reordered. Ready and valid follow the
       occupancy, each token leaves at its place with its data, and a later
       token never leaves first.
     - ``a_ptr_range``, ``a_ptr_count`` and ``a_write_lands`` in
       ``agd_fifo``, and ``a_skid_capture``, ``a_skid_first`` and the
       pass-through assertion in ``agd_skid``

The token property has no single concurrent form inside the module. The
FIFO assertions state the pointer and storage invariants it rests on, and
the harness proves those invariants as well. The progress bound needs the
harness count of stall-free cycles, so it has no concurrent form in the
module either.

The induction proofs also assert that the model state matches the design
state (the next seq, the ACK stage, the last NAK taken, the replay request,
the consumed counts and the restart window, the FIFO pointers and entries).
These assertions make the properties inductive at a small depth and are
proved with them.

Results
-------

Every proof is unbounded: k-induction with smtbmc proves the property for
every reachable state, which includes the seq wrap from 1,023 to 0, so no
depth limits the result. The cover tasks are bounded searches from reset and
show that each harness reaches the states the proofs are about (a NAK replay
after ACK progress, a full window, an ignored ACK, a replay that waits the
full 3 cycles, three flits accepted, a NAK and a duplicate after an accepted
flit, a full far buffer, an over-grant, a token leaving after the other from
a full FIFO).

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
     - 2 s
     - PASS
   * - ``fifo_order:fifo4_prove``
     - smtbmc yices, k-induction
     - unbounded (k = 4)
     - 2 s
     - PASS
   * - ``fifo_order:skid_prove``
     - smtbmc yices, k-induction
     - unbounded (k = 4)
     - 2 s
     - PASS
   * - ``fifo_order:*_cover`` (three tasks)
     - smtbmc yices, cover
     - reached at steps 5, 6 and 5 of 16
     - 1 s each
     - PASS
   * - ``credit:prove``
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 2)
     - 36 s
     - PASS
   * - ``credit:cover``
     - smtbmc yices, cover
     - both reached by step 6 of 24
     - 5 s
     - PASS
   * - ``replay_window:depth4_prove`` (with the progress bound)
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 6)
     - 7 s
     - PASS
   * - ``replay_window:depth128_prove``
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 3)
     - 19 s
     - PASS
   * - ``replay_window:lanes8_prove``
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 3)
     - 17 s
     - PASS
   * - ``replay_window:depth4_cover``
     - smtbmc yices, cover
     - all four reached by step 8 of 24
     - 5 s
     - PASS
   * - ``replay_rx:prove``
     - smtbmc yices, k-induction
     - unbounded (k = 2)
     - 2 s
     - PASS
   * - ``replay_rx:cover``
     - smtbmc yices, cover
     - all three reached by step 4 of 16
     - 1 s
     - PASS

The figures come from one run of ``make formal``, 103 s in all, on an 8-core
machine at a load average of 37 to 39 from other builds. The times vary
with the load: an earlier run at a load average of 41, with one cover fewer, took
182 s, with 64 s for ``credit:prove`` and 58 s for ``lanes8_prove``. Yices
took 127 s on ``lanes8_prove`` where bitwuzla took 17 s in the same
conditions, so the window proofs use bitwuzla.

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

Not proved
----------

- The progress bound is proved at 32 lanes with a 4-entry buffer only. At 8
  lanes the bound is 15 cycles (a bound of 14 fails at step 25 of a bounded
  search), and the induction for it needs a depth we did not run. A replay
  after a timer expiry, and the return of credits, are not shown to make
  progress.
- The transmit harness does not check flit data. That a replayed flit
  carries the data and seq it was first sent with is left to the replay and
  link benches.
- The receive buffers behind the credit counts are not in a harness, so the
  free entries that the credit unit reloads from are assumed to lie within
  the depth.
