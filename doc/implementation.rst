Implementation
==============

We synthesize Bolan-IMUX for ASAP7 at one clock of 2,222 ps (450 MHz), with
the RVT cells of the slow corner and the fakeram7 RAM macros, and lay out the
pnr build through the stock OpenROAD flow scripts. The tools behind each step,
with their versions, are listed in ``tools/README.rst``. Every figure below
comes from the make target named beside it, and the reports are left in
``build/synth/`` and ``build/pnr/``.

The first figures were taken on branch ``impl`` at commit 4e595c3. Each later
section names the commit of the RTL behind its own figures.

Constraints
-----------

``syn/bl_imux.sdc`` is the only constraint file, for the whole design and for
every unit alone. It creates ``i_clk`` at 2,222 ps and gives every other input
and every output a maximum delay of a quarter period (555.5 ps). For hold,
every output has a minimum delay of −40 ps (a hold of 20 ps at the receiving
register plus 20 ps of margin), so it must stay stable until 40 ps after the
clock edge, and every data input has a minimum delay of +40 ps, which is what
the outputs then guarantee. The constraints hold no false or multicycle path. A
unit that is built alone sees the same port budget on its own ports, which is
tighter than inside the top, where most unit ports face a register of the
next unit.

Synthesis
---------

``make synth`` synthesizes the default build (8 paths, 80 slots, 512-word
frames, 4,096-word deskew) with ``BL_RAM_MACROS`` defined, so every array over
4,096 bits is a fakeram7_256x256 or fakeram7_64x256 macro. ``make
synth-units`` and ``make synth-unit-<unit>`` build units alone from the same
settings. Each run writes a netlist, the area, cell counts, the latest paths
and ``summary.txt``. A run that stops, or leaves no netlist, slack or layout
estimate, fails its target.

Synthesis judges timing by an estimate of the layout that includes the
buffers and clock tree that layout will add. The plain timing reports beside
it (``setup_paths.rpt``, ``watch.rpt``) use ideal clocks and unbuffered nets,
so the wide fan-outs of the RAM address and row select nets show large
negative slack there that layout removes. We read the estimate for the
verdict, and the plain report only for paths that a review asked for.

``make synth`` of the default build gave the figures below, before the change
to the chain loop (commit eed65a0) and after it. The run times differ because
the machine was shared by other runs during the second one.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Figure (``make synth``)
     - Before (eed65a0)
     - After (4e595c3)
   * - Cells
     - 496,107
     - 497,753
   * - Registers
     - 139,139
     - 139,427
   * - Macros
     - 122
     - 122
   * - Area of cells and macros (um²)
     - 344,976
     - 345,113
   * - Setup slack by the layout estimate, slow corner (ps)
     - +12
     - +28
   * - Chain loop in the plain report (ps)
     - −136
     - +758
   * - Plain report WNS / TNS (ps)
     - −3,519 / −8,288,168
     - −3,614 / −8,120,284
   * - Run time (s)
     - 491
     - 1,547

On the final RTL (commit 0099cf7, after the reset audit) ``make synth`` gave
509,211 cells (139,693 registers) and 122 macros, with the clock met by 5 ps
in the layout estimate, in 192 s on a quiet machine. The latest path runs
from ``u_csr_pm.active_r`` into ``u_deskew.u_ctl.target_r``, and the chain
loop of the delineation shows +495 ps in the plain report. The resets took
the estimate from +28 ps to +5 ps, so the deskew's target pointer is the
first place for another pipeline stage.

Before the reset audit, the latest path of the estimate ran from
``g_rx_align[6].u_rx_align.o_locked`` to ``u_deskew.u_ctl.target_r[24]``, met
by 28 ps. No path of the default build misses the clock, so no timing
exception was needed.

Deskew target pointer
~~~~~~~~~~~~~~~~~~~~~

On commit 0099cf7 the latest path of the estimate started at the path
enables of the committed configuration (``u_csr_pm.active_r``) or at the
lock flags of the aligners, went through the deskew's judging of the paths
and the choice of the target step, and ended in a 25-bit ripple add into
``u_deskew.u_ctl.target_r``. Step and add were done in one cycle.

We changed ``bl_deskew_ctl`` in three steps, as "Timing" in the deskew
document describes. The first (commit 180a371) keeps the target plus two and
the target less one in registers, so the step only selects a register, and
also cuts the offset adds, the placement scan and the offset measurement.
The estimate then named the placement arithmetic
(``u_deskew.u_ctl.fixed_r`` to ``u_deskew.u_ctl.place_target_r[24]``), so
the second (commit 6eb1776) loads the anchor's margin ahead of the placement
and selects the target after both subtracts. The third (commit 4efcd86)
takes the pacing path's sum for the offset measurement from the read pacing,
so that no stage of the measurement holds two adds. No step moves any event
of the deskew by a cycle. The 23 deskew unit tests and the five
``formal_sva_deskew*`` runs give the same logs before and after, and the
top-level deskew tests still pass. The first column was synthesized again on
the shared machine from the same RTL, which gave the figures of 0099cf7 once
more.

