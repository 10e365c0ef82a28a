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
test or a proof that it is equivalent. A row with its own proof in
``formal/mutants/`` (named after its id) is judged by that proof instead of a
test. At most two rows may be waived, each with its reason, in
``dv/mutants/waivers.tsv``. Any other survivor fails ``make mutants``.

Results
-------

The first 30 rows were drawn for release 1.0. M02, M09 and M23 left the
table because later changes rewrote their lines, and M31, M32 and M33 were
drawn in their place. The parity member added six rows, M34 to M39, drawn
with ``--since`` so that only lines added or changed by that work were
candidates: two each in the merge, the deskew and the resize control, one
control and one data line each. The automatic shrink added six more, M40 to
M45, drawn the same way from the lines that its RTL added or changed in the
resize control, the merge and the register block, again one control and one
data line each. The striping and the frame alignment drew none, since the
feature changed only a few of their lines. M46 to M49 were drawn the same way
from the lines that the rate recovery's cap and the deskew's two-path rule and
provisional hold added, and M50 and M51 from the lines that the hold of
transaction numbers added to the resize control after its split (drawn with
``--since`` at the split, so that the moved lines were not candidates).

The time-of-day transfer added M52 to M65, drawn with ``--since`` at the
parent of its first commit. Its unit ``bl_tod`` has three parts of about a
unit's size each, so the transmit half, the receive half and the arithmetic
were drawn as units of their own (``bl_tod_tx``, ``bl_tod_rx`` and
``bl_tod_arith``). The striper, the aligner, the merge and the register block
were drawn from the lines that the transfer added or changed in them. Each
got two rows, one control and one data line, except the aligner, whose three
candidate lines are all data lines, so both of its rows are data lines. The
striper's candidates include its reference fill, which was rebuilt as a tree
in the same work to make room for the time-of-day logic. The wrapper
``bl_tod.sv`` and the top level drew none, because each has a single
candidate line and the top level is reached by top-level tests only. The
register block was split after the transfer, and the split moved its
configuration sets into ``bl_csr_pm_cfg.sv``, where every line counts as
added. That file was therefore left out of the draw with ``--skip``.

Release 1.3.1 added M66 to M75, drawn with ``--since`` at release 1.3 from
the lines that its mends added or changed: two each, one control and one
data line, in the striper, the rate recovery, the resize control, the merge
and the deskew. The register block drew none, since only a comment of it
changed. M72 and M73 later left the table with the merge's word-slip flag,
whose lines they changed, and M74 with the placement's spare words.

The mends after release 1.3.1 added M76 to M84 on the lines that they added
or changed: two rows in the register block, one each in the requester, the
check and the merge, and four in the deskew control, where most of the
changes went. The register block's rows survived ``csr_pm_reset_pulse``,
the test named at their draw, and are judged by ``csr_pm_sticky_irq`` and
``csr_pm_counters``. M78 to M80, M83 and M84 were killed by the tests named
at their draw, M83 and M84 through assertions of the deskew control.

The placement retake and the exit from pacing of a path whose numbers jump
added M85 to M88 on the lines that they changed, three in the placement and
one in the deskew control. All four survived ``deskew_seq_jump_fwd_sweep``,
the test named at their draw. M85 is killed by ``top_dsk_seq_preset_back``,
M86 and M87 by new unit tests, and M88 is proved equivalent.

The table now stands as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Outcome
     - Rows
     - Rows by id
   * - Killed by a test
     - 71
     - M01, M03, M04, M05, M06, M08, M10, M11, M12, M13, M15, M16, M17, M18,
       M19, M20, M21, M24, M25, M26, M28, M29, M30, M31, M33, M34, M36, M37,
       M38, M39, M40, M41, M42, M43, M44, M45, M46, M47, M49, M50, M51, M52,
       M54, M55, M56, M57, M58, M59, M60, M61, M62, M63, M64, M65, M66, M68,
       M69, M70, M71, M75, M76, M77, M78, M79, M80, M81, M83, M84, M85,
       M86, M87
   * - Proved equivalent
     - 9
     - M07, M14, M22, M27, M48, M53, M67, M82, M88 (``make mutant-proofs``)
   * - Waived
     - 2
     - M32, M35 (``dv/mutants/waivers.tsv``)

