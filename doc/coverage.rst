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
The counters do not change what a test does, so the figures that ``make test``
measures stay as they were (see Run time below).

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
still counted. The target
is 90% for lines and for branches over the files of ``rtl/agd.f``.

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
and an entry that no longer matches fails the report. The ASSERTIONS section at
the end of every module is excluded, as are functions that only compute
constant tables, because Verilator evaluates those at elaboration and their
lines never run.

Cover points
------------

The cover points are written as ``cover property`` in bench-side modules that
are bound into the RTL modules holding the signals, so no RTL body changes.
The file is passed to every bench, and a bind whose target module is not in a
bench is ignored there. Verilator returns 0 from ``get_coverage()``, so the
counts are read from the data files.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Group
     - Bound into
     - Points
   * - ``link_tx_cover``
     - ``agd_link_mgr_tx``
     - every state change of the transmit direction that its assertions
       allow (19 arcs)
   * - ``link_rx_cover``
     - ``agd_link_mgr_rx``
     - every state change of the receive direction that its assertions
       allow (18 arcs)
   * - ``link_map_cover``
     - ``agd_link_mgr``
     - ACTIVE at x32, x16 and x8, a degrade from x32 to x16 and from x16 to
       x8, a return to x32, each spare in the map in ACTIVE and both spares
       at once
   * - ``replay_cover``
     - ``agd_replay_tx``
     - seq 1023 sent, the replay window full, a NAK, a NAK and a replay
       start while the unacknowledged flits span seq 0, a retrain request by
       escalation
   * - ``stack_cover``
     - ``agd_reconfig``
     - each stack disabled and enabled at the transmitter with a new flit
       sent within the previous 16 cycles
   * - ``axi_port_cover``
     - ``agd_axi_sub``
     - AW and AR taken with each burst type, B and R taken with each
       response code
   * - ``read_tags_cover``, ``write_tags_cover``
     - ``agd_axi_sub_rd``, ``agd_axi_sub_wresp``
     - all 64 read tags and all 64 write tags allocated
   * - ``b_store_cover``
     - ``agd_axi_sub_wresp``
     - a B for every write tag held in the subordinate while BREADY is
       low, one at the port and the rest in the store
