# Bolan-IMUX

Bolan-IMUX is a SystemVerilog IP for the line card of a 400 Gb/s transponder
ASIC. It paces one 1024-bit AXI4-Stream packet client into a container of 1 to
80 slots of 5 Gb/s, maps the container with GMP-style justification (Cm) onto
up to eight 128-bit member paths and resizes it in service. At the far end it
aligns the paths, removes up to 8 us of differential delay in per-path SRAMs
and rebuilds the packets. The whole block runs on one 450 MHz clock, with APB4
for control, and targets ASAP7. The design borrows ideas from OTN and claims no
conformance to it.

This tree holds release 1.3.3 (tag `v1.3.3`), which mends one fault of
release 1.3.2 and adds no feature. A jump of the far end's sequence numbers,
forward or back, now costs exactly one realignment: a path leaves the pacing
of the read pointer in the cycle that the jump reaches it, and a placement
whose snapshot a jump makes stale is taken again. Release 1.3.2 (tag
`v1.3.2`, commit 6a4cb7e) mended faults of release 1.3.1 in the marking of
word 0 copies, the realignment after a common pause, the alignment time,
the first aligned frame, fixed latency after relocks, a one-cycle reset
pulse and the timeout of a held transaction number. Release 1.3.1 (tag `v1.3.1`, commit f29eb96) mended
faults of release 1.3 in the deskew window and holds, fixed latency after
outages, the marking of a packet cut by a far-end restart, the rate loop
over zero-slot frames, the transmit rejoin, the end of an automatic shrink,
the assertions after a reset and the output constraints. Release 1.3 (tag `v1.3`, commit
cd4b967) added the time-of-day transfer: each end stamps time frames at its ports
against its own time of day, the two ends exchange their measurements in
word 0 of the member frames, and each end gives out the far end's time
offset and the mean one-way delay. Release 1.2.1 fixed four
faults of release 1.2, release 1.2 brought the automatic shrink
on path failure, and release 1.1 the parity member.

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
 i_tod ─► bl_tod ─► o_tod_* (stamps from bl_stripe and bl_rx_align, messages
                             out through bl_stripe and in through bl_reasm)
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
  paths. The Cm control law is specified bit for bit and every JC sent is
  compared with a model of it.
- Per-path frame alignment with content-identifier checks, and deskew of up
  to 8 us in minimum- or fixed-latency mode with a reference member.
- Container rate recovery by a second-order fixed-point loop, compared frame
  by frame with a double-precision model.
- APB4 registers with shadow and commit, per-path and block counters, skew
  readout, the received JC with its sequence number, the egress queue's
  highest fill, sticky status and one interrupt; transmit and receive soft
  resets.
- Parity member: one sending path carries the XOR of the data members'
  words of every payload row, and the receiver rebuilds any one data member's
  word that is missing at the read pointer. Losing any one path, data member,
  parity, reference or pacing path, at any word of a frame, loses and marks
  nothing. The parity is added, moved and removed in service through the
  same handshake, short gaps in a path's cadence end its run until the next
  word 0 confirms it, and rebuilt words, parity mismatches and unrecoverable
  rows are counted.
- Hitless resize under traffic: slot ramps at up to one slot per frame and
  path removal and addition through a three-phase handshake with the far end,
  with retries, timeout and abort, one reconfiguration at a time per
  direction. The handshake is model-checked with rumur (`make model`).
- Automatic shrink on path failure: each receiver reports the paths it
  finds bad in word 0 of its own transmit frames, and each transmitter
  removes a member that the far end has reported bad for `AUTO_HOLDOFF`
  judged frames in a row. It shrinks the container to what the remaining
  data members carry, halving its slope where the line is slow, through the
  ordinary handshake and with no software step. A new failure preempts an
  open reconfiguration, a completed shrink is written back into the
  configuration registers, and reports of a dark link or a realigning far
  end are set aside. With parity in force every step is hitless.
- In fixed-latency mode a path whose line suddenly delivers ahead of the
  others stops pacing the read pointer, so only that path goes out of
  range, in a link of two paths as well. After every placement and every
  relock of the reference, the reference is checked against the read
  pointer: a late read pointer is placed anew and an early one waits for the
  reference, so the latency is the programmed one after every outage,
  relock and alignment.
- A member whose line pauses for less than the loss-of-signal time, the
  reference included, loses no packet: in minimum latency without parity the read pointer waits for the
  member's next word 0, and the rate recovery caps the growth of its
  measured frame period, so the demap FIFO does not overflow after a hold.
- Every transaction number of the resize handshake is held out of use for
  the far end's give-up time once its transaction ends, so no setting that
  software can write lets an old answer complete a new request.
- Time-of-day transfer (release 1.3): each end stamps the departure and
  arrival of a time frame every 128 frames at its ports against its own
  `i_tod`, the two ends exchange what they measured in a two-bit channel of
  word 0, and each end gives out the far end's time offset and the mean
  one-way delay on `o_tod_*` and in registers, with the time path chosen by
  the same rule at both ends, per-path asymmetry from `TOD_ASYM`,
  saturation flagged, and every sample that could pair stamps of two time
  frames, two paths or a step withheld and counted by its reason.

## Building and testing

Every command runs from the repository root. CI (`.ci/run`) runs three
chains side by side and fails if any step fails:

```
make coverage COV_MEMORY=10
make formal mutant-proofs
make lint elab test mutants
```

