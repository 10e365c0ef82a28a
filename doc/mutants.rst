Mutants
=======

A mutant is a one-line fault planted in a copy of the RTL to show that a test
notices it. Every row of ``dv/mutants/mutants.tsv`` is such a deliberate test
bug. ``scripts/run_mutants.py`` copies the tracked tree to
``build/mutants/<id>/``, changes the one line there and runs the row's test
in that copy, so the product itself is never touched.

Drawing the rows
----------------

``scripts/draw_mutants.py`` draws the lines. For each unit it lists the RTL
lines that hold an operator it can change, outside declarations, comments and
assertions, and splits them into control lines (conditions and state,
handshake and counter registers) and data lines. ``shuf`` with a fixed
random source then draws half of the unit's share from each list, and the
first operator of a fixed list that applies to the line gives the fault:
``==`` and ``!=`` swapped, ``&&`` and ``||`` swapped, ``<`` to ``<=``, ``>``
to ``>=``, ``>=`` to ``>``, ``+`` and ``-`` swapped, ``1'b1`` and ``1'b0``
swapped, a ``!`` dropped, ``&`` and ``|`` swapped, ``'0`` to ``'1``.

The 30 rows are shared out by the amount of logic in each unit: four for the
deskew, three each for the encapsulator, the delineation, the register block
and the mapper, two for each other unit. The rows of a unit join CI in the
landing where the unit's own tests first pass. Rows are only ever added, and
a row leaves the table only if it does not build or its line is gone. The
runner finds a line that has moved since the draw by its text, if that text
is unique in the file.

The table was committed before its first run, with each unit's broadest test
in the test column. For a row that this test missed, the runner's ``--find``
option runs all the unit's tests in the mutant copy, and the test column was
changed to one that catches it.

Judging a run
-------------

A row is killed only by its testbench's own verdict: a failed check, a failed
assertion or the testbench's cycle watchdog. A build error is no kill, and
neither is the runner's wall-clock limit. A row that survives needs a new
test or a proof that it is equivalent. At most two rows may be waived, each
with its reason, in ``dv/mutants/waivers.tsv``. A survivor that is still
open is listed with its reason in ``dv/mutants/known_survivors.tsv``; it is
reported on every run but does not fail ``make mutants``.

Results
-------

The last full run (``make mutants``) gave these results.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Outcome
     - Rows
     - Rows by id
   * - Killed
     - 18
     - M05, M06, M08, M10, M11, M12, M13, M15, M16, M17, M18, M19, M20, M24,
       M25, M26, M28, M30
   * - Waived as equivalent
     - 2
     - M07, M14 (``dv/mutants/waivers.tsv``)
   * - Open survivors
     - 10
     - M01, M03, M04, M21, M22, M23, M27, M29, M31, M32
       (``dv/mutants/known_survivors.tsv``)

M02 and M09 left the table because the deskew and delineation changes
rewrote their lines, and M31 and M32 were drawn in their place. The open
survivors point at checks the tests lack: the exact Cm control law, the
deskew's active-member set, slew-down stop and per-path skew readout, and
short ramps. No equivalence proof was run for them.
