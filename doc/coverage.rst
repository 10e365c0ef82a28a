Coverage
========

We measure line and branch coverage of the RTL in Verilator, because the
simulator counts neither. Every unit test runs in Verilator, and so does a
named set of top-level tests in the default build, whose data are merged. The
target is 90% of the lines and 90% of the branches of the files under
``rtl/``, after the exclusions listed below, and every cover point of the test
plan reached. Testbench code does not count.

Running it
----------

``make coverage`` runs the flow and fails if a test fails or does not build,
if a figure is below 90%, if an RTL file was built by no test, or if a cover
point was not reached. ``make coverage TESTS='deskew_*'`` takes a subset, as
``make test`` does, but the figures then only describe that subset. The results
are in ``build/coverage/``:

=============================  ================================================
File                           Content
=============================  ================================================
``results.txt``                every test with ``passed`` or ``failed`` and why
``left_out.txt``               the top-level tests that ran in the simulator
                               only
``coverage.info``              LCOV trace of the RTL, readable by ``genhtml``
``cover_points.txt``           count of every cover property, with its file
                               and line
``cover_points_by_test.txt``   the passing tests that reached each cover
                               property
``times.txt``                  wall-clock and CPU seconds and the largest
                               process of every build, and the seconds of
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

Which tests run in Verilator
----------------------------

Every line of a ``tests.list`` outside ``dv/top/`` runs in Verilator. A
top-level test runs there only when ``dv/coverage/verilator.list`` names it,
and the simulator alone runs the others. A name may be followed by plusargs
that replace the test's own in Verilator, which is how a long run is cut
short. A name that no test list holds fails the run.

The reason is cost. Verilator inlines every task of ``tb_top`` at each of its
call sites, so the test sequences of a test group become one coroutine of up
to 22 MB of C++ (each group runs in a process of its own, see "Time"), and
GCC takes some 20 minutes of CPU time for the whole top-level build, even with
those files at ``-O0``. Each parameter set of the top-level testbench needs a
build of its own, and each of the eleven builds that the suite asks for paid
that price again. A top-level run in Verilator also takes about as long as
the same run in the simulator. So coverage compiles the default build only
and runs the top-level tests that add to the figures:

- every top-level test that a cover point of kind ``test`` names, and
- the top-level tests that reach a line, branch or cover property that no
  unit test and no other named test reaches.

When we add a top-level test, it needs one line in ``verilator.list`` if a
cover point names it or if it reaches something new, which
``scripts/coverage_report.py --uncovered`` shows on a run with the test
named. Otherwise it runs in the simulator only.

The set is the 38 top-level tests that cover points name, and
``top_tod_acc_min``, which runs the time-of-day transfer at the top in
Verilator as well, although the unit tests reach its cover points, and
``top_dsk_outage_keep_lock`` of release 1.3.1, which runs the deskew's check
of a relocked reference at the top in both simulators.
Of the
38, the first 25 were
chosen as follows, and the automatic shrink added the three pacing tests and
the ten tests of the design review cases A-1 to A-6. We chose it from a
run of all 59 top-level tests of the default build and most unit tests on
this tree, and checked it against the per-test data of a run of the whole
suite on release 1.1 (see "Results"). Once the unit tests and these 25 had
run, no other top-level test of the default build reached a line, branch or
cover property that they had not, so the other 34 run in the simulator only. Among them
are ``top_long_8p_80s``, the clock-offset runs, ``top_relock20``, the resize
error paths, the slips, the ramps and ``top_range_skew_8p``. The 22
top-level tests of other builds (one, two and four paths, the pnr and formal
sizes and the ``MAX_SLOTS`` range) run in the simulator only too, because
each of their ten builds would cost another ten minutes of compile for a few
runs. ``build/coverage/left_out.txt`` lists every one of them.

``top_par_jitter_long`` runs 150,000 cycles of jitter in Verilator instead of
600,000 (``+run_cycles=150000``). It passed on the same checks in the run
from which we chose the set.

Two cover points named tests of other builds, so their measure changed:

- ``top_path_counts`` named ``top_paths_1``, ``_2`` and ``_4``. It now
  counts frames that the striper sends over exactly one, two and four members
  (``stripe_members_1``, ``_2``, ``_4``), which ``stripe_frames_1p``, ``_2p``
  and ``_4p`` reach, and the top-level tests at those counts still run in
  the simulator.
- ``par_refusals_commit`` named ``top_prz_unbuilt_4p`` and
  ``top_prz_one_path``, which refuse a parity on a path that is not built. That
  refusal is now the point ``par_refusal_unbuilt_path``, both arms of the check
  in ``bl_resize_check``, which ``resize_parity_limits`` and its two- and
  eight-path forms reach. The point keeps its other three tests.

How the runner builds
---------------------

``scripts/coverage.py`` builds each test in Verilator with
``--coverage-line --coverage-user --assert``, one build for each file list,
top and set of ``-G`` parameters and ``+define+`` options, so tests that
differ only in plusargs share a build. The top-level build starts first, and
the tests of a build start as soon as it is done. Half as many builds as jobs,
and at least two, run at once. The unit builds and runs run at nice 10
(``--nice``), so that the top-level build and its runs, the longest chain,
get the cores they need. Four settings keep the compile short:

- The model of a unit build of up to four test lines is compiled at ``-O0``
  as one file (Verilator's ``VM_PARALLEL_BUILDS=0``). The model of the
  top-level build and of the other unit builds is compiled at ``-O1`` in
  separate files, with the run-once code at ``-O0``. The number of test lines
  is counted in the whole suite, so a subset builds each model as the full
  run does, and ``times.txt`` names the level.
- Every build sends its compiles through ``scripts/coverage_cc.py``, set as
  Verilator's ``OBJCACHE``. It compiles Verilator's own runtime (the same for
  every build, since the options are the same) once at ``-O2`` and copies the
  objects into the other builds.
- The same wrapper compiles at ``-O0`` any generated file above 4 MB and
  any file that defines 50 coroutines or more. These are the files of the
  test groups' sequences in the top-level build: six files of 6 to 22 MB,
  and the 2.8 MB file of the time-of-day group, whose 113 coroutines took
  GCC over 180 s of CPU time at ``-O1`` and 16 s at ``-O0``. That code
  mostly waits on clock edges, so the run is no slower. The top-level build
  gets four compile jobs, so its other files compile beside those.
- With ``--build-jobs``, Verilator concatenates its files into one file per
  job, and the wrapper then sees only the small concatenated files. So the
  top-level build keeps every file apart (``--output-groups 0``), and the
  size and coroutine rules reach the files they are meant for. Before, four
  of the six large files were compiled at ``-O1`` inside such groups.

No build uses ``-march=native``. Verilator warnings do not stop a coverage
build, since ``make lint`` owns them.

Builds are admitted against the memory that ``COV_MEMORY`` allows, largest
first, so that a larger testbench slows the run rather than having the kernel
kill a build. The runner reserves 6 GB for a top-level build and 2.5 GB for a
unit build. ``times.txt`` gives the largest process of each build: GCC on the
test sequences reaches 4.5 GB, and a unit build stays below 1 GB, except the
eight-path builds of ``bl_reasm`` at up to 2.2 GB. Every run stays below
0.1 GB.

A task of the top-level testbench should wait only on module signals and
events. A wait on an expression that reads a task's own variable becomes a
trigger of its own at every call site, and the APB master once waited on
``completed >= ticket``, which gave 1,432 triggers and took Verilator's
scheduler up to 24 GB. The master now waits on one event per bus.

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
reset is asserted. Beside it, ``since_reset_r`` counts the edges since the
unit's reset was last released, saturating at 3. Every reset of the unit
clears it, a soft reset included where it resets the unit. A property that
looks back n edges (``$past``, ``$stable``, ``$rose``) is disabled while the
count is n or less, and one that reaches forward (``|=>``, ``##``) while it
is zero. A ``disable iff`` reads the count after the edge, so after a reset of
any length, one cycle included, a check compares only cycles after that
reset. The flag and the count have initializers and live only outside
synthesis. The cover properties of ``dv/coverage/bind/`` wait for the first
reset in the same way, so random state is never counted as a reached event.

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
receive half of the time-of-day transfer is the exception: the cause behind
each reason for no sample and every drop of a stamp or a job are not on its
ports, so ``bl_tod_rx_cov`` reads its registers by name. A renamed register
there stops the coverage build rather than leaving a point unreached. The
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
Automatic shrink       each design review case A-1 to A-6 by its test, a
                       removal, a parity removal, an impossible target, a
                       refusal, a NACK, a timeout and the retry after it,
                       the slope halved, each preemption case, a number
                       taken over, reports set aside, repeated (RT) or with
                       RV clear, a frame with no report at the merge, a
                       report over several frames, the shadow update of the
                       register block and the writes that meet it
Time of day            each outcome of a completed message and the cause
                       behind it, each kind of dropped message, a message
                       with V clear, stamps, jobs and the measurement
                       dropped, and each change of the time path k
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

These are the figures of the ``.ci/run`` of release 1.3.3 (README, "Building
and testing"). All 517 test lines of the run passed in Verilator, the unit
lines and the 40 named top-level tests.

=================  ==================  ==================
Unit               Lines               Branches
=================  ==================  ==================
bl_csr_pm          512/512 (100%)      169/169 (100%)
bl_decap           545/549 (99.3%)     159/163 (97.5%)
bl_deskew          904/909 (99.4%)     374/384 (97.4%)
bl_encap_pace      311/311 (100%)      174/174 (100%)
bl_gmp_ctl         164/172 (95.3%)     90/98 (91.8%)
bl_gmp_demap       321/323 (99.4%)     138/140 (98.6%)
bl_gmp_map         234/234 (100%)      123/123 (100%)
bl_imux_top        51/51 (100%)        8/8 (100%)
bl_rate_rec        126/135 (93.3%)     77/85 (90.6%)
bl_reasm           410/410 (100%)      159/159 (100%)
bl_resize          771/771 (100%)      370/374 (98.9%)
bl_rx_align        189/189 (100%)      66/66 (100%)
bl_stripe          188/189 (99.5%)     85/86 (98.8%)
bl_tod             388/390 (99.5%)     215/217 (99.1%)
common             53/54 (98.1%)       38/39 (97.4%)
Total              5167/5199 (99.4%)   2245/2285 (98.2%)
=================  ==================  ==================

Every one of the 137 cover points was reached. Both totals are above 90%, so
no exclusion is needed. The branches left are mostly saturation and clamp
arms (the rate recovery's error and rate clamps, the justification control's
fill clamps), the multiplier arms of the justification control's constant
table, configuration clamps that no test programs out of range, and
``default`` arms of state machines that cannot be reached. On release 1.1, a
run of the whole suite with every top-level build reached two branch arms
that the set does not, both in builds of other parameters: the ``else`` arm
of the reference clamp in ``bl_deskew_ctl`` (``ref_pick``), taken only when
the reference member is not built, and the ``else`` arm of ``if
(handshake_r)`` at the end of a switch in ``bl_resize``, taken only in
``top_range_max_slots_1``.

Tests that differ between the simulators
----------------------------------------

Every test that runs in Verilator passes there and in the simulator, and
``dv/known_failing.list`` is empty. In the run of all 59 top-level tests of
the default build from which we chose the set, 55 passed at full length,
``top_par_jitter_long`` passed at 150,000 cycles and ``top_long_8p_80s``
passed cut to its 1,000-frame Cm average (``+run_cycles=0``). The two clock-offset runs, cut to 100,000 cycles, failed
because the rate check needs 60 steady frames and they had 29. Both now run
in the simulator only, at full length. The last two tests that differed were
traced to the testbench. ``formal_sva_resize`` fired ``a_request_bounded`` in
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

Time
----

The times are CPU seconds, user and system, of each process tree, from the
runner's own accounting in ``times.txt`` and from ``scripts/timed.py`` in
``.ci/run``.

On release 1.1, ``make coverage`` ran all 372 test lines in 102 builds,
eleven of them top-level. Each top-level build spent ten minutes or more of
CPU time in GCC on the file of the test sequences, and the run had not ended
after four hours at nice 19 on a shared machine.

In the ``.ci/run`` of the final tree of release 1.2, ``make coverage`` took
1,450 s of wall-clock time and 4,846 s of CPU time on eight cores, for 97
builds and 395 runs. The one top-level build took 1,113 s of wall-clock time,
1,453 s of CPU time and 2.6 GB, and the runs of the 38 top-level tests
followed it. It is the longest chain of CI, so CI keeps that build and those
runs at the normal priority and everything else at nice 10.

Two changes to the testbenches made the difference in this release, both for
the same reason: Verilator copies a task into each of its call sites, and
GCC's time on one coroutine grows faster than its length.

- The top-level test sequences had grown into one coroutine of over a million
  lines of C++ (76 MB). GCC had compiled it for 33 minutes of CPU time at
  ``-O0``, unfinished, when the run was stopped. ``tb_top`` now runs each test group in a
  process of its own, the groups taking their turn in the order of before,
  so each group is a coroutine of its own and a file of its own, the largest
  22 MB. On a shared machine the whole top-level build then took 1,705 s of
  CPU time, of which the test sequences took about two thirds, and its peak
  fell from 4.3 GB to 2.6 GB.
- The merge's testbench called its frame task at fifty places, and its six
  builds took 2,601 s of CPU time and up to 8.6 GB. One process now drives
  every frame, and the same six builds took 257 s and 0.5 GB.

With the first change alone, ``make coverage`` took 7,692 s of CPU time on a
machine shared with other work at a load average of 30 to 40. Both changes
keep every test's sequence and checks, and every test passed in both
simulators after them.

The two rules above came in after release 1.3's time-of-day group. On a
machine at a load average of 20 to 45, the top-level build took 1,653 s of
CPU time (2,416 s of wall-clock time) with the grouped files and the size
rule alone, and 1,023 s (542 s) with both rules. The coverage data of
``top_jc_lost``, ``top_auto_half_slope`` and ``top_shrink_shadow`` came out
byte for byte the same from both builds, and their runs took 11.8 s, 38.8 s
and 45.0 s of CPU time against 13.1 s, 37.4 s and 53.6 s.

Changes that were measured and left out:

- Keeping the files of the unit builds apart as well. The default build of
  ``tb_bl_resize`` took 122 s of CPU time against 107 s with its files
  grouped, since its one large file is kept apart anyway.

- Compiling the file of the test sequences with clang 14 instead of GCC. It
  took more than 15 GB and was stopped by the kernel, and again at 19 GB on
  the 76 MB file of this release.
- ``-fno-localize``, which keeps the 74,000 inlined task variables out of
  the coroutine's frame. The file shrank from 42 MB to 36 MB, but GCC still
  took 496 s and 4.7 GB on it.
- ``/*verilator no_inline_task*/`` on the APB tasks, and later on all 227
  tasks of the top-level testbench, which Verilator refuses for every task
  that reads a module variable, and so for nearly all of them.
- The model's files of a unit build at ``-O1`` grouped into one file per
  kind (``--output-groups 1``) or compiled without the precompiled header:
  59 s and 58 s of CPU for ``tb_csr_pm`` against 66 s, too little to keep.
- One file at ``-O1``: 108 s for ``tb_csr_pm`` against 66 s, because the
  run-once code is then compiled at ``-O1`` as well.

Model optimization of unit builds
---------------------------------

A unit model compiles faster at ``-O0``, but its runs then take four to eleven
times as long. We built the same unit builds at both levels and counted CPU
time, user and system, of Verilator and its compiles together.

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

At ``-O0`` Verilator's generated makefile compiles the model's files one by
one, each against a precompiled header of some 85 MB. Compiled as one file
instead (``VM_PARALLEL_BUILDS=0``), ``tb_csr_pm`` with two paths took 27 s of
CPU time against 50 s, Verilator's 3.5 s included, and its run was the same.
Every ``-O0`` build is now compiled that way.

Coverage off in the testbench, through a Verilator configuration file with
``coverage_off`` for every folder outside ``rtl/``, was measured earlier and
left out. The four-path top-level model shrank from 49.4 MB to 46.9 MB of
C++, the CPU time did not move beyond the spread of the machine, and the
order of the random draws changed as a new seed would.