The kills were checked row by row with the runner while the tests were
written, and the whole table runs in CI (``make mutants``).

The rows of the automatic shrink, of release 1.2.1 and of the time-of-day
transfer were run in the simulator with the test named in the table, each in
its own copy of the tree:

.. list-table::
   :header-rows: 1
   :widths: 8 40 22 30

   * - Row
     - Change
     - Test
     - Outcome
   * - M40
     - ``bl_resize``, ``&&`` to ``||`` in the REQ timeout, so a request
       times out in its first cycle without a NACK
     - ``resize_auto_paths_8p``
     - Killed, the automatic request ends TIMEOUT instead of DONE
   * - M41
     - ``bl_resize_check``, ``||`` to ``&&`` in the slope verdict, so every
       ramp fails the slope check
     - ``resize_auto_paths_8p``
     - Killed, the bring-up never ends
   * - M42
     - ``bl_reasm_report``, the far report of a frame in which no path passed
       reads all ones instead of zero
     - ``reasm_report_slow``
     - Survived the first run, killed after the testbench was changed
   * - M43
     - ``bl_reasm_report``, the far report's select skips path 0
     - ``reasm_report_slow``
     - Killed, the far report comes from the wrong path
   * - M44
     - ``bl_csr_pm``, ``&&`` to ``||`` in the shadow write, so any write or
       any shadow access writes the shadow
     - ``csr_pm_random``
     - Killed by an assertion of the unit
   * - M45
     - ``bl_csr_pm``, the members of a completed automatic shrink are ORed
       with the built paths instead of masked by them
     - ``csr_pm_random``
     - Killed, ``o_cfg`` differs from the model
   * - M46
     - ``bl_rate_rec``, a capped period sets the integrator to all ones
       instead of clearing it
     - ``rate_rec_hold``
     - Killed
   * - M47
     - ``bl_rate_rec``, ``&&`` to ``||`` in the stretched-frame flag, so
       every period counts as capped
     - ``rate_rec_hold``
     - Killed
   * - M48
     - ``bl_deskew_path``, the reset value of the delayed run start
     - none
     - Proved equivalent (see below)
   * - M49
     - ``bl_deskew_ctl``, ``&`` to ``|`` in the provisional hold, so R also
       waits in fixed latency
     - ``deskew_gap_hold``
     - Killed
   * - M50
     - ``bl_resize_hold``, ``==`` to ``!=`` in the number select, so an
       ending transaction holds every number but its own
     - ``resize_txn_hold_answered``
     - Killed
   * - M51
     - ``bl_resize_hold``, ``+`` to ``-`` in the hold length
     - ``resize_txn_hold_answered``
     - Killed
   * - M52
     - ``bl_stripe``, ``==`` to ``!=`` in the TM select, so TM goes out on
       every path but the time path
     - ``stripe_tod_8p_16``
     - Killed by an assertion of the unit on word 0
   * - M53
     - ``bl_stripe``, the senders of the time path loop to
       ``p <= NUM_PATHS``
     - none
     - Proved equivalent (see below)
   * - M54
     - ``bl_rx_align``, ``&&`` to ``||`` in the arrival strobe, so every
       written word strobes
     - ``rx_align_tod``
     - Killed, a strobe without a confirmed word 0
   * - M55
     - ``bl_rx_align``, the arrival strobe resets to one
     - ``rx_align_tod``
     - Killed, a strobe in reset
   * - M56
     - ``bl_reasm_report``, TD of a frame in which no path passed reads all
       ones instead of zero
     - ``reasm_report_slow``
     - Killed, TD differs from the expected path's
   * - M57
     - ``bl_reasm_report``, the far end's TD resets to all ones
     - ``reasm_report_slow``
     - Killed by an assertion of the unit (TD zero while the flag is low)
   * - M58
     - ``bl_tod_tx``, a time frame sets the departure flag instead of
       clearing it
     - ``tod_clean_8p``
     - Killed, TV set in a message without a departure
   * - M59
     - ``bl_tod_tx``, the mask of good paths starts all ones
     - ``tod_clean_2p``
     - Survived ``tod_clean_8p``, killed at two paths
   * - M60
     - ``bl_tod_arith``, ``o_busy`` inverted
     - ``tod_arith``
     - Killed
   * - M61
     - ``bl_tod_arith``, ``+`` to ``-`` in the bit counter
     - ``tod_arith``
     - Killed, the measurement never ends
   * - M62
     - ``bl_tod_rx``, ``==`` to ``!=`` in the step window, so a step while
       the arithmetic runs is forgotten a cycle later
     - ``tod_step_job``
     - Survived the ``bl_tod`` tests of its draw, killed by the steps
       inside a job of the newer ``tod_step_job``
   * - M63
     - ``bl_tod_rx``, the held second drop resets to one, so every receive
       reset counts a dropped message
     - ``tod_clean_8p``
     - Survived every ``bl_tod`` test, killed after the testbench was
       changed
   * - M64
     - ``bl_csr_pm_tod``, ``==`` to ``!=`` in the read select of
       ``TOD_ASYM``, so ``TOD_CTRL`` reads back wrong
     - ``csr_pm_tod``
     - Killed
   * - M65
     - ``bl_csr_pm``, ``|`` to ``&`` where the time-of-day registers join
       the configuration read, so they read as zero
     - ``csr_pm_tod``
     - Killed

