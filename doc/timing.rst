Timing
======

The adapter runs on one clock (``clk``) at 400 MHz, and every path must fit in
2,500 ps at the slow corner. We synthesize and time it with the stock OpenROAD
flow on ASAP7. One flow configuration (``syn/config.mk``) and one constraint
file (``syn/constraint.sdc``) serve every run below, and all flow outputs go to
``build/syn``.

Constraints
-----------

The clock ``core_clock`` is defined on ``clk`` with a period of 2,500 ps. Every
other port has separate minimum and maximum delays, which leave a fifth of the
cycle to the logic on the far side of the port.

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum delay (ps)
     - Minimum delay (ps)
     - Launched or captured at
   * - Inputs other than ``clk``
     - 500
     - 50
     - ``io_in_clock`` for the maximum, the earliest sink of ``core_clock``
       for the minimum
   * - Outputs
     - 500
     - -50
     - ``io_out_clock``

In the chip the flops on the far side of a port sit behind the same clock
tree as the unit's own flops. A unit laid out alone has only its own tree, so
its ports refer to clocks that stand for the flops of the neighbour. Without
them, a unit sees its inputs launched at the clock port while its flops are
clocked a tree later, and hold repair puts a delay buffer on nearly every
input that is registered directly.

Setup and outputs
~~~~~~~~~~~~~~~~~

Inputs launch for setup, and outputs are captured for both checks, at two
virtual clocks of the same period. Their latency is a source latency
(``set_clock_latency -source``), so it applies to the ideal clocks before CTS
and stays when the flow propagates the clocks afterwards. We checked both
cases in OpenSTA on the CTS result of ``agd_reconfig``: the input and output
paths showed the same virtual clock arrival with ideal and with propagated
clocks, and the SDC that the flow writes after CTS keeps the latency.

.. list-table::
   :header-rows: 1

   * - Clock
     - Source latency (ps)
     - Used for
   * - ``io_in_clock``
     - 90
     - launch of every input for setup
   * - ``io_out_clock``
     - 45
     - capture at every output

The figures come from the clock tree of ``agd_reconfig`` after CTS (the flow's
``cts`` stage, ``report_clock_latency`` on the result). Its earliest sink was
reached after 91.4 ps at WC and 47.5 ps at BC, its latest after 102.8 ps and
52.9 ps, and we rounded the earliest down. Setup binds at WC, so an input
launches at the WC figure. An output is captured at the BC figure for both
checks. A range there would capture hold at the WC figure and ask for a buffer
on every registered output, while the BC figure only costs its outputs 45 ps
of setup at WC.

Hold at the inputs
~~~~~~~~~~~~~~~~~~

An input launches for hold at the clock pin of the earliest sink of the
unit's own tree (``set_input_delay -clock core_clock -min 50
-reference_pin``). OpenSTA takes the arrival at the reference pin from the
corner that it times, so one constraint file launches the inputs at the WC
tree in the WC check and at the BC tree in the BC check. The minimum delay is
set once, as ``AGD_INPUT_DELAY_MIN`` in ``syn/config.mk``, because the
scripts below need it as well.

The tree exists only after CTS. Until then the clock is ideal and every sink
is at the clock edge, so the constraints name the clock pin of any register.
After CTS, ``syn/input_hold.tcl`` reads the earliest sink of each corner from
``report_clock_latency`` and moves the reference there. It runs before the
hold repair of CTS and of global routing (``syn/pnr_hold.tcl``) and again in
the check of ``make pnr``, which writes the pin, the minimum delay and the two
latencies into its report. If the earliest sink differs between the corners,
the pin that is late by less at the other corner is taken and the minimum
delay is lowered by that difference, so that no input launches after the
earliest sink at either corner.

The check stays safe at both corners for the following reasons:

- In the top every unit sits behind one clock tree whose leaves are
  balanced. The neighbour's flop that launches an input and our flop that
  captures it are leaves of that tree, so they are clocked together at either
  corner.
- Laid out alone, our flops are clocked between the earliest and the latest
  sink of our own tree, with figures of their own at WC and at BC. The input
  launches at the earliest sink of the corner being timed. At a capturing
  flop that is clocked ``t`` after the earliest sink, the check therefore
  assumes the neighbour's flop to be clocked ``t`` before the capturing flop.
  That skew is zero at the earliest sink and at most the spread of our own
  tree at the latest, and never negative.
- The balanced top has no skew between the two flops, so the check never
  assumes less than the chip gives. It is exact at the earliest sink and
  pessimistic by the spread of our tree at later sinks, at WC and at BC alike,
  because each corner takes the reference from its own delays.
- Skew that is left in the top tree is not covered by the check and must fit
  in the 50 ps minimum delay, as it had to before at the earliest sink of
  ``agd_reconfig`` at BC.
- The 50 ps minimum delay is what the neighbour's output must deliver after
  the clock of its own flop. The output hold check captures at 45 ps and
  enforces this only for a flop that is clocked at 45 ps (see What is
  left).

The old constraint launched every input for hold at a fixed 45 ps at both
corners. At WC this assumed the neighbour's flop to be clocked 45 ps or more
before our earliest flop, which a balanced tree never does, and a unit whose
tree reaches its flops after 160 to 240 ps at WC took thousands of hold
buffers. After routing, the earliest sink of ``agd_reconfig`` was reached
after 43.2 ps at BC, so the fixed 45 ps was also 1.8 ps optimistic at BC in
the one unit it was taken from.

What the tools offer
~~~~~~~~~~~~~~~~~~~~

We looked for a latency per corner in OpenSTA and the flow (OpenROAD 26Q2) by
the command help, the OpenSTA sources and trials on the CTS result of
``agd_reconfig``:

- ``set_clock_latency`` and ``set_timing_derate`` have no corner option, and a
  derate would scale the unit's own clock paths as well.
- OpenSTA has modes (``set_mode``, ``define_scene -mode``, ``read_sdc
  -mode``), so each corner could have a mode with its own latency. The flow
  defines its corners with ``define_corners`` in one mode, and every stage
  reads one SDC and writes one (``write_sdc`` has no mode option). In our
  trial with one scene per mode, the scene that was defined first reported
  no timing path at all, in either order. We did not pursue it.
- ``-network_latency_included`` only leaves out the latency of an ideal clock.
  A propagated clock adds none to an input delay anyway.
- ``-reference_pin`` launches an input at the arrival at the pin, in each
  corner, for the minimum and the maximum. The clock of the input delay must
  reach the pin, so a virtual clock gives no launch at all. OpenSTA keeps one
  input delay per port and clock edge, with one reference pin, so a maximum
  delay on ``core_clock`` would share the pin of the minimum. The maximum
  therefore stays on ``io_in_clock``.
- In the OpenSTA sources a removed input delay is left in the table of
  reference pins. A first version of the script removed the input delays and
  set them again, and the report that the flow writes after CTS then stopped
  with ORD-2018 ("Pin is not ITerm or BTerm or modITerm"), which we took to be
  that entry. The script now only moves the reference of the one input delay
  per port and never removes it, and the error has not come back.
- The hold repair of CTS and of global routing calls ``repair_timing``, which
  repairs the hold checks of both corners, so it sees the launch of each
  corner. No hold repair runs before CTS.

Measured
~~~~~~~~

We laid out three units with the old constraint (inputs launched for hold at
45 ps at both corners, from a copy of commit ``a7f762f``) and with the new one,
each with ``make pnr PNR_TOP=<unit> SYN_CORES=1`` (``PNR_INSTANCE=vc0`` for the
queue), one run at a time. The RTL is that of ``a7f762f`` in every run (the
new run of the link manager reports ``b7deae9``, which changed no RTL). The
figures are those of the check report, slack is in ps at WC / BC, and hold
buffers are those that the repair of CTS and of global routing inserted.

.. list-table::
   :header-rows: 1

   * - Unit
     - Hold launch
     - Hold buffers
     - Setup (ps)
     - Hold (ps)
     - Cells
     - Area (um²)
     - Run time
     - Peak memory
   * - ``agd_reconfig``
     - 45 ps
     - 0
     - 1376.7 / 1416.1
     - 16.3 / 6.7
     - 2,285
     - 105.3
     - 15 min 32 s
     - 0.98 GB
   * - ``agd_reconfig``
     - earliest sink
     - 0
     - 1376.7 / 1416.1
     - 58.2 / 6.7
     - 2,285
     - 105.3
     - 10 min 38 s
     - 0.98 GB
   * - ``agd_packer_queue`` (vc0)
     - 45 ps
     - 133
     - 1206.3 / 1401.3
     - 10.1 / 40.0
     - 7,514
     - 423.2
     - 25 min 51 s
     - 1.47 GB
   * - ``agd_packer_queue`` (vc0)
     - earliest sink
     - 0
     - 1205.0 / 1401.4
     - 24.6 / 33.3
     - 7,389
     - 413.5
     - 28 min 46 s
     - 1.46 GB
   * - ``agd_link_mgr``
     - 45 ps
     - 107
     - 1110.0 / 1302.2
     - 5.5 / 27.5
     - 9,974
     - 496.6
     - 41 min 20 s
     - 1.60 GB
   * - ``agd_link_mgr``
     - earliest sink
     - 0
     - 1110.5 / 1302.8
     - 32.2 / 27.6
     - 9,908
     - 488.7
     - 30 min 25 s
     - 3.52 GB

The run times were taken beside three other layouts on a machine with a load
of 20 to 30, so they compare poorly between runs. The peak memory is the
largest process of the run, which was detailed routing in every run. We have
not found why it took 3.52 GB in the new run of the link manager against 1.60
GB in the old one.

With the old constraint the CTS repair of the queue found 351 endpoints in
hold violation, by up to 69.7 ps at the reset pin of ``wr_ptr`` (a removal
check behind ``rst_n``), and most of them were the entry registers
(``store_q``) that take the message from the ports, by up to about 16 ps. It
inserted 133 buffers. With the new constraint neither repair found a
violation. The tree of the queue reached its sinks after 132.7 to 152.9 ps at
WC and 66.8 to 78.3 ps at BC, so its inputs now launch 87.7 ps later at WC
and 21.8 ps later at BC than with the old constraint. The least hold slack at
BC fell from 40.0 to 33.3 ps and is now a register loop inside the queue
(``store_q[2][107]``), not a port.

The link manager had 156 endpoints in violation at CTS with the old
constraint, by up to 65.9 ps at ``phy_loopback``, and the next were the lane
enables and the transmit map, registers that take ``ctrl`` and the far map
from the ports. It inserted 107 buffers, and none with the new constraint.
Its least hold slack at WC rose from 5.5 ps (``ctrl[36]`` into
``lane_en[8]``) to 32.2 ps.

