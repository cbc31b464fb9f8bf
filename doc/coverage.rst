Coverage
========

Every bench is verilated with ``--coverage-line`` and ``--coverage-user``, so
the binaries that ``make test`` runs count the line and branch points of the
RTL and the cover points of the test plan. Each test writes its counts to
``build/<bench>/logs/<test>_<seed>.dat`` next to its log. ``make coverage``
runs ``make test`` and then merges the data of every passing test with
``verilator_coverage`` and prints the figures per RTL file, the total and the
cover points. A run of ``make lint elab test coverage`` runs the suite once.

We chose to instrument the test binaries rather than build a second set for
coverage, because a second run of the suite would double the test time of CI.
The counters must not change what a test does, and on the benches compared so
far the logs were identical with and without them (see Run time).
``COVERAGE=0`` builds the benches without counters. The mutant runs use it,
and ``make coverage`` then fails for want of data.

Toggle coverage is not collected. The datapaths are 512 and 1,024 bits wide,
so toggle points would outnumber the line points many times over and slow
every test, and a toggle of a data bit says little that the scoreboards do not
already check.

Figures
-------

Points are summed over instances, over both configurations and over all
passing tests, so a line counts as hit when any instance of its module ran it
in any bench. A failing test, known or not, adds nothing.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Figure
     - Definition
   * - lines
     - source lines of the procedural blocks of an RTL file, hit when a
       line point that spans them has a nonzero count
   * - branches
     - each arm of an ``if`` or ``case`` in an RTL file, hit when its count
       is nonzero
   * - cover points
     - each ``cover property`` of ``dv/coverage/agd_cover.sv``, summed over
       the instances it is bound into

Continuous assignments carry no line point in Verilator, so the figures cover
the ``always`` blocks and functions only. Testbench code, the cover modules
included, is verilated without line and branch counters
(``dv/coverage/agd_cover.vlt``), while its ``cover property`` statements are
still counted. The target is 90% for lines and for branches over the files of
``rtl/agd.f``.

``make coverage`` fails when a passing test left no data file, when
``verilator_coverage`` fails, when a data file cannot be parsed or when an
exclusion matches nothing. A figure below 90% prints
``coverage below target`` and the target still exits 0, unless it is run with
``COVERAGE_STRICT=1``, in which case a figure below the target or a cover point
not hit also fails it. The report is also written to
``build/coverage/report.txt``, and the annotated sources, with the count of
every point, go to ``build/coverage/annotated``.

Exclusions
----------

Exclusions are listed in ``dv/coverage/exclusions.txt`` and applied when the
report is made, so the RTL carries no coverage pragma. Each entry names a file
pattern, a text to match and the reason. The entry kinds are:

- ``from`` drops every point from the first line holding the text to the end
  of the file;
- ``function`` drops the body of the named function;
- ``line`` drops the points of every line holding the text.

Entries match source text rather than line numbers so that they survive edits,
and an entry that no longer matches fails the report. The list holds:

- the ASSERTIONS section at the end of every module;
- functions that only compute constant tables, because Verilator evaluates
  them at elaboration and their lines never run;
- lines holding a function ``return``, because Verilator 5.052 never counts
  them (a small case statement of returns showed every arm at 0 while the
  function ran);
- default arms of case statements whose named arms cover every value the
  register can take.

Cover points
------------

The cover points are written as ``cover property`` in bench-side modules that
are bound into the RTL modules holding the signals, so no RTL body changes.
The file is passed to every bench, and a bind whose target module is not in a
bench is ignored there. Verilator returns 0 from ``get_coverage()``, so the
counts are read from the data files. Verilator merges the counts of one
source line over the instances of its module, so the report names a point by
its module (without the ``agd_cover_`` prefix) and its label, as in
``replay.nak_at_wrap``.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Group
     - Bound into
     - Points
   * - ``link_tx``
     - ``agd_link_mgr_tx``
     - every state change of the transmit direction that its assertions
       allow, except RESET to LINK_DOWN and ACTIVE to ALIGN (17 arcs)
   * - ``link_rx``
     - ``agd_link_mgr_rx``
     - every state change of the receive direction that its assertions
       allow, except RESET to LINK_DOWN (17 arcs)
   * - ``link_map``
     - ``agd_link_mgr``
     - ACTIVE at x32, x16 and x8, a degrade from x32 to x16 and from x16 to
       x8, a return to x32, each spare in the map in ACTIVE and both spares
       at once
   * - ``replay``
     - ``agd_replay_tx``
     - seq 1023 sent, the replay window full, a NAK, a NAK and a replay
       start while the unacknowledged flits span seq 0, a retrain request by
       escalation
   * - ``stacks``
     - ``agd_reconfig``
     - each stack disabled and enabled at the transmitter with a new flit
       sent within the previous 16 cycles
   * - ``axi_port``
     - ``agd_axi_sub``
     - AW and AR taken with each burst type, B and R taken with each
       response code
   * - ``read_tags``, ``write_tags``
     - ``agd_axi_sub_rd``, ``agd_axi_sub_wresp``
     - all 64 read tags and all 64 write tags allocated
   * - ``b_store``
     - ``agd_axi_sub_wresp``
     - a B for every write tag held in the subordinate while BREADY is
       low, one at the port and the rest in the store