M42 changes only the report that ``bl_reasm`` gives while its flag is low,
which the testbench did not compare. Such a report is never taken, but a
reader that ignored the flag would see RV set and every path failed, so the
unit now specifies a zero report with the flag low and the testbench
compares the report in every frame. No row of the six is waived.

M59 leaves the mask bits above NUM_PATHS set. At eight paths the loop
writes every bit, so only a build of fewer paths can see the row, and it is
judged by ``tod_clean_2p``, where the unit's assertion finds TM on a path
that is not good. M62 survived every ``bl_tod`` test at the time of its
draw, because none stepped the time while the arithmetic ran.
``tod_step_job``, which came to main soon after, does so and kills it. We
also made the testbench record every step it plants and fail a sample of an
end whose own time stepped after the sample's t1 and before the sample
appeared, which holds in every scenario. M63 counts a dropped message after
every receive reset, and no test had checked that clean lines drop
nothing. Neither end may now count a drop before a scenario plants its
fault, nor to the end of a scenario that cuts no message. M53 is proved
equivalent, and no row of the fourteen is waived.

Of the ten rows of release 1.3.1, M69 to M73 were killed by the tests named
at their draw. M66, the fullest running path taken as holding its head word
when its fill differs, survived the striper's report case, in which every
path pops in every cycle, and is killed by ``stripe_rejoin_shared``, whose
line holds ready for some cycles. M74 and M75 survived
``deskew_ref_dark_fixed`` and are killed by ``deskew_dr3_window_512`` and
``deskew_random``. M67 runs the tree of the fullest fill for one level more,
whose inner loop then has no pass, so it is proved equivalent like M53.
M68 updates the rate loop's starved flag at every step of an update but the
clamp. Its flag then differs from the RTL for a few cycles after each clamp
and after a refill, and that difference reaches the integrator only when
the first update after a refill from a clamped rate has a negative fill
error. No test reached that, including ``rate_rec_zero_outage`` and
``rate_rec_zero_outage_r80``, which refill from a clamped rate. The unit
now asserts that the flag changes only at a clamp or in a fill, which is
its rule, and ``rate_rec_zero_slots`` kills the row through that assertion.

M81 and M82 survived every deskew unit test. M81 leaves ``lead_wait_r`` at
zero, so a path may lead in the three cycles after a placement, while the
compare stage still holds the estimates of the old offsets. The reference
cannot lead then in any case, because a placement in fixed latency starts
its relock check, so the row only shows when R is placed from another path.
``deskew_fixed_realign_moved`` does that at four paths. The line delays of
paths 1 and 3 rise by 53 and 39 cycles, so both pause in lock, then the
reference goes dark and software realigns. R is placed from path 0, whose
estimate is more than the guard ahead of both paused paths as long as
their old offsets are compared. With the row, path 0 leads at once and
loses its offset, and it is not measured again while it stays locked. Once paths 1 and 3 go dark as well, R
has no pacing path left, the link realigns and alignment then waits for
good. The test asks for exactly one realignment for the command and for
path 0 to pace R alone, valid and at the latency of the first alignment.

