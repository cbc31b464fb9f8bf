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
   * - Inputs other than ``clk``
     - 500
     - 50
   * - Outputs
     - 500
     - -50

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
   * - ``make pnr``
     - ``agd_adapter_small`` (``AgdSmallCfg``), or ``PNR_TOP=<module>``
     - full flow to a routed design, corners WC and BC

``SYN_CFG=small`` runs the synthesis targets with ``AgdSmallCfg``. A small
unit gets the configuration through its ``Cfg`` parameter, and the small top is
the wrapper ``syn/agd_adapter_small.sv``. Each run prints one line with the
worst slack, the cell count, the logic depth and the two ends of the worst
path. The full path is written to
``build/syn/reports/asap7/<top>/<configuration>/agd_synth_timing.rpt``. A run
whose report is missing or cannot be parsed fails. ``make synth-units`` goes on
past a unit that fails, lists it at the end and then fails. The flow runs on 4
cores (``SYN_CORES``).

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
  comes from registers of ``agd_regs``. The full-top rows below were measured
  while ``ctrl`` was still a constant, so paths that start at ``ctrl`` were
  missing from them.
- The logic depth counts the cells on the path, buffers included, without the
  launching register.

Results
-------

Every unit elaborated and met 2,500 ps before placement in both
configurations. The numbers move as the RTL changes. Rerun the target
before relying on one of them. The ``agd_replay`` default row was measured
again after the window count got its own register (307.5 ps before). The
other rows, the full top included, predate that change.

.. list-table::
   :header-rows: 1

   * - Unit
     - Configuration
     - Worst setup slack at WC (ps)
     - Cells
     - Measured by
   * - ``agd_adapter``
     - default
     - 121.5
     - 574,504
     - ``make synth``
   * - ``agd_adapter``
     - small
     - 946.5
     - 196,487
     - ``make synth SYN_CFG=small``
   * - ``agd_crc_gen``
     - default
     - 1295.7
     - 15,574
     - ``make synth-units``
   * - ``agd_crc_chk``
     - default
     - 1333.6
     - 18,712
     - ``make synth-units``
   * - ``agd_packer``
     - default
     - 491.9
     - 237,911
     - ``make synth-units``
   * - ``agd_replay``
     - default
     - 530.9
     - 17,203
     - ``make synth-unit UNIT=agd_replay``
   * - ``agd_lane_dist``
     - default
     - 958.1
     - 79,511
     - ``make synth-units``
   * - ``agd_deskew``
     - default
     - 1062.2
     - 207,477
     - ``make synth-units``
   * - ``agd_unpacker``
     - default
     - 1324.6
     - 118,363
     - ``make synth-units``
   * - ``agd_credit``
     - default
     - 836.8
     - 7,411
     - ``make synth-units``
   * - ``agd_link_mgr``
     - default
     - 1238.4
     - 8,986
     - ``make synth-units``
   * - ``agd_sideband``
     - default
     - 1301.3
     - 2,535
     - ``make synth-units``
   * - ``agd_crc_gen``
     - small
     - 1347.8
     - 5,028
     - ``make synth-units SYN_CFG=small``
   * - ``agd_crc_chk``
     - small
     - 1483.8
     - 5,725
     - ``make synth-units SYN_CFG=small``
   * - ``agd_packer``
     - small
     - 440.2
     - 94,825
     - ``make synth-units SYN_CFG=small``
   * - ``agd_replay``
     - small
     - 1026.6
     - 7,721
     - ``make synth-units SYN_CFG=small``
   * - ``agd_lane_dist``
     - small
     - 1113.9
     - 8,938
     - ``make synth-units SYN_CFG=small``
   * - ``agd_deskew``
     - small
     - 1311.0
     - 40,564
     - ``make synth-units SYN_CFG=small``
   * - ``agd_unpacker``
     - small
     - 1208.2
     - 78,784
     - ``make synth-units SYN_CFG=small``
   * - ``agd_credit``
     - small
     - 1003.9
     - 5,395
     - ``make synth-units SYN_CFG=small``
   * - ``agd_link_mgr``
     - small
     - 1299.2
     - 3,582
     - ``make synth-units SYN_CFG=small``
   * - ``agd_sideband``
     - small
     - 1301.3
     - 2,535
     - ``make synth-units SYN_CFG=small``