.. list-table::
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Figure (``make synth``)
     - 0099cf7
     - 180a371
     - 6eb1776
     - 4efcd86
   * - Cells
     - 509,211
     - 506,549
     - 505,899
     - 509,131
   * - Registers
     - 139,693
     - 139,800
     - 139,876
     - 139,847
   * - Macros
     - 122
     - 122
     - 122
     - 122
   * - Setup slack by the layout estimate, slow corner (ps)
     - +5
     - +12
     - +13
     - +33
   * - Latest path
     - ``u_csr_pm.active_r[69]`` to ``u_deskew.u_ctl.target_r[24]``
     - ``u_deskew.u_ctl.fixed_r`` to ``u_deskew.u_ctl.place_target_r[24]``
     - ``u_reasm.o_pay_jc_lost`` to ``u_gmp_demap.tab_mn_r[0][0][12]``
     - ``u_stripe.g_path[4].u_fifo.rd_ptr_r[0]`` to the output
       ``o_tx_data[513]``
   * - Run time on the shared machine (s)
     - 283
     - 488
     - 1,335
     - 320

On the final RTL the latest path of the estimate runs from a stripe FIFO to
the output ``o_tx_data``, which carries the port budget of a quarter period.
The latest path between registers is in the register block
(``u_csr_pm.g_path[0].g_cnt[8].u_counter.count_r[16]`` to
``u_csr_pm.prdata_r[31]``, +57 ps), and no deskew path is among the four
latest register paths of the estimate.

A single run says little about one path. Between the last two columns only
the offset measurement of the deskew changed, and the worst slack moved by
20 ps in another unit, because synthesis draws the cells of the whole build
anew on any change of the text. The paths that it leaves near the clock, in
the deskew before and in the demapper at 6eb1776, run through ripple adders
of the smallest cells, which suggests that synthesis gives up for area
whatever slack it finds.

Decapsulator chain loop
~~~~~~~~~~~~~~~~~~~~~~~

Finding DR-9 of the design review asks for the header chain of
``bl_decap_delin`` to be timed, because it is a loop from one beat to the
next. Its registers are ``locked_r``, ``here_r``, ``ahead_r`` and ``word_r``,
and ``make synth`` and ``make pnr-bl_decap`` report the paths from these
registers to themselves in ``watch.rpt`` and ``signoff_watch.rpt``.

Before the fix, the loop selected the first header's entry of the header
table, then the entry of the second header that it pointed at, and only then
chose what to load. The plain report of ``make synth`` showed it at −136 ps
(``u_decap.u_delin.locked_r`` to ``u_decap.u_delin.ahead_r``), so it met the
clock only through the buffering and repair of layout.

Now the tracker stage works out, for every word, where the chain ends if the
first header of the beat is there, and the walk stage forms the next state
for every word from registers before the loop selects one of them by
``word_r``, as described under "Chain table" in the delineation document. No
latency was added, and the default build grew by 1,646 cells.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Chain loop slack, slow corner
     - Before
     - After
   * - Default build, plain report (``make synth``)
     - −136 ps
     - +758 ps
   * - Default build, layout estimate (``make synth``)
     - at least +12 ps
     - at least +28 ps
   * - pnr build, routed, WC (``make pnr-bl_decap``)
     - +942 ps
     - +1,223 ps

The estimate names only the latest paths of the design, which are not in the
loop, so its worst slack bounds the loop's. The worst loop path after the
change runs from ``u_delin.word_r[3]`` to ``u_delin.word_r[1]`` in the routed
unit, and from ``u_decap.u_delin.locked_r`` to ``u_decap.u_delin.word_r[3]``
in the plain report. The routed figure before the change was taken before the
egress queue moved to RAM.

Layout
------

``make pnr`` lays out the pnr build (2 paths, 512-word deskew, from
``rtl/bl_imux_pnr.f``). The build is far past the 40,000 cells that one
layout run should take, so it is laid out unit by unit from one configuration
(``syn/config.mk``) and one constraint file. Each unit is synthesized alone
with the parameters of the pnr build, placed and routed by the stock flow at
both corners (WC for setup, BC for hold), checked by ``syn/pnr_check.tcl``,
and proved equal to its RTL. ``syn/signoff.py`` then passes or fails the unit
and writes its line to ``build/pnr/<unit>/result.txt``. A unit passes with
every net routed, no violation left by the detailed router, no negative setup
or hold slack at either corner, and the equivalence proved. A step that stops
or a figure that is missing fails the unit's target. ``bl_encap_pace``,
``bl_decap`` and ``bl_gmp_demap`` are still above 40,000 cells alone, because
of the 1,024-bit client beat, which no parameter scales down, so they are laid
out whole. Up to three units ran at once, on two cores each.