The reconfiguration unit needed no hold buffer with either constraint. Its
least hold slack at WC, a removal check behind ``rst_n``, rose from 16.3 to
58.2 ps, and the least at BC is a registered output (6.7 ps) in both runs.

In the check of the queue the earliest sinks at WC and at BC were two
different flops of the same entry (``store_q[3][73]`` and ``store_q[3][82]``).
The BC one was taken, which is 0.008 ps later at WC, and the minimum delay was
lowered to 49.992 ps.

What is left
~~~~~~~~~~~~

The setup launch of the inputs and the capture of the outputs still use the
fixed figures of the smallest tree, and two of their checks are not sound by
the argument above:

- An input launches for setup at 90 ps. In a unit whose latest sink is later,
  the setup check assumes the neighbour's flop to be clocked before the
  capturing flop by up to that difference, which the balanced top does not
  give. The latest sink of the queue above was reached after 152.9 ps at WC
  (152.1 ps in the link manager), so its input setup checks were up to 62.9
  ps optimistic, and those of the stream port (238 ps) up to 148 ps. The input budget of 500 ps leaves these
  paths with hundreds of ps of slack.
- An output is captured for hold at 45 ps, which enforces the 50 ps minimum
  delay only for a flop clocked at 45 ps. We measured the least delay from
  the clock of the launching flop to a registered output on the routed
  layouts above with the new constraint: 125.6 ps at WC and 58.3 ps at BC in
  ``agd_reconfig``, 145.4 ps and 66.4 ps in the queue, 115.9 ps and 54.6 ps
  in the link manager (``phy_loopback``). Every output there has a buffer that
  the flow inserted, so the 50 ps are met, but no check enforces them, and the
  link manager keeps only 4.6 ps of that margin at BC.
- Both could refer to a sink of the tree in the same way. An input delay
  without a clock takes the clock of its reference pin and is kept apart from
  the one on ``core_clock``, which would give the setup launch a reference of
  its own (the latest sink). We have not tried it in a layout.

No timing exception is set.

Runs
----

Synthesis uses the slang frontend with ``SYNTH_ARGS = -noabc`` and the WC
corner libraries (SS, 0.63 V, 100 C). The RAM wrappers map arrays over 4,096
bits onto the fake ASAP7 macros, whose LEF and Liberty files are listed in the
configuration. Each top reads only the files its modules are found in
(``syn/unit_files.sh``), so a unit can be measured before the whole file list
elaborates.

.. list-table::
   :header-rows: 1

   * - Target
     - Design
     - Flow stages
   * - ``make synth-unit UNIT=<module>``
     - one unit at its default parameters
     - synthesis and floorplan
   * - ``make synth-units``
     - every unit in ``SYN_UNITS`` in turn
     - synthesis and floorplan
   * - ``make synth``
     - ``agd_adapter`` with ``AgdDefaultCfg``
     - synthesis and floorplan
   * - ``make synth-hier``
     - ``agd_adapter`` with ``AgdDefaultCfg``, unit by unit
     - synthesis and floorplan of each unit, synthesis of the top, timing of the
       linked netlists
   * - ``make pnr``
     - every entry of ``PNR_UNITS`` with ``AgdSmallCfg``, or one with
       ``PNR_TOP=<module>``
     - full flow to a routed design, corners WC and BC

``SYN_CFG=small`` runs the synthesis targets with ``AgdSmallCfg``. A small
unit gets the configuration through its ``Cfg`` parameter, and the small top is
the wrapper ``syn/agd_adapter_small.sv``. Each run prints one line with the
worst slack, the cell count, the logic depth and the two ends of the worst
path. The full path is written to
``build/syn/reports/asap7/<top>/<configuration>/agd_synth_timing.rpt``. A run
whose report is missing or cannot be parsed fails, and so does one with
negative setup slack. ``make synth-units`` goes on past a unit that fails,
lists it at the end and then fails. The flow runs on 4 cores (``SYN_CORES``).

``SYNTH_HIERARCHICAL=1`` on the command line of a synthesis target is passed
to the flow and keeps every module as its own level, so the synthesis report
(``synth_stat.txt`` next to the timing report) lists the cells of each
sub-block. Nothing is optimized across a module boundary then, so a unit comes
out a few percent larger and with less slack than in a flat run. The figures
of ``agd_packer``, ``agd_unpacker`` and ``agd_deskew`` below come from such
runs.

Default top, unit by unit
-------------------------

A flat run of the default top does not fit our 24 GB machines (see Results),
so ``make synth-hier`` builds it in three steps:

- Every unit of ``SYN_UNITS`` is synthesized as its own top at its default
  parameters, which are the ones the adapter passes, and taken through the
  floorplan stage as in ``make synth-unit``. Its netlist is written after the
  gate sizing of that stage. Units are synthesized one at a time, and the
  floorplan of a unit runs while the next one is synthesized.
  ``HIER_SYNTH=<units>`` limits this step to some units and takes the others
  from the netlists of an earlier run.
- The top is elaborated whole, every unit is emptied to a black box that keeps
  the plain module name of its own netlist (``syn/hier_top.tcl``), and the
  stock synthesis script maps what is left: the stream and coherence ports, the
  reset synchronizer and the wiring. The frontend option for black boxes
  cannot be used, because it refuses modules with type parameters.
- The top netlist and the 15 unit netlists are linked in OpenROAD and timed
  with the constraint file at the WC corner, with the fake RAM libraries, by
  the same report script as the other runs (``syn/hier_timing.tcl``). A cell
  without a Liberty view or a missing unit netlist fails the run.

Every path between units is timed in full here, while a unit on its own sees
the 500 ps input and output delays of the constraints at its ports. The top's
own cells are not sized by a floorplan stage, and no cross-boundary
optimization takes place, so the figure is a little pessimistic against a flat
run.

``make synth-hier`` on commit ``dc9ea48`` ran to the end in 1 hour 34
minutes on the shared machine. The longest and largest unit synthesis was
that of ``agd_packer`` (19 minutes, 2.1 GB), and samples every 30 seconds
found the unit step at 2.6 GB at most, floorplans included. The top, with the
ports, the reset synchronizer and the status block around the register file,
has 20,136 cells and was synthesized in under a minute. The linked timing of
752,623 cells took 4.4 GB and 4 to 6 minutes in OpenROAD. The figures of
each unit are the default rows of the table in Results. ``make synth-hier
HIER_SYNTH=``, which takes every unit from that run, gave the same result
again in 6 minutes.

The linked design meets 2,500 ps at WC before placement with 116.1 ps left,
but 382 endpoints have less than 250 ps. Every one of them lies on the same
combinational chain through four units, from the transmit state of the link
manager to the replay buffer:

.. list-table:: Worst path of ``make synth-hier`` at ``dc9ea48``
   :header-rows: 1

   * - Unit
     - Logic on the path
     - Net leaving the unit
     - Arrival (ps)
   * - ``agd_link_mgr``
     - ``u_tx.tx_state[1]`` decoded to the transmit mode, no register
     - ``tx_mode``
     - 276
   * - ``agd_lane_dist``
     - ``mode`` compared with the applied mode, which holds ``in_ready`` low
       while a new mode or map is applied
     - ``ld_ready``
     - 767
   * - ``agd_crc_gen``
     - ``out_ready`` passed on to ``in_ready``
     - ``tx_ready``
     - 969
   * - ``agd_replay``
     - next beat and sequence number planned from ``tx_ready`` into
       ``u_tx.u_buf``
     - (endpoint)
     - 2,344

The endpoints are 360 bits of ``u_tx.u_buf.cache_data_q`` (238.5 to
247.1 ps), 13 bits of ``u_tx.u_buf.bank_tag_q`` (from 116.1 ps) and the bank
enables, write enables, addresses and late flags of the same buffer. In its
own run ``agd_replay`` sees ``tx_ready`` arrive at 590 ps (the 500 ps input
delay and the 90 ps source latency), which is 379 ps earlier than in the
linked design, so the unit keeps 414 ps on its own. The chain comes from the
RTL: the transmit mode leaves the link manager straight from a decode of its
state, and the distributor and the CRC generator pass the ready on without a
register. No RTL was changed for this run.

The transmit mode now leaves the link manager from a register of its own,
which is loaded with the decode of the next state and reset to ``TxOff``. It
holds the same value as the decode of ``tx_state`` in every cycle, because the
state register has no load other than the next state and the reset, and an
assertion at the end of ``agd_link_mgr_tx`` checks this. ``make synth-hier
HIER_SYNTH=agd_link_mgr`` on commit ``043cabe``, with the other units taken
from the run of ``dc9ea48``, ran in 14 minutes. The linked design meets
2,500 ps with 166.7 ps left and 752,669 cells, and 20 endpoints have less
than 250 ps (382 before). The link manager on its own keeps 1,182.7 ps with
9,184 cells, and ``make synth-unit UNIT=agd_link_mgr SYN_CFG=small`` on the
same commit gives 1,167.1 ps with 3,670 cells. The worst path of either runs
from ``ctrl`` into a timer of the receive state machine, not through the
transmit mode.

The mode is no longer on the worst path. The path now starts at
``u_tx.tx_map[1]``, which leaves the link manager at 169 ps, and runs through
the compare of the whole map with the applied map in the lane distributor:

.. list-table:: Worst path of ``make synth-hier`` at ``043cabe``
   :header-rows: 1

   * - Unit
     - Logic on the path
     - Net leaving the unit
     - Arrival (ps)
   * - ``agd_link_mgr``
     - ``u_tx.tx_map[1]``, a register
     - ``tx_map``
     - 169
   * - ``agd_lane_dist``
     - ``map != map_q`` reduced over the whole map, then ``apply`` and
       ``in_ready``
     - ``ld_ready``
     - 716
   * - ``agd_crc_gen``
     - ``out_ready`` passed on to ``in_ready``
     - ``tx_ready``
     - 967
   * - ``agd_replay``
     - next beat and sequence number planned from ``tx_ready`` into
       ``u_tx.u_buf``
     - (endpoint)
     - 2,293

The 20 endpoints are 13 bits of ``u_tx.u_buf.bank_tag_q`` (from 166.7 ps),
two bits each of ``bank_addr_q``, ``bank_en_q`` and ``want_late_q`` and one
of ``bank_we_q``. Every bit of ``cache_data_q`` now has more than 250 ps.

