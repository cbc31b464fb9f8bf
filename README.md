# Agusan-D2D

Agusan-D2D is a die-to-die adapter in SystemVerilog. Two adapters, one per die, carry AXI4,
AXI4-Stream and four coherence virtual channels in 256-byte flits over 32 data lanes and 2
spare lanes per direction, one 32-bit word per lane per cycle at 400 MHz. Flits are protected by
a CRC-32 and go-back-N replay, lanes by per-lane scrambling, marker alignment, repair onto the
spares and width degrade to x16 and x8. The link comes up by itself after reset over a serial
sideband, and software reconfigures it under traffic through an APB4 register file.

```
  AXI4     stream  coherence                  AXI4     stream  coherence
   |         |       |                          ^        ^       ^
 +-v---------v-------v-+  flits  +---------+  +-+--------+-------+-+
 | AXI bridge, ports,  |-------->| replay  |  | unpacker, B store, |
 | packer, credits     |         | CRC     |  | credits            |
 +---------------------+         +----+----+  +---------^----------+
                                      |                 |
                              +-------v-------+ +-------+-------+
   APB4 --> registers,        | lane          | | deskew, CRC,  |
            reconfiguration,  | distributor   | | replay check  |
            remote access     +-------+-------+ +-------^-------+
                                      | 34 lanes        | 34 lanes
                                      v                 |
                                 PHY (to the far die, and back)
        link manager and sideband: bring-up, training, maps, retrain, link reset,
        configuration epochs and remote register access
```

The documents in `doc/` are the [Agusan-D2D interface specification](doc/interface.rst), the
[Agusan-D2D microarchitecture](doc/architecture.rst), the [Design review](doc/design_review.rst),
the [Link test plan](doc/test_plan.rst), the [Protocol models](doc/models.rst), the
[Formal proofs](doc/formal.rst), and the [Coverage](doc/coverage.rst) and
[Timing](doc/timing.rst) notes.

## Features

- AXI4-Stream port (512-bit TDATA, TKEEP, TLAST, TUSER) and four coherence VCs (request, snoop,
  response with 128-bit headers, data with a 512-bit beat), one message per VC per cycle.
- Flit packer with per-VC queues and credits, at most five VCs per beat, a fast path for snoops
  and responses, weighted round-robin for the rest, messages split across flits.
- Go-back-N replay with 10-bit seqs and a 128-flit replay buffer, ACK and NAK in every trailer,
  idle flits as explicit ACKs, replay timer and escalation to retrain, silent duplicates.
- CRC-32 equal to zlib's `crc32` over bytes 0 to 251, two pipeline stages per direction.
- Per-lane PRBS31 scrambling, marker rows carrying both map epochs, 16-word deskew FIFOs for 8
  words of skew, overflow flush, slip detection, hot-redundant spares checked in ACTIVE.
- Link manager: sideband parameter exchange, PRBS lane test, lane map from a usable mask, ALIGN
  with epoch-checked ready, retrain on errors, repair onto spares, degrade to x16 and x8, link
  reset after a far-end reset with credits restarted at the free entries.
- Sideband at clk/8 with CRC-8, tags, acknowledge, retransmit, retry limit and HELLO handling.
- AXI4 bridge: a local 512-bit subordinate and a remote manager, 64 reads and 64 writes
  outstanding on 6-bit tags, per-ID order kept without a reorder buffer, every burst type up to
  256 beats, W ahead of AW, B responses without VC 2 credit in a 64-entry B store, SLVERR
  completion in LINK_DOWN and at a link reset, old responses discarded before tags are reused.
- APB4 register file with a C header (`sw/agd_regs.h`): controls, status, maps, saturating
  clear-on-read counters, per-lane error counters, interrupts and a 16-entry error log.
- Configuration epochs: shadow stack enables committed over the sideband and switched by both
  ends at an agreed flit, a sequenced empty flit on a quiet link, stack disable with drain in
  both directions and a drain timeout, both ends committing at once.
- Remote register access to the far adapter through the sideband, and software width change,
  lane disable, retrain, clear of failed lanes and CRC poisoning.

## Running the checks

```
make lint elab test coverage formal
```

