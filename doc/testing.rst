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