The compare is now made a cycle earlier, with no change of cycle behaviour.
The link manager gives the mode and the map that its transmit registers load
at the next clock (``tx_mode_next`` and ``tx_map_next``, where ``tx_map``
loads ``far_map`` when ``far_map_valid`` is high and the next state is
ALIGN). The distributor registers a flag that the next mode or map differs
from the applied mode and map of the next cycle, which are ``mode`` and
``map`` when ``apply`` is high and ``mode_q`` and ``map_q`` otherwise. Its
lane table (``agd_lane_map`` with ``ValidFromNext`` set) registers
``table_valid`` from the next map in the same way. The deskew unit has no
next map and keeps the combinational ``table_valid``. ``apply`` is now
``!mid_flit`` and two flops, and the compare of the whole map now ends at
these flops.
The old compares are kept only in assertions at the end of ``agd_lane_dist``
and ``agd_lane_map``, which check in every cycle that each flop equals its
compare, so every bench that contains the distributor checks the equivalence.
The link manager bench checks that the next mode and map are what the
transmit registers hold one clock later. The alignment bench drives the mode
and map into a register of its own, so they reach the distributor a cycle
later than before.

On this change ``make lint`` and ``make elab`` passed, and so did every test
of the ``align`` bench (36), the ``link_mgr`` bench (36) and the
``link_mgr_small`` bench (32). ``dv/mutants/run.sh`` killed 13 of the 15
mutant rows of the ``align`` and ``link_mgr`` units, and the other two are the
waived rows (m17 and m29). No formal task reads either module.
The ``link`` and ``link_small`` benches passed all of their 135 and 90
tests. The latencies are those of the RTL before the change: 22,
25 and 38 cycles at seed 1 at x32, x16 and x8 (``link:latency_x32``,
``link:latency_x16`` and ``link:latency_x8``), 21 to 22, 24 to 26 and 35 to 38
over seeds 1 to 8, and 38 cycles at x8 on the 8-lane bench
(``link_small:latency_x8``, 36 to 40 over seeds 1 to 8).
The figures above are from the RTL before this change.

``make synth-hier HIER_SYNTH="agd_link_mgr agd_lane_dist agd_replay agd_remote
agd_regs agd_reconfig"`` on commit ``c5d67ab`` synthesized again the six units
whose logic had changed since ``dc9ea48`` and took the other nine from the run
of ``dc9ea48``. In between, the packer gained rules for 8-beat flits only, so
its logic at the default 2-beat flits is unchanged, and the deskew unit ties
the new next-map input of its lane table to zero without reading it. The
replay engine had not been synthesized since the poison changes. The unit
rows of the six units in Results come from this run.

The linked design meets 2,500 ps at WC with 52.9 ps left and 751,883 cells,
and 2,064 endpoints have less than 250 ps. Every one of them starts at
``u_link_mgr.link_flush`` and ends in the replay buffer: 2,039 bits of
``cache_data_q`` (from 172.3 ps), three bits of ``cache_tag_q``, and 13 bits
of ``bank_tag_q`` (from 52.9 ps), three of ``want_late_q`` and two each of
``bank_addr_q``, ``bank_en_q`` and ``bank_we_q``.

.. list-table:: Worst path of ``make synth-hier`` at ``c5d67ab``
   :header-rows: 1

   * - Unit
     - Logic on the path
     - Net leaving the unit
     - Arrival (ps)
   * - ``agd_link_mgr``
     - ``link_flush``, a register whose output inverter drives 42 loads at
       345 ps slew
     - ``link_flush``
     - 263
   * - ``agd_lane_dist``
     - ``flush`` through the row schedule to ``in_ready``
     - ``ld_ready``
     - 782
   * - ``agd_crc_gen``
     - ``out_ready`` passed on to ``in_ready``
     - ``tx_ready``
     - 989
   * - ``agd_replay``
     - next beat and sequence number planned from ``tx_ready`` into
       ``u_tx.u_buf``
     - (endpoint)
     - 2,413

The part of this path through the ready is false in both cycles in which
``link_flush`` changes:

- While ``link_flush`` is high, no input of ``agd_replay_buf`` depends on
  ``tx_ready``. The flush branch comes first in the flit sequencer, the window
  and the replay pointer, and ``decide``, ``direct_go`` and ``replay_go`` are
  low. The buffer then sees no write and no read, and its plan holds no flit,
  no replay and no oldest entry, so its registers load the same value
  whatever the ready is. The buffer has no flush input of its own.
- In the cycle after a flush, ``tx_ready`` is high whatever ``ld_ready`` is.
  The flush has cleared ``out_valid_q`` of the CRC generator, whose
  ``in_ready`` is ``!beat_valid || !out_valid_q || out_ready``.

Other registers of the replay transmitter do depend on ``tx_ready`` while
``link_flush`` is high (``out_data_q`` loads through ``ram_to_out``), so their
paths stay timed.

We timed the linked netlists of this run again in OpenROAD, with a script
that is not part of the flow and the same constraint file and netlists as
``syn/hier_timing.tcl``. Two exceptions state the argument above: a falling
``link_flush`` through ``ld_ready`` is false at every endpoint, and a rising
``link_flush`` through ``tx_ready`` is false at the registers of
``u_replay.u_tx.u_buf``. The exceptions name the driver pins of the three
nets, because an exception through a net crashed this OpenSTA build. With them
the linked design keeps 183.1 ps, and 20 endpoints have less than 250 ps.
``set_false_path -from`` the ``link_flush`` register gives the same two
figures. The paths from ``link_flush`` that the two exceptions leave keep
278.3 ps or more (into ``u_packer.u_alloc.request_q[27]``, the false path
through the fill described under Worst paths), and those of a rising
``link_flush`` through ``tx_ready`` keep 516.6 ps (into
``u_replay.u_tx.poison_sent_q``). We did not use ``set_case_analysis`` on
``link_flush``, because holding it low would also hide the real paths of the
flush cycle.

The 20 endpoints are the registers of the run at ``043cabe``: 13 bits of
``u_tx.u_buf.bank_tag_q`` (from 183.1 ps), two bits each of ``bank_addr_q``,
``bank_en_q`` and ``want_late_q`` and one of ``bank_we_q``. Each worst path
now starts at the applied width of the distributor, with 54 cells after the
register:

.. list-table:: Worst path at ``c5d67ab`` without the paths of ``link_flush``
   :header-rows: 1

   * - Unit
     - Logic on the path
     - Net leaving the unit
     - Arrival (ps)
   * - ``agd_lane_dist``
     - ``width_q[1]``, the last row of the beat at that width compared with
       ``row_q``, then ``mid_flit``, ``take`` and ``in_ready`` (15 cells)
     - ``ld_ready``
     - 652
   * - ``agd_crc_gen``
     - ``out_ready`` passed on to ``in_ready`` (4 cells)
     - ``tx_ready``
     - 859
   * - ``agd_replay``
     - next beat and sequence number planned from ``tx_ready`` into
       ``u_tx.u_buf`` (35 cells)
     - (endpoint)
     - 2,283

Only the replay engine has endpoints under 250 ps. The worst endpoint of
each unit, with the paths of ``link_flush`` set false, is listed below
(109,041 endpoints timed):

.. list-table:: Worst endpoint of each unit at ``c5d67ab`` without the paths of ``link_flush``
   :header-rows: 1

   * - Endpoint in
     - Worst setup slack at WC (ps)
     - Startpoint
     - Endpoint
   * - ``agd_replay``
     - 183.1
     - ``u_lane_dist.width_q[1]``
     - ``u_replay.u_tx.u_buf.bank_tag_q[3]``
   * - ``agd_packer``
     - 750.5
     - ``u_str_port.tx_msg_valid``
     - ``u_packer.u_alloc.alloc_ptr_q[18]``
   * - ``agd_axi_sub``
     - 859.3
     - ``u_axi_sub.u_wdata.hold_write_q[0]``
     - ``u_axi_sub.u_wdata.balance_q[12]``
   * - ``agd_deskew``
     - 1,097.2
     - ``u_deskew.row_retrain_q[4]``
     - ``u_deskew.far_retrain_cause[3]``
   * - outputs
     - 1,150.8
     - ``u_axi_sub.u_wdata.hold_write_q[0]``
     - ``axi_sub_rsp[528]`` (port)
   * - ``agd_axi_mgr``
     - 1,207.0
     - ``axi_mgr_rsp[524]`` (port)
     - ``u_axi_mgr.u_write_tags.head_q[18]``
   * - ``agd_credit``
     - 1,234.8
     - ``u_replay.u_rx.far_stamp[14]``
     - ``u_credit.avail[25]``
   * - ``agd_lane_dist``
     - 1,294.4
     - ``u_lane_dist.u_lane_map.map_q[13]``
     - ``u_lane_dist.u_lane_map.lane_logical[176]``
   * - ``agd_remote``
     - 1,343.7
     - ``penable`` (port)
     - ``u_status.u_remote.rsp_rdata[21]``
   * - ``agd_reconfig``
     - 1,363.4
     - ``u_lane_dist.width_q[1]``
     - ``u_reconfig.empty_acked_q``
   * - ``agd_regs``
     - 1,386.2
     - ``penable`` (port)
     - ``u_status.u_regs.req_error_q``
   * - ``agd_unpacker``
     - 1,458.7
     - ``u_unpacker.g_vc[1].u_rxbuf.read_ptr_q[3]``
     - the same register
   * - ``agd_crc_gen``
     - 1,489.1
     - ``u_lane_dist.width_q[1]``
     - ``u_crc_gen.u_core.running_q[20]``
   * - ``agd_sideband``
     - 1,614.1
     - ``u_sideband.own_msg[59]``
     - ``u_sideband.tx_shift[70]``
   * - the top's own cells
     - 1,616.4
     - ``str_rx_rsp`` (port)
     - ``u_str_port.u_rx_skid.skid_data_q[599]``
   * - ``agd_link_mgr``
     - 1,642.4
     - ``u_status.u_regs.ctrl[76]``
     - ``u_link_mgr.u_rx.timer[1]``
   * - ``agd_crc_chk``
     - 1,767.5
     - ``u_deskew.out_data[408]``
     - ``u_crc_chk.u_core.partial_q[11]``

Against ``043cabe`` (166.7 ps) the ready leaves the distributor 64 ps earlier
(652 against 716 ps) and the CRC generator 108 ps earlier (859 against 967
ps), but the replay engine's part grew from 1,326 to 1,424 ps. None of the
poison changes is in the cone of the buffer's registers. They change the
poison and repeat flags and the kept seq, and neither the sequencer, the
window nor the plan reads these. We take the 98 ps to come from a different
mapping of the same logic, and the unit on its own shows it too: its worst
path, from ``below_beats`` into ``u_tx.u_buf.bank_tag_q[3]``, grew from 30 to
36 cells, and its slack fell from 414.0 to 366.5 ps.

No RTL was changed. The chain can be shortened in three ways, none of which
was tried:

- A register stage with a registered ready between the CRC generator and the
  replay engine. It adds a cycle to every transmitted beat, which the 8-lane
  configuration cannot take, because its stream latency at x8 reaches the
  40-cycle limit at some seeds.