`make lint` runs Verilator (`-Wall`), slang (also with `SYNTHESIS` defined) and the Verible
format check, and `make elab` elaborates the design in Yosys and rejects latches, combinational
loops and conflicting or missing drivers. Both read `rtl/agd.f` and `syn/agd_adapter_small.sv`
and check each shipped top, the full `agd_adapter` and the 8-lane `agd_adapter_small`.
`make test` builds every testbench, runs every test and prints the measured figures and a
closing `N passed, N failed` line. `make test ONLY=link` runs one bench. The test binaries count
line, branch and cover points, and `make coverage` merges the counts of the passing tests and
prints them per RTL file against the 90% target (`COVERAGE=0` builds without counters).
`make formal` runs the SymbiYosys proofs of `dv/formal`. `make mutants` applies each row of the
mutant table to a copy of the design and runs the test that must catch it, and proves the rows
marked equivalent (`dv/mutants/prove.sh`). A row with an eqy configuration in `dv/mutants/equiv`
is proved by eqy, and the others still by their SymbiYosys miter or Yosys equivalence script. `make model` runs the Murphi models
(it needs Debian's `rumur` package), `make synth`, `make synth-hier` and `make pnr` run the
OpenROAD flow, and `make gate` runs the gate-level tests of the synthesized netlist. These run
outside CI. CI runs `bash .ci/run`, which installs its packages, starts
`make formal` in the background (each proof runs on one core), runs `make lint elab test
coverage` with `COVERAGE_STRICT=1` and then `make mutants` without coverage counters, and fails if any of them fails.

`make test` builds every bench at once on `NPROC` make job slots (all cores by default), and
the link benches start first. Verilator only writes each model and a recursive make compiles
it, so the C++ compiles of all benches share the slots. Verilator's own `--build` would have
started a make with a fixed job count per bench and concatenated the model into that many large
units. Slow model files (constructors and coverage tables) are compiled at `-O0`, because the
largest of them took more than 6 minutes at `-O1`. `make mutants` runs one mutant per core.

A whole `.ci/run` in a fresh clone with an empty HOME took 2,345 s (39 minutes) at commit
`404fa85` on the 8-core machine, with one layout running beside it, inside the 120 minutes
allowed and above the half hour that we aim at. `make test` ran 778 tests (770 passed, and the 8
failures are the listed known issues), then coverage and the mutants, with the proofs beside the
rest.

| path | contents |
| --- | --- |
| `rtl/` | design, `agd.f` file list, `lint_waivers.vlt` with a reason for each waiver |
| `sw/` | `agd_regs.h`, the register header for software |
| `dv/<bench>/` | testbenches: `prim`, `codec`, `align`, `replay`, `packer`, `unpack`, `sideband`, `link_mgr`, `regs`, `reconfig`, `axi_sub`, `axi_mgr`, `link` |
| `dv/formal/` | SymbiYosys harnesses and their runner |
| `dv/coverage/` | cover points, coverage exclusions with their reasons, the report script |
| `dv/model/` | Murphi models of the replay protocol, the replay pipeline and the reconfiguration handshake |
| `dv/gate/` | gate-level benches of the synthesized netlist and models of the fake memory macros |
| `dv/mutants/` | mutant table (deliberate test bugs applied to copies), its runner and the equivalence proofs |
| `dv/tests/cases/` | test inputs written by the project |
| `dv/known_issues.txt` | failing tests, each with its reason |
| `syn/` | elaboration script, OpenROAD configuration, constraints, and the make files and scripts of synthesis, linked timing and the gate-level tests |
| `doc/` | specification and design notes |

## Gate-level tests

`make gate` runs two tests under Icarus on the netlist that `make synth SYN_CFG=small` writes
(`build/syn/results/asap7/agd_adapter/small/1_2_yosys.v`), outside CI. No netlist is committed.

| target | test | last result |
| --- | --- | --- |
| `make gate-link` | two netlists back to back through a delay-line PHY: bring-up, then 40 stream beats and 40 messages on each coherence VC in each direction, each checked against the message sent and its order (`dv/gate/agd_gate_link_tb.sv`) | passed on the netlist of `make synth SYN_CFG=small` at commit `dc9ea48`: both ends up at cycle 4,235 and every message delivered by cycle 4,954; the Icarus compile of the two netlists took 49 minutes and 6.3 GB, the run 19 minutes and 2.8 GB. Not run on a later netlist: its compile on the netlist of `a7f762f` was stopped after 22 minutes, when the machine ran short of memory beside three layouts |
| `make gate-x` | every flop starts at X, and after reset every valid and ready, `pready`, `pslverr`, `irq`, `quiesce_req`, `phy_tx_valid`, `phy_tx_lane_en`, `phy_loopback` and `sb_tx` must be known for 400 cycles, and the valid and ready outputs low during reset (`dv/gate/agd_gate_xtb.sv`) | passes on the netlists of `make synth SYN_CFG=small` at commits `a7f762f`, `3721238` and `d52988b`: the Icarus compile and the run took 14 to 16 minutes together. The fixes of design review 47, 50 and 53 came after the last netlist |

We use Icarus for both. The C++ link bench would run the netlist under Verilator, but the
PDK's Verilog models use table primitives that Verilator does not accept, and with cell models
built from the Liberty functions a 15,000-cell unit took 5 minutes to build on 2 jobs of our
loaded machine, which puts the two 342,000-cell netlists of the link test well past an hour.
The link test therefore has a small testbench of its own, written from the specification.
Both tests run the netlist with cell models that Yosys builds from the Liberty functions of the
RVT libraries. The reset test takes them with no initial values, so every flop starts at X,
and the link test gives every flop of one cell type the same random start value, so that no
data path starts unknown. Icarus needed more than 3.5 GB to compile the netlist with the PDK's
own models (the `*RVT*.v` files), more than our shared machine could spare, and the netlist
flattened into the Liberty models took it more than 20 minutes in code generation without
finishing. The fake memory macros have models in
`dv/gate/agd_gate_macros.sv`, which give unknown read data after a write and for a read of the
address written in the same cycle. The Yosys wrappers around the netlist (`agd_gate_end`,
`agd_gate_xwrap`) exist because Icarus does not read the package.

## Measured results

All figures come from the link testbench (two adapters through the PHY model) and are printed
by `make test`, one `MEASURE` line each, at seed 1. The first rows are at the default
configuration (bench `link`), the last rows at the 8-lane configuration that `make pnr` builds
(bench `link_small`). Every row was read from one run of `make test` (run by `.ci/run`) on the
RTL and benches of commit `d8d9d6d`.

| figure | target | measured | condition |
| --- | --- | --- | --- |
| payload, x32, all stacks saturated (AXI included), no errors | at least 93% | 93.71% each way | `payload_x32`, 200-cycle round trip |
| payload, bit-error rate 1e-7 per lane, AXI included | at least 88% | 91.5% and 91.8% | `payload_ber`, 200-cycle round trip |
| stream latency, x32 | at most 40 cycles | 22 (21 to 22 over seeds 1 to 8) | `latency_x32`, zero delay, zero skew |
| stream latency, x16 | at most 40 cycles | 25 (24 to 26 over seeds 1 to 8) | `latency_x16`, zero delay, zero skew |
| stream latency, x8 | at most 40 cycles | 37 (35 to 38 over seeds 1 to 8) | `latency_x8`, zero delay, zero skew |
| stream rate sending alone, x32 | 1 message per cycle (port rate) | 1.000 | `lone_stream_x32` |
| first stream beat after link up or a reset | at most 40 cycles | 20 | `credit_start`, ports open once their credits are known |
| repair, one lane cut | at most 5,000 cycles | 3,199 | `lane_cut`, from the cut to the first flit without the cut lane at the far pins |
| repair, one lane cut each way at once | at most 5,000 cycles | 3,235 | `lane_cut_both` |
| repair, lane cut during a replay | at most 5,000 cycles | 3,218 | `cut_during_replay` |
| repair, lane cut right after a COMMIT | at most 5,000 cycles | 3,335 | `repair_after_commit` |
| repair, lane cut during remote register reads | at most 5,000 cycles | 3,935 | `repair_remote_burst` |
| repair, lane cut as the receiving end's COMMIT is queued | at most 5,000 cycles | 4,391 | `repair_commit_queued` |
| repair, lane cut under a poisoned flit | at most 5,000 cycles | 3,196 | `poison_lane_cut` |
| repair, lane cut met by a reset of one end | at most 5,000 cycles (7,844 listed, see the known issues) | 6,995 (7,479 over seeds 1 to 32 of both reset tests) | `hazard_reset_repair`, from the end of the reset |
| stack reconfiguration stall of the other stacks | at most 64 cycles | 0 | `reconfig_stall`, coherence and stream saturated, no AXI traffic |
| stack reconfiguration stall, AXI saturated too | at most 64 cycles | 0 | `reconfig_stall_axi` |
| worst repair in the soak test | at most 5,000 cycles | 3,276 | `soak_mixed`, events under full load and 1e-7 |
| AXI transactions outstanding at once | 64 reads and 64 writes | 64 and 64 | `axi_outstanding` |
| 8 lanes: stream latency, x8 | at most 40 cycles | 38 (36 to 40 over seeds 1 to 8) | `latency_x8`, zero delay, zero skew |
| 8 lanes: first stream beat after link up or a reset | at most 40 cycles | 35 | `credit_start` |
| 8 lanes: payload | none stated | 93.70% | `payload_x8`, no AXI traffic |
| 8 lanes: payload, all stacks saturated (AXI included), no errors | none stated | 93.703% A to B, 93.705% B to A | `payload_axi_x8`, 200-cycle round trip |
| 8 lanes: stack reconfiguration stall of the other stacks | at most 64 cycles | 20 | `reconfig_stall`, the stream while the coherence stack is disabled |
| 8 lanes: stack reconfiguration stall, AXI saturated too | at most 64 cycles | 1 | `reconfig_stall_axi` |
| 8 lanes: worst repair in the soak test | at most 5,000 cycles | 3,253 | `soak_mixed` |

A repair figure is counted from the cycle the lane is cut to the arrival at the far adapter's PHY
receive pins of the first sequenced flit striped without the cut lane. A stall figure is the
longest run of cycles in which a saturated stack other than the one reconfigured delivers no
message at the ports of one end, from the COMMIT write to 1,000 cycles after both ends have
switched, less the longest such run of that end and stack in 6,000 cycles of the same test
without a reconfiguration. Sinks are always ready, so a gap comes from the link alone.

`make synth-units` times every unit before placement against the 2,500 ps clock at the slow
corner, at the default configuration and with `SYN_CFG=small`, and `make synth SYN_CFG=small`
times the whole 8-lane top with every unit in place. Every unit met it with more than 250 ps
left, except the default `agd_packer` in its latest run (see the known issues). `agd_replay`, which had the least (281.5 ps default), now has 504.0 ps default and
330.1 ps small after the change to its write queues (`make synth-unit UNIT=agd_replay
SYN_CORES=2`). The small top has 507.1 ps and 342,433 cells, with no endpoint under 250 ps
(`make synth SYN_CFG=small` on main at commit `d52988b`, before the fixes of design review 47,
50 and 53). `make synth` of the default top did
not finish flat in two of our attempts on a machine shared with layouts, and it has not been run
since it fails on negative setup slack. `make synth-hier` synthesizes it unit by unit and times the
linked netlists in OpenROAD (751,883 cells; the first full run took 1 hour 34 minutes and
4.4 GB at most). At commit `c5d67ab`, with the lane distributor's mode and map compare made a
cycle early, it meets 2,500 ps at WC with 52.9 ps left, and 2,064 endpoints of the replay
buffer have less than the 250 ps we keep for placement. Each of these paths starts at the
`link_flush` register and runs through the ready of the distributor and of the CRC generator,
and that part is false: while `link_flush` is high the replay buffer's inputs do not depend on
the ready, and in the cycle after it the CRC generator's ready is high. Timed again without
them by a script outside the flow, the linked top keeps 183.1 ps (166.7 ps at `043cabe`), and
20 bank registers of the replay buffer have less than 250 ps, on the ready chain from the
distributor's applied width through the CRC generator into the replay engine's read planning.
The timing note in `doc/` has every unit and which runs predate the last RTL changes.

`make pnr` lays out the 8-lane configuration unit by unit, because its top (339,575 cells) is
far past the 40,000 cells up to which a block is laid out whole. The packer is laid out by its
queues, crossbar and allocator, the unpacker by its route, assemblers and receive buffers, and
every other unit whole, all from one configuration and one constraint file. It runs every entry
of `PNR_UNITS` in `syn/synth.mk` one at a time (`PNR_JOBS`, because detailed routing of the
largest units peaks at 13 to 15 GB), goes on past an entry that fails, and ends with one table of
the check reports. It passes only when every entry is routed with no unrouted net, no router DRC
violation, no constraint issue (an unclocked register, an unconstrained endpoint, a loop, or a
data port without a minimum and a maximum delay of its own) and no negative setup or hold slack
at the slow (WC) and fast (BC) corners. `make pnr PNR_TOP=<unit>` (with `PNR_INSTANCE`) lays out
one entry, and `make pnr-table` prints the table again. The timing note in `doc/` says how the
units are cut, which instances each entry stands for, and what lies outside every entry (a few
gates and flops of the adapter, packer and unpacker levels, and the wires between units).

`agd_link_mgr` was laid out again at `f7fb9c6`, the final RTL of its lock wait, with `make pnr
PNR_TOP=agd_link_mgr`. The rows of commit `345f114` were laid out in an earlier round, each with `make pnr
PNR_TOP=<unit>` on the final RTL of the unit (later commits change only flow scripts, settings of
other units and documents), and their reports were written again by the check of the final
commit. The rows of `agd_packer_queue` vc3 and vc6 come from `5078ac1`, which has the same RTL. The rows
of older commits were not laid out again, for lack of time: their RTL, or the package it reads, has
changed since, and they predate the constraint check. No unit has had an ECO or a metal patch.

| unit | setup WC / BC (ps) | hold WC / BC (ps) | unrouted nets | DRC violations | cells | area (µm²) | RTL commit |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `agd_reconfig` | 1376.7 / 1416.2 | 51.8 / 8.8 | 0 | 0 | 2,607 | 117.8 | `345f114` |
| `agd_remote` | 982.7 / 1247.9 | 43.0 / 17.7 | 0 | 0 | 4,431 | 231.6 | `345f114` |
| `agd_sideband` | 1215.8 / 1346.1 | 36.5 / 23.8 | 0 | 0 | 7,400 | 400.4 | `345f114` |
| `agd_link_mgr` | 587.0 / 1075.5 | 29.4 / 27.6 | 0 | 0 | 10,939 | 533.8 | `f7fb9c6` |
| `agd_packer_queue` vc0 | 1205.0 / 1401.3 | 24.6 / 33.2 | 0 | 0 | 7,389 | 413.5 | `345f114` |
| `agd_unpacker_asm` vc0 | 1588.5 / 1745.2 | 17.6 / 10.1 | 0 | 0 | 2,174 | 127.0 | `345f114` |
| `agd_packer_xbar` | 728.4 / 1386.5 | 7.7 / 29.9 | 0 | 0 | 16,295 | 737.3 | `76efb1e` |
| `agd_unpacker_asm` vc1 | 1062.0 / 1522.8 | 27.9 / 28.7 | 0 | 0 | 14,457 | 889.8 | `345f114` |
| `agd_unpacker_asm` vc2 | 1233.0 / 1625.6 | 21.5 / 22.7 | 0 | 0 | 15,335 | 942.8 | `76efb1e` |
| `agd_crc_gen` | 1246.5 / 1372.2 | 16.3 / 21.2 | 0 | 0 | 14,386 | 858.0 | `e6a0725` |
| `agd_crc_chk` | 1373.9 / 1721.1 | 24.0 / 23.2 | 0 | 0 | 15,590 | 908.7 | `09bf656` |
| `agd_unpacker_rxbuf` vc0 | 1323.9 / 1397.1 | 35.2 / 13.6 | 0 | 0 | 7,943 | 834.1 | `345f114` |
| `agd_packer_alloc` | 49.5 / 803.8 | 30.1 / 35.1 | 0 | 0 | 20,415 | 972.1 | `75af8f1` |
| `agd_str_port` | 1131.5 / 1333.5 | 32.1 / 45.1 | 0 | 0 | 35,015 | 1,641.8 | `d68130b` |
| `agd_coh_port` | 1218.0 / 1324.3 | 27.7 / 31.0 | 0 | 0 | 61,582 | 2,403.3 | `7809db8` |
| `agd_credit` | 704.4 / 1410.4 | 16.1 / 16.0 | 0 | 0 | 18,286 | 901.2 | `76efb1e` |
| `agd_lane_dist` | 879.7 / 1217.3 | 13.5 / 15.5 | 0 | 0 | 24,741 | 1,435.1 | `e6a0725` |
| `agd_unpacker_rxbuf` vc1 | 1202.1 / 1397.4 | 32.9 / 3.0 | 0 | 0 | 45,788 | 4,045.1 | `345f114` |
| `agd_regs` | 975.9 / 1234.5 | 29.5 / 31.8 | 0 | 0 | 28,690 | 1,688.7 | `2fa2de4` |
| `agd_status` | 997.2 / 1253.9 | 24.9 / 27.5 | 0 | 0 | 31,715 | 1,863.9 | `b297bb0` |
| `agd_unpacker_route` | 977.8 / 1336.6 | 33.5 / 26.3 | 0 | 0 | 32,152 | 1,886.0 | `a83a630` |
| `agd_packer_queue` vc1 | 364.1 / 885.0 | 22.2 / 27.7 | 0 | 0 | 49,806 | 2,604.3 | `345f114` |
| `agd_replay` | 220.0 / 1091.3 | 6.1 / 28.0 | 0 | 0 | 99,449 | 13,828.5 | `345f114` |
| `agd_axi_mgr` | 800.7 / 1266.7 | 48.9 / 32.7 | 0 | 0 | 69,888 | 4,003.1 | `345f114` |
| `agd_deskew` | 854.3 / 1535.7 | 23.0 / 30.4 | 0 | 0 | 107,816 | 5,448.2 | `345f114` |
| `agd_packer_queue` vc3 | 1177.4 / 1396.5 | 25.8 / 33.2 | 0 | 0 | 7,293 | 410.2 | `5078ac1` |
| `agd_packer_queue` vc6 | 434.4 / 908.1 | 29.0 / 33.0 | 0 | 0 | 48,728 | 2,570.3 | `5078ac1` |

`make pnr` as a whole has not passed. `agd_axi_sub` was routed with every net routed and no
negative slack but keeps 2 DRC violations next to its clock pin (see the known issues), the new
entry `agd_packer_queue` vc2 has no layout, and the twelve rows of older commits have
not been laid out on the final RTL. `agd_replay`, `agd_axi_mgr`, `agd_deskew` and `agd_packer_queue` vc1, which had no clean
layout before, now route clean with the inputs launched for hold at the earliest sink. The timing note gives the history of each.

The payload figures vary with the seed (90.8% to 91.8% at 1e-7 over seeds 1 to 3). `make coverage`
counts 99.7% of the line points and 99.2% of the branch points of the RTL over the passing
tests (Verilator puts line points on procedural blocks only), and every one of the 72 cover
points of the test plan is hit, so CI runs it with `COVERAGE_STRICT=1`. The two arcs from RESET
to LINK_DOWN and the arc from ACTIVE to ALIGN at the transmitter were dropped as unreachable,
and the coverage note gives the reasons. `make formal` passes its 31 SymbiYosys tasks (last run at commit `404fa85`), among
them an unbounded proof that every beat leaving the replay buffer is the one written for its
seq, across the seq wrap. The Murphi models pass `make model` (last run at `b297bb0`; the models read no RTL), the
reconfiguration model in 26 s with the proposer's wait before CFG propose. The mutant table has
78 rows. 69 are run by `make mutants` and must be killed by their test, 7 are proved equivalent by `dv/mutants/prove.sh`, and two are waived with
a reason. Of the 7, eqy proves m43 (76 s in `make mutants`) and m40 (290 s in `make mutants`), and the other five still rest on their SymbiYosys miters (m57, m65,
m74, m88) or Yosys equivalence script (m61). The row of m57 gives the eqy result, and the
other four have not been tried with eqy to the end. Every unit has rows, and every module with logic has at least one, except the two
synchronizers (`agd_sync`, `agd_rst_sync`), the two RAM wrappers and the few assignments of
`agd_replay` and `agd_adapter`. `agd_skid` has one row, because none of the fault operators
reaches its data lines, and 18 other modules have one row each (`agd_coh_port`, `agd_crc_chk`,
`agd_lane_dist`, `agd_link_mgr`, `agd_regs_log` and `agd_status` among them). 36 of the 78 rows are in control logic. Rows
m32, m66 and m67 left the table when their lines were changed or removed, and `agd_status` then got m90
from `dv/mutants/draw.py --modules agd_status`, which found no control line in it.

## Not yet built

- A passing `make pnr`. `agd_packer_queue` vc2 has not been laid out, and the twelve
  entries whose rows come from older commits have not been laid out on the final RTL, because
  only two of the largest detailed routings fit in 24 GB at a time. `agd_axi_sub` misses (see the
  known issues).
- Placed and routed timing of the whole top. The units are laid out one by one, and the default
  top is timed before placement only (`make synth-hier`).
- `make synth SYN_CFG=small`, `make gate-x` and `make gate-link` on the final RTL. The small top
  was last synthesized, and passed `make gate-x`, at `d52988b`, before the fixes of design review
  47, 50, 53, 56 to 61 and 63, and `make gate-link` last passed on the netlist of `dc9ea48`.
- `make synth` of the default top on the final RTL, and with its check of negative setup slack.
  Our latest round left it out, because the layouts took the machine's memory.
- `make synth-hier` on the final RTL. Its last full run is at `c5d67ab`, and a run at `d52988b`
  was stopped after two of its fifteen units, when memory ran short beside three layouts.

## Known issues

Each failing test is listed in `dv/known_issues.txt` with its traced cause and does not fail CI.
Seven are listed at present, none of them a lost, duplicated or reordered message or a hang:

- `link:review_spare_stuck_marker` and `link_small:review_spare_stuck_marker`: a spare held at
  one of its own spare marker words counts no error while ACTIVE, because the checker skips such
  words without a bound outside TRAIN (design review 53, fixed in part). It no longer enters a
  map, and the repair takes 3,195 cycles.
- `link:review_repair_remote_cross` and `link_small:review_repair_remote_cross`: a REMOTE read
  that meets a repair with a queued COMMIT delays the MAP behind the register response, and the
  repair takes up to 6,181 cycles against the 5,000-cycle target (design review 54, not fixed,
  because the sideband has one message in flight).
- `link:storm_reset:1`, `link_small:storm_reset:1` and `link_small:storm_reset:2`: a reset of
  one end that meets a repair (up to 7,009 cycles from the end of the reset, within the 7,844
  listed for that case), a lane cut during the bring-up after a reset (6,197 cycles) and a cut of
  the other direction while the repaired one waits in ALIGN (5,371 cycles) miss the 5,000-cycle
  target by the specification's own timings (see the storm repairs below).

Layout misses, on which `make pnr` fails:

- `agd_axi_sub` keeps 2 router DRC violations, M5 spacing between the clock net and the two
  message pins next to its clock pin, at the bottom edge of a die with pins on every track. Its
  best run routed every net with 659.4 / 1173.1 ps of setup and 11.7 / 19.2 ps of hold at WC / BC
  (`make pnr PNR_TOP=agd_axi_sub` at `5078ac1`). Its clock pin is now placed alone in the middle
  of the edge, which cleared the same fault in the coherence port, and it has not been laid out
  since.

Weaknesses known without a failing test:

- Inputs still launch for setup at a fixed 90 ps, while a unit's latest sink can be later
  (152.9 ps at WC in `agd_packer_queue` vc0), so input setup checks are up to about 63 ps
  optimistic. Outputs are captured for hold at 45 ps, so the 50 ps minimum that the new input
  hold check assumes of a neighbour's output is met by margin only (54.6 ps at least in the
  three units measured), not checked.