Worst paths
-----------

The worst setup path of each design in the default configuration is listed
below. Register names are given without the cell suffix that synthesis adds.

.. list-table::
   :header-rows: 1

   * - Unit
     - Startpoint
     - Endpoint
     - Logic depth
   * - ``agd_adapter``
     - ``u_replay.u_tx.oldest_q[0]``
     - ``u_replay.u_tx.g_bank[0]...u_macro/ce_in``
     - 26
   * - ``agd_crc_gen``
     - ``out_ready (port)``
     - ``in_ready (port)``
     - 4
   * - ``agd_crc_chk``
     - ``in_data[943] (port)``
     - ``u_core.partial_q[8]``
     - 13
   * - ``agd_packer``
     - ``u_alloc.holder_q[2]``
     - ``u_alloc.beat_q``
     - 41
   * - ``agd_replay``
     - ``below_beats[0] (port)``
     - ``u_tx.g_bank[1]...u_macro/addr_in[6]``
     - 19
   * - ``agd_lane_dist``
     - ``map[34] (port)``
     - ``in_ready (port)``
     - 15
   * - ``agd_deskew``
     - ``u_lane_map.map_q[7]``
     - ``u_lane_map.lane_logical[200]``
     - 26
   * - ``agd_unpacker``
     - ``in_data[896] (port)``
     - ``beat_above_q[20]``
     - 14
   * - ``agd_credit``
     - ``far_count[2] (port)``
     - ``avail[10]``
     - 24
   * - ``agd_link_mgr``
     - ``sb_rx_msg[2] (port)``
     - ``sb_cancel (port)``
     - 6
   * - ``agd_sideband``
     - ``ctrl[52] (port)``
     - ``own_retries[3]``
     - 17

Two paths are likely to fail once wires are added:

- In the full top, the replay transmit bank enable came from ``oldest_q``
  through the window subtract, a carry chain, and its last two nets each drive
  16 or more macro pins unbuffered (80 fF, 1.1 ns slew). The unacknowledged
  count now has its own register, loaded from the next-state seqs, so the
  window full and empty flags are compares on a register and no carry chain
  is left in front of the enables. The enables are still not registered, and
  placement must buffer their nets. A register in front of the macro pins
  would delay every replay read by a cycle. At x32 the distributor takes a
  beat every cycle, and a replay that starts behind a direct flit would leave
  it a cycle without a beat. That register therefore needs a prefetch of the
  first replayed beats, which is not built.
- ``agd_packer`` has 41 cells between ``u_alloc.holder_q`` and
  ``u_alloc.beat_q`` with 492 ps left before wire delay.

Layout
------

``make pnr`` passes when the routed design has no negative setup or hold slack
at WC or BC, no unrouted net and no violation in the router DRC report. The
check reads the extracted parasitics of the final design
(``syn/pnr_check.tcl``).

The small top has about 196,000 cells. It cannot be laid out whole on our
24 GB machines, because a layout of 60,000 cells on ASAP7 already needs about
18 GB, and it has not been run. ``PNR_TOP=<module>`` lays out one unit in the
small configuration instead. Three units stay above 40,000 cells even there
(``agd_packer``, ``agd_unpacker`` and ``agd_deskew``) and need reduced sizes
before they can be laid out.

So far only ``agd_sideband`` has been laid out, to prove the flow. The cell
count of a layout includes tap and filler cells.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup slack WC / BC (ps)
     - Hold slack WC / BC (ps)
     - Unrouted nets
     - DRC violations
     - Cells
     - Measured by
   * - ``agd_sideband``
     - 1187.6 / 1367.2
     - 9.1 / 23.9
     - 0
     - 0
     - 6,908
     - ``make pnr PNR_TOP=agd_sideband``