- A skid buffer at the input of the CRC generator, whose ``in_ready`` then
  comes from a flop. It adds no cycle while beats flow and costs a beat
  register (1,024 bits at the default) with its multiplexer, and the replay
  engine must count the held beat in ``below_beats``. The replay engine's
  part would start at a flop, about 100 ps after the clock instead of
  859 ps.
- A ready planned a cycle ahead in the distributor, registered from its next
  row, beat and mode as the map compare is now. It adds no cycle and a few
  flops, but needs the next ``link_flush`` from the link manager and would
  take ``marker_req`` a cycle later. The CRC generator would still pass the
  ready on, so the replay engine's part would start about 300 ps after the
  clock instead of 859 ps.

The black-box script first retyped the unit instances of the top module only.
``agd_regs`` and ``agd_remote`` sit below ``agd_status``, so the top synthesis
stopped on a module missing from the design. It now retypes the instances in
every module. The first full run, started at commit e6a0725, was stopped
unfinished.

Timing before placement
-----------------------

We time the netlist as the floorplan stage leaves it, after gate sizing and
before placement. Note the following when reading these numbers:

- Wire parasitics are not included yet. Long paths will lose slack after
  placement, while nets with a large fanout are not buffered yet and look
  slower than they will be.
- The reset tree is unbuffered until placement, so recovery and removal checks
  are switched off and only data pins, macro pins and outputs are timed.
- A unit on its own sees every port as a free input. In the top, ``ctrl``
  comes from registers of ``agd_regs``, and the top's own rows include the
  paths that start there.
- The logic depth counts the cells on the path, buffers included. A path from
  a register counts the launching register too.
- The flow sets no timing exception. Where a worst path is false, the
  figure without it comes from a script outside the flow, and the text says
  so (see Default top, unit by unit).
- ABC maps each module against the 2,500 ps period, and its constraints give
  a driving cell and a load but no port delays, so it treats an input port
  like a register output. A cone fed by both is mapped as if the port arrived
  with the register, and the report then adds the 590 ps of the port budget
  to the port's path. The gate sizing of the floorplan stage repairs negative slack
  only and leaves such a path as ABC mapped it (see the packer under Worst
  paths).

Results
-------

We ran ``make synth-units`` at both configurations and ``make synth
SYN_CFG=small`` with every unit in place, including the register file, the
reconfiguration and remote units and both AXI units, so ``ctrl`` came from
the registers of ``agd_regs``. Every unit meets 2,500 ps before placement.
Every unit but the default ``agd_packer`` keeps more than 250 ps, and that one
keeps 240.8 ps in its latest run (``make synth-unit UNIT=agd_packer``, see the
packer paragraphs). The least slack at the small size is in ``agd_replay``.

These runs used the RTL as it stood before the last changes to the AXI
subordinate (area), the skid buffer (flush input, used by the AXI manager),
the poison retry (``agd_crc_gen``, ``agd_replay``, ``agd_adapter``) and the
link manager's far retrain request. The units that changed were measured again
with ``make synth-unit`` on the RTL of that time. The default rows below now
come from the unit step of ``make synth-hier``, which takes every unit
through the same stages as ``make synth-unit``, on commit ``dc9ea48`` or, for
the six units synthesized again, on commit ``c5d67ab``. The small rows come
from the runs named in each row. We started ``make synth`` of the default top twice. The first run was stopped
by the machine running out of memory after 55 minutes, and the second was
still in technology mapping after more than two hours, so the default top is
synthesized unit by unit instead (``make synth-hier``, see Default top, unit
by unit).

``make synth SYN_CFG=small`` on commit ``d52988b`` meets 2,500 ps with
507.1 ps left and 342,433 cells, and no endpoint has less than 250 ps. Its
worst path runs inside the write-data unit of ``agd_axi_sub``, from
``u_wdata.hold_write_q[0]`` into its ``balance_q`` counter (29 cells), as at
``dc9ea48``. The run took 84 minutes beside three layouts. The fixes of design
review 47, 50 and 53 (deskew lane, link manager receive side, reconfiguration
controller) came after it, and the small top has not been synthesized with
them.

On commit ``3721238`` the run gave 747.3 ps and 340,624 cells. Its
worst path runs from the replay transmitter's ``ack_seq_q`` into the bank
tags of the replay buffer (34 cells, see Worst paths). The synthesis took
19 minutes in Yosys and the whole run 39 minutes on the shared machine. At
``a7f762f`` the same path was the worst with 641.5 ps left and 338,377 cells.
At commit ``dc9ea48`` the run gave 502.5 ps and 339,575 cells, with its worst
path from the ``axi_sub_req`` port into the write-data balance counter of
``agd_axi_sub``.

``agd_crc_chk`` was measured again at both configurations with ``make
synth-unit`` after it gained the compares for a poisoned flit and a poison
repeat and the cut flag. The three compares run side by side in the second
stage, and the worst path still ends in the CRC core's partial sums.

Paths that start at a ``ctrl`` register were read from the floorplan of the
small top with a timing script that is not part of the flow. The worst ran from ``replay_timeout`` into
``u_replay.u_tx.bank_addr_q`` (36 cells, 707.5 ps left). A written value must
reach the units in the cycle PREADY is high, so ``ctrl`` gets no extra
register stage, and none is needed.

``agd_axi_sub`` came down from 56,843 to 35,916 cells at either configuration.
The W beats wait in a RAM whose output is the data of the VC 1 message, the R
beats leave through a RAM queue whose output drives the R channel, the read
beat count is kept per ID instead of per tag, and the per-tag ID tables are
gone because the ID of a response is found among the list heads (the far end
answers each ID in order). The promises of the specification are unchanged.

.. list-table::
   :header-rows: 1

   * - Unit
     - Configuration
     - Worst setup slack at WC (ps)
     - Cells
     - Measured by
   * - ``agd_adapter``
     - small
     - 507.1
     - 342,433
     - ``make synth SYN_CFG=small``
   * - ``agd_crc_gen``
     - default
     - 1248.8
     - 15,532
     - ``make synth-hier``
   * - ``agd_crc_chk``
     - default
     - 1279.0
     - 18,126
     - ``make synth-hier``
   * - ``agd_packer``
     - default
     - 291.8
     - 172,616
     - ``make synth-hier``
   * - ``agd_replay``
     - default
     - 366.5
     - 51,814
     - ``make synth-hier HIER_SYNTH=<units>`` (``c5d67ab``)
   * - ``agd_lane_dist``
     - default
     - 1006.1
     - 80,875
     - ``make synth-hier HIER_SYNTH=<units>`` (``c5d67ab``)
   * - ``agd_deskew``
     - default
     - 1097.2
     - 167,892
     - ``make synth-hier``
   * - ``agd_unpacker``
     - default
     - 1280.7
     - 127,065
     - ``make synth-hier``
   * - ``agd_credit``
     - default
     - 755.5
     - 7,280
     - ``make synth-hier``
   * - ``agd_link_mgr``
     - default
     - 898.9
     - 9,467
     - ``make synth-unit UNIT=agd_link_mgr SYN_CORES=2`` (``f7fb9c6``)
   * - ``agd_sideband``
     - default
     - 1185.3
     - 2,788
     - ``make synth-unit UNIT=agd_sideband SYN_CORES=2`` (``a8d68ad``)
   * - ``agd_regs``
     - default
     - 1164.4
     - 14,139
     - ``make synth-hier HIER_SYNTH=<units>`` (``c5d67ab``)
   * - ``agd_reconfig``
     - default
     - 1427.9
     - 917
     - ``make synth-hier HIER_SYNTH=<units>`` (``c5d67ab``)
   * - ``agd_remote``
     - default
     - 1495.5
     - 1,484
     - ``make synth-hier HIER_SYNTH=<units>`` (``c5d67ab``)
   * - ``agd_axi_sub``
     - default
     - 859.3
     - 35,916
     - ``make synth-hier``
   * - ``agd_axi_mgr``
     - default
     - 1207.0
     - 26,454
     - ``make synth-hier``
   * - ``agd_crc_gen``
     - small
     - 1347.8
     - 5,028
     - ``make synth-units SYN_CFG=small``
   * - ``agd_crc_chk``
     - small
     - 1454.0
     - 5,905
     - ``make synth-unit UNIT=agd_crc_chk SYN_CFG=small SYN_CORES=2``
   * - ``agd_packer``
     - small
     - 691.3
     - 89,830
     - ``make synth-units SYN_CFG=small``
   * - ``agd_replay``
     - small
     - 365.1
     - 18,455
     - ``make synth-unit UNIT=agd_replay SYN_CFG=small SYN_CORES=2``
   * - ``agd_lane_dist``
     - small
     - 1113.9
     - 8,938
     - ``make synth-units SYN_CFG=small``
   * - ``agd_deskew``
     - small
     - 1345.3
     - 36,413
     - ``make synth-units SYN_CFG=small``
   * - ``agd_unpacker``
     - small
     - 1154.2
     - 79,744
     - ``make synth-units SYN_CFG=small``
   * - ``agd_credit``
     - small
     - 824.7
     - 7,308
     - ``make synth-units SYN_CFG=small``
   * - ``agd_link_mgr``
     - small
     - 857.6
     - 4,137
     - ``make synth-unit UNIT=agd_link_mgr SYN_CFG=small SYN_CORES=2`` (``f7fb9c6``)
   * - ``agd_sideband``
     - small
     - 1185.3
     - 2,788
     - ``make synth-unit UNIT=agd_sideband SYN_CFG=small SYN_CORES=2`` (``a8d68ad``)
   * - ``agd_regs``
     - small
     - 1166.1
     - 10,815
     - ``make synth-unit UNIT=agd_regs SYN_CFG=small SYN_CORES=2``
   * - ``agd_reconfig``
     - small
     - 1472.9
     - 850
     - ``make synth-units SYN_CFG=small``
   * - ``agd_remote``
     - small
     - 1594.5
     - 1,420
     - ``make synth-units SYN_CFG=small``
   * - ``agd_axi_sub``
     - small
     - 859.3
     - 35,916
     - ``make synth-unit UNIT=agd_axi_sub SYN_CFG=small``
   * - ``agd_axi_mgr``
     - small
     - 1309.7
     - 26,455
     - ``make synth-units SYN_CFG=small``

Worst paths
-----------

The worst setup path of each design is listed below. The units come from
``make synth-hier`` on commit ``dc9ea48``, in the default configuration, and
the small top from ``make synth SYN_CFG=small`` on commit ``3721238`` (at
``d52988b`` its worst path is the one named above, in ``agd_axi_sub``). The link
manager, the distributor, the replay engine, the register file, the remote and
reconfiguration units and the linked default top come from the run of
``make synth-hier`` on commit ``c5d67ab`` (see Default top, unit by unit), and
the sideband from ``make synth-unit UNIT=agd_sideband SYN_CORES=2`` on commit
``a8d68ad``. Register names are given without the cell suffix that
synthesis adds.

