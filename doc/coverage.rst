Coverage
========

We measure line and branch coverage of the RTL by building every test of every
``dv/**/tests.list`` in Verilator with coverage on and merging the data of the
runs. The target is 90% of the lines and 90% of the branches of the files
under ``rtl/``, after the exclusions listed below, and every cover point of
the test plan reached. Testbench code does not count.

Running it
----------

``make coverage`` runs the flow and fails if a test fails or does not build,
if a figure is below 90%, if an RTL file was built by no test, or if a cover
point was not reached. ``make coverage TESTS='deskew_*'`` takes a subset, as
``make test`` does, but the figures then only describe that subset. The runner
makes one build for each file list, top, parameter set and define set, and
runs the tests of a build as soon as it is done, with as many jobs as there
are cores. The results are in ``build/coverage/``:

=============================  ================================================
File                           Content
=============================  ================================================
``results.txt``                every test with ``passed`` or ``failed`` and why
``coverage.info``              LCOV trace of the RTL, readable by ``genhtml``
``cover_points.txt``           count of every cover property, with its file
                               and line
``cover_points_by_test.txt``   the passing tests that reached each cover
                               property
``times.txt``                  wall-clock and CPU seconds of every build and
                               every run
``run/<test>/``                the log and coverage data of one run
``obj/<build>/``               one build, with its ``build.log``
``obj/runtime/``               Verilator's runtime objects, shared by the
                               builds
=============================  ================================================

A test passes on the same rule as in ``make test``: exactly one ``TEST
PASSED`` line, no ``TEST FAILED`` line and a zero exit code. A test that fails
or does not build is a failure of the coverage run and is listed by name,
never skipped. Its data is left out of the merge. ``scripts/coverage_report.py
build/coverage/coverage.info --uncovered`` lists every line and arm not
reached, with its source.

How the runner builds
---------------------

``scripts/coverage.py`` reads the same test lists and builds each test in
Verilator with ``--coverage-line --coverage-user --assert``, one build for each file
list, top and set of ``-G`` parameters and ``+define+`` options, so tests that
differ only in plusargs share a build. The 296 test lines need 100 builds,
nine of them of the top-level testbench (eight paths, one, two and four
paths, and five sets of range parameters). Plusargs other than defines are passed to the run, with ``+test_name=<name>``
and ``+verilator+seed+<seed>``. A test passes on the same rule as in
``run_tests.py``. A build error, a failure or a time-out fails the coverage
run and is listed by name.

The top-level builds start first because they are the longest, the one with
the most tests first, and the tests of a build start as soon as it is done. Half as many builds as jobs run at
once, each with two compile jobs. Three settings keep the compile short:

- The model of a top-level build, or of a unit build with more than four
  test lines, is compiled at ``-O1``, and the model of any other build at
  ``-O0``. The run-once code is compiled at ``-O0`` in every build. The
  number of test lines is counted in the whole suite, so a subset builds
  each model as the full run does, and ``times.txt`` names the level.
- Every build sends its compiles through ``scripts/coverage_cc.py``, set as
  Verilator's ``OBJCACHE``. It compiles Verilator's own runtime (the same
  for every build, since the options are the same) once at ``-O2`` and copies
  the objects into the other builds. That runtime was about three quarters of
  a small unit build, which went from 44 s to 10 s on a loaded machine.
- The same wrapper compiles any generated file above 4 MB at ``-O0``. In the
  top-level build that is the file holding the testbench's test sequences as
  one coroutine, now about 260,000 lines (20 MB), which GCC compiles at
  ``-O0`` in 103 s and 2.0 GB. That code mostly waits on clock edges, so the
  run is no slower.

No build uses ``-march=native``. Verilator warnings do not stop a coverage
build, since ``make lint`` owns them.