The layout keeps to the flow's own variables. The die is sized for 40 %
utilization with a 2 um core margin, the macros get a 2 um halo, and hold is
repaired to a margin of 10 ps because the fakeram views are one file for both
corners.

Each unit by ``make pnr-<unit>``. Cells are those of synthesis, and
instances those of the routed block, with the buffers, taps and fillers of
layout.

.. list-table::
   :header-rows: 1
   :widths: 20 11 12 9 16 12 10 10

   * - Unit
     - Cells
     - Instances
     - Macros
     - Die (um)
     - Routed nets
     - Unrouted
     - DRC
   * - ``bl_csr_pm``
     - 7,622
     - 18,526
     - 0
     - 51.4 × 51.4
     - 8,595
     - 0
     - 0
   * - ``bl_resize``
     - 2,378
     - 6,569
     - 0
     - 32.4 × 32.4
     - 3,156
     - 0
     - 0
   * - ``bl_encap_pace``
     - 81,290
     - 327,289
     - 8
     - 294.5 × 294.5
     - 111,393
     - 0
     - 0
   * - ``bl_gmp_ctl``
     - 2,489
     - 6,688
     - 0
     - 33.0 × 33.0
     - 3,232
     - 0
     - 0
   * - ``bl_gmp_map``
     - 33,841
     - 216,098
     - 16
     - 276.8 × 276.8
     - 57,282
     - 0
     - 0
   * - ``bl_stripe``
     - 23,843
     - 68,467
     - 0
     - 101.4 × 101.4
     - 30,217
     - 0
     - 0
   * - ``bl_rx_align``
     - 1,640
     - 4,809
     - 0
     - 28.0 × 28.0
     - 2,334
     - 0
     - 0
   * - ``bl_deskew``
     - 12,524
     - 61,854
     - 2
     - 141.0 × 141.0
     - 17,637
     - 0
     - 0
   * - ``bl_reasm``
     - 4,603
     - 14,091
     - 0
     - 47.1 × 47.1
     - 6,382
     - 0
     - 0
   * - ``bl_gmp_demap``
     - 40,444
     - 232,227
     - 16
     - 282.7 × 282.7
     - 60,199
     - 0
     - 0
   * - ``bl_rate_rec``
     - 1,313
     - 3,476
     - 0
     - 25.2 × 25.2
     - 1,619
     - 0
     - 0
   * - ``bl_decap``
     - 110,590
     - 434,005
     - 18
     - 330.5 × 330.5
     - 155,002
     - 0
     - 0

.. list-table::
   :header-rows: 1
   :widths: 22 13 12 13 13 13 14

   * - Unit
     - WC setup (ps)
     - WC TNS (ps)
     - BC setup (ps)
     - WC hold (ps)
     - BC hold (ps)
     - Equivalence
   * - ``bl_csr_pm``
     - 442.7
     - 0
     - 1,234.9
     - 30.3
     - 27
     - proved
   * - ``bl_resize``
     - 519.1
     - 0
     - 1,124.4
     - 31.4
     - 19.7
     - proved
   * - ``bl_encap_pace``
     - 487.1
     - 0
     - 843.7
     - 56.8
     - 9.1
     - proved
   * - ``bl_gmp_ctl``
     - 471.6
     - 0
     - 1,065.8
     - 34.1
     - 32.9
     - proved
   * - ``bl_gmp_map``
     - 363.2
     - 0
     - 828
     - 60.4
     - 9.7
     - proved
   * - ``bl_stripe``
     - 727.4
     - 0
     - 931.5
     - 49
     - 25.3
     - proved
   * - ``bl_rx_align``
     - 1,217.7
     - 0
     - 1,460.5
     - 27.4
     - 29.7
     - proved
   * - ``bl_deskew``
     - 120.4
     - 0
     - 915.2
     - 37.9
     - 13.5
     - proved
   * - ``bl_reasm``
     - 1,241.3
     - 0
     - 1,527.6
     - 27.2
     - 14.2
     - proved
   * - ``bl_gmp_demap``
     - 228.4
     - 0
     - 1,030.2
     - 52
     - 14.8
     - proved
   * - ``bl_rate_rec``
     - 441
     - 0
     - 1,343.4
     - 26.7
     - 31.8
     - proved
   * - ``bl_decap``
     - 777.6
     - 0
     - 1,284.9
     - 45.5
     - 12.5
     - proved

Every unit passed on the branch, with TNS of 0 at both corners. The
tightest figures are the WC setup slack of ``bl_deskew`` (120 ps) and the BC
hold slack of ``bl_encap_pace`` (9 ps, against the 10 ps that hold repair
aims at). Timing, routing and DRC come from ``signoff.txt`` and the proof from
``equivalence.txt`` of each unit.

The figures above were taken while other units were still changing. The
final RTL (commit 0099cf7, which the later commits leave unchanged under
``rtl/`` and ``syn/``) was laid out again unit by unit with ``make
pnr-<unit>``:

.. list-table::
   :header-rows: 1
   :widths: 18 11 7 9 10 10 9 9 9 8

   * - Unit
     - Instances
     - Macros
     - Die (um)
     - Routed nets
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Proof
   * - ``bl_csr_pm``
     - 18,642
     - 0
     - 51.8
     - 8,842
     - 461.4
     - 39.8
     - 1259.2
     - 26.4
     - proved
   * - ``bl_resize``
     - 6,443
     - 0
     - 32.0
     - 3,143
     - 562.1
     - 29.9
     - 1133.5
     - 28.6
     - proved
   * - ``bl_encap_pace``
     - 320,303
     - 8
     - 294.2
     - 107,328
     - 475.9
     - 48.2
     - 956.8
     - 10.5
     - proved
   * - ``bl_gmp_ctl``
     - 6,994
     - 0
     - 33.7
     - 3,439
     - 410.9
     - 29.7
     - 1063.2
     - 28.7
     - proved
   * - ``bl_gmp_map``
     - 211,913
     - 16
     - 276.3
     - 56,564
     - 466.3
     - 53.9
     - 830.5
     - 10.1
     - proved
   * - ``bl_stripe``
     - 67,200
     - 0
     - 101.4
     - 29,136
     - 723.5
     - 42.9
     - 930.1
     - 20.8
     - proved
   * - ``bl_rx_align``
     - 4,549
     - 0
     - 27.8
     - 2,184
     - 1155.7
     - 30.6
     - 1429.7
     - 31.5
     - proved
   * - ``bl_deskew``
     - 60,963
     - 2
     - 140.9
     - 18,184
     - 429.6
     - 54.9
     - 1081.4
     - 15.0
     - proved
   * - ``bl_reasm``
     - 14,520
     - 0
     - 47.9
     - 6,602
     - 1125.7
     - 24.3
     - 1470.1
     - 16.1
     - proved
   * - ``bl_gmp_demap``
     - 235,591
     - 16
     - 281.9
     - 54,611
     - 104.3
     - 43.1
     - 976.5
     - 10.0
     - proved
   * - ``bl_rate_rec``
     - 3,476
     - 0
     - 25.2
     - 1,619
     - 441.0
     - 26.7
     - 1343.4
     - 31.8
     - proved
   * - ``bl_decap``
     - 428,187
     - 18
     - 329.0
     - 155,817
     - 846.7
     - 49.7
     - 1308.6
     - 7.1
     - proved

Every unit passes: every net is routed, the detailed router leaves no
violation, TNS is 0 at both corners and each routed netlist is proved equal
to its RTL. The tightest figures are the WC setup slack of ``bl_gmp_demap``
(104 ps) and the BC hold slack of ``bl_decap`` (7.1 ps).

After the deskew target pointer change (commit 4efcd86), ``make
pnr-bl_deskew`` passes again with every net routed, no DRC violation and the
routed netlist proved equal to its RTL:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - ``bl_deskew``, pnr build
     - 0099cf7
     - 4efcd86
   * - Instances
     - 60,963
     - 61,710
   * - Die (um)
     - 140.9
     - 141.4
   * - Routed nets
     - 18,184
     - 18,057
   * - WC setup / hold (ps)
     - 429.6 / 54.9
     - 579.5 / 43.1
   * - BC setup / hold (ps)
     - 1081.4 / 15.0
     - 1163.7 / 16.5

The latest routed path of the unit now runs from the input ``i_wr_word[11]``,
which carries the port budget of a quarter period, into
``g_path[1].u_path.o_word_pos[23]``, outside the control. The tightest
figures of the pnr build are unchanged.

Release 1.1
~~~~~~~~~~~

The parity member changed seven units. Each was laid out again with ``make
pnr-<unit>`` on its final RTL of release 1.1, and the other five units keep
the figures above because their own RTL did not change (the package only
renamed the reserved byte of the JC, which they carry without reading).

.. list-table::
   :header-rows: 1
   :widths: 18 11 7 9 10 10 9 9 9 8

   * - Unit
     - Instances
     - Macros
     - Die (um)
     - Routed nets
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Proof
   * - ``bl_csr_pm``
     - 20,221
     - 0
     - 53.9
     - 9,597
     - 814.0
     - 37.5
     - 1267.4
     - 28.0
     - proved
   * - ``bl_resize``
     - 6,773
     - 0
     - 32.7
     - 3,305
     - 580.3
     - 31.0
     - 1162.4
     - 28.0
     - proved
   * - ``bl_gmp_ctl``
     - 7,130
     - 0
     - 34.0
     - 3,525
     - 411.7
     - 31.2
     - 1062.6
     - 30.7
     - proved
   * - ``bl_stripe``
     - 67,380
     - 0
     - 102.0
     - 28,829
     - 753.1
     - 42.6
     - 935.7
     - 23.3
     - proved
   * - ``bl_rx_align``
     - 4,578
     - 0
     - 27.9
     - 2,195
     - 1122.8
     - 29.8
     - 1417.0
     - 29.4
     - proved
   * - ``bl_deskew``
     - 64,053
     - 2
     - 142.6
     - 19,424
     - 347.0
     - 55.3
     - 1040.4
     - 17.9
     - proved
   * - ``bl_reasm``
     - 18,670
     - 0
     - 54.3
     - 8,283
     - 1140.2
     - 31.6
     - 1511.4
     - 13.3
     - proved