Coverage's top-level Verilator build and runs keep the normal priority,
because they are the longest chain, and every other process runs at nice 10
and fills the cores around them. Since the chains slow each other, CI gives
a test 1,200 s (`TEST_TIMEOUT`) and an equivalence proof of a mutant row
600 s (`MUTANT_PROOF_TIMEOUT`). The log ends with the wall-clock and CPU time
(user and system) of every step, their sum and the wall-clock time of the
whole run, with the core count.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, pnr and formal builds |
| `make elab` | the synthesis tool's design rules (no latch, loop, undriven or multiply driven net) on the same builds |
| `make test` | every test listed in a `dv/**/tests.list`, in the simulator, each job slot reusing its own compile of a build |
| `make mutants` | the 82 mutant rows, each a deliberate test bug applied to a copy, against its test or its equivalence proof |
| `make formal` | the small-size proofs of `formal/*.sby` |
| `make mutant-proofs` | the equivalence proofs of the mutant rows that no test can catch |
| `make coverage` | every unit test and the top-level tests named in `dv/coverage/verilator.list` again in Verilator, with line, branch and cover-point coverage |
| `make model` | the resize protocol models (outside CI) |
| `make synth`, `make pnr`, `make pnr-gl` | synthesis of the default build, layout of the pnr build unit by unit, and the gate-level test of the synthesized pnr build (outside CI) |

A `.ci/run` of the release 1.3.3 tree in a clean clone with an empty HOME on
an eight-core machine (`nproc` 8) passed every step in 17 minutes (1,033 s)
of wall-clock time and took 131 minutes (7,840 s) of CPU time, user and
system, within the budget of 30 minutes and 200 CPU-minutes. Release 1.3.3
adds 17 test lines (6 of them top-level tests, some 120 CPU-seconds in the
simulator), four mutant rows, one proof of a mutant row and two proof
tasks. The run of release 1.3.1 on the day it was tagged took 2,066 s and
257 CPU-minutes, over the budget, on a machine that ran the same work two
to two and a half times slower, and the same tree run again on a machine
with little other load took 978 s and 118 CPU-minutes, so that miss came
from the machine. Each simulator test compiles its model on one
thread while the runner keeps the cores busy with tests, each job slot
starts every later test of a build from a copy of the simulator's cache
that the build's first test left, and coverage's top-level Verilator build
compiles its large testbench files apart and at `-O0`.

| Step | Target | Wall, 1.3.3 | CPU, 1.3.3 | Wall, 1.3.2 | CPU, 1.3.2 | CPU, release 1.3 |
|---|---|---|---|---|---|---|
| lint | `make lint` | 14 s | 14 s | 13 s | 13 s | 11 s |
| elaboration | `make elab` | 2 s | 1 s | 1 s | 1 s | 1 s |
| tests | `make test` | 449 s (686 lines) | 2,480 s | 491 s (669 lines) | 2,689 s | 2,392 s (570 lines) |
| mutant rows | `make mutants` | 42 s (82 rows) | 148 s | 50 s (78 rows) | 149 s | 113 s (62 rows) |
| proofs | `make formal` | 993 s (29 tasks) | 1,295 s | 1,061 s (27 tasks) | 1,192 s | 1,010 s |
| mutant proofs | `make mutant-proofs` | 39 s (9) | 89 s | 44 s (8) | 97 s | 63 s (6) |
| coverage | `make coverage` | 1,012 s (517 lines) | 3,813 s | 1,158 s (506 lines) | 4,456 s | 3,344 s (454 lines) |
| whole run | `.ci/run` | 1,033 s | 7,840 s | 1,159 s | 8,596 s | 6,934 s |

The test runner prints each test's CPU time and the heaviest tests, and
`build/test/times.txt` keeps the list. In the run of release 1.3.3
`top_long_8p_80s` (132 s) and `top_par_jitter_long` (71 s) lead it. Verilator copies a task into every
call site, so each top-level test group runs in a process of its own. The
coverage document ("Time") has the details.

`make test TESTS='ram_*'` runs a subset and `make help` lists the options. The
builds are named by the file lists `rtl/bl_imux.f` (default, eight paths),
`rtl/bl_imux_pnr.f` (two paths, 512-word deskew) and `rtl/bl_imux_formal.f`
(two paths, 16-word frames, 32-word deskew). Synthesis and layout define
`BL_RAM_MACROS`, which maps the large RAMs to the ASAP7 fakeram macros, and
simulation then uses our own macro models in `dv/models/`. The pnr build is
past 40,000 cells, so `make pnr` lays it out unit by unit from one config and
SDC.

## Measured results

The figures of the tests are those that the tests printed in a `.ci/run`
or in the make target named beside them, and the synthesis, layout and
gate-level figures come from runs on the RTL of the release they name.