Builds are admitted against the machine's memory, largest first, so that a
larger testbench slows the run rather than having the kernel kill a build.
The figures in ``scripts/coverage.py`` come from the builds of ``make
coverage`` below. A top-level build peaks at 2.8 GB to 3.4 GB, Verilator and
its two compile jobs together, whatever its path count. A unit build peaks
below 1 GB, except the eight-path builds of ``bl_reasm`` at up to 2.2 GB.
Every run stays below 0.1 GB. The runner reserves 4 GB for a top-level build
and 2.5 GB for a unit build, and leaves 3 GB for the runs and the rest of
the machine, so eight jobs fit in 24 GB.

Verilator inlines every task at each of its call sites, so the test sequences
of ``tb_top`` become one coroutine that holds a copy of each helper for every
call. A wait on an expression that reads a task's own variable becomes a
trigger of its own in every copy. The APB master used to wait on
``completed >= ticket``, which gave 1,432 triggers, and Verilator's scheduler
then took 4 GB to elaborate ``tb_top`` without the resize error-path tests
and up to 24 GB with them. The master now waits on one event per bus and
checks each response in its own process, and ``verilator --lint-only`` of
the whole testbench takes 0.34 GB and 48 s. A task of the top-level
testbench should wait only on module signals and events.

The data of the passing tests is merged with ``verilator_coverage`` and
written as an LCOV trace (``build/coverage/coverage.info``) for the files
under ``rtl/``: a ``DA`` record for every source line that holds a statement
of a covered block, and a ``BRDA`` record for every arm of an ``if``,
``case`` or ``?:``. Counted cover properties go to
``build/coverage/cover_points.txt``. An arm is counted once per place in the
source, summed over every parameter set the module was built with. Verilator
5.052 puts a block point on every ``property`` declaration and never counts
it, so the runner leaves those out.

Random initial state
--------------------

A line with ``--random-init`` runs with ``+verilator+rand+reset+2``. Verilator
has no per-module form, so every four-state variable of the model without an
initializer starts from a random value, the testbench included. Two-state
variables (``bit``, ``int``) still start at zero.

At the top level the datapath resets of the units are registers of
``bl_csr_pm``, so before the first clock edge they hold random values too,
and a unit can see its reset released while its own registers are still
random. Every assertion region under ``rtl/`` therefore holds a flag
``reset_seen_r``, set by the first clock edge with the unit's reset asserted,
and every concurrent assertion is disabled until then as well as while the
reset is asserted. A property that looks back n edges (``$past``,
``$stable``, ``$rose``) waits for bit n of the flag, set n edges after that
first reset edge. The flag has an initializer and lives only outside
synthesis. The cover properties of ``dv/coverage/bind/`` wait the same way, so
random state is never counted as a reached event.

What is counted
---------------

A line is counted when it holds a statement, and it is covered when the block
around that statement ran at least once. A branch is one arm of an ``if``
(including the implied ``else``), one ``case`` item or one side of a ``?:``,
and it is covered when that arm was taken. The figures are summed over every
instance and every parameter set a module was built with, so a line reached
only at two paths counts as covered.

Exclusions
----------

``dv/coverage/exclusions`` lists what is left out, one entry per line: the
file, the place and the reason. The place is ``*`` for the whole file, a quoted
piece of text that must appear on exactly one line of the file, or two such
pieces joined by ``..`` for the lines between them. An entry whose text no
longer matches exactly one line fails the report, so an exclusion cannot
drift onto other code when the RTL changes.

Cover points
------------

The test plan's events are in ``dv/coverage/cover_points.list``. Each names
how it is measured:

==========  ==================================================================
Measure     Reached when
==========  ==================================================================
``test``    every named test passes in the coverage run
``cover``   every named cover property has counted at least once
``line``    the RTL line holding the given text ran
``branch``  every arm on the RTL line holding the given text was taken
==========  ==================================================================

