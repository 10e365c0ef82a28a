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

=====================  =====================================================
File                   Content
=====================  =====================================================
``results.txt``        every test with ``passed`` or ``failed`` and why
``coverage.info``      LCOV trace of the RTL, readable by ``genhtml``
``cover_points.txt``   count of every cover property, with its file and line
``run/<test>/``        the log and coverage data of one run
``obj/<build>/``       one build, with its ``build.log``
=====================  =====================================================

A test passes on the same rule as in ``make test``: exactly one ``TEST
PASSED`` line, no ``TEST FAILED`` line and a zero exit code. A test that fails
or does not build is a failure of the coverage run and is listed by name,
never skipped. Its data is left out of the merge.

How the runner builds
---------------------

``scripts/coverage.py`` reads the same test lists and builds each test in Verilator
with ``--coverage-line --coverage-user --assert``, one build for each file
list, top and set of ``-G`` parameters and ``+define+`` options, so tests that
differ only in plusargs share a build. Plusargs other than defines are passed
to the run, with ``+test_name=<name>`` and ``+verilator+seed+<seed>``. A line
with ``--random-init`` runs with ``+verilator+rand+reset+2``, which starts
every variable of the model without an initializer from random values, the
testbench included, because Verilator has no per-module form.

A test passes on the same rule as in ``run_tests.py``. A build error, a
failure or a time-out fails the coverage run and is listed by name. The data
of the passing tests is merged with ``verilator_coverage`` and written as an
LCOV trace (``build/coverage/coverage.info``) for the files under ``rtl/``:
a ``DA`` record for every source line that holds a statement of a covered
block, and a ``BRDA`` record for every arm of an ``if``, ``case`` or ``?:``.
Counted cover properties go to ``build/coverage/cover_points.txt``. An arm
is counted once per place in the source, summed over every parameter set the
module was built with. Verilator 5.052 puts a block point on every
``property`` declaration and never counts it, so the runner leaves those out.
Verilator warnings do not stop a coverage build, since ``make lint`` owns
them, and the C++ is compiled at ``-O1`` because the compile takes far longer
than the unit tests run.

What is counted
---------------

A line is counted when it holds a statement, and it is covered when the block
around that statement ran at least once. A branch is one arm of an ``if``
(including the implied ``else``), one ``case`` item or one side of a ``?:``,
and it is covered when that arm was taken. The figures are summed over every
instance and every parameter set a module was built with, so a line reached
only at two paths counts as covered.

Random initial state is run for the test lines that ask for it
(``--random-init``), but Verilator starts the whole model from random values,
the testbench included, where the simulator starts only the named module.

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
=====================  ======================================================

Results
-------

The flow was run on the committed unit tests while the top level did not yet
build (``rtl/ctrl/bl_resize.f`` is missing, so every ``top_*`` test fails at
its build). Of 166 test lines, 154 passed in Verilator. The figures below
count only those 154, with no exclusion in force.

=================  ===============  ===============
Unit               Lines            Branches
=================  ===============  ===============
bl_csr_pm          298/299 (99.7%)  90/91 (98.9%)
bl_decap           395/399 (99.0%)  118/122 (96.7%)
bl_deskew          379/388 (97.7%)  171/184 (92.9%)
bl_encap_pace      249/249 (100%)   141/141 (100%)
bl_gmp_ctl         122/132 (92.4%)  66/77 (85.7%)
bl_gmp_demap       269/271 (99.3%)  106/108 (98.1%)
bl_gmp_map         193/193 (100%)   109/109 (100%)
bl_rate_rec        102/115 (88.7%)  60/70 (85.7%)
bl_reasm           205/205 (100%)   79/79 (100%)
bl_rx_align        146/147 (99.3%)  45/46 (97.8%)
bl_stripe          109/112 (97.3%)  62/65 (95.4%)
common             43/44 (97.7%)    30/31 (96.8%)
Total              2510/2554 (98.3%)  1077/1123 (95.9%)
=================  ===============  ===============

The run does not meet the target yet, for these reasons:

- ``rtl/bl_imux_top.sv`` is built by no passing test, and ``bl_resize`` has
  no RTL.
- ``deskew_dr4_late_standby`` fails in Verilator (the standby path is never
  slewed in) while it passes in the simulator.
- ``rate_rec_2p_f16`` and ``rate_rec_4p_f64`` do not build: Verilator stops
  with an internal fault while it elaborates ``tb_rate_rec`` at 16 or 64 word
  frames. ``bl_rate_rec`` alone elaborates at those sizes.
- 18 of the 56 cover points are not reached: the resize outcomes and the
  end-to-end cases have no test yet, no unit test wraps the sequence number
  on the receive side, and ``deskew_dr4_late_standby`` fails as above.

Branches not taken are mostly saturation and clamp arms (the rate recovery's
error and rate clamps, the justification control's fill clamps), the
fixed-latency arms of the deskew placement when the reference is missing,
and ``default`` arms of state machines that cannot be reached.