M82 no longer clears the no-pair count on a reset or a realignment alone.
Both also clear ``placed_r`` and ``aligned_r``, so the two counts can differ
only in the next cycle. The realignment that reads the count is gated by
``placed_r`` then, and ``!aligned_r`` clears both counts at the following
edge. The row is proved equivalent (see below).

M85 holds the placement's watch registers at zero outside reset, so a
placement is never taken again when a path it uses moves.
``top_dsk_seq_preset_back`` kills it.

M86 keeps the offset of a path that unlocks unless it is also out of range.
A path that comes back after an outage writes its first word off its count,
which raises ``o_relocated`` and drops the offset in any case, and in fixed
latency a path that fell late while its line was dark is out of range when
it unlocks. So the row only shows for a line that holds its words past the
watchdog and goes on at a word 0, in fixed latency with its margin above the
guard all the while. ``deskew_relock_offset_held`` does that on path 2,
whose line comes back 320 cycles longer. With the row it keeps the offset it
had before, and once the other paths have gone dark R waits for its
estimate, so the latency rises from 810 to 1,130 cycles. The relock on a line 100
cycles shorter with lost words (``deskew_relock_offset_two``) does not show
the row, because the first word drops the offset.

M87 reads the snapshot check only in PL_WAIT. There it holds the start of a
placement for the cycle of a move and the one after, and a move during the
placement is missed. The last path that a jump reaches sets off the
realignment with its word 0, so the move of its run start is missed when its
word 1 comes three cycles or more after its word 0. At r = 1 that never
happens. ``deskew_seq_back_split_pair`` holds that word back for three cycles
at r = 3/4 after a backward jump of 172 frames. With the row, R is placed at
the frame after the last path's old count, 172 frames ahead of
every path, which ``a_place_near`` of the placement flags, and no row leaves
within the twelve frames that the test allows. A forward jump leaves the old
run start behind the new ones, which the placement then ignores, so it
cannot show the row.

M88 starts the watch set at all ones. The set is loaded in every cycle of
PL_WAIT and read only outside it, and a reset puts the placement in
PL_WAIT, so the row is proved equivalent (see below).

Equivalence proofs
------------------

Some survivors change no output at all, and no test can catch them. We show
such a row equivalent with a miter proof: the unit and its mutant copy sit
side by side on the same free inputs, reset is asserted in the first cycle
and free after it, and every output of the two must agree in every later
cycle. ``make mutant-proofs`` runs one proof for each
``formal/mutants/m*.sby``. The script ``formal/mutants/run_proofs.py`` applies
the row of that id to a copy of its file under ``build/mutant_proofs/``,
with the mutant runner's own code and the table's old and new text, and
renames the copy's module with a ``_mutant`` suffix so that both load into
one design. A counterexample, an undecided induction, an error or a run over
240 s fails the target, which ends with ``N passed, N failed``.

We tried eqy first. It cuts both designs at registers of the same name and
proves each part alone, so it fails where the argument spans registers. On
M22 it proved 128 of 129 parts but not ``kt_acc_r``, whose reset value
differs and is hidden only by ``started_r`` and the frame starts. On M27 it
proved 56 of 58 but not ``rate_q8_r`` and ``step_over_r``, because the cut
at ``tf_r`` loses the fact that ``tf_r`` is never 0. A miter that only
compares outputs does not close by induction either, because the induction
may start from a pair of states that disagree in a register which stays
hidden for any number of cycles (a frame period that never ends, for
example). ``abc pdr`` on the plain M27 miter had not finished after ten
minutes. Each miter therefore also asserts that the registers of the two
copies agree, and for a register that may differ, the condition under which
it agrees. These assertions are proved along with the outputs, so they add
no assumption. Registers without a reset start from their own power-up
values in each copy, and are compared only in the cycles that read them.