Every unit passes with every net routed, no violation left by the detailed
router, TNS of 0 at both corners and the routed netlist proved equal to its
RTL. The tightest figures of these seven are the WC setup slack of
``bl_deskew`` (347.0 ps) and the BC hold slack of ``bl_reasm``
(13.3 ps). ``make synth`` of the default build meets the clock with
1 ps to spare by the layout estimate (516,479 cells, 122 macros), with the
latest path inside the mapper, whose RTL did not change.

Release 1.2
~~~~~~~~~~~

The automatic shrink and the pacing fix changed ``bl_stripe``,
``bl_deskew``, ``bl_reasm``, ``bl_resize``, ``bl_rx_align`` and
``bl_csr_pm``, and the mark after a demap FIFO drop changed
``bl_gmp_demap``. Each was laid out again with ``make pnr-<unit>`` on its
final RTL, every net routed, no violation left by the detailed router, TNS of
0 at both corners and the routed netlist proved equal to its RTL. The number
takeover of the resize handshake changed ``bl_resize`` once more, so it was
laid out a second time, and a third time after the takeover kept the
preempted request's timeout. ``bl_gmp_ctl`` keeps its release 1.1 figures and
the other four units those of release 1.0, since their RTL did not change.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - WC setup (ps)
     - BC hold (ps)
   * - ``bl_stripe``
     - 498.1
     - 22.8
   * - ``bl_deskew``
     - 334.8
     - 15.2
   * - ``bl_reasm``
     - 1143.7
     - 14.0
   * - ``bl_rx_align``
     - 1114.9
     - 31.0
   * - ``bl_csr_pm``
     - 844.6
     - 26.0
   * - ``bl_resize``
     - 543.3
     - 26.9
   * - ``bl_gmp_demap``
     - 247.4
     - 10.2

``bl_resize`` has 8,838 instances on a die of 36.8 um with 4,267 routed
nets, WC hold 26.7 ps and BC setup 946.8 ps. ``bl_gmp_demap`` has 225,737
instances and 16 macros on a die of 282.4 um with 54,507 routed nets, WC hold
51.1 ps and BC setup 1011.9 ps. The tightest figures of the whole pnr build are
now the WC setup slack of ``bl_gmp_demap`` (247.4 ps, up from 104.3 ps in
release 1.0) and the BC hold slack of ``bl_decap`` (7.1 ps, release 1.0).

``make synth`` of the default build on the final RTL meets the clock with
6 ps to spare by the layout estimate (524,560 cells, 143,450 of them
registers, 122 macros). The latest path runs from the JC-lost flag of the
merge's rebuild stage into the demapper's table of multiples, across two
units. The decapsulator's chain loop has 399.2 ps of slack in the plain
report. The run before the last change to ``bl_resize`` gave the same 6 ps
with its latest path inside the mapper, so the estimate moves its latest
path between runs without a change of the RTL on it.

Release 1.2.1
~~~~~~~~~~~~~

The fixes of release 1.2.1 changed ``bl_deskew``, ``bl_rate_rec``,
``bl_resize`` and ``bl_csr_pm``, and each was laid out again on its final
RTL with the same checks as above: ``bl_deskew`` +272.0 / +11.0 ps,
``bl_rate_rec`` +397.5 / +31.1 ps, ``bl_resize`` +542.2 / +27.2 ps and
``bl_csr_pm`` +959.1 / +22.5 ps (WC setup / BC hold), each proved equal to
its RTL. ``make synth`` met the clock by 21 ps in the layout estimate
(531,907 cells), with the latest path from the deskew's read pointer into
its delay register, and the chain loop showed +513.4 ps in the plain report.

Release 1.3
~~~~~~~~~~~

The time-of-day transfer added ``bl_tod`` and changed ``bl_stripe``,
``bl_rx_align``, ``bl_reasm`` and ``bl_csr_pm`` (whose configuration
registers moved into ``bl_csr_pm_cfg`` in the same release). Each was laid
out with ``make pnr-<unit>`` on the final RTL, with every net routed, no
violation left by the detailed router, TNS of 0 at both corners and the
routed netlist proved equal to its RTL. ``bl_reasm`` was laid out before a
formatting pass that changed only whitespace in its file.