- A real spare marker word that equals the PRBS prediction of its lane (below 1 in 2^23) is
  checked as PRBS, and the first word after that marker run then counts one error.
- Before placement the `link_flush` net is one INVx1 driving 42 loads across ten units (345 ps
  slew), which makes every path from it look slower in `make synth-hier`.
- In the storm tests, a repair that another event meets is timed from the last event that the
  specification says starts the training of its direction again (a reset, a second lane of the
  direction cut or disabled, a new max_width at the receiving end, CMD.retrain in ALIGN), and from
  the cut otherwise. By the specification's own figures three kinds of event keep a repair above
  5,000 cycles. A reset of one end while a lane is cut needs about 6,200 cycles after the reset
  ends, because both ends send HELLO and PARAM one message at a time before they train, a lost RETRAIN, ACK or MAP frame gives at least 5,008 cycles, and a retrain of the
  other direction that starts as the repaired receiver aligns gives about 5,650. A lane cut during
  the bring-up after a reset is in the same position as a reset. Of the 32 runs of both storm tests
  at seeds 1 to 8 in both benches, 10 miss the target on these cases (the test plan's Storms section
  lists them), among them the three listed above. The repairs met by a reset of one end in those
  runs took at most 7,256 cycles from the end of the reset. In `hazard_reset_repair` and
  `hazard_reset_repair_any` at seeds 1 to 32 in both benches (2,048 rounds, run through the test
  runner of `make test` on the RTL of `d423382`), a reset of the transmitting end of the cut
  direction gave 6,212 cycles (6,205 in the small bench) and up to 6,332 with a far frame in its
  first slot, and a reset of the receiving end up to 6,995 on an idle far wire and 7,479 inside a
  far frame, none over 7,844. A far frame late in the reset end's first slot, held behind the far
  ACK of the reset end's last message, gives 6,790 and 7,473 cycles (`hazard_reset_first_slot`,
  `hazard_reset_late_far_frame`, design review 68). The far copy of a message whose ACK the reset
  cut never delays the ACK of the HELLO, because own messages wait while a far HELLO arrives
  (`hazard_reset_far_resend`). The worst repair of the passing suite seeds of the default bench is 4,919 cycles
  (`storm_reconfig` seed 1). A width change or a lane disable restarts the clock even while the
  direction already trains, which the specification leaves open.
