# Bolan-IMUX

Bolan-IMUX is a SystemVerilog IP for the line card of a 400 Gb/s transponder
ASIC. It paces one 1024-bit AXI4-Stream packet client into a container of 1 to
80 slots of 5 Gb/s, maps the container with GMP-style justification (Cm) onto
up to eight 128-bit member paths and resizes it in service. At the far end it
aligns the paths, removes up to 8 us of differential delay in per-path SRAMs
and rebuilds the packets. The whole block runs on one 450 MHz clock, with APB4
for control, and targets ASAP7. The design borrows ideas from OTN and claims no
conformance to it.

```
 ingress AXIS ─► bl_encap_pace ─► bl_gmp_map ─► bl_stripe ─► 8 × line TX
                      │  ▲              ▲  │             ▲  │
                      ▼  └── ramp ──┐   │  fill          │  seq, frame start
                   bl_gmp_ctl ── Cm(n+1), members(n+1) ──┘
                                    │
                               bl_resize ◄──── far-end messages (bl_reasm)
                                    │ ────────► messages to far end (bl_stripe)
 8 × line RX ─► bl_rx_align ×N ─► bl_deskew ─► bl_reasm ─► bl_gmp_demap ─► bl_decap ─► egress AXIS
                                                                ▲
                                                          bl_rate_rec
 APB4 + irq ─► bl_csr_pm (registers, counters, skew readout, interrupt)
```

The documents are in `doc/` (start at `doc/index.rst`), the register header
for software is `sw/bl_imux_regs.h`, and the tools with their versions and
the step each one runs are listed in [tools/README.rst](tools/README.rst).

## Features

These run end to end in the top-level testbench, two instances back to back
through line models:

- Container of 1 to 80 slots, paced from the client by tready, with a
  store-and-forward packet RAM that drops short, long and tkeep-holed packets.
- Encapsulation behind a 32-bit header with a header check, self-describing
  idle units, and delineation at any beat phase.
- Sigma-delta justification with Cm carried one frame ahead under
  CRC-16-CCITT and voted from two copies on every path, over 1, 2, 4 or 8
  paths.
- Per-path frame alignment with content-identifier checks, and deskew of up
  to 8 us in minimum- or fixed-latency mode with a reference member.
- Container rate recovery by a second-order fixed-point loop.
- APB4 registers with shadow and commit, per-path and block counters, skew
  readout, sticky status and one interrupt; transmit and receive soft resets.
- Hitless resize under traffic: slot ramps at up to one slot per frame and
  path removal and addition through a three-phase handshake with the far end,
  with retries, timeout and abort, one reconfiguration at a time per
  direction. The handshake is model-checked with rumur (`make model`).

## Building and testing

Every command runs from the repository root. CI runs:

```
make lint test elab mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, pnr and formal builds |
| `make test` | every test listed in a `dv/**/tests.list`, in the simulator |
| `make elab` | the synthesis tool's design rules (no latch, loop, undriven or multiply driven net) on the same builds |
| `make mutants` | the mutant rows of the units in `dv/mutants/ci_units.list`, each a deliberate test bug applied to a copy |
| `make formal` | the small-size proofs of `formal/*.sby` (outside CI) |
| `make coverage` | line and branch coverage of every test in Verilator (outside CI) |
| `make model` | the resize protocol models (outside CI) |
| `make synth`, `make pnr` | synthesis of the default build, and layout of the pnr build unit by unit (outside CI) |

`make test TESTS='ram_*'` runs a subset and `make help` lists the options. The
builds are named by the file lists `rtl/bl_imux.f` (default, eight paths),
`rtl/bl_imux_pnr.f` (two paths, 512-word deskew) and `rtl/bl_imux_formal.f`
(two paths, 16-word frames, 32-word deskew). Synthesis and layout define
`BL_RAM_MACROS`, which maps the large RAMs to the ASAP7 fakeram macros, and
simulation then uses our own macro models in `dv/models/`. The pnr build is
past 40,000 cells, so `make pnr` lays it out unit by unit from one config and
SDC.

## Measured results

| Figure | Target | Measured | Target by |
|---|---|---|---|
| Loss at 8 paths, 80 slots, 64 to 9,216 B, 8 us skew, 2 million cycles | none | none (50,140 packets each way) | `make test TESTS=top_long_8p_80s` |
| Cm averaged over 1,000 frames against the ideal | within 1 entity | 0.05 entity | `make test TESTS=top_long_8p_80s` |
| Latency over 20 relocks, fixed-latency mode | identical to 1 word | 2,059 to 2,060 words | `make test TESTS=top_relock20` |
| Alignment after the last path's lock (line outages) | 4 frames | 80 to 82 cycles; 1,124 cycles with the reference late | `make test TESTS=top_relock20` |
| Recovered rate against the NumPy loop model | within the stated bound | within 2^-8 entity per frame | `make test TESTS='rate_rec*'` |
| Steady-state demap FIFO wander | ±32 entities | within ±32 (sampled per frame) | `make test TESTS='rate_rec*'` |
| Egress under a 100 ppm slower receiver, 64 B packets | no loss | none in 329,000 packets each way | `make test TESTS=top_r2_1_clock_offset` |
| Resize 80 to 8 to 80 slots at one slot per frame, one path removed and added, under traffic | nothing lost, duplicated or reordered | 2,151 and 3,701 packets, all good | `make test TESTS=top_resize_80_8_80` |
| Setup slack, default build, slow corner, 2,222 ps | ≥ 0 | +12 ps by synthesis's layout estimate (496,107 cells, 122 macros) | `make synth` |
| Routed pnr build, per unit, WC setup / BC hold | ≥ 0 | all units positive, run before the egress queue moved to RAM and before the last deskew fixes | `make pnr` |

`doc/implementation.rst`, `doc/formal.rst` and `doc/coverage.rst` give the
details of the last rows and of the proof and coverage runs.

## Known issues

Each line is a test, target or feature that is not met yet, with its reason.

- Coverage and the proofs are not in CI yet. `make coverage` runs every test
  in Verilator, where the top-level tests stop at the first clock edge: a unit
  assertion (`a_one_wrap_per_cycle` of the encapsulator) samples the random
  state from before the first reset edge, because Verilator starts the whole
  model, testbench included, from random values. On the unit tests alone it
  last measured 98.3 % of lines and 95.9 % of branches, with cover points of
  the test plan not reached. `make formal` proves the mapper and
  mapper-to-demapper properties at bounded depth (`doc/formal.rst`); the
  deskew proof does not reach an aligned row (`formal/known_failing.list`)
  and the resize proof is not written.
- `make mutants`: 18 of 30 rows are killed, two are waived as equivalent,
  and ten survive and are listed with what each needs in
  `dv/mutants/known_survivors.tsv`.
- `deskew_dr4_late_standby` passes in the simulator but not in Verilator;
  the cause is not found.
- A word slip on a line without any pause in its valid cadence is only caught
  at the next frame's row-0 check, so the rest of that frame can pass as
  valid.
- The minimum-latency slew down reads an extra row only in a cycle without an
  arrival, so at r = 1 the latency left by a removed late path is never given
  back (design review case R2-6 is solved only below the full line rate).
- After a receive-only restart with 8 us of skew, alignment completes about
  five frames after the last lock (design review finding DR-10).