.. list-table::
   :header-rows: 1
   :widths: 18 12 10 12 12 12 12 12

   * - Unit
     - Instances
     - Die (um)
     - Routed nets
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
   * - ``bl_tod``
     - 21,204
     - 56.4
     - 9,898
     - 462.3
     - 36.0
     - 874.7
     - 13.2
   * - ``bl_stripe``
     - 70,682
     - 102.8
     - 31,320
     - 501.7
     - 56.6
     - 844.6
     - 26.4
   * - ``bl_rx_align``
     - 4,495
     - 27.9
     - 2,171
     - 1,135.8
     - 28.6
     - 1,430.5
     - 30.2
   * - ``bl_reasm``
     - 19,320
     - 54.8
     - 8,463
     - 1,201.1
     - 36.0
     - 1,492.5
     - 11.6
   * - ``bl_csr_pm``
     - 31,818
     - 65.4
     - 15,872
     - 444.5
     - 30.2
     - 1,207.4
     - 26.1

With the time-of-day registers ``bl_csr_pm`` has a third more instances
than in release 1.2.1 (23,753) and about half of its WC setup slack then
(959.1 ps). We did not read which path took the margin. The tightest
figures of the pnr build stay those of ``bl_gmp_demap`` (WC setup) and
``bl_decap`` (BC hold).

``make synth`` of the default build on the final RTL meets the clock with
1 ps to spare by the layout estimate (550,729 cells, 148,367 of them
registers, 122 macros), up from 531,907 cells in release 1.2.1. The latest
path runs from ``i_paddr`` into the APB read data register of the register
block, whose read multiplexer the time-of-day registers widened. The run one
commit earlier, which differs only in the reset of two flags of the
time-of-day receiver, met by 13 ps with its latest path inside the mapper,
so the estimate again moves by some 10 ps between runs. If the read path
needs margin later, the address phase of the APB port can be registered at
the cost of one wait state. The chain loop shows +524.5 ps in the plain
report (+653.2 ps in the run before). ``make pnr-top-netlist`` gives 347,831
cells for the pnr build, met by 12 ps in the estimate, and ``make pnr-gl``
passes on it with every control output known, ``o_tod_valid`` included.

Release 1.3.1
~~~~~~~~~~~~~

Release 1.3.1 changed the logic of ``bl_stripe``, ``bl_rate_rec``,
``bl_deskew``, ``bl_reasm`` and ``bl_resize``, the assertion blocks of every
unit, and the constraints, whose outputs now carry a negative minimum delay.
Every unit was therefore laid out again with ``make pnr-<unit>`` under the new
constraints. The five changed units and ``bl_csr_pm`` were laid out on their
final RTL. The other seven were laid out first, on RTL that differs from
the final one only in the assertion blocks, which synthesis does not read,
and their routed netlists were proved equal to the final RTL again. Every
unit has every net routed, no violation left by the detailed router, TNS of
0 at both corners and its routed netlist proved equal to its RTL.

.. list-table::
   :header-rows: 1
   :widths: 18 12 10 12 12 12 12 12

   * - Unit
     - Instances
     - Die (um)
     - Routed nets
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
   * - ``bl_csr_pm``
     - 31,828
     - 65.4
     - 16,017
     - 431.7
     - 38.2
     - 1197.1
     - 26.2
   * - ``bl_encap_pace``
     - 318,162
     - 294.2
     - 106,920
     - 215.4
     - 49.9
     - 951.3
     - 7.6
   * - ``bl_gmp_ctl``
     - 7,216
     - 34.0
     - 3,545
     - 381.8
     - 29.8
     - 1047.6
     - 24.8
   * - ``bl_gmp_map``
     - 210,957
     - 276.3
     - 55,806
     - 436.5
     - 57.1
     - 834.0
     - 9.2
   * - ``bl_stripe``
     - 69,948
     - 102.4
     - 30,982
     - 472.9
     - 44.1
     - 805.5
     - 20.2
   * - ``bl_resize``
     - 12,998
     - 44.5
     - 6,339
     - 512.4
     - 35.4
     - 931.4
     - 25.9
   * - ``bl_rx_align``
     - 4,496
     - 27.9
     - 2,172
     - 1135.9
     - 25.2
     - 1430.5
     - 23.4
   * - ``bl_deskew``
     - 73,073
     - 146.8
     - 23,994
     - 306.4
     - 57.8
     - 1013.5
     - 11.4
   * - ``bl_reasm``
     - 19,297
     - 54.8
     - 8,624
     - 1159.7
     - 35.5
     - 1455.5
     - 13.3
   * - ``bl_gmp_demap``
     - 238,117
     - 282.4
     - 57,517
     - 34.9
     - 50.3
     - 940.4
     - 10.5
   * - ``bl_rate_rec``
     - 3,744
     - 26.1
     - 1,792
     - 391.4
     - 28.7
     - 1318.9
     - 26.6
   * - ``bl_decap``
     - 423,733
     - 329.0
     - 154,597
     - 745.5
     - 48.0
     - 1264.4
     - 8.0
   * - ``bl_tod``
     - 21,357
     - 56.4
     - 10,086
     - 464.1
     - 37.0
     - 853.0
     - 13.2