- When the two ends leave reset 10 or more cycles apart (plus the wire delay), the earlier end's
  first HELLO reaches the later end before its receiver is in step and is lost. Bring-up then waits
  for the retransmission and for a second HELLO and PARAM of the later end, and finishes PARAM
  about 2,800 and 4,500 cycles later than after resets in the same cycle (design review 64, worked
  through the specification, no test).
- An ACK of a HELLO that waits for the quiet run can reach its sender after a second reset and end
  the new HELLO, which has the same tag (design review 69, worked through the specification, no
  test). In the case worked the far end still takes the new HELLO, and PARAM still completes when
  that HELLO is lost.
- When both ends leave reset in the same cycle while frames are on both wires and the wire delay
  exceeds the reset length by more than 9 cycles, both HELLOs carry `out_of_step` and both ACKs
  wait for the quiet run, about 570 cycles more than needed (design review 66, worked through the
  specification, no test).
- `agd_packer_alloc` in the small configuration keeps only 49.5 ps of setup at WC after
  routing (`make pnr PNR_TOP=agd_packer_alloc`, RTL of `75af8f1`), on a port-to-port path from
  `credit_avail` through the credit compare and the fill to `plan_ends` that sees both 500 ps
  port budgets.
- `agd_packer_alloc` at the default configuration, synthesized alone, has only 12.6 ps of setup
  slack before placement (`make synth-unit UNIT=agd_packer_alloc SYN_CORES=2`, and the same again
  with `SYN_CORES=1`), on the path from the `push` port through the fill to the `plan_ends` port,
  which alone sees both port budgets. Inside `agd_packer` the plan ends at the crossbar's registers.
