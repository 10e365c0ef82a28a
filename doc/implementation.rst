Implementation
==============

We synthesize Bolan-IMUX for ASAP7 at one clock of 2,222 ps (450 MHz), with
the RVT cells of the slow corner and the fakeram7 RAM macros, and lay out the
pnr build through the stock OpenROAD flow scripts. The tools behind each step,
with their versions, are listed in ``tools/README.rst``. Every figure below
comes from the make target named beside it, and the reports are left in
``build/synth/`` and ``build/pnr/``.

Constraints
-----------

``syn/bl_imux.sdc`` is the only constraint file, for the whole design and for
every unit alone. It creates ``i_clk`` at 2,222 ps and gives every other input
and every output a maximum delay of a quarter period (555.5 ps) and a minimum
delay of 50 ps. The constraints hold no false or multicycle path. A unit that
is built alone sees the same port budget on its own ports, which is tighter
than inside the top, where most unit ports face a register of the next unit.

Synthesis
---------

``make synth`` synthesizes the default build (8 paths, 80 slots, 512-word
frames, 4,096-word deskew) with ``BL_RAM_MACROS`` defined, so every array over
4,096 bits is a fakeram7_256x256 or fakeram7_64x256 macro. ``make
synth-units`` builds each unit alone from the same settings, which is quicker
to read when one unit changes. Both write a netlist, the area, cell counts,
the latest paths and ``summary.txt`` per run.

Synthesis judges timing by an estimate of the layout that includes the
buffers and clock tree that layout will add. The slack in the tables is that
estimate. The plain timing reports beside it (``setup_paths.rpt``) use ideal
clocks and unbuffered nets, so the wide fan-outs of the RAM address and row
select nets show large negative slack there that layout removes.

The default build, unit by unit (``make synth-units``):

.. list-table::
   :header-rows: 1
   :widths: 22 14 14 16 10 14

   * - Unit
     - Cells
     - Registers
     - Area (um²)
     - Macros
     - Slack (ps)
   * - ``bl_csr_pm``
     - 17,650
     - 3,441
     - 2,052
     - 0
     - 7
   * - ``bl_decap``
     - 70,445
     - 15,329
     - 9,398
     - 0
     - 36
   * - ``bl_deskew``
     - 46,606
     - 12,658
     - 182,766
     - 64
     - 4
   * - ``bl_encap_pace``
     - 81,290
     - 22,878
     - 33,427
     - 8
     - 2
   * - ``bl_gmp_ctl``
     - 2,573
     - 518
     - 349
     - 0
     - 11
   * - ``bl_gmp_demap``
     - 59,269
     - 20,326
     - 33,434
     - 16
     - 19
   * - ``bl_gmp_map``
     - 43,649
     - 11,317
     - 30,349
     - 16
     - 15
   * - ``bl_rate_rec``
     - 1,313
     - 292
     - 180
     - 0
     - 32
   * - ``bl_reasm``
     - 18,754
     - 5,665
     - 2,941
     - 0
     - 74
   * - ``bl_rx_align``
     - 1,640
     - 485
     - 230
     - 0
     - 178
   * - ``bl_stripe``
     - 104,884
     - 33,153
     - 15,638
     - 0
     - 10

Each unit is counted once, although the top holds eight ``bl_rx_align``.
With all eight, the eleven units come to about 459,500 cells, 104 macros and
312,400 um² of cells and macros. The deskew area is nearly
all its 64 fakeram7_256x256 macros. A unit run takes from 2 s
(``bl_rate_rec``) to 70 s (``bl_decap``). ``bl_resize`` had not landed when
these figures were taken, so it is missing from the table. Its working copy
synthesized to 2,474 cells, met by 29 ps.

``make synth`` on the whole top of the committed design, after the egress
queue of ``bl_decap`` moved to RAM, took 214 s and gave 496,107 cells
(139,139 registers), 122 macros and 344,976 um², with the clock met by 12 ps
in the estimate. Its watch report of the chain loop below
(``u_delin.locked_r`` to ``u_delin.ahead_r``) shows −136 ps in the plain
report before layout repair; the per-path figure of the estimate was not read
out for this run. An earlier run on a working copy gave 453,792 cells and
22 ps of estimated slack on that loop.

Decapsulator chain loop
~~~~~~~~~~~~~~~~~~~~~~~

Finding DR-9 of the design review asks for the length chain of
``bl_decap_delin`` to be timed, because it is a loop from one beat to the
next. Its registers are ``locked_r``, ``here_r``, ``ahead_r`` and ``word_r``.
In lock, ``word_r`` selects a header entry from the header table of the beat,
that entry selects the second header, and the second header's next position,
flags and distance are loaded back. Both
``make synth`` and ``make pnr`` report the paths from these registers to
themselves in ``watch.rpt`` and ``signoff_watch.rpt``.

The worst loop path runs from ``u_delin.locked_r`` to ``u_delin.here_r``. It
passes the choice of the first header position, the read of the header table
at that position and the read at the second header position. The synthesis
estimate gives it 39 ps of slack (``make synth-unit-bl_decap``). The plain
report without buffers shows -36 ps on the same path, which is the fan-out of
``locked_r`` and of the first header position waiting for buffers. After
layout of the pnr build, the loop has 942 ps of slack at WC, with
``u_delin.ahead_r[4]`` as its worst end (``make pnr-bl_decap``).