.. list-table::
   :header-rows: 1

   * - Unit
     - Startpoint
     - Endpoint
     - Logic depth
   * - ``agd_adapter`` (default, linked)
     - ``u_link_mgr.link_flush``
     - ``u_replay.u_tx.u_buf.bank_tag_q[3]``
     - 54
   * - ``agd_adapter`` (small)
     - ``u_replay.u_tx.ack_seq_q[2]``
     - ``u_replay.u_tx.u_buf.bank_tag_q[12]``
     - 35
   * - ``agd_crc_gen``
     - ``out_ready`` (port)
     - ``in_ready`` (port)
     - 4
   * - ``agd_crc_chk``
     - ``in_data[125]`` (port)
     - ``u_core.partial_q[31]``
     - 14
   * - ``agd_packer``
     - ``msg[1280]`` (port)
     - ``u_alloc.request_q[27]``
     - 34
   * - ``agd_replay``
     - ``below_beats[0]`` (port)
     - ``u_tx.u_buf.bank_tag_q[3]``
     - 36
   * - ``agd_lane_dist``
     - ``flush`` (port)
     - ``in_ready`` (port)
     - 13
   * - ``agd_deskew``
     - ``row_retrain_q[4]``
     - ``far_retrain_cause[3]``
     - 28
   * - ``agd_unpacker``
     - ``in_data[899]`` (port)
     - ``u_route.beat_above_q[30]``
     - 13
   * - ``agd_credit``
     - ``far_counts[52]`` (port)
     - ``avail[20]``
     - 24
   * - ``agd_link_mgr``
     - ``sb_rx_msg[2]`` (port)
     - ``tx_map_next[45]`` (port)
     - 16
   * - ``agd_sideband``
     - ``ctrl[74]`` (port)
     - ``own_retries[2]``
     - 16
   * - ``agd_regs``
     - ``penable`` (port)
     - ``remote_req_write`` (port)
     - 8
   * - ``agd_reconfig``
     - ``tx_active`` (port)
     - ``seq_empty_req`` (port)
     - 1
   * - ``agd_remote``
     - ``sb_cancel`` (port)
     - ``sb_tx_msg[53]``
     - 8
   * - ``agd_axi_sub``
     - ``u_wdata.hold_write_q[0]``
     - ``u_wdata.balance_q[12]``
     - 18
   * - ``agd_axi_mgr``
     - ``axi_rsp[524]`` (port)
     - ``u_write_tags.head_q[18]``
     - 14

In the full top, the replay transmit bank enable came from ``oldest_q``
through the window subtract, and its last two nets each drove 16 or more
macro pins unbuffered (80 fF, 1.1 ns slew). The enables, write enables,
addresses and write data of both banks now come straight from registers,
so placement only has to buffer a register output in front of the macros.
The banks and the logic that drives them sit in ``agd_replay_buf``, below
``agd_replay_tx``, so their registers are now named
``u_tx.u_buf.bank_addr_q`` and so on. The figures of this paragraph were
measured before that move, which changed no logic. Writes wait in a two-entry queue per bank. The
beats a replay may take in the next cycle are planned from next-state
values, and a beat not taken at once stays in a three-entry cache. The
replay bench and both link benches pass as before, with the same latency
and payload figures. The worst path of ``agd_replay`` now runs from the
distributor lookahead through the flit start decision and the tag compares
of the cache and queues into ``u_tx.bank_addr_q``, with 34 cells and
260.7 ps left (``make synth-unit UNIT=agd_replay``). It ends at a register
with ordinary fanout. The cache, queues and read mux cost about 55,000
cells, mostly 1,024-bit flops and multiplexers.

We then made the buffer smaller with the same timing. Beats alternate
between the banks, so two writes to one bank are at least two cycles apart,
and the first beats at the replay pointer and at the oldest entry are the
only beats a flit start can need. The write queues now hold one beat per
bank and the cache two beats (``QueueDepth`` and ``CacheEntries`` in
``agd_replay_buf``), which removes 3,072 flops of beat data at the default
configuration with their multiplexers. The replay bench (46 tests) and both
link benches (70 and 41 tests, built without coverage counters) pass with
the queue overflow and read source assertions on, with the same latency,
payload and repair figures. A one-entry cache also passed the replay bench
and was not tried further.

A write held back by bank reads in two cycles running would still have
overflowed a one-entry queue, so a write that has waited a cycle now takes its
bank ahead of every read, and the sequencer holds back a replayed beat whose
planned read lost the bank. That costs three flops and one registered term in
the replay start and the replay beat enable, and it never holds a beat back
while ACKs come at most every other cycle, as they do from flits of at least 2
beats. The late flags are built beside the bank arbitration from the same plan
terms, because a first version that compared them with the chosen bank address
left 183.2 ps on ``u_tx.u_buf.want_late_q``. The rows marked "write wait"
below were measured with both changes in. Both configurations keep more than
250 ps on every endpoint, and the worst path still runs from ``below_beats``
into ``u_tx.u_buf.bank_tag_q[3]``, with 30 cells (default) and 34 cells
(small). The replay bench (54 tests) and the link tests ``payload_x32``,
``payload_ber``, ``cut_during_replay``, ``nak_wrap``, ``bit_errors``,
``reset_during_replay`` and ``soak_mixed`` pass. Run before the poison
repeat of the transmitter was merged in, the link tests gave exactly the
payload and repair figures of the design without this change.

.. list-table::
   :header-rows: 1

   * - ``agd_replay``
     - Configuration
     - Worst setup slack at WC (ps)
     - Cells
     - Measured by
   * - before
     - default
     - 270.9
     - 72,534
     - ``make synth-unit UNIT=agd_replay``
   * - after
     - default
     - 281.5
     - 53,343
     - ``make synth-unit UNIT=agd_replay SYN_CORES=2``
   * - before
     - small
     - 314.5
     - 24,352
     - ``make synth-units SYN_CFG=small``
   * - after
     - small
     - 365.1
     - 18,455
     - ``make synth-unit UNIT=agd_replay SYN_CFG=small SYN_CORES=2``
   * - write wait
     - default
     - 504.0
     - 52,704
     - ``make synth-unit UNIT=agd_replay SYN_CORES=2``
   * - write wait
     - small
     - 330.1
     - 17,982
     - ``make synth-unit UNIT=agd_replay SYN_CFG=small SYN_CORES=2``

In the "after" runs the worst path of the default configuration ran from
``below_beats[0]`` into ``u_tx.u_buf.bank_tag_q[3]`` (35 cells).

The packer's allocation loop used to be the other one, with 41 cells from
``u_alloc.holder_q`` to ``u_alloc.beat_q`` and 492 ps left in a flat run. The
loop now works on thermometer counts, a one-hot turn holder and registered
requests (see the architecture note), and hands out the same slots in the same
cycles as before. Its longest path from ``u_alloc.holder_q`` has 30 cells and
909 ps left in the hierarchical run, and the stream latency at x8 in the small
configuration still measures 40 cycles. The worst path of the packer now runs
from the ``msg_valid`` port, with its 500 ps input delay, through the push
bypass of the per-VC tables into the registered requests (31 cells, 531 ps
left). In the small configuration the legal takes were not registered then,
so the same port reached the crossbar's plan registers through the whole fill
(37 cells, 297 ps left).

The lone-VC fill adds two more sets of registered requests per VC, and the
start hold two bits per VC of messages left after the beat. Both are built at
the default configuration only, where they select among registered requests
in front of the fill, and the hold gates the fill's step from registers and
the push. In the small configuration the last beat cannot be short, so the
short requests are not built there, and the small build has a hold of its
own (see below).

``make synth-unit UNIT=agd_packer SYN_CORES=2 SYNTH_HIERARCHICAL=1`` gives
344.4 ps at WC before placement for the default packer with the fill and the
hold (205,810 cells, 33 levels), and no endpoint under 250 ps. The worst path
now runs from the ``msg_valid`` port through the push into the registered
arrival requests (``u_alloc.arrive_q``), not through the allocation loop.

The small allocator used to take its requests from the legal takes of the
cycle, computed from the ``wr_ptr`` port, the queue entries and the push.
Synthesized alone, the path from ``wr_ptr`` through the tables, the fill and
the merged plan to ``plan_ends`` then saw both 500 ps port budgets, and it
missed setup by 15.3 ps after routing (see the layout table). Registering the
requests as in the default build would cost a cycle of stream latency at x8,
which the small bench cannot spare. The small build now registers, per VC, the
rest of the head, that rest plus all but one slot of the next message, and
whether each of the two needs a credit. In the cycle, the queue count of the
registers (none, one or more), the push and two credit compares select the
request from these, and a pushed message still joins the beat of its cycle.
An assertion checks in simulation that the selected request equals the one
the tables give.

.. list-table:: ``agd_packer_alloc``, small configuration, before placement
   :header-rows: 1

   * - RTL
     - Worst setup slack at WC (ps)
     - Cells
     - Levels
     - Endpoints under 250 ps
   * - requests from the tables
     - -72.8
     - 6,594
     - 31
     - 158
   * - requests selected from registers
     - 328.3
     - 8,713
     - 26
     - 0
   * - with the 8-beat start hold and hand-over close
     - 378.8
     - 8,793
     - 22
     - 0

All rows come from ``make synth-unit UNIT=agd_packer_alloc SYN_CFG=small
SYN_CORES=2``. An earlier run of the first RTL gave -56.1 ps (6,595 cells,
32 levels). In the second row the worst path started at the ``credit_avail``
port and went through the credit compare and the fill to ``plan_ends``. The
new registers have no load in the default build, so its figures above were
not measured again. Laid out with this RTL, before the 8-beat rules below,
the allocator meets setup at WC with 69.5 ps left (see Layout).

The 8-beat rules of the small build (see the architecture note) gate the
fill's step with the messages left after the beat, the arrival behind a lone
head and the crossbar's offered beat, as the default hold does, and add the
crossbar's plan ready to the close test at the end of the fill. In the third
row the worst path runs from the ``push_free`` port of VC 1 through the fill
to ``plan_ends``. In the default build the new terms are constant, and Yosys
gives the same cells for that allocator after ``proc`` and ``opt`` as before.

Synthesized alone at the default configuration, the allocator has 12.6 ps at
WC before placement (37,010 cells, 32 levels, 64 endpoints under 250 ps), on
the path from the ``push`` port of VC 2 through the fill to ``plan_ends``.
Alone, that path sees both 500 ps port budgets, while inside the packer the
plan ends at the crossbar's registers. This is the first run of the default
allocator alone, so there is no earlier figure to compare it with.

