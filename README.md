# Agusan-D2D

Agusan-D2D is a die-to-die adapter in SystemVerilog. Two adapters, one per die, carry AXI4-Stream
and four coherence virtual channels (AXI4 follows) in 256-byte flits over 32 data lanes and 2
spare lanes per direction, one 32-bit word per lane per cycle at 400 MHz. Flits are protected by
a CRC-32 and go-back-N replay, lanes by per-lane scrambling, marker alignment, repair onto the
spares and width degrade to x16 and x8. The link comes up by itself after reset over a serial
sideband.

```
  stream   coherence                          stream   coherence
    |         |                                  ^         ^
 +--v---------v--+   flits   +---------+       +-+---------+---+
 | ports, packer |---------->| replay  |       | unpacker,     |
 | credits       |           | CRC     |       | credits       |
 +---------------+           +----+----+       +-------^-------+
                                  |                    |
                          +-------v-------+    +-------+-------+
                          | lane          |    | deskew, CRC,  |
                          | distributor   |    | replay check  |
                          +-------+-------+    +-------^-------+
                                  | 34 lanes           | 34 lanes
                                  v                    |
                                 PHY (to the far die, and back)
        link manager and sideband: bring-up, training, maps, retrain, link reset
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

## Running the checks

```
make lint elab test
```

`make lint` runs Verilator (`-Wall`) and slang over `rtl/agd.f`, `make elab` elaborates the
design in Yosys and rejects latches, combinational loops and conflicting or missing drivers, and
`make test` builds every testbench, runs every test and prints the measured figures and a
closing `N passed, N failed` line. `make test ONLY=link` runs one bench. `make mutants` applies each row of the mutant table to a copy of the design and runs the test
that must catch it. `make model` runs the Murphi models (it needs Debian's `rumur` package),
and `make synth` and `make pnr` run the OpenROAD flow; these three run outside CI. CI runs
`bash .ci/run`, which installs its packages and runs `make lint elab test` and then
`make mutants`.

| path | contents |
| --- | --- |
| `rtl/` | design, `agd.f` file list, `lint_waivers.vlt` with a reason for each waiver |
| `dv/<bench>/` | testbenches: `prim`, `codec`, `align`, `replay`, `packer`, `unpack`, `sideband`, `link_mgr`, `axi_mgr`, `link` |
| `dv/model/` | Murphi models of the replay protocol, the replay pipeline and the reconfiguration handshake |
| `dv/mutants/` | mutant table (deliberate test bugs applied to copies) and its runner |
| `dv/tests/cases/` | test inputs written by the project |
| `dv/known_issues.txt` | failing tests, each with its reason |
| `syn/` | elaboration script, OpenROAD configuration and constraints |
| `doc/` | specification and design notes |

## Measured results

All figures come from the link testbench (two adapters through the PHY model) and are printed
by `make test`, one `MEASURE` line each. The first rows are at the default configuration
(bench `link`), the last two at the 8-lane configuration that `make pnr` builds (bench
`link_small`).

| figure | target | measured | condition |
| --- | --- | --- | --- |
| payload, x32, all stacks saturated, no errors | at least 93% | 93.71% each way | 200-cycle round trip |
| payload, bit-error rate 1e-7 per lane | at least 88% | 91.8% and 91.5% | 200-cycle round trip |
| stream latency, x32 | at most 40 cycles | 22 | zero delay, zero skew |
| stream latency, x16 | at most 40 cycles | 26 | zero delay, zero skew |
| stream latency, x8 | at most 40 cycles | 37 | zero delay, zero skew |
| first stream beat after link up or a reset | at most 40 cycles | 20 | ports open once their credits are known |
| repair, one lane cut | at most 5,000 cycles | 2,703 | cut to resumed traffic |
| repair, one lane cut each way at once | at most 5,000 cycles | 3,235 | |
| repair, lane cut during a replay | at most 5,000 cycles | 3,218 | |
| stack reconfiguration stall | at most 64 cycles | 0 | all stacks saturated, no AXI traffic |
| 8 lanes: stream latency, x8 | at most 40 cycles | 40 | zero delay, zero skew |
| 8 lanes: first stream beat after link up or a reset | at most 40 cycles | 35 | |
| 8 lanes: payload | none stated | 93.71% | |

`make synth` synthesizes the full-size top with the OpenROAD flow on ASAP7 and times it before
placement: 121.5 ps of setup slack at the slow corner against the 2,500 ps clock, 574,504 cells
(the timing note in `doc/` has every unit). No placed or routed timing exists yet.

The payload figures vary with the seed (90.8% to 91.8% at 1e-7 over seeds 1 to 3). The Murphi
models pass `make model`, and all 30 rows of the mutant table are killed or waived with a
reason under `make mutants`.

## Not yet built

- AXI4 bridge (`agd_axi_sub`, `agd_axi_mgr`): the AXI ports are held inactive (ready and valid
  low).
- APB4 register file and reconfiguration controller (`agd_regs`, `agd_reconfig`): every APB
  access completes with PSLVERR, `irq` is low, and the run-time controls take their defaults.
  Stack enable and disable, shadow registers, error injection, the error log, the remote
  window and the register header for software follow with it.
- Coverage and formal targets.
- Layout: `make pnr` has run on `agd_sideband` alone (routed, no DRC violation, setup and hold
  met at both corners). The 8-lane top has about 196,000 cells, more than the flow can lay out
  in this machine's memory, so it must be laid out unit by unit, with `agd_packer`,
  `agd_unpacker` and `agd_deskew` at reduced sizes. That has not been done, and neither has
  the gate-level test of the netlist.

## Known issues

Each failing test is listed in `dv/known_issues.txt` with its reason and does not fail CI.

- `link:poison`, `link:stack_toggle`, `link:repair_min_timer`,
  `link:width_change_marker_error`: not runnable until the register file exists.
- A single 5-slot VC sending alone gets one message per flit at x32 (half its port rate),
  because a beat that is not full closes the flit.
- Stream latency at x8 in the 8-lane configuration measures 40 cycles, exactly the target,
  so any added stage on that path misses it.
- A poisoned transmission dropped because its direction leaves ACTIVE causes no CRC error at
  the far end.
- AXI recovery after a far-end reset or after LINK_DOWN (review findings 6, 11 and 15) is
  specified but waits for the AXI bridge.
