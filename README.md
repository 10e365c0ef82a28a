# Bolan-IMUX

Bolan-IMUX is a SystemVerilog IP for the line card of a 400 Gb/s transponder
ASIC. It paces one 1024-bit AXI4-Stream packet client into a container of 1 to
80 slots of 5 Gb/s, maps the container with GMP-style justification (Cm) onto
up to eight 128-bit member paths and resizes it in service without a hit. At
the far end it aligns the paths, removes up to 8 us of differential delay in
per-path SRAMs and rebuilds the packets. The whole block runs on one 450 MHz
clock, with APB4 for control, and targets ASAP7.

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

## Features

The block is being built. The features below are its design goals, and none
of them is claimed yet as working at the top level.

- Container of 1 to 80 slots of 5 Gb/s, paced from the client by tready.
- Packet encapsulation behind a 32-bit header with a header check, and idle
  fill between packets.
- Sigma-delta justification with Cm carried one frame ahead under
  CRC-16-CCITT, over up to eight member paths.
- Hitless resize and path add or removal through a three-phase handshake with
  the far end.
- Per-path frame alignment, and deskew of up to 8 us in minimum- or
  fixed-latency mode.
- Container rate recovery by a second-order fixed-point loop.
- APB4 registers with shadow and commit, per-path counters and one interrupt.

## Building and testing

Every command runs from the repository root.

```
make lint test elab
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, pnr and formal builds |
| `make test` | every test listed in a `dv/**/tests.list`, in the simulator |
| `make elab` | the synthesis tool's design rules (no latch, loop, undriven or multiply driven net) on the same builds |
| `make model` | the protocol models, outside CI |

`make test TESTS='ram_*'` runs a subset and `make help` lists the options. The
builds are named by the file lists `rtl/bl_imux.f` (default, eight paths),
`rtl/bl_imux_pnr.f` (two paths, 512-word deskew) and `rtl/bl_imux_formal.f`
(two paths, 16-word frames, 32-word deskew). Synthesis and layout define
`BL_RAM_MACROS`, which maps the large RAMs to the ASAP7 fakeram macros, and
simulation then uses our own macro models in `dv/models/`.

Coverage, formal proofs, mutants, synthesis, layout and equivalence checking
are planned targets and are not built yet.

The tools, their versions and the step each one runs are listed in
[tools/README.rst](tools/README.rst).

## Known issues