Layout
------

``make pnr`` lays out the pnr build (2 paths, 512-word deskew, from
``rtl/bl_imux_pnr.f``). At 276,052 cells the build is far past the
40,000 cells that one layout run should take, so it is laid out unit by unit
from one configuration (``syn/config.mk``) and one constraint file. Each unit
is synthesized alone with the parameters of the pnr build, placed and routed
by the stock flow at both corners (WC for setup, BC for hold), and checked by
``syn/pnr_check.tcl``: worst setup and hold slack at each corner on the
extracted parasitics, nets left without a wire, and the violations that the
detailed router reported. ``syn/signoff.py`` then passes or fails the unit,
and its line is written to ``build/pnr/<unit>/result.txt``. Three units
(``bl_encap_pace``, ``bl_decap`` and ``bl_gmp_demap``) are still above 40,000
cells alone. Their size comes from the 1,024-bit client beat, which no
parameter scales down, so they are laid out whole.

Every unit above passed: all nets routed, no violation left by the detailed
router, and positive setup and hold slack at both corners. A unit takes from
about one minute (``bl_rx_align``) to about 17 minutes (``bl_decap``) of
synthesis, layout, checks and proof on two cores. ``bl_resize`` is not yet in
the table, for the reason given above. A trial on the working copy of it
passed in the same way (6,537 instances, 162 ps of setup slack at WC and
27 ps of hold slack at BC) and was proved equivalent, and is to be repeated
once the unit is committed.

The layout keeps to the flow's own variables. The die is sized for 40 %
utilization with a 2 um core margin, the macros get a 2 um halo, and hold is
repaired to a margin of 10 ps because the fakeram views are one file for both
corners.

.. list-table::
   :header-rows: 1
   :widths: 18 12 14 12 12 12 12 8

   * - Unit
     - Instances
     - Die (um)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
   * - ``bl_encap_pace``
     - 327,289
     - 294.5 × 294.5
     - 487
     - 57
     - 844
     - 9
     - 0
   * - ``bl_gmp_ctl``
     - 6,688
     - 33.0 × 33.0
     - 472
     - 34
     - 1066
     - 33
     - 0
   * - ``bl_gmp_map``
     - 216,450
     - 276.8 × 276.8
     - 380
     - 59
     - 847
     - 7
     - 0
   * - ``bl_stripe``
     - 68,467
     - 101.4 × 101.4
     - 727
     - 49
     - 932
     - 25
     - 0
   * - ``bl_rx_align``
     - 4,809
     - 28.0 × 28.0
     - 1218
     - 27
     - 1460
     - 30
     - 0
   * - ``bl_deskew``
     - 59,343
     - 139.9 × 139.9
     - 480
     - 36
     - 1102
     - 13
     - 0
   * - ``bl_reasm``
     - 14,091
     - 47.1 × 47.1
     - 1241
     - 27
     - 1528
     - 14
     - 0
   * - ``bl_gmp_demap``
     - 232,227
     - 282.7 × 282.7
     - 228
     - 52
     - 1030
     - 15
     - 0
   * - ``bl_rate_rec``
     - 3,476
     - 25.2 × 25.2
     - 441
     - 27
     - 1343
     - 32
     - 0
   * - ``bl_decap``
     - 189,969
     - 157.3 × 157.3
     - 870
     - 52
     - 1332
     - 17
     - 0
   * - ``bl_csr_pm``
     - 18,526
     - 51.4 × 51.4
     - 443
     - 30
     - 1235
     - 27
     - 0

Equivalence
-----------

After layout, each routed netlist is proved equal to the RTL of its unit at
the same parameters. The RTL is written as a word-level reference with the RAM
macros as black boxes compared at their pins, and the proof lets the netlist
start in any state that the RTL could start in. The stages that synthesis
wrote guide the proof. Every one of the eleven routed units above was proved
equivalent in this way, in 10 s for the small units and a few minutes for
the largest.

Gate-level simulation
---------------------

``make pnr-top-netlist`` synthesizes the whole pnr build as one netlist, with
simulation models of the cells, into ``build/pnr/top/``. ``syn/gl/gl.f`` runs
the top-level testbench on it. The file ``syn/gl/bl_imux_top.sv`` takes the
place of the RTL top: it has the same ports and parameters, stops if the
testbench asks for another size than the netlist was built at, and asserts
from the second edge after reset that ``o_ing_tready``, ``o_egr_tvalid``,
``o_tx_valid``, ``o_pready``, ``o_pslverr`` and ``o_irq`` are known. The test
runs without a random start state, so every register and RAM word starts at
X and only the reset can bring it up.

The test is ``top_paths_2`` at 2 paths and a 512-word deskew with a path skew
of 100 cycles (``+skew=100``), because the default skew of 1,600 cycles does
not fit a 512-word buffer, in RTL or in gates. On the netlist of 276,052
cells it passed in 49 s: 199 packets each way came out good and the control
outputs were known from the first edge after reset. With ``o_irq`` left
open, the same run fails on the assertion at the first edge after reset.
That netlist was built from a working copy that already held ``bl_resize``
and from the testbench as committed, so the run is to be repeated once both
have landed.