- `agd_packer` at the default configuration, synthesized alone, has 240.8 ps of setup slack
  before placement (`make synth-unit UNIT=agd_packer SYN_CORES=2 SYNTH_HIERARCHICAL=1`), under the
  250 ps margin at three endpoints reached from the `msg_valid` port of VC 6 through the fill.
  Earlier runs gave 344.4 ps (same target) and 291.8 ps (flat, `make synth-hier`). Each worst path
  starts at an input port, which ABC maps as if it arrived with the clock while the report adds
  the 590 ps port budget, so these figures move with the mapping. In the linked top
  (`make synth-hier`, timed again by a script outside the flow) the VC 6 valid is a register and
  no packer endpoint is under 250 ps. The worst (287.7 ps at `043cabe`, 278.3 ps at
  `c5d67ab`) starts at `link_flush` and enters through the VC 1 valid of `agd_axi_sub`, and its
  part through the fill is false because a flush clears the fill's registers. The paths from the port registers keep 750.5 ps or more, and
  those from `link_flush` in the cycle after a flush 839.4 ps (see the timing note).
- The linked default top has 52.9 ps of setup slack before placement (`make synth-hier` at
  `c5d67ab`), on false paths from `link_flush` through the ready chain, which the flow times
  because it sets no exception. Without them (a script outside the flow) it keeps 183.1 ps,
  under the 250 ps margin at 20 bank registers of the replay buffer, on the ready chain of 54
  cells from the lane distributor through the CRC generator into the replay engine's read
  planning. A skid buffer at the CRC generator's input would cut it without adding a cycle and
  was not tried.