.. list-table:: Packer units with the 8-beat rules, before placement
   :header-rows: 1

   * - Unit
     - Configuration
     - Worst setup slack at WC (ps)
     - Cells
     - Command
   * - ``agd_packer_alloc``
     - small
     - 378.8
     - 8,793
     - ``make synth-unit UNIT=agd_packer_alloc SYN_CFG=small SYN_CORES=2``
   * - ``agd_packer_alloc``
     - default
     - 12.6
     - 37,010
     - ``make synth-unit UNIT=agd_packer_alloc SYN_CORES=2``
   * - ``agd_packer_xbar``
     - small
     - 1334.5
     - 5,372
     - ``make synth-unit UNIT=agd_packer_xbar SYN_CFG=small SYN_CORES=2``
   * - ``agd_packer_xbar``
     - default
     - 1316.6
     - 14,234
     - ``make synth-unit UNIT=agd_packer_xbar SYN_CORES=2``
   * - ``agd_packer``
     - small
     - 780.2
     - 91,376
     - ``make synth-unit UNIT=agd_packer SYN_CFG=small SYN_CORES=2``
   * - ``agd_packer``
     - default
     - 240.8
     - 206,329
     - ``make synth-unit UNIT=agd_packer SYN_CORES=2 SYNTH_HIERARCHICAL=1``

The default packer misses the 250 ps margin at three endpoints, all on paths
from the ``msg_valid`` port of VC 6 through the push and the default fill:
``u_xbar.ends_q`` (240.8 ps, 34 levels), ``u_alloc.alloc_ptr_q`` (244.2 ps)
and ``u_alloc.request_q`` (249.3 ps). The 8-beat rules leave the default logic
as it was (the hold input keeps its 2-beat form and the close term is
constant), and Yosys gives the same cells for the default packer after
``proc``, ``flatten`` and ``opt`` with and without them. The same kind of path
has given three figures:

.. list-table:: Worst path of the default ``agd_packer`` alone, before placement
   :header-rows: 1

   * - RTL
     - Synthesis
     - Worst setup slack at WC (ps)
     - Cells
     - Levels
     - Worst path
     - Measured by
   * - with the fill and the start hold
     - modules kept
     - 344.4
     - 205,810
     - 33
     - ``msg_valid`` to ``u_alloc.arrive_q``
     - ``make synth-unit UNIT=agd_packer SYN_CORES=2 SYNTH_HIERARCHICAL=1``
   * - ``dc9ea48``
     - flat
     - 291.8
     - 172,616
     - 34
     - ``msg[1280]`` (bit 0 of the VC 2 header) to ``u_alloc.request_q[27]``
     - ``make synth-hier``
   * - with the 8-beat rules
     - modules kept
     - 240.8
     - 206,329
     - 34
     - ``msg_valid[6]`` to ``u_xbar.ends_q``
     - ``make synth-unit UNIT=agd_packer SYN_CORES=2 SYNTH_HIERARCHICAL=1``

Each worst path starts at an input port. All three runs map with ABC's speed
script against the 2,500 ps period (``abc -script abc_speed.script`` with
``-D 2500`` in the log of the flat run). The flat run maps the whole packer in
one ABC call. With ``SYNTH_HIERARCHICAL=1`` the five-slot queues, the
allocator and the crossbar stay modules of their own, each is mapped alone,
and nothing is optimized across their boundaries. The floorplan stage of the
flat run changed no cell ("No setup violations found"), because no path had
negative slack.

We timed the netlist of the flat run again in OpenROAD, with a script that is
not part of the flow and the constraint file. The port path from ``msg[1280]``
to ``u_alloc.request_q[27]`` takes 1,606 ps of logic after the 590 ps of the
port budget. It is the longest cone of the packer, the fill from the arrival
term of the allocator (``arrive_ok_q`` and ``push`` and not ``push_free``).
From its register input, ``u_alloc.arrive_ok_q[6]``, the same cone takes
1,604 ps after the register output, arrives at 1,705 ps (35 levels) and
keeps 782.8 ps, the least of any path between registers of the packer. In a
unit run the push enters that cone 490 ps after the register, which ABC does
not know, so the unit keeps the slack of the fill less about 490 ps. The
three figures differ by 103.6 ps, about 6% of the fill's length.

The flow gives the same mapping for the same logic. ``make synth-unit
UNIT=agd_packer_alloc SYN_CORES=1`` on the current RTL gave 12.6 ps, 37,010
cells and 32 levels, exactly the figures of the earlier run with
``SYN_CORES=2``. The 291.8 ps run differs from the others in
``SYNTH_HIERARCHICAL``, and the two hierarchical runs differ in the RTL: the
registered small-build takes, whose registers have no load at the default
size, and the 8-beat rules came between them. We take the 103.6 ps to come
from these differences in ABC's input, although none of them changes the
default logic. The reports and logs of the two hierarchical runs are no longer
on the machine, so their paths could not be compared cell by cell. A
hierarchical run of the current RTL was started and stopped in synthesis,
because on the shared machine it could not finish in the time we had, so we
have not seen whether 240.8 ps repeats.

The linked top of ``make synth-hier`` holds the flat packer netlist of its own
unit step, not a hierarchical one. We timed the linked netlists of the run at
``043cabe`` again with the same script and read the worst path into a packer
register through each ``msg_valid`` bit:

.. list-table:: Packer inputs in the linked default top, before placement
   :header-rows: 1

   * - VC
     - ``msg_valid`` driven by
     - Arrival at the packer (ps)
     - Worst slack (ps)
     - Worst slack from the valid register (ps)
   * - 0
     - ``req_valid_q`` and not ``link_flush`` (``agd_axi_sub``)
     - 583
     - 904.6
     - 1,370.7
   * - 1
     - ``u_wdata.tx_valid_q`` and not ``link_flush`` (``agd_axi_sub``)
     - 597
     - 287.7
     - 758.5
   * - 2
     - ``u_rsp.out_valid_q`` and not ``link_flush`` (``agd_axi_mgr``)
     - 398
     - 525.3
     - 774.4
   * - 3
     - a register of ``agd_coh_port``
     - 128
     - 1,458.7
     - 1,458.7
   * - 4, 5
     - registers of ``agd_coh_port``
     - 126, 138
     - 1,944.7, 1,937.3
     - the same
   * - 6
     - a register of ``agd_coh_port``
     - 112
     - 761.8
     - 761.8
   * - 7
     - a register of ``agd_str_port``
     - 140
     - 750.5
     - 750.5

