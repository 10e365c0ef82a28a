Test runner
===========

``scripts/run_tests.py`` reads every ``dv/**/tests.list``. A line holds a test name, a
file list, the top module and a seed, then optional plusargs, ``-G NAME=VALUE``
parameters and ``--random-init=MODULE``. The last one starts every instance
of that module from random register and memory values (the simulator's
two-state mode), to show that the reset alone brings it up. The runner adds
``+test_name=<name>`` to every run, so a testbench that serves several lines
can print the right name.

Each test runs from the repository root with its log in
``build/test/<name>/sim.log``, whose first line is the exact command. A test
passes only if the simulator exits with 0 and the log holds exactly one
``TEST PASSED:`` line and no ``TEST FAILED:`` line. A time-out (``make test
TEST_TIMEOUT=<s>``, 600 s by default) kills the run and counts as a failure,
as does a crash or a line of a list that cannot be read. Tests named in
``dv/known_failing.list`` still run; their failures are listed apart and do
not fail ``make test``. The last line is ``N passed, N failed``.

Each line of a passing test gives its wall-clock time and its CPU time, user
and system, of the simulator and everything it started.
``build/test/times.txt`` lists both figures for every test, the largest CPU
time first, and the summary names the CPU time of all tests and the eight
heaviest. CI prints that summary, which shows where the time of the test step
goes.

Tests run side by side, as many as ``TEST_JOBS`` gives (all cores by
default), and each job slot keeps the simulator's compiled build in a folder
of its own under ``build/test/.cache/``. Two runs that share such a folder make
the simulator compile again, so the folders are never shared. A free slot
takes the next test of the build it compiled last, or else the next test in
line, so the top-level tests of one build compile it at most once per slot
instead of once each. On release 1.1 that halved the CPU time of ``make
test``, because a top-level compile took longer than most top-level runs.
Lines with ``--random-init`` compile anew every time, since the simulator
keeps no two-state build. The top-level tests start first, those with the
most ``+run_cycles`` at their head, because they run longest.

The simulator adds the code of every run to the cache folder, and after two
to four top-level tests of one build it gave the folder up for good (at some
190 to 250 MB). Every later test in that slot then compiled from scratch.
The slot therefore keeps a copy of the folder as the first passing test of
a build left it (``slotN.kept``), and each later test of that build starts
from a fresh copy. On 21 short top-level tests of the default build, three
at a time, that took the CPU time of the tests from 708 s to 679 s.