M07 and M14 need no such argument, because the mutant's registers follow the
original's exactly. Their miters are built in the proof script rather than
in a wrapper: ``expose -dff`` turns every register of both copies into an
output, ``miter -equiv`` compares all outputs, and ``setundef -init -zero``
starts both copies from the same state. Induction then closes in one step,
and since that step holds from any state in which the registers agree, the
zero start loses nothing. Memories are mapped to registers first, so the
prefetch FIFO of the encapsulator is compared too.

The M14 copy does not build as it stands. Slang stops on it with::

   bl_csr_pm_mutant.sv:548:28: error: cannot refer to element 18 of 'logic[17:0]' [-Windex-oob]
   bl_csr_pm_mutant.sv:550:30: error: cannot refer to element 18 of 'logic[17:0][31:0]' [-Windex-oob]

Its proof reads the copy with ``-Wno-error=index-oob``, which keeps both
lines as warnings. The selects past the vectors then read nothing and write
nothing, as the language defines, and the extra counter drives no output
and is removed before the miter is built. Note that the proof is of the
mutant as the language defines it, and a tool that keeps the error will not
build the row at all. M07 builds without a warning, since the index of the extra pass is only
known inside the loop.

M48 is built the same way, with three differences. Every register except
``start_d_r`` is exposed, and the induction takes two steps, because one step
may start with ``start_d_r`` apart and ``confirmed_d_r`` set. After two steps
``start_d_r`` either holds the agreeing ``start_r`` of the cycle before or was
reset together with ``confirmed_d_r``. The deskew buffer would be far too large
as registers at the default depth, so its read register is cut to an input
that both copies share. Nothing that drives the RAM reads ``start_d_r``, and
every register on its write and read side is compared, so both RAMs see the
same requests and return the same data. The proof assumes that the two RAM
arrays power up with the same contents.

M53 is built like M07, with one addition. The striper's eight path FIFOs
as registers made the proof run for minutes, so the read data of each FIFO
is cut to an input that both copies share and the arrays drop out. Unlike
M48, the proof does not rest on an argument that the write side is the
same. Each FIFO's push and write data are compared as outputs, and its
pointers are among the compared registers, so the proof itself shows that
both copies write the same words to the same places and read the same
places. It assumes that the FIFO arrays power up alike.

M82 is built like M48, with every register but ``starve_r`` compared, and
at the formal size (two paths, 16-word frames, a 32-word buffer), where the
deskew control holds no memory. Leaving the count out is not enough here.
The induction may then start with the two counts apart while R is placed,
and the difference would show only once one of them reaches STARVE_CYCLES,
32 cycles on. The small module ``bl_mut_deskew_ctl`` is therefore bound into
both copies. It gives the count whenever ``placed_r`` or ``aligned_r`` is
set, and zero otherwise, and this view is compared as an output too. The
induction then closes in one step.

M88 is built like M82, with every register of the placement but
``watched_r`` compared, at the default size. The induction may start with
the two watch sets apart while a placement is under way, so the small module
``bl_mut_deskew_place`` is bound into both copies. It gives the watch set
outside PL_WAIT and zero in it, and this view is compared as an output too.
The induction then closes in one step.

M82 uses the formal size, and the other proofs the default build's
parameters (eight paths, 512-word frames, a deskew buffer of 4,096 words).
All run with ``smtbmc bitwuzla`` in mode ``prove``, which closed M22 in a
quarter of the time that yices took. The times are for one proof alone on
the shared machine under load, except M07, M14, M48, M82 and M88, which are from
a run of ``make mutant-proofs`` with two proofs at a time. M07 spends most of its time in the induction step.

