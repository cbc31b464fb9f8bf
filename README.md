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
[doc/design_review.rst](doc/design_review.rst), the test plan [doc/test_plan.rst](doc/test_plan.rst)
and the protocol models [doc/models.rst](doc/models.rst).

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
make lint elab test
```

`make lint` runs Verilator (`-Wall`) and slang over `rtl/agd.f`, `make elab` elaborates the
design in Yosys and rejects latches, combinational loops and conflicting or missing drivers, and
`make test` builds every testbench, runs every test and prints the measured figures and a
closing `N passed, N failed` line. `make test ONLY=link` runs one bench. `make mutants` applies
each row of the mutant table to a copy of the design and runs the test that must catch it, and
proves the rows marked equivalent with SymbiYosys (`dv/mutants/prove.sh`). `make model` runs
the Murphi models (it needs Debian's `rumur` package), and `make synth` and `make pnr` run the
OpenROAD flow. These three run outside CI. CI runs `bash .ci/run`, which installs its packages
and runs `make lint elab test` and then `make mutants`.

| path | contents |
| --- | --- |
| `rtl/` | design, `agd.f` file list, `lint_waivers.vlt` with a reason for each waiver |
| `sw/` | `agd_regs.h`, the register header for software |
| `dv/<bench>/` | testbenches: `prim`, `codec`, `align`, `replay`, `packer`, `unpack`, `sideband`, `link_mgr`, `regs`, `reconfig`, `axi_sub`, `axi_mgr`, `link` |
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
| payload, bit-error rate 1e-7 per lane, AXI included | at least 88% | 91.8% and 91.5% | 200-cycle round trip |
| stream latency, x32 | at most 40 cycles | 21 | zero delay, zero skew |
| stream latency, x16 | at most 40 cycles | 26 | zero delay, zero skew |
| stream latency, x8 | at most 40 cycles | 38 | zero delay, zero skew |
| first stream beat after link up or a reset | at most 40 cycles | 20 | ports open once their credits are known |
| repair, one lane cut | at most 5,000 cycles | 2,703 | cut to resumed traffic |
| repair, one lane cut each way at once | at most 5,000 cycles | 3,235 | |
| repair, lane cut during a replay | at most 5,000 cycles | 3,218 | |
| stack reconfiguration stall of the other stacks | at most 64 cycles | 0 | coherence and stream saturated, no AXI traffic |
| AXI transactions outstanding at once | 64 reads and 64 writes | 64 and 64 | `axi_outstanding` |
| 8 lanes: stream latency, x8 | at most 40 cycles | 38 | zero delay, zero skew |
| 8 lanes: first stream beat after link up or a reset | at most 40 cycles | 35 | |
| 8 lanes: payload | none stated | 93.70% | |

`make synth-unit` times each unit before placement against the 2,500 ps clock at the slow
corner. Every unit measured meets it. The least slack is in `agd_replay` (260.7 ps, after its
RAM pins were moved onto registers) and `agd_packer` (530.8 ps default, 296.7 ps small). The
register file, the reconfiguration and remote units and both AXI units meet it with 1,020 ps or
more (the timing note in `doc/` has every unit). The full-size top has not been synthesized
again since these units were added, so the last full-top figure (121.5 ps, 574,504 cells, from
`make synth`) predates them. No placed or routed timing exists yet.

The payload figures vary with the seed (90.8% to 91.8% at 1e-7 over seeds 1 to 3). The Murphi
models pass `make model`. Of the 36 rows of the mutant table, 33 are killed by their test under
`make mutants`, two are waived with a reason and one is proved equivalent.

## Not yet built

- Coverage and formal targets.
- Layout: `make pnr` has run on `agd_sideband` alone (routed, no DRC violation, setup and hold
  met at both corners). The 8-lane top must be laid out unit by unit. The timing note says
  which units fit whole and which need reduced sizes (`agd_packer` by sub-block, the
  unpacker's assembler and buffers on their own, and `agd_axi_sub`, which has 56,843 cells).
  None of it has been run, and neither has the gate-level test of the netlist.
- Full-top synthesis with every unit in place, and the small-configuration synthesis rows of
  the new units.

## Known issues

Each failing test is listed in `dv/known_issues.txt` with its reason and does not fail CI. The
weaknesses after the first item are known without a failing test.

- `link:counters` fails at seed 1 since the fix of the credit rotation (the trailer's credit
  VC was cleared one cycle late, which starved a VC sending alone of its credit): lane 11
  counts 102 errors for 68 hit marker words, against the test's bound of 68.

- A single 5-slot VC sending alone gets one message per flit at x32 (half its port rate),
  because a beat that is not full closes the flit.
- A poisoned transmission dropped because its direction leaves ACTIVE causes no CRC error at
  the far end.
- The AXI subordinate keeps taking AW and AR after `quiesce_req` until its stack acknowledges.
  A fabric that keeps issuing after the request therefore keeps an AXI disable from draining.
  The stream and coherence ports close themselves instead.
- Registering the replay RAM pins cost about 55,000 cells in `agd_replay` (a prefetch cache
  and write queues of full beats), and its slack fell to 260.7 ps before placement.
- `agd_axi_mgr_skid` repeats `agd_skid` with a flush input added.
- `reconfig_stall` measures the stall without AXI traffic, and no test at the top drives a
  counter to saturation (the register unit bench does so for a 16-bit LANE_ERR counter).
- Most new link tests have run at seed 1 only.
- The reconfiguration Murphi model, grown to cover drain and one stack with traffic, took 468 s
  in `make model` on a heavily loaded machine, past the five-minute budget. It has not been
  timed on an idle machine or cut down.