The arc from RESET to LINK_DOWN was dropped from both directions because no
stimulus can reach it. A direction leaves RESET for PARAM within 10 cycles of
the rise of ``rst_n`` (``down_sideband_reset`` and ``down_sideband_train`` read
PARAM at both ends by then), and the failed-sideband mark is cleared by reset.
Every LINK_DOWN cause needs a later state: a parameter mismatch needs the PARAM
exchange, too few lanes need a TRAIN attempt, and a failed sideband needs nine
transmissions of one frame, each 592 clocks long.

The arc from ACTIVE to ALIGN was dropped from the transmit direction for the
same reason. A transmitter enters ALIGN only on MAP, and the specification
lets a receiving end send MAP in three cases only:

- at bring-up, where both directions come from TRAIN;
- at the end of a retrain of the direction. A retrain started at the
  transmitter has taken it out of ACTIVE before its retrain rows and its
  request leave. A retrain started at the receiver sends a request for the
  far transmit direction, which is taken in ALIGN and ACTIVE whatever its
  epoch, and the receiver trains only once that request is acknowledged, so
  the transmitter has left ACTIVE for RETRAIN by then;
- on CMD ``retrain`` out of LINK_DOWN of cause 2. The far transmitter has
  been in TRAIN since the request that started the failed attempts, and it
  leaves TRAIN only on MAP, a link reset or LINK_DOWN.

A retransmitted MAP carries the tag of the first copy, so the transmitter
takes it as a duplicate and does not act on it. The assertions of the
transmit direction still allow the arc, for a MAP that the protocol never
sends in ACTIVE.

Results
-------

The figures below come from ``make coverage`` in a run of ``.ci/run`` in a
fresh clone at commit ``5c660cc``, with ``COVERAGE_STRICT=1``: 711 passing tests of
every bench and 721 data files. The five tests listed as known issues failed
and are not counted.

.. list-table::
   :header-rows: 1

   * - Measure
     - Hit
     - Total
     - Coverage
   * - lines, 51 files with points
     - 1,947
     - 1,953
     - 99.7%
   * - branches, 51 files with points
     - 1,194
     - 1,204
     - 99.2%
   * - cover points
     - 72
     - 72
     - every point

``agd_pkg`` and ``agd_adapter`` have no points in the data, because the first
holds functions and types only and the second only wires its units. ACTIVE
to ALIGN at the transmitter was dropped as unreachable (see Cover points), and
every remaining point is hit.

The link-down tests of the test plan take the other arcs into LINK_DOWN and
PARAM:

.. list-table::
   :header-rows: 1

   * - Arc
     - Taken in
   * - transmit TRAIN to LINK_DOWN
     - ``down_sideband_train`` (A)
   * - transmit ALIGN to LINK_DOWN
     - ``down_sideband_train`` (B)
   * - transmit ACTIVE to LINK_DOWN
     - ``down_sideband_active`` (A and B), ``down_sideband_retrain`` (B)
   * - transmit RETRAIN to LINK_DOWN
     - ``down_sideband_retrain`` (A)
   * - transmit ALIGN to PARAM
     - ``down_reset_in_align`` (A)
   * - transmit RETRAIN to PARAM
     - ``down_reset_in_retrain`` (A)
   * - receive ALIGN to LINK_DOWN
     - ``down_sideband_train`` (B)
   * - receive ACTIVE to LINK_DOWN
     - ``down_sideband_train`` (A), ``down_sideband_active`` (A)
   * - receive RETRAIN to LINK_DOWN
     - ``down_sideband_retrain`` (A and B), ``down_sideband_active`` (B)


Run time
--------

We ran the same tests on binaries that ``make test ONLY=<bench>`` built from
the same revision with the counters and with ``COVERAGE=0``, one after the
other, and compared the logs and the CPU time. These runs were made on the
unit benches before the link benches were run with coverage, so the test
counts below are those of the suite at that time. The logs of all paired tests were identical apart from the wall-clock
lines that Verilator prints, so every figure and cycle count that the tests
print stays as it was.

.. list-table::
   :header-rows: 1

   * - Bench
     - Tests (seed 1)
     - CPU without counters
     - CPU with counters
     - Ratio
   * - ``sideband``
     - 18
     - 14.1 s
     - 13.3 s
     - 0.94
   * - ``replay``
     - 34
     - 7.5 s
     - 10.8 s
     - 1.44
   * - ``packer``
     - 21
     - 5.0 s
     - 6.5 s
     - 1.29
   * - ``link_mgr``
     - 31
     - 5.2 s
     - 10.6 s
     - 2.06
   * - total
     - 104
     - 31.8 s
     - 41.2 s
     - 1.30

The machine carried a load of 25 to 40 during these runs, so single figures
scatter by some 20%. The logs of 116 paired runs, across the unit benches
except ``regs_small``, were identical. The link benches, which print the
payload, latency, repair and stall figures and take most of the time of
``make test``, were not compared, so their overhead and the identity of
their ``MEASURE`` lines are still to be shown. Merging and reporting 317 data
files in ``make coverage`` took 7 s. The build times were not compared, because the load made
them meaningless.

CI runs ``make lint elab test coverage``, so the suite runs once, and the
mutant runs build without counters (``COVERAGE=0``), so they cost what they
did before. A separate coverage run would instead add a second pass of the
whole suite.