.. list-table::
   :header-rows: 1
   :widths: 8 30 44 9 9

   * - Row
     - Change
     - Why no output changes
     - Induction length
     - Time
   * - M22
     - ``bl_gmp_ctl``, ``kt_acc_r`` resets to all ones instead of zero
     - The accumulator's value from before the first frame start reaches only
       ``kt_meas_r`` at that start and ``kt_diff_r`` from it. That first
       measurement is dropped, ``kt_avg_r`` is loaded from the second one, and
       ``kt_diff_r`` is rewritten from an agreeing measurement before
       ``kt_init_r`` lets it be used.
     - 2
     - 12 s
   * - M27
     - ``bl_rate_rec``, ``rate_raw_r <= 0`` instead of ``< 0`` in the DDA clamp
     - At a raw rate of exactly 0 both arms load a rate of 0 and a step of
       minus the modulus. They would differ only at a modulus of 0, and
       ``tf_r`` never falls below FRAME_WORDS.
     - 1
     - 3 s
   * - M07
     - ``bl_encap_pace_pack``, the word rotation loops to ``q <= BEAT_WORDS``
     - The extra pass writes ``rotated[BEAT_WORDS]``, past the end of the
       packed array, which is no write. The rotated words are unchanged.
     - 1
     - 96 s
   * - M14
     - ``bl_csr_pm``, the block counters loop to ``i <= BLOCK_CNTS``
     - The extra counter reads its event from past the end of ``block_evt``
       and writes its count past the end of ``block_count``, so it has no
       input and drives nothing.
     - 1
     - 17 s
   * - M48
     - ``bl_deskew_path``, ``start_d_r`` resets to all ones instead of zero
     - ``start_d_r`` is rewritten from ``start_r`` in every cycle after
       reset. Its only reader is ``run_ok``, which also needs
       ``confirmed_d_r``, and that is zero in the cycle after reset.
     - 2
     - 3 s
   * - M53
     - ``bl_stripe``, the senders of the time path loop to
       ``p <= NUM_PATHS``
     - The extra pass reads past the last path and writes
       ``o_tod_sending[NUM_PATHS]``, past the end of the vector, which is no
       write. Nothing inside the unit reads ``o_tod_sending``.
     - 1
     - 49 s
   * - M82
     - ``bl_deskew_ctl``, the no-pair count is cleared on
       ``!i_rst_n && realign`` instead of ``!i_rst_n || realign``
     - A reset or a realignment also clears ``placed_r`` and ``aligned_r``,
       so the counts differ at most in the cycle after, when the
       realignment that reads the count is gated off, and ``!aligned_r``
       clears both at the next edge.
     - 1
     - 3 s
   * - M88
     - ``bl_deskew_place``, ``watched_r`` resets to all ones instead of zero
     - ``watched_r`` is loaded in every PL_WAIT cycle and read only by the
       snapshot check outside PL_WAIT. A reset puts the placement in
       PL_WAIT, which it leaves one cycle later at the earliest, with the set
       loaded from the same inputs in both copies.
     - 1
     - 1 s

As a check that the miters can fail, the same set-up was run on M21 and
M28, which do change their unit's behaviour. Neither passes: the induction
is undecided, and a bounded run finds registers of the two copies apart at
step 4 (M21) and step 2 (M28). The script of M07 and M14 was checked the same
way on M06 and M13, which tests kill. M06 fails at step 0, and the induction
of M13 fails, with a bounded run finding the copies apart at step 1. The M48
proof was run with ``confirmed_d_r`` dropped from ``run_ok`` in the mutant
copy, and again with both ``confirmed_r`` and ``confirmed_d_r`` dropped from
``run_ok`` in both copies, so that only the reset value differed. Both
inductions fail, and bounded runs find ``o_valid`` apart at step 3 and at
step 2. The M53 proof was run with the row's line changed so that the
first state compare reads ``!=``, which alters ``o_tod_sending``, and again
with the stuff word inverted on a line that only feeds the FIFOs. The first
fails in the base case and the second in the induction, so the cut FIFO
reads hide no difference in what is written.
The M82 proof was run with ``!aligned_r`` also dropped from the row's line,
so that the mutant's count runs on before a placement. The induction fails,
and a bounded run finds the two views apart at step 33, the first placement
after reset. With the view taken only while ``placed_r`` and ``aligned_r``
are both set, and with no view at all, the induction fails as well.
The M88 proof was run with the PL_WAIT term dropped from the snapshot check
in both copies, so that the check reads the watch set in the cycle after a
reset. The induction fails, and a bounded run finds ``place_r`` apart at
step 2, where the mutant stays in PL_WAIT for a path that moved. Comparing
``watched_r`` directly without the view, a bounded run finds it apart at
step 1. With neither, the induction fails while a bounded run to step 30
passes.