The tightest figures are the WC setup of ``bl_gmp_demap`` (+34.9 ps, against
+247.4 ps in release 1.2) and the BC hold of ``bl_encap_pace`` (+7.6 ps).
The demapper's latest path runs from the input ``i_pay_jc_lost``, which
carries the port budget of a quarter period, into ``st_cm_r``. Its RTL has
not changed since release 1.2, so the difference comes from the new
constraints and the new layout run. Inside the top that input comes from a
register of the merge.

``make synth`` of the default build on the final RTL meets the clock with
2 ps to spare by the layout estimate (555,551 cells, 149,118 of them
registers, 122 macros). The latest path runs inside the resize requester,
from the transaction number ``txn_r`` into the number hold (``u_hold.held_r``).
The chain
loop shows +545.3 ps in the plain report. ``make pnr-top-netlist`` gives
348,467 cells for the pnr build, met by 3 ps in the estimate, and
``make pnr-gl`` passes on it with every control output known.

Release 1.3.2
~~~~~~~~~~~~~

Release 1.3.2 changed the logic of ``bl_deskew``, ``bl_reasm``,
``bl_csr_pm`` and ``bl_resize``, and nothing else under ``rtl/``. These four
were laid out again with ``make pnr-<unit>`` on the final RTL (commit
dfc6296 for the deskew and 9344193 for the other three, whose RTL is the
same in the final tree). Each has every net routed, no
violation left by the detailed router, TNS of 0 at both corners and its
routed netlist proved equal to its RTL. The other nine units keep their
layouts of release 1.3.1, whose RTL is unchanged.

.. list-table::
   :header-rows: 1
   :widths: 18 12 10 12 12 12 12 12

   * - Unit
     - Instances
     - Die (um)
     - Routed nets
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
   * - ``bl_csr_pm``
     - 32,209
     - 65.4
     - 16,437
     - 418.8
     - 43.7
     - 1240.4
     - 22.5
   * - ``bl_resize``
     - 12,894
     - 44.5
     - 6,315
     - 478.8
     - 33.4
     - 940.3
     - 20.4
   * - ``bl_deskew``
     - 74,256
     - 146.8
     - 24,546
     - 109.2
     - 51.8
     - 919.9
     - 8.2
   * - ``bl_reasm``
     - 19,430
     - 54.8
     - 8,608
     - 1115.5
     - 34.3
     - 1446.9
     - 12.9

The deskew has 197 ps less WC setup slack than in release 1.3.1
(306.4 ps). Its control gained the check of the reference and the paused
witnesses, and a layout one commit earlier, which differs only in the
placement lead (a constant at this size), met by 234.6 ps, so most of the
difference is the spread between layout runs. In both runs the latest path
starts at the write-stream input ``i_wr_word`` or ``i_wr_seq``, which
carries the port budget of the unit run, and ends in a path's cadence
registers in ``bl_deskew_path``, which this release did not change. The tightest figures of the pnr build stay those of
``bl_gmp_demap`` (WC setup, +34.9 ps) and ``bl_encap_pace`` (BC hold,
+7.6 ps).

``make synth`` of the default build on the final RTL meets the clock with
12 ps to spare by the layout estimate (553,762 cells, 149,123 of them
registers, 122 macros). The latest path runs from ``i_paddr`` into the APB
read data register of the register block, as in release 1.3. The chain
loop shows +465.0 ps in the plain report. The placement lead of the last
commit is 32 words at eight paths as before, so this build did not change
with it, and a second run on the final RTL gave the same figures. ``make
pnr-top-netlist`` gives 350,395 cells for the pnr build, met by 23 ps in
the estimate, and ``make pnr-gl`` passes on it with every control output
known.

Release 1.3.3
~~~~~~~~~~~~~

Release 1.3.3 changed the logic of ``bl_deskew`` only, in
``bl_deskew_path``, ``bl_deskew_ctl`` and ``bl_deskew_place``. It was laid
out again with ``make pnr-bl_deskew`` on the final RTL (commit c2e04f5,
whose RTL the final tree keeps). Every net is routed, the detailed router
left no violation, TNS is 0 at both corners, and the routed netlist is
proved equal to the RTL. The other twelve units keep their layouts of
release 1.3.2 or 1.3.1, whose RTL is unchanged. Every layout is a full run of the
flow, so the tree holds no ECO or metal-change scripts.

.. list-table::
   :header-rows: 1
   :widths: 18 12 10 12 12 12 12 12

   * - Unit
     - Instances
     - Die (um)
     - Routed nets
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
   * - ``bl_deskew``
     - 73,747
     - 146.9
     - 24,153
     - 308.6
     - 55.0
     - 1023.2
     - 11.6