- A link-manager message waits for a configuration or register message that the sideband took
  before it was asked for, because a message once taken is never pre-empted. The arbiter already
  grants the link manager first among waiting clients. The worst repair measured is a RETRAIN
  behind the CFG propose of a COMMIT at the receiving end of the cut direction, which
  `repair_commit_queued` reproduces (4,391 cycles against the 5,000-cycle target). Design review
  23 gives what was tried and what would help.
- After a link reset the AXI subordinate can hold AWREADY low a few cycles past the last SLVERR
  completion: in `axi_sub:flush` at seed 1 the third reset's last SLVERR completion was in cycle
  4,904 and the hold ended in cycle 5,238, four cycles after the write-data side stopped owing a
  burst at the port. The specification names only the SLVERR completions as the wait (design
  review 55), so it does not give that cycle. Which burst kept the write-data side busy has not
  been traced.
- If both retrain rows of a retrain started at the transmitter are lost, the far receiver frames
  PRBS rows until the retrain request arrives, as before the retrain rows existed.
- A receiver takes a poison repeat (CRC XOR 0xFFFF0000) as good for the one seq whose poison it
  counted, so for that seq one more 32-bit CRC value is accepted. After a poison and a retrain,
  go-back-N may send the good copy of the poisoned flit twice (the NAK replay and the replay
  after the retrain), which the specification allows, so `poison_far_retrain_checked` counts
  poisoned copies exactly and prints the good ones.