Every ``msg`` bit comes from a register of its port, or for VC 1 from the read
hold of the W RAM in ``agd_axi_sub`` (406 ps). Only the B flag of VC 2
(``msg[1280]``, the unit's worst start) reaches the fill, and in the top it
keeps 785.5 ps from ``u_rsp.tx_rsp_msg[0]``. The data bits end at the queue
entries with more than 2,000 ps left.

No packer endpoint of the linked top has less than 250 ps. The three
endpoints that miss in the unit run keep 287.7 ps (``u_alloc.request_q[27]``,
42 levels, the worst of the packer), 289.8 ps (``u_alloc.alloc_ptr_q[18]``)
and 320.9 ps (``u_xbar.ends_q[6]``), all on paths from the ``link_flush``
register of the link manager. That register drives an INVx1 with 41 loads in
ten units and the top (329 ps slew), and the net reaches the AXI valids
through five buffers in ``agd_axi_sub``, so the VC 1 valid arrives at 597 ps,
about where a unit run puts it. The part of these paths through the fill is
false. In the cycle ``link_flush`` is high the allocator and the crossbar
load their flush values instead of the fill's results, and in the cycle
after it ``flush_hold_q`` holds the step low, so no slot is granted and no
plan is offered. The paths from the port registers through the valids keep
750.5 ps or more, about what the packer's own register paths keep
(782.8 ps). With ``u_alloc.flush_hold_q`` held high by case analysis, as in
the cycle after a flush, the paths from ``link_flush`` into the packer keep
839.4 ps or more (to ``u_xbar.used_q[2]``).

The 240.8 ps path is not in the linked top. Its netlist is not linked there,
and the VC 6 valid it starts from is a register of ``agd_coh_port`` that
reaches the packer at 112 ps, 478 ps before the 590 ps of a unit run. The
miss comes from the input budget of the unit run. In the top only the flush
term of the AXI valids arrives that late, on the false path above.

No RTL was changed. The depth from the push through the fill is what lets a
message pushed in a cycle join the beat of that cycle, so it cannot be cut
inside the packer without changing the cycle behaviour, and no true packer
path of the top needs it. Placement buffers a net like ``link_flush``.
Taking ``link_flush`` out of the AXI valids would remove the false path from
the report, but it changes the handshake of the AXI units in the flush cycle
and was not tried.

Area
----

The tables below give the cells of each sub-block after synthesis, before the
floorplan adds buffers, from ``make synth-unit UNIT=<unit> SYNTH_HIERARCHICAL=1``
in the default configuration and with ``SYN_CFG=small`` added in the small one.
A figure in parentheses is the one before the change described below the
tables. The flow merges small modules into their parent: the one-slot queues
into the packer's own level, which has no logic of its own, and at small size
the one-slot assemblers into the unpacker's own level.

.. list-table:: ``agd_packer``
   :header-rows: 1

   * - Sub-block
     - Default
     - Small
   * - allocator (``agd_packer_alloc``)
     - 21,606 (15,238)
     - 6,170
   * - crossbar (``agd_packer_xbar``)
     - 14,103 (14,174)
     - 4,691
   * - queues with their read ports, one-slot VCs (0, 3, 4, 5), all four
     - 10,349 (40,287)
     - 10,349
   * - queue with its read ports, five-slot VC (1, 2, 6, 7), each
     - 35,753 to 36,315 (43,498 to 44,053)
     - 15,464 to 16,065
   * - total
     - 190,586 (244,624)
     - 84,386

.. list-table:: ``agd_unpacker``
   :header-rows: 1

   * - Sub-block
     - Default
     - Small
   * - own level: flit hold, slot decode, routing
     - 16,606
     - 15,372
   * - assembler, one-slot VC, each
     - 1,041
     - in the own level
   * - assembler, VC 1, 6 or 7, each
     - 11,511
     - 5,029
   * - assembler, VC 2 (R and B)
     - 16,126
     - 5,203
   * - receive buffer without its RAM, one-slot VC, each
     - 1,762 to 1,781
     - 1,723 to 1,750
   * - receive buffer without its RAM, five-slot VC, each
     - 7,377 to 7,401
     - 7,357 to 7,361
   * - RAM wrapper around the macros, one-slot / five-slot VC
     - 712 / 3,515
     - 417 / 2,074
   * - total
     - 124,982
     - 81,985

.. list-table:: ``agd_deskew``
   :header-rows: 1

   * - Sub-block
     - Default
     - Small
   * - own level: alignment, framing, lane concentrator, descramblers, beat
       assembly
     - 36,429 (84,241)
     - 4,214
   * - lane: input register, FIFO, marker check, PRBS checker, each
     - 3,475 to 3,550
     - 3,496 to 3,524
   * - lane map
     - 3,601
     - 508
   * - total
     - 159,466 (207,315)
     - 36,352

We made two kinds of block smaller without touching their throughput:

- A one-slot VC puts at most one slot in a beat, and a beat on the packer
  output only holds slots of each VC's head message and of the message after
  it, because every message that ended in an earlier beat has been released.
  A one-slot queue therefore serves all its read ports from one read of its
  head entry, and a five-slot queue picks the head entry and the next one
  once and then selects a slot per port. The plan names the entry by one bit
  (head or next) instead of an entry number. At two slots per beat the direct
  select is smaller, so the small configuration keeps it.
- The lane concentrator selected each logical lane from all 34 physical
  lanes at the default size. Logical
  lane ``i`` is the ``i``-th lane of the map, so it can only be on physical
  lanes ``i`` to ``i + PhysLanes - W``, with ``W`` the narrowest width that has
  lane ``i``. The concentrator selects from that span only, and an assertion
  checks it for every map that fills its width.

The allocator grew by about 6,400 cells, because the requests of every VC are
now computed for every possible grant of the beat before and registered, which
takes the minimum and the excess over the weight out of the allocation loop.

Two reductions were left out. Each five-slot receive buffer holds a 640-bit
entry three times in flops (two output registers and the read hold of the RAM
wrapper), and merging the second output register with the read hold would save
about 1,300 flops per VC. The deskew FIFOs are 16 words deep as the
specification states, while the hunt never lets a lane hold more than
``SkewMax + 2`` words.

Layout
------

``make pnr`` passes when the routed design has no negative setup or hold slack
at WC or BC, no unrouted net, no violation in the router DRC report and no
constraint issue. The check (``syn/pnr_check.tcl``) reads the extracted
parasitics of the final design and fails without them. A net counts as
unrouted when it has no wire, or when its extracted net does not reach all
its loads. Slack is rounded down
to 0.1 ps, so a miss of a few hundredths still reads as negative. A
constraint issue is an unclocked register, an unconstrained endpoint, a
combinational loop (all from ``check_setup``) or a data port without a
minimum or a maximum delay of its own, read back from the constraints as the
tools hold them. The report is written under a temporary name and renamed
when it is whole, and it names the commit of the RTL and flow settings
(``-modified`` when either differs from it).

The small top has 339,575 cells (``make synth SYN_CFG=small``), far past the
40,000 cells up to which a block is laid out whole, and a layout of 60,000
cells on ASAP7 already needs about 18 GB. ``make pnr`` therefore lays it out
unit by unit, from the same configuration and constraints. It runs the full
flow and the check on every entry of ``PNR_UNITS``, ``PNR_JOBS`` entries at a
time (1 by default, each on ``SYN_CORES`` cores) and the largest first, goes on
past an entry that fails, and ends with ``syn/pnr_table.sh``, which reads the
check report of every entry into one table. A missing or unparsable report
fails the table, and so does an entry that fails its checks, so ``make pnr``
passes only when every entry passes. ``make pnr PNR_TOP=<unit>`` (with
``PNR_INSTANCE``) lays out one entry. ``make pnr-table`` prints the table of
the runs already made, and with ``PNR_TABLE_FORMAT=rst`` (or ``md``) it prints
the rows of the results table below (or of the one in the README).

A unit whose size depends on more than ``Cfg`` is laid out at chosen
instances of the small top, named by ``PNR_INSTANCE`` (``unit:instance`` in
``PNR_UNITS``). Their top parameters are set in ``syn/config.mk``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Instance
     - Top parameters
     - Stands for
   * - ``agd_packer_queue``
     - ``vc0``
     - ``Vc`` 0
     - the queue of VC 0, a one-slot AXI VC
   * - ``agd_packer_queue``
     - ``vc1``
     - ``Vc`` 1
     - the queue of VC 1, a five-slot AXI VC
   * - ``agd_packer_queue``
     - ``vc2``
     - ``Vc`` 2
     - the queue of VC 2, a five-slot AXI VC of variable length
   * - ``agd_packer_queue``
     - ``vc3``
     - ``Vc`` 3
     - the queue of a one-slot VC outside the AXI stack (3, 4, 5)
   * - ``agd_packer_queue``
     - ``vc6``
     - ``Vc`` 6
     - the queue of a five-slot VC outside the AXI stack (6, 7)
   * - ``agd_unpacker_asm``
     - ``vc0``
     - ``Vc`` 0
     - the assembler of a one-slot VC
   * - ``agd_unpacker_asm``
     - ``vc1``
     - ``Vc`` 1
     - the assembler of VC 1, 6 or 7
   * - ``agd_unpacker_asm``
     - ``vc2``
     - ``Vc`` 2
     - the assembler of VC 2 (R and B)
   * - ``agd_unpacker_rxbuf``
     - ``vc0``
     - ``Width`` 128, ``Depth`` 64
     - the receive buffer of a one-slot VC with its RAM
   * - ``agd_unpacker_rxbuf``
     - ``vc1``
     - ``Width`` 640, ``Depth`` 64
     - the receive buffer of a five-slot VC with its RAM

The packer and the unpacker are laid out by their sub-blocks, and every other
unit whole. Each of these has fewer than 40,000 cells after synthesis at the
small size, the largest being ``agd_deskew`` (37,116) and ``agd_axi_sub``
(35,916). Cutting the packer and the unpacker keeps the paths that matter:

- The packer's allocation loop, its only deep logic, lies entirely inside
  ``agd_packer_alloc``. Laid out alone, its plan outputs see the 500 ps output
  delay of the constraints in place of the crossbar's input flops. The queues
  and the crossbar are wide but shallow selects from flops.
- The unpacker's own level (flit hold, slot decode and beat routing) is the
  module ``agd_unpacker_route``. Its deepest path, the slot decode from
  ``in_data`` to the rank registers, stays whole inside it. What is left in
  ``agd_unpacker`` is the per-VC stack enable and drop logic, a few gates and
  one flop per VC.
  The assemblers get the routed beat as ports, where the top drives them from
  the rank registers through the beat select.

Every instance of the small top is laid out by an entry with the same
parameters, except the assemblers of VCs 3 to 7. Their ``Vc`` differs from
that of entry vc0 (VCs 3, 4, 5) or vc1 (VCs 6, 7) and changes no logic, which
we checked for each with a Yosys equivalence proof (``equiv_induct``) outside
the flow. No entry contains the logic of ``agd_adapter`` itself (about 20
gates and the two flops of the reset synchronizer), of ``agd_packer`` (about
40 gates) and of ``agd_unpacker`` (about 20 gates and 8 flops), nor the wires
and paths between units, which each layout replaces by its port constraints.

Hold repair in the flow may insert buffers up to 60% of the cells
(``syn/pnr_hold.tcl``), against a default of 20%. The rows laid out before
the I/O clocks checked every input for hold against the clock at the port, so
a unit that registers many inputs directly needed a delay buffer on most of
them. With the I/O clocks at a fixed 45 ps this was left at WC, in units whose
tree is slower than that of ``agd_reconfig``, and the inputs now launch at the
earliest sink of the unit's own tree (see Constraints). The fake RAM macros
still ask for 50 ps of hold on every pin. We kept the limit, because the
stream port took buffers for half its cells with the fixed 45 ps and has not
been laid out with the new constraint. The coherence port may
insert up to 100%, the most that ``repair_timing`` accepts, because at 60% it stopped with 108.8 ps of hold still
missing at WC. The limit and the settings below are kept per unit in
``syn/config.mk``.

Pins are placed on every track instead of every second one, because the
crossbar and the wide ports of other units bring more pins than a die at 40%
utilization has room for at two tracks per pin. The five-slot receive buffer
(``agd_unpacker_rxbuf``, vc1) is laid out at 30%, because at 40% detailed
placement found no legal site for 19 of the hold buffers between its RAM
macros.

The stream and coherence ports are mostly wide registered ports, so their
pins and not their cells set their die. Each gets a square die with a quarter
more edge than its pins take on the 48 nm tracks of M4 and M5, which leaves
room for the corners and the power straps. The stream port keeps two tracks
per pin, because pins on every track left it congested next to its edges. The
coherence port stopped at CTS on a die of two tracks per pin (216.2 um), where
its tree was five to six buffer levels deep, and now puts its pins on every
track of a die of half the edge:

.. list-table::
   :header-rows: 1

   * - Unit
     - Pins
     - Tracks per pin
     - Die (um)
   * - ``agd_str_port``
     - 2,513
     - 2
     - 75.4 x 75.4
   * - ``agd_coh_port``
     - 7,207
     - 1
     - 108.1 x 108.1

Most of the coherence port's die is empty, and its cell count in the table
below is mostly filler cells.

Results
~~~~~~~

The table below is the output of ``make pnr-table PNR_TABLE_FORMAT=rst``, one
entry of ``PNR_UNITS`` per row. The commit is that of the RTL and flow
settings the entry was laid out from. Slack is in ps at the slow (WC) and fast
(BC) corners, and the cell count includes tap, filler and hold buffer cells.

Rows of ``345f114`` come from our latest round. Each was laid out with
``make pnr PNR_TOP=<unit>`` on the final RTL of the unit, with the
constraints, hold launch and hold margin described above and pins on every
track, and its report was written again by the check of the final commit,
which moved no figure by more than the rounding of slack down to 0.1 ps. The
rows of ``agd_packer_queue`` (vc3 and vc6) come from ``5078ac1``, which has
the same RTL. The runs shared one 8-core, 24 GB machine, several at a time, and a
detailed routing was held back while memory was short, so no run times are
given. Rows of older commits were not laid out again, for lack of time, and
the RTL of each, or the package that it reads, has changed since. Of these,
the rows of ``agd_packer_alloc``, ``agd_regs``, ``agd_status`` and
``agd_coh_port`` have the current hold launch and that of ``agd_str_port``
the I/O clocks with the 45 ps launch. The rows of ``agd_packer_xbar``,
``agd_unpacker_asm`` (vc2), ``agd_crc_gen``, ``agd_crc_chk``, ``agd_credit``,
``agd_lane_dist`` and ``agd_unpacker_route`` predate the I/O clocks and have
their port delays referred to ``core_clock``. None of the older rows was
checked for constraint issues.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Unrouted nets
     - DRC violations
     - Cells
     - Area (um²)
     - RTL commit
   * - ``agd_reconfig``
     - 1376.7 / 1416.2
     - 51.8 / 8.8
     - 0
     - 0
     - 2,607
     - 117.8
     - ``345f114``
   * - ``agd_remote``
     - 982.7 / 1247.9
     - 43.0 / 17.7
     - 0
     - 0
     - 4,431
     - 231.6
     - ``345f114``
   * - ``agd_sideband``
     - 1215.8 / 1346.1
     - 36.5 / 23.8
     - 0
     - 0
     - 7,400
     - 400.4
     - ``345f114``
   * - ``agd_link_mgr``
     - 587.0 / 1075.5
     - 29.4 / 27.6
     - 0
     - 0
     - 10,939
     - 533.8
     - ``f7fb9c6``
   * - ``agd_packer_queue`` (vc0)
     - 1205.0 / 1401.3
     - 24.6 / 33.2
     - 0
     - 0
     - 7,389
     - 413.5
     - ``345f114``
   * - ``agd_unpacker_asm`` (vc0)
     - 1588.5 / 1745.2
     - 17.6 / 10.1
     - 0
     - 0
     - 2,174
     - 127.0
     - ``345f114``
   * - ``agd_packer_xbar``
     - 728.4 / 1386.5
     - 7.7 / 29.9
     - 0
     - 0
     - 16,295
     - 737.3
     - ``76efb1e``
   * - ``agd_unpacker_asm`` (vc1)
     - 1062.0 / 1522.8
     - 27.9 / 28.7
     - 0
     - 0
     - 14,457
     - 889.8
     - ``345f114``
   * - ``agd_unpacker_asm`` (vc2)
     - 1233.0 / 1625.6
     - 21.5 / 22.7
     - 0
     - 0
     - 15,335
     - 942.8
     - ``76efb1e``
   * - ``agd_crc_gen``
     - 1246.5 / 1372.2
     - 16.3 / 21.2
     - 0
     - 0
     - 14,386
     - 858.0
     - ``e6a0725``
   * - ``agd_crc_chk``
     - 1373.9 / 1721.1
     - 24.0 / 23.2
     - 0
     - 0
     - 15,590
     - 908.7
     - ``09bf656``
   * - ``agd_unpacker_rxbuf`` (vc0)
     - 1323.9 / 1397.1
     - 35.2 / 13.6
     - 0
     - 0
     - 7,943
     - 834.1
     - ``345f114``
   * - ``agd_packer_alloc``
     - 49.5 / 803.8
     - 30.1 / 35.1
     - 0
     - 0
     - 20,415
     - 972.1
     - ``75af8f1``
   * - ``agd_str_port``
     - 1131.5 / 1333.5
     - 32.1 / 45.1
     - 0
     - 0
     - 35,015
     - 1,641.8
     - ``d68130b``
   * - ``agd_coh_port``
     - 1218.0 / 1324.3
     - 27.7 / 31.0
     - 0
     - 0
     - 61,582
     - 2,403.3
     - ``7809db8``
   * - ``agd_credit``
     - 704.4 / 1410.4
     - 16.1 / 16.0
     - 0
     - 0
     - 18,286
     - 901.2
     - ``76efb1e``
   * - ``agd_lane_dist``
     - 879.7 / 1217.3
     - 13.5 / 15.5
     - 0
     - 0
     - 24,741
     - 1,435.1
     - ``e6a0725``
   * - ``agd_unpacker_rxbuf`` (vc1)
     - 1202.1 / 1397.4
     - 32.9 / 3.0
     - 0
     - 0
     - 45,788
     - 4,045.1
     - ``345f114``
   * - ``agd_regs``
     - 975.9 / 1234.5
     - 29.5 / 31.8
     - 0
     - 0
     - 28,690
     - 1,688.7
     - ``2fa2de4``
   * - ``agd_status``
     - 997.2 / 1253.9
     - 24.9 / 27.5
     - 0
     - 0
     - 31,715
     - 1,863.9
     - ``b297bb0``
   * - ``agd_unpacker_route``
     - 977.8 / 1336.6
     - 33.5 / 26.3
     - 0
     - 0
     - 32,152
     - 1,886.0
     - ``a83a630``
   * - ``agd_packer_queue`` (vc1)
     - 364.1 / 885.0
     - 22.2 / 27.7
     - 0
     - 0
     - 49,806
     - 2,604.3
     - ``345f114``
   * - ``agd_replay``
     - 220.0 / 1091.3
     - 6.1 / 28.0
     - 0
     - 0
     - 99,449
     - 13,828.5
     - ``345f114``
   * - ``agd_axi_mgr``
     - 800.7 / 1266.7
     - 48.9 / 32.7
     - 0
     - 0
     - 69,888
     - 4,003.1
     - ``345f114``
   * - ``agd_deskew``
     - 854.3 / 1535.7
     - 23.0 / 30.4
     - 0
     - 0
     - 107,816
     - 5,448.2
     - ``345f114``
   * - ``agd_packer_queue`` (vc3)
     - 1177.4 / 1396.5
     - 25.8 / 33.2
     - 0
     - 0
     - 7,293
     - 410.2
     - ``5078ac1``
   * - ``agd_packer_queue`` (vc6)
     - 434.4 / 908.1
     - 29.0 / 33.0
     - 0
     - 0
     - 48,728
     - 2,570.3
     - ``5078ac1``

The five entries that had no clean layout before this round were laid out
again with the current hold launch:

- ``agd_deskew`` at 30% utilization took 44 hold buffers (3,879 with the
  45 ps launch). Its detailed routing converged in five passes (7,402, 622,
  226, 2 and 0 violations) and peaked at 13.3 GB. The stall at 40% was not
  run again.
- ``agd_packer_queue`` (vc1) took no hold buffer and routed clean, with a
  peak of 6.8 GB in detailed routing.
- ``agd_axi_mgr`` took no hold buffer (8,164 with the 45 ps launch), and
  its detailed routing converged in six passes (3,897, 512, 282, 4, 1 and 0
  violations) with a peak of 9.5 GB.
- ``agd_replay`` took 1,285 hold buffers at CTS and 580 in global routing,
  and its detailed routing converged in five passes (4,508, 852, 476, 12
  and 0 violations) with a peak of 11.7 GB. It keeps 220.0 ps of setup and
  6.1 ps of hold at WC, the latter on the path from the ``ctrl`` port into
  the failure count of the replay receiver. Its earlier run missed hold at
  WC by 4.8 ps before the flow repaired hold with the 10 ps margin.
- ``agd_axi_sub`` at 30% failed in CTS again with DPL-0036, as 29 of its
  3,647 hold buffers found no legal site. The macro placer had packed its 25
  register-file macros 4 um apart, and tapcell cuts the rows 2 um from each
  macro, so no row lay between neighbours and the hold buffers of the pins
  inside the array had no site within reach. With a macro halo of 5 um, which
  leaves 6 um of rows between neighbours, it took 5,627 hold buffers, passed
  CTS and routed every net with 659.4 / 1173.1 ps of setup and 11.7 / 19.2 ps
  of hold. It kept 2 DRC violations, M5 spacing between the clock net and the
  message pins ``rx_rsp_msg[60]`` and ``rx_rsp_msg[61]`` next to the clock
  pin at the bottom edge, as in the first routed run of the coherence port.
  Its detailed routing peaked at 14.9 GB. Its clock pin is now placed alone
  (``syn/clock_pin.tcl``), and it has not been laid out since, so it has no
  row and ``make pnr`` fails on it.

``agd_packer_queue`` (vc2, vc3 and vc6) joined ``PNR_UNITS`` in this round.
vc3 and vc6 routed clean with no hold buffer. vc2 has not been laid out, as its
detailed routing was held back for memory and then left for time. ``agd_unpacker_rxbuf`` (vc1) gave the same figures as its
earlier run on the same RTL. ``agd_status`` contains ``agd_regs`` and
``agd_remote``, which have rows of their own, and its row covers the event
logic above them.

``agd_packer_alloc`` missed setup at WC by 15.3 ps after routing on the RTL of
``e6a0725``. With the small build's requests selected from registers (see the
packer paragraphs above) it met setup with 69.5 ps left on the RTL of
``dc9ea48``, and on its final RTL it keeps 49.5 ps. The worst path runs from
the ``credit_avail`` port through the credit compare and the fill to the
``plan_ends`` port, so it sees both 500 ps port budgets. No path that ends
at a register comes closer than 543.1 ps, and no hold buffer was inserted.

