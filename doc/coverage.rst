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
``times.txt``                  seconds of every build and every run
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
differ only in plusargs share a build. The 217 test lines need 87 builds, four
of them of the top-level testbench (eight paths, and one, two and four paths).
Plusargs other than defines are passed to the run, with ``+test_name=<name>``
and ``+verilator+seed+<seed>``. A test passes on the same rule as in
``run_tests.py``. A build error, a failure or a time-out fails the coverage
run and is listed by name.

The top-level builds start first because they are the longest, and the tests
of a build start as soon as it is done. Half as many builds as jobs run at
once, each with two compile jobs. Three settings keep the compile short:

- The model is compiled at ``-O1``, and its run-once code at ``-O0``.
- Every build sends its compiles through ``scripts/coverage_cc.py``, set as
  Verilator's ``OBJCACHE``. It compiles Verilator's own runtime (the same
  for every build, since the options are the same) once at ``-O2`` and copies
  the objects into the other builds. That runtime was about three quarters of
  a small unit build, which went from 44 s to 10 s on a loaded machine.
- The same wrapper compiles any generated file above 4 MB at ``-O0``. In the
  top-level build that is the file holding the testbench's test sequences as
  one coroutine of about 107,000 lines, which GCC compiled in 115 s at
  ``-O0`` and in 540 s at ``-O1`` on the same loaded machine. That code
  mostly waits on clock edges, so the run is no slower.

No build uses ``-march=native``. Verilator warnings do not stop a coverage
build, since ``make lint`` owns them.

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

We ran every test of the branch in Verilator in two parts, the unit tests and
the top-level tests, each with one job, on the shared eight-core machine
while other runs kept its load average between 12 and 60. The times below are
therefore wall times on a loaded machine. Of the 217 test lines, 215 pass.
Four of them (``resize_reset_mid``, ``top_paths_1``, ``top_paths_2``,
``top_paths_4``) were run again after the testbench fixes below. The figures
merge the 215 passing runs, with no exclusion in force.

=================  ==================  ==================
Unit               Lines               Branches
=================  ==================  ==================
bl_csr_pm          304/305 (99.7%)     94/95 (98.9%)
bl_decap           467/471 (99.2%)     138/142 (97.2%)
bl_deskew          407/410 (99.3%)     181/188 (96.3%)
bl_encap_pace      266/266 (100%)      156/156 (100%)
bl_gmp_ctl         125/135 (92.6%)     69/79 (87.3%)
bl_gmp_demap       275/277 (99.3%)     110/112 (98.2%)
bl_gmp_map         196/196 (100%)      111/111 (100%)
bl_imux_top        37/37 (100%)        3/3 (100%)
bl_rate_rec        109/118 (92.4%)     64/72 (88.9%)
bl_reasm           230/230 (100%)      91/91 (100%)
bl_resize          352/359 (98.1%)     153/160 (95.6%)
bl_rx_align        157/157 (100%)      53/53 (100%)
bl_stripe          112/115 (97.4%)     64/67 (95.5%)
common             49/50 (98.0%)       34/35 (97.1%)
Total              3086/3126 (98.7%)   1321/1364 (96.8%)
=================  ==================  ==================