The latest WC path starts at the write-stream input ``i_wr_seq``, which
carries the port budget of the unit run, as in release 1.3.2, and ends in
the kept-range flag ``prev_valid_r`` of a path. The tightest figures of the
pnr build stay those of ``bl_gmp_demap`` (WC setup, +34.9 ps) and
``bl_encap_pace`` (BC hold, +7.6 ps).

``make synth`` of the default build on the final RTL meets the clock with
5 ps to spare by the layout estimate (555,427 cells, 149,164 of them
registers, 122 macros). The latest path runs from ``i_paddr`` into the APB
read data register of the register block, as in release 1.3.2. The chain
loop shows +271.1 ps in the plain report, against +465.0 ps in release
1.3.2. The decapsulator did not change, so the difference comes from how
synthesis maps the whole design in this run. ``make pnr-top-netlist``
gives 349,884 cells for the pnr build, met by 6 ps in the estimate, and
``make pnr-gl`` passes on it with every control output known and 205
packets each way, all good.

Equivalence
-----------

After layout, each routed netlist is proved equal to the RTL of its unit at
the same parameters. The RTL is written as a word-level reference with the RAM
macros as black boxes compared at their pins, and the proof lets the netlist
start in any state that the RTL could start in. The stages that synthesis
wrote guide the proof. The result is the last column of the layout table.

Gate-level simulation
---------------------

``make pnr-top-netlist`` synthesizes the whole pnr build as one netlist, with
simulation models of the cells, into ``build/pnr/top/``, and ``make pnr-gl``
runs one top-level test on it through ``syn/gl/gl.f``. The file
``syn/gl/bl_imux_top.sv`` takes the place of the RTL top: it has the same
ports and parameters, stops if the testbench asks for another size than the
netlist was built at, and asserts from the second edge after reset that
``o_ing_tready``, ``o_egr_tvalid``, ``o_tx_valid``, ``o_pready``,
``o_pslverr``, ``o_irq`` and ``o_tod_valid`` are known. The test runs four-state without a
random start state, so every register and RAM word starts at X and only the
reset can bring it up.

The test is ``top_paths_2`` at 2 paths and a 512-word deskew with a path skew
of 100 cycles (``+skew=100``), because the default skew of 1,600 cycles does
not fit a 512-word buffer, in RTL or in gates.

The first run of this test failed. Every control output was known from reset
until cycle 1,888, and then the egress valid of side B went unknown. The cause
was a set of ``bl_deskew`` registers without a reset (window edges, pacing
positions, stored offsets and the placement pipeline), whose unknown values
reached the late and early alarms of each path and from there
``meas_valid_r``. In RTL the top-level tests start from random values, which
hides such a register.

Since then every control register under ``rtl/`` has a synchronous reset:
flags, valid bits, states, counters, pointers, row addresses and the
positions, Cm values and masks that decide what a unit does next. Only payload
words, their error bits in the demapper FIFO, and the contents of FIFOs and
RAMs are left without one, and each of them is read only under a valid bit or
count that is reset. Where a payload word shared a clocked block with control
registers, it was moved to a block of its own.

The testbench leaves its Cm checkers out when ``BL_GATE_LEVEL`` is defined,
as ``syn/gl/gl.f`` does, because the flat netlist keeps none of the unit
ports that they watch. The run on the final RTL (commit 0099cf7) gave:

===============================================  ==============================
Item                                             Result
===============================================  ==============================
``make pnr-top-netlist``                         322,505 cells (88,643
                                                 registers), 60 macros, clock
                                                 met by 17 ps in the layout
                                                 estimate
Control outputs of both sides, ``top_paths_2``   known from the second edge
                                                 after reset to the end
``make pnr-gl``                                  ``TEST PASSED``
===============================================  ==============================

After the deskew target pointer change (commit 4efcd86), ``make
pnr-top-netlist`` gave 321,333 cells (88,797 registers) and 60 macros, with
the clock met by 37 ps in the layout estimate, and ``make pnr-gl`` passed
again with every control output known from the second edge after reset.

On the final RTL of release 1.2, ``make pnr-top-netlist`` gave 332,207 cells
(90,243 registers), with the clock met by 4 ps in the layout estimate, and
``make pnr-gl`` passed with every control output known from the second edge
after reset (204 packets each way, all good).

We also ran the synthesis tool's reset check on the netlist. It holds reset
low for 20 cycles with every other input unknown and counts the register bits
that stay unknown and feed an output. It found 78,258 bits in 74 registers.
The ten it names are FIFO and queue storage, the error bits of the demapper
FIFO and the read bank selects of the RAM wrapper, which has no reset port.
Each of them is read only under a valid bit or count that is reset.

The testbench of the latency tests reads three deskew signals inside the RTL
top, and the rate tests read ports and registers of ``bl_rate_rec``. The
netlist keeps none of them, so ``syn/gl/bl_imux_top.sv`` declares them
undriven and those tests cannot run on gates. ``top_paths_2`` reads none of
them.
