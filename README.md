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

The specification is [doc/interface.rst](doc/interface.rst), the microarchitecture
[doc/architecture.rst](doc/architecture.rst), the design review
[doc/design_review.rst](doc/design_review.rst), the test plan [doc/test_plan.rst](doc/test_plan.rst),
the protocol models [doc/models.rst](doc/models.rst), the proofs [doc/formal.rst](doc/formal.rst),
coverage [doc/coverage.rst](doc/coverage.rst) and timing [doc/timing.rst](doc/timing.rst).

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

`make lint` runs Verilator (`-Wall`) and slang over `rtl/agd.f`, `make elab` elaborates the
design in Yosys and rejects latches, combinational loops and conflicting or missing drivers, and
`make test` builds every testbench, runs every test and prints the measured figures and a
closing `N passed, N failed` line. `make test ONLY=link` runs one bench. The test binaries count
line, branch and cover points, and `make coverage` merges the counts of the passing tests and
prints them per RTL file against the 90% target (`COVERAGE=0` builds without counters).
`make formal` runs the SymbiYosys proofs of `dv/formal`. `make mutants` applies each row of the
mutant table to a copy of the design and runs the test that must catch it, and proves the rows
marked equivalent with SymbiYosys (`dv/mutants/prove.sh`). `make model` runs the Murphi models
(it needs Debian's `rumur` package), and `make synth` and `make pnr` run the OpenROAD flow.
These three run outside CI. CI runs `bash .ci/run`, which installs its packages, starts
`make formal` in the background (each proof runs on one core), runs `make lint elab test
coverage` and then `make mutants` without coverage counters, and fails if any of them fails.

`make test` builds every bench at once on `NPROC` make job slots (all cores by default), and
the link benches start first. Verilator only writes each model and a recursive make compiles
it, so the C++ compiles of all benches share the slots. Verilator's own `--build` would have
started a make with a fixed job count per bench and concatenated the model into that many large
units. `make mutants` runs one mutant per core. The last clean CI run before this change took
2,605 s on an 8-core machine. The whole of `.ci/run` has not been timed since, because the
machine was shared with other builds and layouts (load average 27 to 40 on 8 cores), so the
figures below are mostly CPU times, which the load inflates far less than wall times.

| step | measured | how |
| --- | --- | --- |
| verilating the instrumented link bench | 36 s CPU, 61 MB of C++ in 71 files | Verilator's own report |
| old build of that model, `NPROC=4` | 4 fast and 4 slow units of 6.1 to 10.8 MB, one fast unit still compiling after 6.7 CPU minutes | `make build/link/Vagd_link_tb NPROC=4`, stopped after 53 minutes |
| new build, one model file without counters | 0.4 to 66 s CPU, median 5.4 s, over 76 files of both link models | `OBJCACHE` set to a timing wrapper, `make -j4 benches ONLY="link link_small" COVERAGE=0` |
| Verilator runtime, compiled again for every model | about 25 s CPU | the same timing wrapper |
| instrumented replay bench, `OPT_FAST=-O2` or `-O1` | 86 s or 84 s CPU | `make build/replay/Vagd_replay_tb` with `time`, so the instrumented build keeps `-O2` |
| `make lint` and `make elab` | 16 s and 29 s CPU, elab at 0.8 GB | `time make lint`, `/usr/bin/time make elab` |
| `make formal`, 14 tasks one after another | 450 s wall | `time make formal` on the loaded machine |
| three replay mutants and their baseline | 227 s CPU | `make mutants MUTANTS="m04 m05 m08"` |

| path | contents |
| --- | --- |
| `rtl/` | design, `agd.f` file list, `lint_waivers.vlt` with a reason for each waiver |
| `sw/` | `agd_regs.h`, the register header for software |
| `dv/<bench>/` | testbenches: `prim`, `codec`, `align`, `replay`, `packer`, `unpack`, `sideband`, `link_mgr`, `regs`, `reconfig`, `axi_sub`, `axi_mgr`, `link` |
| `dv/formal/` | SymbiYosys harnesses and their runner |
| `dv/coverage/` | cover points, coverage exclusions with their reasons, the report script |
| `dv/model/` | Murphi models of the replay protocol, the replay pipeline and the reconfiguration handshake |
| `dv/mutants/` | mutant table (deliberate test bugs applied to copies), its runner and the equivalence proofs |
| `dv/tests/cases/` | test inputs written by the project |
| `dv/known_issues.txt` | failing tests, each with its reason |
| `syn/` | elaboration script, OpenROAD configuration and constraints |
| `doc/` | specification and design notes |

## Measured results

All figures come from the link testbench (two adapters through the PHY model) and are printed
by `make test`, one `MEASURE` line each, at seed 1. The first rows are at the default
configuration (bench `link`), the last rows at the 8-lane configuration that `make pnr` builds
(bench `link_small`).

| figure | target | measured | condition |
| --- | --- | --- | --- |
| payload, x32, all stacks saturated (AXI included), no errors | at least 93% | 93.71% each way | 200-cycle round trip |
| payload, bit-error rate 1e-7 per lane, AXI included | at least 88% | 91.5% and 91.8% | 200-cycle round trip |
| stream latency, x32 | at most 40 cycles | 21 | zero delay, zero skew |
| stream latency, x16 | at most 40 cycles | 26 | zero delay, zero skew |
| stream latency, x8 | at most 40 cycles | 38 | zero delay, zero skew |
| first stream beat after link up or a reset | at most 40 cycles | 20 | ports open once their credits are known |
| repair, one lane cut | at most 5,000 cycles | 3,199 | cut to resumed traffic |
| repair, one lane cut each way at once | at most 5,000 cycles | 3,235 | |
| repair, lane cut during a replay | at most 5,000 cycles | 3,218 | |
| stack reconfiguration stall of the other stacks | at most 64 cycles | 0 | coherence and stream saturated, no AXI traffic |
| stack reconfiguration stall, AXI saturated too | at most 64 cycles | 0 | `reconfig_stall_axi` |
| worst repair in the soak test | at most 5,000 cycles | 3,237 | `soak_mixed`, events under full load and 1e-7 |
| AXI transactions outstanding at once | 64 reads and 64 writes | 64 and 64 | `axi_outstanding` |
| 8 lanes: stream latency, x8 | at most 40 cycles | 38 | zero delay, zero skew |
| 8 lanes: first stream beat after link up or a reset | at most 40 cycles | 35 | |
| 8 lanes: payload | none stated | 93.70% | |
| 8 lanes: stack reconfiguration stall, AXI saturated too | at most 64 cycles | 2 | `reconfig_stall_axi` |

`make synth-units` times every unit before placement against the 2,500 ps clock at the slow
corner, at the default configuration and with `SYN_CFG=small`, and `make synth SYN_CFG=small`
times the whole 8-lane top with every unit in place. Every unit and the small top meet it with
more than 250 ps left. The least slack is in `agd_replay` (281.5 ps default, from
`make synth-unit UNIT=agd_replay` on the final RTL), and the small top has 561.0 ps and 362,916
cells. The timing note in `doc/` has every unit and which runs predate the last RTL changes.
`make synth` of the default top did not finish in two attempts, so its last figure (121.5 ps,
574,504 cells) predates the register file, the AXI units and the replay bank registers. No
placed or routed timing exists yet.

The payload figures vary with the seed (90.8% to 91.8% at 1e-7 over seeds 1 to 3). Every link
test was also run at seeds 2 and 3 on the RTL before the last merges, and the failures found
there were fixed or are listed below. `make coverage` counts 99.8% of the line points and 98.9%
of the branch points of the RTL over the passing tests (Verilator puts line points on
procedural blocks only), and 63 of the 75 cover points of the test plan are hit. The 12 missed
are link state transitions: into LINK_DOWN from RESET, ALIGN, ACTIVE and RETRAIN in both
directions and from TRAIN at the transmitter, into PARAM from ALIGN and RETRAIN at the
transmitter, and from ACTIVE to ALIGN at the transmitter. `make formal` passes its 14
SymbiYosys tasks. The Murphi models pass `make model`. Of the 34 rows of the mutant table, 31 are run by `make mutants` and
must be killed by their test, two are waived with a reason and one is proved equivalent.

## Not yet built

- Layout: `make pnr` has run on `agd_sideband` alone (routed, no DRC violation, setup and hold
  met at both corners). The 8-lane top must be laid out unit by unit, and the timing note says
  which units fit whole and which need reduced sizes. None of it has been run, and neither has
  the gate-level test of the netlist.
- Full-top synthesis of the default configuration with every unit in place. Two runs of
  `make synth` did not finish here: the first was stopped by the machine running out of memory,
  and the second was still in technology mapping after more than two hours.

## Known issues

Each failing test is listed in `dv/known_issues.txt` with its reason and does not fail CI:

- `packer:lone_stream` and `packer:lone_data`: a single 5-slot VC sending alone gets 0.5
  messages per cycle at x32 (and 0.25 of the 0.375 its slots allow at 8 lanes), against the
  1.0 that one message end per beat and two beats per flit allow, because a beat that is not
  full closes the flit. A fix that reached 1.0 cost 6.9% more packer cells and was not taken.
- `link:latency_x8:4`: a burst of three stream beats at x8 puts each beat in a flit of its own
  (for the reason above), and the third beat takes 41 cycles against the 40-cycle target. An
  isolated beat takes at most about 35 cycles.
- `link:axi_random:3`: the stimulus produces no W before its AW at that seed, so the test's own
  coverage check fails.

Weaknesses known without a failing test:

- A poisoned flit already on its way when a retrain starts at the receiving end is dropped
  unchecked, and its poison request is lost (stated as a limit in the specification).
- A retrain started at the transmitting end makes the far receiver frame PRBS rows as flits
  until the retrain request arrives. It counts about 8 to 10 CRC errors, reaches its own
  CRC-failure retrain trigger and logs the retrain as a CRC retrain. The count was not measured.
- The receiver drops a far retrain request that arrives outside ACTIVE, because the retrain in
  progress replaces the map it was made under. A request delayed past the end of that retrain
  by sideband retransmissions still starts a second retrain.
- A lane cut right after a stack COMMIT takes about 4,400 cycles to repair (target 5,000),
  because the repair request waits behind the configuration messages on the sideband.
- Registering the replay RAM pins cost about 55,000 cells in `agd_replay` (a prefetch cache
  and write queues of full beats). One-entry write queues and a two-entry cache brought it to
  about 36,000 cells (53,343 cells and 281.5 ps for `agd_replay`), and their depth rests on an
  assertion checked in simulation, not on a proof.
- 12 of the 75 cover points are not hit (the link state transitions named above), so no test
  takes a direction to LINK_DOWN or a link reset from ALIGN, ACTIVE or RETRAIN.
- No test at the top drives a counter to saturation (the register unit bench does so for a
  16-bit LANE_ERR counter).
- The formal progress bound of the replay is proved at 32 lanes with a 4-entry buffer only,
  progress after a timer expiry and the return of credits are not proved, and flit data through
  the replay buffer is not checked by a proof.
- The reconfiguration Murphi model took 326 s in `make model` on a loaded machine, past the
  five-minute budget. It has not been cut down or timed on an idle machine.