The stream port routed cleanly on its pin-sized die with pins on every second
track. Its 2,513 pins, 7,372 cells after synthesis and a die of 5,684 um²
leave most of its 35,015 cells as filler. Hold repair at CTS still found 1,840
endpoints in violation by up to 129 ps and inserted 3,679 buffers, most of
them in front of the message and skid registers that take their data from the
input ports. Its tree reaches the flops after 162 to 238 ps at WC and 109 to
160 ps at BC, while an input launched for hold at 45 ps in this run, so these
inputs fell short at WC by about the difference. The inputs now launch at the
earliest sink (see Constraints), but the stream port has not been laid out
again, and the allowance of 60% stays until it is.

The coherence port and the five-slot receive buffer were routed clean in
their last runs, after a first run of each that missed narrowly.

- ``agd_coh_port``, with the inputs launched for hold at the earliest sink,
  took no hold buffer at CTS. Its first run to the end (RTL ``d52988b``)
  met setup and hold at both corners with every net routed (953.9 / 1348.1
  ps of setup, 11.2 / 18.7 ps of hold) but kept 2 DRC violations, both M5
  spacing between the clock net and the message pins on the tracks beside
  the clock pin, at the bottom edge of a die with pins on every track. The
  clock pin is now placed first in the middle of the bottom edge and the
  other pins keep 1 um away from it (``syn/clock_pin.tcl``), and the run
  from pin placement on gave the row above.
- ``agd_unpacker_rxbuf`` (vc1) at 30% utilization, with the new hold launch,
  inserted 572 hold buffers at CTS (7,343 with the old one) and routed with
  no DRC violation, but missed hold at BC by 1.9 ps on the path from the
  ``wr_data`` port into the write data of a fake RAM macro, which asks for
  50 ps of hold. Hold repair runs before detailed routing, which took the
  last picoseconds. The flow now repairs hold with a 10 ps margin
  (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), and the run from CTS on
  inserted 998 buffers and gave the row above.

Five units stopped in earlier runs, and the flow settings above came from
them:

- ``agd_regs`` and ``agd_axi_sub``, with the flow's default limit on hold
  buffers, stopped at CTS. ``agd_regs`` had 765 endpoints in violation by up
  to 166 ps and 99.7 ps was left after 2,433 buffers. ``agd_axi_sub`` had
  6,273 endpoints in violation by up to 301 ps, most of them at the write data
  pins of its W beat RAM macros, and 224.9 ps was left after 7,598 buffers.
- ``agd_packer_xbar`` (2,553 pins) did not fit its pins on the edge of its
  die at two tracks per pin, and ``agd_coh_port`` (7,207 pins) not even at
  one track per pin. ``agd_str_port`` did not finish
  global routing for congestion next to its pins.