Both totals are above 90%, so no exclusion is needed. The branches left are
mostly saturation and clamp arms (the rate recovery's error and rate clamps,
the justification control's fill clamps), the multiplier arms of the
justification control's constant table, configuration clamps that no test
programs out of range, and ``default`` arms of state machines that cannot be
reached.

Cover points
~~~~~~~~~~~~

All 71 cover points of the plan were reached. Every top-level event was
reached, and all but three by a top-level test as well (``build/coverage/cover_points_by_test.txt`` lists the tests):

==============================  ==========================================
Cover property                  Top-level tests that reached it
==============================  ==========================================
``resize_done``                 ``top_resize_80_8_80`` and others
``resize_nacked``               none yet, unit tests only
``resize_timeout``              none yet, unit tests only
``resize_refused_busy``         ``top_resize_during_add``
``resize_path_added``           ``top_resize_80_8_80``
``resize_path_removed``         ``top_remove_most_delayed``,
                                ``top_resize_80_8_80``
``deskew_realign_min``          ``top_hw_reset_mid_traffic``,
                                ``top_tx_soft_reset``
``deskew_realign_fixed``        ``top_relock20``
``deskew_out_of_range``         ``top_skew_past_limit``
``reasm_jc_lost_both_copies``   ``top_jc_lost``
``gmp_ctl_seq_wrap_in_ramp``    ``top_seq_wrap_in_ramp``
``encap_drop_short``,           ``top_basic_8p_80s``, ``top_paths_1``,
``_long``, ``_holed``           ``top_paths_2``
``decap_queue_half``            none yet, ``decap_burst`` and
                                ``decap_overflow`` only
==============================  ==========================================

The resize error-path tests being written for the top level are expected to
reach NACKED and TIMEOUT there, and a burst test of the egress at the top level
the half-full queue.

Tests that differ between the simulators
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Five tests failed in Verilator and passed in the simulator. Three were
testbench faults, fixed on this branch, and two are in
``dv/known_failing.list``:

- ``deskew_dr4_late_standby`` waited 16,330 frames instead of 74 and hit the
  watchdog. Verilator 5.052 reads the packed field ``cfg.slew_rows`` too wide
  (together with ``align_timeout``) when an integer sum that holds it is
  passed straight to the ``real`` argument of ``frames()``. The sum now goes
  through an ``int`` first. The latency then grows from 42 to 2,078 cycles for
  2,032 words in both simulators.
- ``resize_reset_mid`` read the last result in the same edge that takes the
  result pulse, so it saw the value from before. In the simulator that value
  was still unknown and the check could not fail. It now reads the result half
  a cycle later, and passes in both.
- ``top_paths_4`` stopped at frame 1 because the link monitor's ``started``
  and ``complete`` masks had no initial value, so the paths above
  ``NUM_PATHS`` read as random in Verilator (and as unknown in the simulator,
  where a comparison with them was never true). They now start at zero.
- ``top_bit_errors`` fails at seed 8: packet 18 from A to B comes out with
  exactly the payload bit that the line flipped, but it was not marked as hit,
  so the scoreboard counts it as corrupted. In Verilator seed 102 fails the
  same way and seeds 101 and 103 pass, while the simulator passes seed 8 and
  seeds 101 to 106. That points to an ordering between the line model and the
  link monitor that the simulator does not take, but the cause is not found
  yet.
- ``top_r2_1_clock_offset`` delivers no packet at B in the measured window,
  also with ``+ppm_b=0`` and 20,000 cycles. The cause is not found yet.

``rate_rec_2p_f16`` and ``rate_rec_4p_f64`` no longer stop Verilator with an
internal fault. The testbench read two internal signals of the unit through
hierarchical names, one of them compared with an enum constant of the
instance, and Verilator 5.052 faulted while elaborating that at frames below
256 words. A bound probe module now reads them inside the unit.

State of the merged tree
~~~~~~~~~~~~~~~~~~~~~~~~

The figures above were measured on the 217 test lines of the branch that
brought the suite into Verilator. The suite has since grown to about 300
lines, and a run of the whole merged suite in Verilator has not completed.
Every top-level build was killed by the kernel for lack of memory. The cause
is the size of the elaborated testbench, not the design: ``verilator
--lint-only`` of ``tb_top`` alone peaks at 24 GB and 2 min 19 s, against 1.5
GB and 33 s with the test sequences of the resize error-path tests
(``dv/top/tb_top_resize_errors.svh``) left out. Three of those six sequences
take it to 6.2 GB and the other three to 11.7 GB, so the growth comes from
Verilator expanding every task that each sequence calls. The machine has 24
GB, so ``make coverage`` is not part of CI until the top-level testbench is
split into builds that each hold a few of these sequences. The runner already
admits builds against the machine's memory, largest first.

Of the merged suite, these ran in Verilator and failed where the simulator
passes, and were fixed in their testbenches:

- ``top_r2_1_clock_offset``: Verilator 5.052 commits two nonblocking
  assignments to one signal from one task in one time step in the wrong
  order, so the client's valid stayed low after a back-to-back packet. The
  client now drops valid only when no packet follows. The test has not been
  rerun in Verilator since, so it stays in ``dv/known_failing.list``.
- ``tlm_delin_first_confirmation``: per-byte nonblocking writes to the beat
  never reached the design, and a class handle initialized in its
  declaration inside a static block was constructed once. The beat is built
  in a local variable, and the handle is constructed in the block.
- ``decap_queue_random``: the same fault with two nonblocking writes to one
  input vector in one time step. Every input now gets one write per cycle.
- ``deskew_active_members`` and ``deskew_active_members_8paths``: the integer
  sum passed to a ``real`` argument, as in ``deskew_dr4_late_standby``.
- ``gmp_ctl_law_rand_init``: from random values the clock fell at time 0 and
  the testbench released the reset before any rising edge. The release now
  waits for the first cycle.

``formal_sva_resize`` fails in Verilator on ``a_request_bounded`` and passes
in the simulator, and ``top_bit_errors`` fails at seeds 8 and 102 in
Verilator. Both are in ``dv/known_failing.list`` with what is known.

Time
~~~~

==========================  ==========  ==========================================
Step                        Wall time   Conditions
==========================  ==========  ==========================================
83 unit builds              3,893 s     one at a time, 10 s to 223 s each
199 unit test runs          84 s        all together
Top build, eight paths      935 s       grouped by Verilator, all at ``-O1``, load
                                        about 50
Top build, four paths       520 s       grouped, load about 25 (363 s at load 12)
Top build, one path         195 s       not grouped, large file at ``-O0``, load
                                        about 12
Top build, two paths        156 s       the same
==========================  ==========  ==========================================

Verilator 5.052 concatenates the eight- and four-path models into two files,
one per build job, so the large-file rule does not apply there and the build
is two serial compiles. The one- and two-path models are not grouped.

=============================  =========
Top-level test                 Run (s)
=============================  =========
top_long_8p_80s                1,007
top_r2_1_clock_offset          156
top_relock20                   141
top_resize_80_8_80             96
top_seq_wrap_in_ramp           66
top_basic_8p_80s               31
top_resize_during_add          30
top_remove_most_delayed        26
top_hw_reset_mid_traffic       24
top_tx_soft_reset              22
top_path_loss_regain           21
top_rx_soft_reset              21
top_jc_lost                    18
top_paths_1                    13
top_paths_2                    11
top_paths_4                    11
top_skew_past_limit            9
top_bit_errors                 8
=============================  =========

The whole ``make coverage`` was not run on eight free cores, because the
machine was shared. Replaying the runner's schedule (four builds at once, eight
runs at once) with the times above gives 33 minutes, almost all of it the
eight-path build followed by ``top_long_8p_80s``. Note that
``top_long_8p_80s`` took longer than the 600 s that ``make coverage`` passes
as ``TEST_TIMEOUT``, so on a loaded machine it needs a longer limit.