The cover properties sit in ``dv/coverage/bind/``, one file per unit, bound
to the unit's ports so that they do not depend on its internal names. The
runner adds the file of a unit to every build whose file list holds that
unit, so the unit tests and the top-level tests count alike. They only count
events and check nothing, and they are not part of the simulator's builds.

The events fall into these groups:

=====================  ======================================================
Group                  Events
=====================  ======================================================
Design review          each DR and R2 case of the review table, by its test
Ingress                backpressure on the client, a bad packet dropped
Transmit               sequence wrap, every path moving in one cycle, a stuck
                       line, an underrun, a membership switch
Receive front end      lock and unlock, alignment pattern lost, identifiers
                       that disagree, loss of signal, sequence wrap in lock
Deskew                 alignment in minimum-latency and in fixed-latency
                       mode, out of range, realignment, a member invalid at R
Merge and demapping    JC copy CRC error, JC lost (at the merge and at the
                       demapper), identifier bad at read time, sequence wrap,
                       far-end messages, demap FIFO overflow and underflow
Delineation            lock, return to hunt, header check error, marked
                       packet, egress queue overflow
Resize                 ACK, NACK, timeout and abort, a retried lost message,
                       a request refused while busy, the slope check
End to end             the corner cases of the requirements: resize 80 to 8
                       to 80, removing the most delayed path, skew one word
                       past the limit, sequence wrap in a ramp, both JC
                       copies lost, a resize requested during a path add
Top-level events       each resize outcome, a path added and a path removed
                       in service, a realignment in each latency mode, the
                       out-of-range alarm, JC lost on both copies, a
                       sequence wrap in a ramp, each packet-RAM drop, the
                       egress queue past half full
=====================  ======================================================

The top-level events are cover properties on unit ports, so any test may
reach them. Each one reads only the ports of its unit:

==============================  ==================================================
Cover property                  Counted when
==============================  ==================================================
``resize_done``, ``_nacked``,   ``bl_resize`` pulses a result of DONE, NACKED
``_timeout``                    or TIMEOUT (the bring-up ends in DONE without a
                                pulse, so it is not counted)
``resize_refused_busy``         a REFUSED result in the cycle after a commit
                                while the resize was busy
``resize_path_added``,          the members in force gain or lose a path while
``resize_path_removed``         the slot count is above zero, from a mask that
                                was not empty
``deskew_realign_min``,         ``bl_deskew`` realigns with the latency mode
``deskew_realign_fixed``        in force
``deskew_out_of_range``         any path raises the out-of-range event
``reasm_jc_lost_both_copies``   a frame is JC lost after copy CRC errors both in
                                the frame before, whose row 0 holds the new
                                copies, and in this frame, whose row 1 holds
                                the repeat copies
``gmp_ctl_seq_wrap_in_ramp``    a frame numbered from the lower half follows one
                                from the upper half while the slot step is not
                                zero
``encap_drop_short``,           a packet-RAM drop one cycle after a beat that
``_long``, ``_holed``           was the only, short beat of its packet (under
                                64 bytes), the 73rd beat of its packet (past
                                9,216 bytes), or had a hole in ``tkeep``
``decap_queue_half``            beats in less beats out of ``bl_decap_queue``
                                pass 132 of its 264, counted only until its
                                first overflow
==============================  ==================================================

The three drop classes are taken from the packet limits alone, and in
``encap_bad`` they add up to exactly the drops that the unit counted (33
short, 34 long and 93 holed of 160).

Results
-------

The figures are those of ``make coverage`` in the last run of ``.ci/run``
from a clean clone of the released tree, with all eight cores. All 296 test
lines were built and run in 100 builds, and all 296 passed. The figures merge
every run, with no exclusion in force. An earlier run of the tree before the
last deskew and formal changes (288 test lines) gave the same totals within
a few lines.