- In the small build a lone 5-slot VC gets 0.25 messages per cycle of the 0.375 that its slots
  allow (`lone_stream_small` and `lone_data_small` in the packer bench, not in the suite).
- The 32-bit counters cannot be driven to saturation through the link in simulated time, so
  `counters_saturate` saturates a 16-bit LANE_ERR counter through the link and checks
  CRC_ERRORS for an exact count and its clear on read only. The register bench saturates the
  32-bit LOST_FLITS counter (`regs:counter_saturate`, 16.8 million cycles).
- The registered RAM pins of the replay buffer still cost most of the 52,704 cells of
  `agd_replay` (504.0 ps before placement, `make synth-unit UNIT=agd_replay SYN_CORES=2`).
- Flit data through the replay buffer is proved at 32 lanes with 4 entries only, on an 8-bit
  packer word, because the RAM macros are cut out of the proof at 128 entries.
- The formal notes list two findings that no proof fails on: an ACK matched in the cycle a
  message is first sent, and the credit return bound holding only while flits have two or more
  beats.
- A unit laid out alone launches its inputs for hold at the earliest sink of its own clock tree
  at each corner, which is sound while the leaves of the top's tree are balanced and any skew
  left between them fits in the 50 ps minimum input delay. The setup launch of the inputs (90 ps)
  and the capture of the outputs (45 ps) are still fixed figures of the smallest tree. Against
  a balanced top, the setup check of an input is optimistic by up to its unit's latest sink less
  90 ps (62.9 ps in `agd_packer_queue` vc0 at WC), and the hold check of an output enforces
  the 50 ps minimum delay only for a flop clocked at 45 ps. The timing note has the figures.
- Only `agd_reconfig`, `agd_sideband`, `agd_link_mgr`, `agd_regs`, `agd_status`,
  `agd_packer_alloc`, `agd_packer_queue` vc0, `agd_coh_port`, `agd_unpacker_rxbuf` vc1 and `agd_replay` have been
  laid out with the new hold launch of the inputs (all but the last two took no hold buffer, the
  five-slot receive buffer 998 with the 10 ps margin against 7,343 with the fixed 45 ps). `agd_str_port`,
  `agd_axi_mgr` and `agd_deskew`, whose hold buffers were counted in the thousands, have not been
  laid out again.
- The fake memory macros are simulated only in the gate-level tests, because the RTL benches
  use the flop arrays of the RAM wrappers.
- The reconfiguration Murphi model was cut down to fit five minutes on a loaded machine. It no
  longer resets die 0, and it has not been timed on an idle machine.