| Figure | Target | Measured | Target by |
|---|---|---|---|
| Loss at 8 paths, 80 slots, 64 to 9,216 B, 8 us skew, 2 million cycles | none | none (50,049 packets each way) | `make test TESTS=top_long_8p_80s` |
| Cm averaged over 1,000 frames against the ideal | within 1 entity | 0.05 entity (3,555.51 against 3,555.56) | `make test TESTS=top_long_8p_80s` |
| Every JC sent against the model of the control law | equal | equal in every frame of every top-level test and of the `gmp_ctl_law_*` tests | `make test` |
| Latency over 20 relocks, fixed-latency mode | identical to 1 word | 2,055 to 2,056 words | `make test TESTS=top_relock20` |
| Alignment after the last path's lock (line outages) | 4 frames | 76 cycles (a frame is 557); 1,120 cycles with the reference late | `make test TESTS=top_relock20` |
| Recovered rate against the NumPy loop model, every frame, at the top | within the stated bound of 2^-8 entity | equal in every updated frame, both sides, in the long run, the clock offset runs of either sign and the 80-8-80 run | `make test TESTS='top_long_8p_80s top_r2_1_clock_offset top_rate_clock_offset_neg top_resize_80_8_80'` |
| Steady-state demap FIFO wander | ±32 entities | −4 to +4 (long run), −17 to +17 (clock offsets), −5 to +5 (80-8-80) | the same four tests |
| Egress with the receiver 100 ppm slower or faster, 64 B packets back to back | no loss | none in 329,272 and 329,266 packets | `make test TESTS='top_r2_1_clock_offset top_rate_clock_offset_neg'` |
| Egress queue fill in that case | at most 231 beats, the specification's worst case | 171 beats | `make test TESTS=top_r2_1_clock_offset` |
| Resize 80 to 8 to 80 slots at one slot per frame, one path removed and added, under traffic | nothing lost, duplicated or reordered | 5,270 and 6,809 packets, all good | `make test TESTS=top_resize_80_8_80` |
| Resize error paths under traffic: lost messages in each phase, silent far end, NACK, commit while busy, both ends at once, each reset in mid-ramp | the outcome the specification gives, nothing lost | all 15 tests pass | `make test TESTS='top_rsz_*'` |
| Every resize request ends within the stated bound, T + 2L + R + C + 1 frame starts (C the frame starts during the commit check) | proved, and reached in simulation | proved by k-induction; `formal_sva_resize_worst` ends 72 requests exactly on the bound in both simulators | `make formal`, `make test TESTS='formal_sva_resize*'` |
| Resize handshake model, with lost and corrupted messages, resets, the automatic trigger and refused automatic checks | no error, no deadlock, every run within five minutes | all nine runs pass with four transaction numbers; the largest, `auto_refused` (up to three refused automatic checks, every number held when its transaction ends, cut to a depth of 44 rules), found no error in 3,391,597 states in 184 s, and each of seven planted faults is found, among them the old rule that held only given-up numbers (resize protocol note, "Runs") | `make model` |
| Mutant rows | every row killed or proved equivalent, at most two waived | 82 rows: 71 killed, 9 proved equivalent, 2 waived (M32, M35); release 1.2.1 drew M46 to M51 on its changed lines, the time-of-day transfer M52 to M65, release 1.3.1 M66 to M75, release 1.3.2 M76 to M84 (M72 to M74 left the table with their lines) and release 1.3.3 M85 to M88 | `make mutants`, `make mutant-proofs` |
| Small-size proofs | proved, bounded ones with their depth | 29 tasks pass in the `.ci/run` of release 1.3.3: the mapper's count (depth 44), order (22) and order under stall (20), map to demap (32), the deskew placement (44), the deskew placement rule of minimum latency with free sequence jumps on each path (`jumps`, depth 53), the deskew rows at any skew without a bound (k-induction, depth 6) and with free pauses (`gaps`, k-induction, depth 6), the resize one-request rule and its bound without a bound on depth (k-induction, depth 8, at frames of 16 to 18 and of 22 to 31 cycles), its answers (32) and switch (38) with the parity field free, the resize takeover (k-induction, depth 8: after a preemption in REQ no ABORT of the held number is sent before the automatic REQ of that number unless the number is given up), the parity rebuild at four paths (bounded: depth 32 with a row in every cycle, 13 at a free cadence), the automatic shrink's decision at four paths without a bound on depth (PDR) and its one-request rule, the time-of-day arithmetic equal to the specification's formulas with saturation (`meas`, `sample`, k-induction depth 40), the time-of-day stamp pairing (no sample pairs stamps of two time frames, k-induction depth 8), and the covers | `make formal` |
| Line and branch coverage in Verilator | 90 % each | 99.4 % of lines (5,167 of 5,199) and 98.2 % of branches (2,245 of 2,285), no exclusion, and 137 of 137 cover points, in the `.ci/run` of release 1.3.3: every unit test line and the 40 top-level tests of `dv/coverage/verilator.list`, all passing in Verilator | `make coverage` |
| Setup slack, default build, slow corner, 2,222 ps | ≥ 0 | +5 ps by synthesis's layout estimate (555,427 cells, 149,164 of them registers, 122 macros) on the final RTL of release 1.3.3, the latest path from `i_paddr` into the APB read data register; +12 ps on release 1.3.2, +2 ps on release 1.3.1, +1 ps on release 1.3, +21 ps on release 1.2.1, +6 ps on release 1.2. Synthesis trades spare time for area once the clock is met, so the estimate shows little margin | `make synth` |
| Decapsulator chain loop (DR-9), plain synthesis report | ≥ 0 | +271.1 ps on release 1.3.3 (+465.0 ps on release 1.3.2, +545.3 ps on release 1.3.1, +524.5 ps on release 1.3, +513.4 ps on release 1.2.1, +399.2 ps on release 1.2, +529 ps on release 1.0) | `make synth` |
| Routed pnr build, per unit, WC setup and BC hold, every net routed, no DRC, equivalence, under output hold constraints (minimum output delay −40 ps, minimum input delay +40 ps) | ≥ 0, 0, proved | all 13 units pass, each routed netlist proved equal to its final RTL. `bl_deskew`, the only unit that release 1.3.3 changed, was laid out again on its final RTL: +308.6 / +11.6 ps (WC setup / BC hold). The other twelve keep their layouts of release 1.3.2 (`bl_reasm` +1,115.5 / +12.9 ps, `bl_csr_pm` +418.8 / +22.5 ps, `bl_resize` +478.8 / +20.4 ps) or release 1.3.1, whose RTL is unchanged. Tightest WC setup `bl_gmp_demap` +34.9 ps, tightest BC hold `bl_encap_pace` +7.6 ps. The implementation document has the per-unit tables | `make pnr` |
| Synthesized pnr build from unknown values, one top-level test | passes, control outputs known | passes on the final RTL of release 1.3.3, every control output known from the second edge after reset, 205 packets A to B all good (349,884 cells, clock met by 6 ps in the estimate) | `make pnr-gl` |
| Loss of each path in turn with parity (7+1 at 80 slots, 3+1, 1+1, r = 1, 8 us skew, both latency modes): every data member, the parity path, the reference and the pacing path, each from a random word for 3 to 5 frames, then relocked | nothing lost, marked, duplicated or reordered; fixed latency the same to one word | none lost or marked (2,237 and 2,623 packets each way at 8 paths); REBUILT counts only on the dark path, PAR_UNREC 0; latency 3,866 words through every outage | `make test TESTS='top_par_loss_*'` |
| A data member dark in mid-frame for up to a frame and a half, fixed latency, largest skew (P-1) | hitless with parity; without it marked or lost, never wrong and unmarked | hitless (891 packets, latency 3,866 words before and after); without parity 41 packets marked, 4 lost at header checks, none wrong | `make test TESTS='top_par_dark_fixed*'` |
| Short gaps that lose 8 to 40 words, pauses that lose none (P-3) | hitless with parity; without it marked or lost, never wrong and unmarked | hitless with parity (1,046 packets); without it 204 marked, 51 lost at header checks, none wrong; pauses hitless (965 packets) | `make test TESTS='top_par_gap* top_par_pause'` |
| Minimum latency with cadence jitter of up to 8 cycles and parity, 600,000 cycles (P-4) | no rebuilt word, no alarm | none; 13,164 packets each way, all good | `make test TESTS=top_par_jitter_long` |
| A far-end transmit line that stops pulling, with parity | hitless | hitless (693 packets); the member is dropped as stuck and comes back once its enable is cleared and set | `make test TESTS=top_par_tx_stuck` |
| Two data members dark at once, three draws | affected packets marked, PAR_UNREC counts, both rejoin without realignment; packets lost and marked exactly as the specification's delineation finds them in the beats B takes | 38 marked and 24 lost, 27 and 19, 40 and 20 (seeds 94, 5, 18), each equal to the delineation model, PAR_UNREC 2,504, 1,972 and 2,378, no realignment. Headers on erased entities send the delineation to hunt, so more are lost than marked on some draws | `make test TESTS='top_par_two_lost*'` |
| Bit errors with parity in force | PAR_MISMATCH as the model predicts | 44 against 44 (and REBUILT, PAR_UNREC equal to the model's) over 12,750 rows | `make test TESTS=top_par_bit_errors` |
| Parity add, move and removal under traffic, a slot resize during a parity add (refused, then run), removal of a failed data member with parity in force | hitless | all hitless | `make test TESTS='top_prz_*'` |
| Every commit refusal and far-end NACK of a bad parity field | the outcome the specification gives | all as specified, in 1-, 4- and 8-path builds | `make test TESTS='top_prz_* resize_parity*'` |
| A path of A to B whose line delay falls by 2,500 cycles at once and which catches up at r = 0.92, fixed latency, with parity (7+1), without it (8 data members) and on a standby | only that path out of range, no other path's word invalid at R, latency unchanged; nothing lost or marked with parity or on a standby, otherwise marked or lost and never wrong | as expected in all three: the path out of range and alarmed once it had caught up, every other path valid on all of some 30,800 rows meanwhile, latency the same to the word (2,307 or 2,308 words); without parity 143 packets marked and 34 lost, none wrong. The release 1.1 RTL fails all three, with up to 2,502 invalid words on another path: with parity PAR_UNREC 2,114, 17 packets marked, 37 lost and one wrong and unmarked, on a standby 31 marked, 30 lost and one wrong and unmarked. The wrong packets came from demap FIFO overflows that marked nothing (V-2), and with the overflow flagged they leave marked | `make test TESTS='top_pace_jump*'` |
| R held for a whole pause: the latest of eight data members pauses for 1,000 cycles without losing a word, minimum latency, r = 1, 80 slots, watchdog 1,023 cycles (V-2, F-1) | nothing lost or marked | latency 1,626 then 2,892 words, no loss of signal or realignment, DEMAP_OVF 0, 896 packets, none lost or marked. Release 1.2 gave DEMAP_OVF 24, 7 packets marked and 2 lost | `make test TESTS=top_pace_pause_hold` |
| Pauses of a data member of 200, 500 and 1,000 cycles, once and twelve in turn, at 2, 4 and 8 paths in both latency modes, then the relock after an outage of every path (F-1) | DEMAP_OVF and DEMAP_UNF 0, nothing lost or marked by a pause, every packet sent after the relock good | as expected in all six tests; at 8 paths in minimum latency the latency rose from 426 to 2,786 words over the pauses and was 426 again after the relock. Release 1.2 fails four of them (DEMAP_OVF 24 and 80, up to 36 packets marked) | `make test TESTS='top_pause_*'` |
| A link of two paths, fixed latency, r = 0.92: one path's line delay falls by 2,500 cycles at once (F-2) | only that path out of range, latency unchanged to the word | latency 2,308 words before and after; with 1+1 parity nothing lost or marked, without it 17 packets marked and 24 lost, none wrong | `make test TESTS='top_pace_jump_two* deskew_pace_two*'` |
| Transaction numbers under each setting that gives them up quickly, hold-off of one report (F-3) | no number reopened within 2 × `resize_timeout` + 16 frame starts, `TXN_HELD` shown, both ends agree on the membership | as expected in all four tests; release 1.2 reopens a given-up number 15 frames later | `make test TESTS='top_misconfig_*'` |
| Time-of-day transfer, 8 paths, 80 slots, 8 us of skew, both latency modes, A to B at r = 1 and B to A at r = 0.92, equal rates then B's time 100 ppm off | every sample equal to the reference model; offset and delay exact to the stamps' quantization at equal rates, within the specification's bound with a frequency offset | equal to the model in every sample; at equal rates the offset exact and the delay within 1 LSB (2^-16 ns) of the true values; at 100 ppm 760,465 and 732,146 LSB from the offset at t4 against bounds of 906,102 and 877,856 (minimum latency), 779,201 and 728,396 against 924,838 and 873,960 (fixed) | `make test TESTS='top_tod_acc_*'` |
| Time-of-day design review cases T-1 to T-4: 1 ms lines, path k removed, added and failed in one or both directions, offsets past 2^16 s, a cut longer than a sequence wrap and a transmit reset after 128 to 256 frames; lost and corrupted messages, enable, steps, resets, resize and automatic shrink, sequence wrap, 1, 2 and 4 paths, the pnr build | the outcome the specification gives, no sample from two paths or two time frames, each message's step flag and every drop count as the testbench predicts them from its own record | all 19 `top_tod_*` tests pass, T-4, the steps and the resets at both 2 paths and 4 paths with 64-word frames; on the 1 ms line offset and delay exact | `make test TESTS='top_tod_*'` |
| Rebuild at four paths, parity at any index, one erased path per row (P-5) | merged rows unchanged | proved to depth 32 (a row in every cycle) and 13 (free cadence); its concurrent form passes in both simulators | `make formal`, `make test TESTS='formal_sva_rebuild*'` |

| Automatic shrink, seven data members and parity at 80 slots, r = 1, 8 us skew, both latency modes: two data members lost for good, then the parity path | every step hitless, container at 68 then 57 slots, parity removed, each removal within the specification's bound | hitless (2,803 and 2,762 packets A to B, none lost or marked); 68 then 57 slots; removals 30,373, 29,804 and 22,435 cycles after the failure on the line against bounds of 31,750, 31,238 and 23,590 (minimum latency), and 30,165, 30,009 and 22,364 against 32,710, 32,198 and 24,518 (fixed) | `make test TESTS='top_auto_parity_*'` |
| Automatic shrink, eight data members at 80 slots, no parity: one member lost for good | only packets that touched it before E lost or marked, none wrong and unmarked, E within the bound | E 28,083 cycles (54.8 frames) after the failure on the line, bound 29,190 (minimum latency), and 27,859 against 30,150 (fixed); 537 and 482 packets marked, 185 and 173 lost, none wrong and unmarked, none after E | `make test TESTS='top_auto_noparity_*'` |
| Automatic shrink at r = 0.7 (A-5) | half a slot per frame, within the bound | 26,120 cycles against 28,167 | `make test TESTS=top_auto_half_slope` |
| The design review cases A-1 to A-6 of the automatic shrink, preemption, the shadow update, busy commits, lost and corrupted reports, resets and sequence wrap | the outcome the specification gives | the 16 `top_auto_*` and 21 `top_shrink_*` tests pass in the simulator, and the ten that the cover points of A-1 to A-6 name pass in Verilator as well; the whole `make test`, 481 test lines, passed on the final tree | `make test TESTS='top_auto_* top_shrink_*'` |
| A path whose line delay falls by 2,500 cycles at once, fixed latency, r = 0.92 | only that path goes out of range; hitless with parity | hitless with parity and on a standby; without parity 143 packets marked and 34 lost, none wrong and unmarked; the other paths' latency unchanged | `make test TESTS='top_pace_*'` |
| The reference path dark for good in fixed latency (L = 3,980 words), with a gap of 664 words under parity at 3,600 words of skew, and paused for 175, 100 and 8 cycles in minimum latency; each also on the formal build | aligned at the same latency, nothing lost or marked, no realignment | latency 3,990 words before and with the reference dark, 115 packets all good; with parity 699 packets all good; the pauses hitless. Release 1.3 realigns and loses or marks packets in every case | `make test TESTS='top_dsk_ref_*'` |
| Fixed latency after an outage that paths 0 and 7 ride out in lock, reference 2, L = 716 | the programmed latency after the relock, to one word | 726 words before and after (one realignment places R anew); release 1.3 leaves 970 | `make test TESTS=top_dsk_outage_keep_lock` |
| Fixed latency across four outages into two sets of line delays, reference 5, L = 622 | the same latency to one word | 631 words after every alignment; release 1.3 gives 631 and 635 | `make test TESTS=top_dsk_fixed_lat_sets` |
| The earliest member dark for 468 cycles and back at its delay, minimum latency, formal build | valid at R within four frames of its relock | valid 16 cycles after its relock; release 1.3 leaves it out of range for good | `make test TESTS=top_dsk_dark_early_relock_formal` |
| The far end's sequence numbers jump back by 172 frames, and a sequence preset behind the number in force, default and formal builds | a realignment, then traffic | realigned, every member valid 3,032 cycles after the jump against a bound of 9,635; release 1.3 never realigns and the egress stops | `make test TESTS='top_dsk_seq_*'` |
| The far end's sequence numbers jump forward by 2, 9, 1,778 and 3,000 frames with no gap, on two sets of line delays, in minimum and fixed latency and on the formal build, and A's own preset jumps forward during a resize in loopback | exactly one realignment per jump, then every member valid at R and traffic, the latency unchanged in fixed latency | one realignment for every jump, every watched frame valid, fixed latency 410 words before and after; release 1.3.2 realigns twice for jumps of 9 frames and more on the default build and fires `a_place_ahead` | `make test TESTS='top_dsk_seq_jump_* top_loop_seq_jump_*'` |
| First alignment and nine receive resets at r = 23/25, skews of 3 to 203 cycles | every path valid at R from the first aligned frame, nothing marked | no alignment with an invalid member in 10; release 1.3 has 3 or 4 | `make test TESTS=top_dsk_first_frame_valid` |
| A far-end restart whose first 0 to 7 frames carry zero slots, and this end's transmit reset in loopback, default and formal builds | the cut packet marked or not delivered, never wrong and unmarked | none wrong and unmarked in every restart; release 1.3 lets one through in most restarts with two or more zero-slot frames | `make test TESTS='top_restart_*cut*'` |
| 155 zero-slot frames after the demap FIFO ran to its floor, then a ramp at one slot per frame to 40 slots, default and formal builds, and in loopback | DEMAP_OVF 0, the new container delivered | DEMAP_OVF and DEMAP_UNF 0, no packet of the new container lost or marked; release 1.3 counts 2,097 overflows and loses 205 packets | `make test TESTS='top_restart_*bringup*'` |
| Standby paths 1 to 7 rejoin 35 times at r = 1 | rows offered on all paths within one word, no underrun | 0 words apart after every rejoin, no underrun or stuck path; release 1.3 drifts by 31 words and underruns | `make test TESTS=top_tx_rejoin_repeat` |
| A commit written from 5 cycles before to 5 after an automatic shrink completes | the removed path stays out, no request | as expected at every offset; release 1.3 re-adds the path at one offset | `make test TESTS=top_auto_commit_race` |
| Pulses of `i_rst_n` of one to three cycles and soft resets of two while the container runs, and a client that withdraws an offered beat | no assertion fires on legal input, traffic resumes | all nine pass, on the default and the formal build | `make test TESTS='top_rst_pulse_* top_srst_pulse* top_client_withdraw'` |
| Client packets of 1,000 to 9,216 bytes (200 to 2,000 on the formal build) made of exact copies of word 0 of the built paths, with good ID CRC and JC | every packet once, unchanged and unmarked, no error counted | 268 and 932 packets, all good, `PKT_ERR` and `HEC_ERR` 0; release 1.3.1 marks 267 of 268 and 767 of 932 | `make test TESTS='top_payload_word0_images*'` |
| Every line of one direction held for 204 to 655 cycles at once, three times, below a watchdog of 1,023 cycles, formal build | no realignment, nothing lost or marked | `REALIGN` 0, `LOS` 0, 61 packets all good; release 1.3.1 realigns three times | `make test TESTS=top_common_pause_formal` |
| Alignment after ten far-end restarts and after ten receive resets with 12 words of skew, formal build, guard 7, timed from the status value in every cycle | within 4 frames (64 cycles) of the last lock | at most 63 cycles in both, and in 24 seeds of the deskew's unit case of both (`deskew_align_time_32`); release 1.3.1 takes 66 to 67 at the top, and a placement lead of 32 words, as release 1.3 had, up to 68 in 7 of the 24 seeds | `make test TESTS='top_align_time_* deskew_align_time_32*'` |
| Ten receive resets into new line delays of 3 to 203 cycles with the words in flight, so that lines whose delay fell catch up, at r = 23/25, 11/12 and 1, and 40 on the formal build | every member valid at R from the first aligned frame, nothing marked | no alignment with an invalid member and no packet marked in 11, 11, 11 and 41 alignments; release 1.3.1 has 1 to 3 bad alignments at each default-build rate, with 10 to 30 packets marked | `make test TESTS='top_first_frame_cadence*'` |
| Fixed latency, reference 2, L = 716: four rounds of a realignment into longer lines and an outage that paths 0 and 7 ride out in lock, and relocks of the reference on a line 60 and 40 cycles longer and twice 12 cycles shorter | the latency of the first alignment to one word after every alignment and relock | 726 words after every step of all three tests (a late read pointer is placed anew, an early one waits for the reference, unmarked); release 1.3.1 gives 738 and 1,082 words, and 60, 100 and 12 words off | `make test TESTS='top_fixed_relock_*'` |
| A one-cycle `i_rst_n` pulse 0 to 10 cycles after the client's last beat is taken, then two of two cycles, default and formal builds | every counter and sticky bit at its reset value | all at their reset values after every pulse; release 1.3.1 reads `PKT_IN` 1, `FRAMES_RX` 1 and the sticky bits of a falling lock and alignment after a one-cycle pulse | `make test TESTS='top_rst_pulse_counters*'` |
| 32 races of a software request's timeout against an automatic request that takes over its number in the check, `resize_timeout` 48, formal build | REQ of a number in at most 48 frames, then ABORT, RESULT TIMEOUT within a frame | 47 or 48 REQ frames in every race (15 races with the number taken over in the check); release 1.3.1 sends 49 in about a third of them | `make test TESTS=top_auto_held_timeout_formal` |

`doc/coverage.rst`, `doc/formal.rst`, `doc/mutants.rst` and
`doc/implementation.rst` give the details of the last rows.

## Known issues

Each line is a test, target or feature that is not met yet, with its reason.

- Of the 19 time-of-day top-level tests only `top_tod_acc_min` runs in
  Verilator in CI. The cover points of the transfer are all reached by its
  unit tests, and the error, path-change and reset cases run on builds of
  two and four paths, each of which would cost coverage a Verilator build
  of its own (about 1,000 CPU-seconds), so they run in the simulator only.
- The coverage bind of the time-of-day receiver reads its internal
  registers by name, because the reasons and drops are not on its ports, so
  a rename there breaks the coverage build until the bind follows. Two
  causes of the no-sample reason `TOD_FWD_MISMATCH` (a message whose
  sequence bits 6:0 are not zero, and one on another path than its own
  time path) occur only with a far end that breaks the specification, so
  only the unit test with forged messages (`tod_forged`) reaches them.
- The time-of-day testbench predicts the drops after a far sequence jump
  exactly in most cases, but leaves one drop open when the jump falls near
  frame 2 or 117 of a multiframe while the slowest path is in another
  multiframe, and in fixed-latency mode, because the ports do not show
  which frame the read pointer reached before the realignment. The step
  flag of a message is left unchecked when a step falls within three cycles
  of the arrival stamp or inside the message's load window.
- In the time-of-day transmitter the order check adds one to the last
  sequence number and compares the result with the striper's number in the
  same cycle, ahead of the ID CRC. It is 16 bits wide and the unit meets
  the clock after layout with 460 ps to spare, so it was left as it is.
- On the formal build (2 paths, 16-word frames, 32-word deskew), a
  B-to-A line skew of 1,600 cycles, far beyond the 32-word buffer, makes
  assertions of the register block (`a_event_sets_sticky`) and the egress
  queue (`a_count_range`, `a_head_order`, `a_control_known`) fire and the
  egress `tvalid` go unknown in the simulator, which looks like the trip
  once seen during the bring-up of the time-of-day tests on a build of 64-word
  frames and a 512-word deskew. It is reproduced by `top_dsk_seq_preset_back_formal`
  at seed 372 without its `+skew=4`; the cause is not traced, and the tests
  keep the skew inside the buffer.
- After a two-cycle `i_rst_n` pulse on the formal build, one run of
  `top_rst_pulse_formal_3` on an earlier seed saw a header check error in
  B's delineation some 4,400 cycles after the pulse, with no realignment,
  which lost three packets, counted in `HEC_ERR`. The test's timing has
  moved since and it does not occur there now; the cause is not traced.
- A far end that sends slower than it receives sums up the frames of each
  report, so the hold-off then counts reports rather than frames, and the
  reaction time grows with the slower direction's frame period.

- Coverage runs 40 of the 209 top-level tests in Verilator (see the coverage
  document, "Which tests run in Verilator"). The other 169 run in the
  simulator only, so a difference between the simulators in one of them is
  not seen until it is named in `dv/coverage/verilator.list`.
- The handshake model's run with refused automatic checks
  (`auto_refused`) holds every number at the end of its transaction as the
  RTL does, but it does not finish within five minutes. It is cut to three
  refusals and a depth of 44 rules, about nine frames of the requester, so
  it never reaches a number that opens again after its hold (resize
  protocol note, "Runs"). The resize proofs assume that the next number is
  free, so they never see a held one; the unit tests `resize_txn_hold_*`
  and the four `top_misconfig_*` tests check the hold.
- Mutant row M32 of the egress queue is waived: it is believed equivalent
  and a bounded proof found no difference to step 10, but no induction proof
  closed.
- Mutant row M35 of the merge is waived: it changes the reset value of a
  register that is never read before it is written, so no test can see it,
  and no equivalence proof was written for the merge.
- The parity rebuild proof is bounded (depth 32 with a row in every cycle,
  13 at a free cadence), with the identifier and JC CRC checks cut and 4
  free bits per payload word. An unbounded proof was tried with PDR, which
  had no result after 20 minutes.
- The deskew proofs drive no parity field, so the capped hold and the
  overdue alarm of a late member with parity in force are checked in
  simulation only.
- The default build has not been routed; the requirements ask for its
  synthesis and timing only. Synthesis's layout estimate meets the clock by
  5 ps on release 1.3.3 (12 ps on release 1.3.2, 2 ps on release 1.3.1),
  and it moves by 10 to 20 ps between runs on small RTL changes, so only a
  routed run could show how much margin the default build keeps. Its latest
  path on release 1.3.3 runs from `i_paddr` into the APB read data
  register, and registering the address phase at the cost of a wait state
  would take that path off the list. The chain loop's figure in the plain
  report moved from +465.0 ps to +271.1 ps between the runs of releases
  1.3.2 and 1.3.3, with no change to the decapsulator.
- In minimum-latency mode a late member's hold of R overshoots by up to two
  read slots, because the late flag sees a hold five cycles after it. Under
  the paths' cadence jitter the skew accepted is therefore
  DESKEW_WORDS − 2 × guard − 5 words (4,059 at the default size, against
  the 3,600 words of 8 us), and the guard must be at least the jitter plus
  2 (deskew unit document, "Cadence jitter").
- The resize bound is proved at the formal size on frames of 16 to 18 and
  of 22 to 31 cycles, not on the product's frames of some 512 cycles, and
  the bring-up, which is not a reconfiguration, is bounded in simulation
  only.
- The minimum-latency slew down reads an extra row only in a cycle without
  an arrival. At r = 1 there is no such cycle, because the deskew read and
  the merge run at one word per cycle, so the latency left by a removed late
  path is not given back at the full line rate (design review case R2-6).
  The architecture never asks for the latency to come back down, so nothing
  is lost.
- After a receive-only restart with 8 us of skew, alignment completes about
  five frames after the last lock, which the design review shows to be
  inherent (finding DR-10).
- With a single writing witness, a path that runs ahead is told apart by
  its own cadence check, which misses three cases: a line that makes up no
  more than the guard in a frame period is never flagged, a path that locks
  while its line already delivers faster takes the faster period as its
  own, and a cadence jitter above a quarter of the guard can flag a path in
  step while its witness lags after a pause. R then follows the more
  advanced path and the latency moves with it. Until the check sees a jump,
  R runs ahead of the witness by up to two frame periods of the catch-up
  (89 words at r = 0.92). Paths that go dark together leave the one still
  writing pacing alone only while the guard is at least the cadence jitter
  plus 5 words (deskew unit document, "Two paths" and "Leading paths").
- After a word slip without a pause of eight cycles or more, from lost
  words or from a far end that restarts within such a short pause, the
  words between the slip and the path's next word 0 check pass unflagged,
  as the specification states ("A word slip without a pause"). A packet cut
  by a far-end restart is still marked by the pending cut mark, but a
  packet that holds such words can leave wrong and unmarked, with parity in
  force as well, since parity counts a mismatch and cannot locate the word.
- `formal_sva_deskew_jitter_edge_early` passes on its seed, but 8 of 60
  other seeds fail (10, 28, 29, 37, 41, 44, 58, 59), as they do on release
  1.3. On these seeds path 0, the latest, locks after the alignment timeout
  has started the placement from path 1 alone, 24 words ahead. R must then
  hold to take path 0 in, and the hold is refused while the members' skew,
  22 to 24 words under the harness's 2 words of jitter, is above its limit
  of DESKEW_WORDS − 2 × guard − 2 = 22 words, so rows right after alignment
  lose path 0. A path that locks after the placement is only sure to be
  taken in up to 19 words of skew (deskew unit document, "Cadence
  jitter").
- A rejoining transmit path takes the fill of the fullest running path. If
  that path stops running while the joiner is filling, the joiner can start
  fuller than the paths left.
- The resize result can read DONE one cycle before the automatic target
  reaches the registers. A commit in that cycle is refused, so no request
  goes out, but the two are not one visible moment.
- In `top_tod_resets_4p` (4 paths, 64-word frames) B's first time-of-day
  sample comes one multiframe (8,192 cycles) later than on release 1.3.
  The test does not require an earlier one, and we did not trace which
  mend moved it.
- In minimum latency a path that paused in lock, for example because its
  line delay rose, still witnesses the lead check of the other paths, so a
  path whose line did not move can be taken as leading after the others
  paused together, and R is then paced late by their pause. This costs
  latency only, up to the pause, and the paths stay inside the window
  while the skew fits it. In fixed latency such a path is no witness until
  its offset is taken again, which happens only after an unlock, an alarm
  or a placement.
- In fixed latency a read pointer so early against a relocked reference
  that the reference leaves the window at the top is not corrected: the
  reference goes out of range instead. No test has the reference lead,
  lose its zero offset and then relock.
- When an automatic preemption meets the last frame start of a held
  number's timeout, the timeout can end the check up to about 6 cycles
  later, once the decision's target is ready. ABORT still goes out in the
  next frame.
- After a backward jump of the far end's sequence numbers by fewer frames
  than twice the buffer holds (16 at the default size), R is not placed
  back, because it never moves back over rows already delivered, and
  waits at the frame after the old R until the paths reach it. The link
  then carries no traffic for about as many frames as the jump, up to 16.
- The interface document gives the frame of the membership switch when a
  sequence preset lands before S, but not the frame at which a slot ramp
  starts then. The requester starts the ramp at the frame that carries the
  preset, while the JCs of that frame and the next were planned without
  it. The loopback test `top_loop_seq_jump_resize` requires only that the
  ramp starts in the new count and completes, and that nothing is lost
  after the recovery.
- The simulator sometimes restarts a run after an internal fault of its own
  and goes on. Once in about 300 top-level runs on a heavily loaded machine
  (`top_rsz_both_ends`) the restarted run hung until the test runner's time
  limit; the same test passes in every other run.