=================  ==================  ==================
Unit               Lines               Branches
=================  ==================  ==================
bl_csr_pm          314/315 (99.7%)     102/103 (99.0%)
bl_decap           545/549 (99.3%)     159/163 (97.5%)
bl_deskew          528/531 (99.4%)     213/219 (97.3%)
bl_encap_pace      299/299 (100%)      165/165 (100%)
bl_gmp_ctl         157/165 (95.2%)     83/91 (91.2%)
bl_gmp_demap       313/315 (99.4%)     131/133 (98.5%)
bl_gmp_map         230/230 (100%)      120/120 (100%)
bl_imux_top        37/37 (100%)        3/3 (100%)
bl_rate_rec        109/118 (92.4%)     64/72 (88.9%)
bl_reasm           264/264 (100%)      101/101 (100%)
bl_resize          377/380 (99.2%)     164/169 (97.0%)
bl_rx_align        166/166 (100%)      59/59 (100%)
bl_stripe          112/115 (97.4%)     64/67 (95.5%)
common             53/54 (98.1%)       38/39 (97.4%)
Total              3504/3538 (99.0%)   1466/1504 (97.5%)
=================  ==================  ==================

Both totals are above 90%, so no exclusion is needed. The branches left are
mostly saturation and clamp arms (the rate recovery's error and rate clamps,
the justification control's fill clamps), the multiplier arms of the
justification control's constant table, configuration clamps that no test
programs out of range, and ``default`` arms of state machines that cannot be
reached.

Cover points
~~~~~~~~~~~~

All 71 cover points of the plan were reached, and every top-level event was
reached by a top-level test as well
(``build/coverage/cover_points_by_test.txt`` lists the tests):

==============================  ==========================================
Cover property                  Top-level tests that reached it
==============================  ==========================================
``resize_done``                 ``top_resize_80_8_80`` and 18 others
``resize_nacked``               ``top_rsz_nack_not_locked``,
                                ``top_rsz_nack_not_hunted``
``resize_timeout``              ``top_rsz_timeout_rx_reset``,
                                ``top_rsz_timeout_rx_off``
``resize_refused_busy``         ``top_rsz_commit_busy``,
                                ``top_resize_during_add``, ``top_ramp_refused``,
                                ``top_ramp_refused_r1``
``resize_path_added``           ``top_resize_80_8_80``, ``top_rsz_both_ends``
                                and three others
``resize_path_removed``         ``top_remove_most_delayed``,
                                ``top_resize_80_8_80``, ``top_rsz_both_ends``,
                                ``top_rsz_lost_switch``
``deskew_realign_min``          ``top_hw_reset_mid_traffic``,
                                ``top_tx_soft_reset`` and seven others
``deskew_realign_fixed``        ``top_relock20``
``deskew_out_of_range``         ``top_skew_past_limit``
``reasm_jc_lost_both_copies``   ``top_jc_lost``
``gmp_ctl_seq_wrap_in_ramp``    ``top_seq_wrap_in_ramp``
``encap_drop_short``,           ``top_basic_8p_80s``, ``top_paths_1``,
``_long``, ``_holed``           ``top_paths_2``, ``top_paths_4``
``decap_queue_half``            ``top_r2_1_clock_offset``,
                                ``top_rate_clock_offset_neg``
==============================  ==========================================

Tests that differ between the simulators
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every test of the merged tree passes in both simulators, and
``dv/known_failing.list`` is empty. The last two that differed were traced
to the testbench. ``formal_sva_resize`` fired ``a_request_bounded`` in
Verilator because the stated bound was one frame short for a commit check
that spans two frame starts, and the simulator's draws never reached that
case (the resize protocol document gives the bound, and
``formal_sva_resize_worst`` now reaches it in both simulators).
``top_bit_errors`` failed at seeds 8 and 102 because the link monitor checked
a frame on the edge that moved its last word, while the line model logged
the hits of that edge in its own process, and Verilator ran the monitor
first. The monitor now checks a frame one edge later.

These Verilator 5.052 faults were found on the way, and each testbench was
rewritten so that both simulators agree:

- An integer sum passed straight to a ``real`` argument read the packed field
  ``cfg.slew_rows`` too wide (``deskew_dr4_late_standby``,
  ``deskew_active_members``, ``deskew_active_members_8paths``). The sum now
  goes through an ``int`` first.
- Two nonblocking assignments to one signal in one time step, from a task,
  were committed in the wrong order (``top_r2_1_clock_offset``, whose client
  dropped and raised valid between back-to-back packets, and
  ``decap_queue_random``). Every such signal now gets one write per cycle.
- Per-byte nonblocking writes to a beat never reached the design, and a class
  handle initialized in its declaration inside a static block was constructed
  once (``tlm_delin_first_confirmation``). The beat is built in a local
  variable and the handle is constructed in the block.
- Masks of the link monitor without an initial value read as random for the
  paths above ``NUM_PATHS`` (``top_paths_4``). They now start at zero.
- A result read in the same edge that takes its pulse saw the value from
  before (``resize_reset_mid``). It is now read half a cycle later.
- From random values the clock fell at time 0, and the testbench released the
  reset before any rising edge (``gmp_ctl_law_rand_init``). The release now
  waits for the first cycle.
- Two internal signals of the rate recovery read through hierarchical names
  stopped Verilator with an internal fault at frames below 256 words
  (``rate_rec_2p_f16``, ``rate_rec_4p_f64``). A bound probe module now reads
  them inside the unit.

State of the merged tree
~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` completes on the merged tree and is part of CI, after the
proofs. Before, every top-level build was killed by the kernel for lack of
memory, because ``verilator --lint-only`` of ``tb_top`` peaked at 24
GB. The cause was the APB master's wait on each call's own ticket, described
under "How the runner builds", and not the design. With the master waiting
on one event, the top-level testbench builds as one whole again, with every
test sequence in it, and no build needs a define of its own.

Time
~~~~

In the last run of ``.ci/run`` from a clean clone, ``make coverage`` took
1,357 s (23 minutes) with nothing else running, and the whole of CI 2,265 s
(38 minutes), against the half hour that the requirements aim at. The builds
set that time. Keeping ``build/coverage/obj`` between runs brought a rerun
to 751 s, with 104 s of build time, because Verilator writes the same C++
for the same sources, but a clean clone has no such folder.

Before that, on the tree of 288 test lines, the run took 1,342 s from an
empty build folder with little else on the machine, and 2,333 s on a loaded
machine. The times below are from the first. The 99 builds took 5,295 s of build time, four at a time,
and they set the wall time. The nine top-level builds took 190 s to 404 s
each and ran first, and the 90 unit builds took 2,661 s together, the longest
being the eight-path merge builds (``reasm_8p_f64`` 167 s). The runs took
2,587 s in all, and the longest were these:

=============================  =========
Top-level test                 Run (s)
=============================  =========
top_long_8p_80s                616
top_rate_clock_offset_neg      183
top_r2_1_clock_offset          133
top_resize_80_8_80             107
top_relock20                   90
top_rsz_reset_tx_a             73
=============================  =========

The longest chain is the eight-path build followed by ``top_long_8p_80s``,
876 s, so the builds decide how long the flow takes. Every build peaked
below 3.4 GB, and the machine never used more than 12 GB.

Two ways to shorten it were measured. Compiling the top-level model at
``-O0`` cut the eight-path build from 339 s to 242 s, but
``top_rsz_reset_tx_a`` then ran for 465 s instead of 54 s, so the model
stays at ``-O1``. A second ``make coverage`` over a build folder that was
kept took 751 s, because Verilator and make found every build up to date
(104 s of build time in all) and only the runs were left. Verilator writes
the same C++ for the same sources, so a CI that keeps ``build/coverage/obj``
between runs only recompiles the builds whose sources changed.

Coverage beside the other checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` now starts ``make coverage`` first, in the background, and runs
lint, elaboration, the tests, the mutants and the proofs beside it, in their
old order. The coverage log is printed when it ends, and CI fails if any step
failed. The steps before coverage leave most cores idle for minutes at a
time, because lint and elaboration run one job and the proofs four, while
the coverage builds can use any core that is free. Coverage's builds are held
to 12 GB (``COV_MEMORY=12``), so three top-level builds run at once instead
of four. A top-level test in the simulator peaked at 0.62 GB, so eight of
them, the proofs and the coverage builds fit in the machine's 24 GB.

On release 1.1 one clean-clone run of ``.ci/run`` took 74 minutes on a
machine shared with other builds (load average 25 to 55). Its coverage
reached 99.2 % of lines (3,783 of 3,813) and 97.8 % of branches (1,575 of
1,611) over 372 test lines, and its top-level Verilator builds took eight
minutes or more of CPU each. No quiet run was made, so the figures below
are those of release 1.0.

Before that, we did not run the whole of CI on the shared machine, so the gain is an
estimate from the clean-clone run above: 908 s for the steps before coverage
and 1,357 s for coverage, one after the other, with coverage keeping the
eight cores busy. Side by side, CI takes at least the longest coverage chain
(876 s) and at least the CPU time of all steps spread over eight cores. If
the steps before coverage kept four cores busy on average, that is
(1,357 × 8 + 908 × 4) / 8 = 1,811 s, 30 minutes instead of 38.

Model optimization of unit builds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A unit model compiles faster at ``-O0``, but its runs then take four to eleven
times as long. We built the same unit builds at both levels and counted CPU
time, user and system, of Verilator and its compiles together. The runner
now writes these CPU seconds to ``times.txt`` beside the wall-clock times,
which say little on a machine shared at a load average of 40 to 90.

=================================  =====  =================  =================
Build                              Lines  ``-O1``, build     ``-O0``, build
                                          and runs (s)       and runs (s)
=================================  =====  =================  =================
``tb_reasm``, 8 paths, 64 words    1      435 + 0.1          152 + 0.5
``tb_fv_rebuild``                  2      84 + 1             41 + 11
``tb_deskew``, default             18     84 + 4             74 + 20
``tb_bl_resize``, default          26     119 + 3            107 + 11
=================================  =====  =================  =================

A build with many test lines gains little or loses, so only unit builds of
up to four test lines use ``-O0``. That is 78 of the 92 unit builds, with 114
test lines.

On a subset of 13 unit builds and 27 tests (``reasm_*`` and the
``formal_sva_*`` tests of the map, deskew and resize harnesses, four jobs),
the whole runner took 843 s of CPU time with this rule (``/usr/bin/time``,
at a load average of 27 to 41), against 1,752 s with every model at ``-O1``
(load 40 to 90). The merged coverage trace of the subset was the same, line
for line and count for count, and the tests drew the same random values.

Two other changes were measured and left out:

- Coverage off in the testbench, through a Verilator configuration file with
  ``coverage_off`` for every folder of the file list outside ``rtl/``. The
  four-path top-level model shrank from 49.4 MB to 46.9 MB of C++, but the
  subset above at ``-O1`` took 1,805 s of CPU time instead of 1,752 s, which
  is within the spread of the machine. It also changed the order of the
  random draws, as a new seed would (``formal_sva_resize`` ended 138
  handshakes NACKED instead of 135).
- Fewer builds. No test line forces a build of its own through a per-test
  option, and ``--random-init`` only adds a plusarg in Verilator. Of the 102
  builds, two could be saved by testbench changes: ``GUARD`` of
  ``tb_fv_deskew`` only sets ``cfg.guard_words`` and could be a plusarg, and
  ``tb_fv_map`` could always build its demapper and choose it by plusarg.
  The other parameters set the size of the design, and
  ``BL_STRIPE_UNDERRUN_TEST`` is a define of the RTL.
