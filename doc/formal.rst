Formal proofs
=============

We prove the properties that simulation is most likely to miss on the formal
build: two paths, 16-word frames and a 32-word deskew buffer. The parity
rebuild and the decision of the automatic shrink are proved at four paths. Each proof is a
SymbiYosys task on a small harness in ``formal/`` that instantiates the units
as they are, drives them from free inputs under stated assumptions and checks
immediate assertions. Every property is also written as a concurrent SVA
assertion in the same harness, and the harnesses run with random stimulus in
the simulator as the tests of ``dv/unit/formal_sva/``.

Most proofs here are bounded model checks. A bounded proof shows that no trace
of up to the stated number of cycles from reset breaks a property, and says
nothing about longer traces, so every depth below is given with the point of
the traffic that it reaches. The tasks run by PDR (``abc pdr``) are unbounded:
they hold for traces of any length. So does the deskew's ``rows`` task, which
is proved by k-induction.

Running the proofs
------------------

``make formal`` runs ``formal/run_formal.sh``, which runs every task of every
``formal/*.sby`` file, four at a time (``FORMAL_JOBS``), and writes the work
folders and logs to ``formal/`` in the build folder (``build/formal/`` by
default). Each passing task is reported with its
mode and reach, for example ``bmc depth 44``, ``prove`` or ``cover, reached at
step 60``, its wall-clock time and its CPU time with the solvers included.
The run ends with the CPU time of all tasks and the line ``N passed, N
failed in S s``. A
failed property, an error, an undecided result or a run that exceeds
``FORMAL_TIMEOUT`` seconds (1,800 by default, because CI runs the proofs
beside the coverage builds) counts as a failure, and the
script then exits non-zero. A task named in ``formal/known_failing.list`` is
run with a limit of 120 seconds and reported as known, whatever it does,
and does not fail the run. The list is empty at present.

The proofs need SymbiYosys, Yosys with ``read_slang``, Yices and ABC.

How the harnesses see the data
------------------------------

Only the order of entities matters to these properties, never their contents,
so each harness gives every entity a small tag in its low bits and leaves the
other bits zero.

The mapper harnesses give entity n of the container the tag ``{n, n == T, 1}``:
bit 0 marks a data entity (the stuff entity is all zeros), bit 1 is set on the
entity whose index equals a symbolic value T chosen at reset, and the index n
sits above. The proof only looks at bits 0 and 1. If the entity with flag set
leaves at place T of the data stream, and no other entity leaves there, for
every T, then the stream out equals the stream in: nothing is lost, repeated
or moved. Simulation compares the whole tag of every entity.

The deskew harness writes its path index and the low ten bits of the word's
``{seq, word}`` position into every word, so a word read at pointer R must
carry R and its own path index.

The large arrays are the main cost of these proofs, so the harnesses replace
the flop array under ``bl_ram_sp`` with a proof model,
``formal/bl_fv_ram_flops.sv``. It keeps only the tag bits of every 128-bit
entity. With ``FV_RAM_ROWS`` it keeps 16 rows and folds the address, which is
exact while the user holds fewer than 16 unread rows, and the mapper harnesses
stop the container (and start the demap reads) before that. With
``FV_RAM_REBUILD`` (deskew) a row keeps the tag of its first word alone and
rebuilds the second as the following position, and every write is asserted
to hold exactly such a pair. The units themselves are read unchanged, with
``SYNTHESIS`` defined so that their own concurrent assertions stay out of the
proof.

Resize harness
--------------

``formal/bl_fv_resize.sv`` puts two ``bl_resize`` ends back to back. Each end
has its own frame ticker, with a free frame length of 16 to 18 cycles and its
own sequence numbers. A channel per direction takes both messages of a frame
(request and response channel) in the cycle after the frame start and hands
them to the other end at a free cycle before the next one. Each message can
be lost on the way, except that at most two request-channel copies in a row
are lost. That is the switch lead, so one of the lead + 1 copies of SWITCH
that precede frame S gets through. Commits are free at both ends, with at
most 3 slots, any member mask of the two paths and a slope of 256, 128 or 64,
and with any parity field on path 0 or 1 whose reserved bits are zero.
Each end's receive parity in force (``i_rx_parity``) is the far end's
``o_par_old``.
The receive lock and window inputs are free in every cycle. The settings are
fixed: ``resize_timeout`` T = 4 frames, ``switch_lead`` L = 2,
``slots_per_path`` = 183, ``cm_step_max`` = 64 and both paths enabled. All
ports of both ends are hooked up in the one instantiation inside ``g_end``.

Each end also takes free failure reports. The report and its flag are free
in every cycle and are read with every frame that the end receives, and
``auto_en`` and ``auto_holdoff`` are free in every cycle. ``auto_slope`` is
256, 128 or 64. So the decision of either end can fail any member or the
parity path from the first received frame on, and the requester takes
automatic targets and preempts open reconfigurations, its own and
software's, whenever the reports make it.

The harness follows each direction with a few reference registers. A
transaction is one reconfiguration, from the cycle in which the requester
leaves idle to the cycle in which it returns. BUSY no longer marks it,
because BUSY also stays high while an automatic request is due and cannot
start yet. The harness records the old slots (with the fraction that a
stopped ramp can leave), members and parity field, the target (from the
commit, or from the decision's outputs in the cycle that the requester took
them) and the bound T + 2L + R + C + 1. R = ceil(256 × D / slope) for a
change of D slots, taken in the unit's fixed point, and C is the number of
frame starts that the commit check can span at the shortest frame. The check
of a commit answers 22 cycles after it. The check of an automatic request
starts in the cycle after its target is taken and answers 23 cycles after
that, so C is 2 for both at frames of 16 cycles, and at frames of 22 cycles
it is 1 for a commit and 2 for an automatic request. The harness
counts the frame starts of the request from the cycle after the commit,
including the one on which the request ends, and clears the count while the
requester is idle. The request must have ended by the frame start whose
number is the bound, so the count must stay below the bound while the
request is open.

A preemption is followed as well. From the cycle after the unit preempts the
open request, the harness counts its frame starts, and the request must have
ended by the (L + 2)-th. A request preempted in its commit check is aborted
when the check ends, at most C frame starts after its commit, and one that
has sent REQ or PREQ but taken no ACK is aborted at once. An armed S or E
comes at most L + 1 frame starts after the preemption, and L + 2 when the
ACK or the last ramp step came in the same frame and the arming waits for
the next frame start. The stop of a ramp is fixed at the
first frame start after the preemption. A running ramp therefore takes its
steps at the first two frame starts after the preemption, the second being
the one it showed at the first, and stops there. Before S the ramp stops at
S, or at the frame start after S when S is itself the first.

Every new REQ or PREQ opens an epoch, a small count kept in the harness, and so
does a request that takes over a preempted request's number with another
type or argument. The messages
in the channel and the far end's record carry the epoch that they belong to,
so a message of an older request can be told from one of the open request even
when the 4-bit transaction numbers have wrapped.

Both ends are the same unit with the same settings, so the proofs check
direction 0 (requester of end 0, responder of end 1) and let end 1 request
freely at the same time. The simulation checks both directions.

Each unit compares sequence numbers modulo 2^16 only, so one start of each
ticker stands for all, and the proofs start end 0 at 0xFFF8 and end 1 at
0x7FF0. Simulation starts both at random.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Run
     - Property
     - Harness and assumptions
   * - ``gmp_map_count`` task ``count``
     - Every frame's rows carry exactly Cm data entities. Lanes at and above
       the frame's member count carry stuff, and the first row of every frame
       is flagged.
     - ``bl_gmp_map`` with free container beats and free JC loads (Cm ≤ P,
       mask within the two paths, at most two JCs queued). Rows are taken
       every cycle. The entity keeps only its data marker.
   * - ``gmp_map_count`` task ``order``
     - Data entities leave in container order, none lost or repeated: the
       tracked entity leaves at its own place for every T.
     - As above, with the full tag marker and flag kept.
   * - ``gmp_map_count`` task ``order_stall``
     - The same order property under back-pressure.
     - Row ready is free, and the lane values of the sigma-delta rule are cut
       to free values, so the order must hold for any pattern of data lanes,
       not only the rule's.
   * - ``map_demap``
     - The demapper's beats are the container stream the mapper was given,
       with no error flag, and each frame is demapped with the Cm that was
       sent.
     - Mapper rows go straight into ``bl_gmp_demap`` with their frame's JC,
       with two idle cycles between frames for the overhead words. Rows are
       taken every cycle otherwise, no JC is lost, demap reads are free.
   * - ``stripe_deskew`` task ``place``
     - Every word that ``bl_deskew`` passes as valid is the word of that path
       at the read pointer, and rows leave in pointer order except across a
       realignment.
     - ``bl_deskew`` alone with one free writer per path. Each writer writes
       consecutive positions, both paths are locked from the first cycle in
       minimum-latency mode, guard 2. Path 0 starts in a fixed frame at any
       word and path 1 at any skew within DESKEW_WORDS − 2 × guard − 6 = 22
       words of it, and both write at free cadences.
   * - ``stripe_deskew`` task ``rows``
     - The same two properties at every depth, with the invariants that make
       them inductive (see `What is cut`_).
     - The same writers, each from any start and at a free cadence, so the
       skew has no bound at all. Each path locks and unlocks at free cycles,
       and the merge can ask for a realignment in any cycle. The latency mode
       and ``lat_words`` are free, guard 2. The placement's result is free.
   * - ``stripe_deskew`` task ``cover``
     - A row with both paths valid leaves the deskew, once with path 1 behind
       and once with path 1 ahead.
     - Path 0 at word 3 of the frame of ``place``, path 1 22 words behind or
       ahead of it, both writers writing every cycle.
   * - ``stripe_deskew`` task ``rows_cover``
     - The same two rows.
     - The assumptions and cut points of ``rows``.
   * - ``stripe_deskew`` task ``gaps``
     - The two properties of ``rows`` at every depth (k-induction at depth
       6) while the writers also flag pauses and word 0 confirmations at free
       cycles, so a provisional run and the kept range of the run before a
       pause never pass a stale word.
     - As ``rows``, with the pause and confirmation flags free.
   * - ``stripe_deskew`` task ``jumps``
     - Every placement in minimum latency puts R at or ahead of the anchor's
       write position less the guard (bounded, depth 53, which reaches a
       placement after a realignment).
     - The writers of ``cover`` (path 1 22 words behind or ahead of path 0,
       both writing every cycle), except that after the last word of any
       frame each writer may go on at any sequence number, on its own, as
       after a preset at the far end. The realignment is free once R is
       placed, and the read pointer is free, so the placement sees any old
       R. The row checks are left to the other tasks.
   * - ``stripe_deskew`` task ``jumps_cover``
     - A placement with the two paths on either side of a jump, and one
       after a placement that a jump voided, each also after an earlier
       placement.
     - The assumptions of ``jumps``.
   * - ``resize_handshake`` task ``held``
     - One request at a time per direction: while the request channel shows
       REQ or PREQ the requester is busy, in REQ the type and argument match
       the target taken from the commit or the decision (PREQ with the
       target parity field and the members in force for a parity change, REQ
       otherwise), outside REQ the channel repeats the request preempted
       there unchanged, and the transaction number does not change, across
       a takeover included. A request leaves the channel only for SWITCH or
       ABORT of its own number. An abort (NACK, timeout or a preemption
       before the ACK) never follows a named switch frame.
     - The resize harness above. Proved by induction with the invariants of
       `Proving the bound`_.
   * - ``resize_handshake`` task ``takeover``
     - After a preemption in REQ with no answer taken, the request channel
       sends no ABORT of the held number before the automatic request's REQ
       or PREQ of that number, unless the number was given up first: the
       decision cleared while idle, the automatic target not sent, the
       automatic check refused, or the kept timeout run out in the check.
     - The resize harness above. Proved by induction with the invariants of
       `Proving the bound`_ and those of `Takeover of a held number`_.
   * - ``resize_handshake`` task ``answers``
     - The requester takes an answer (matching in type bit, number and
       echo, ACK or NACK alike) only from the far end's record of the open
       request, and the far end closes on SWITCH only from the request
       it answered, so it never believes a switch that was aborted. An abort,
       a preemption before the ACK included, leaves the slots, the members in
       force and the schedule as they were at the commit, and the parity
       field in force as well.
     - The resize harness, with frames of 8 to 18 cycles (the unit's own
       spacing limit is 8) and two more cut points to reach a handshake
       early (see `What is cut`_).
   * - ``resize_handshake`` task ``frame``
     - Both ends switch on the named sequence number: the requester switches
       exactly at the frame S it named, and when frame S reaches the far end
       the responder knows that S.
     - As ``answers``.
   * - ``resize_handshake`` task ``cover``
     - A handshake that ends in DONE, one that ends NACKED, one that ends
       in TIMEOUT, and a PREQ that ends with any result (reached at step 30;
       a PREQ that the far end accepts needs members in force first, which
       is beyond the depth).
     - As ``answers``, with the reports and ``auto_en`` tied low, as before
       the automatic shrink.
   * - ``resize_handshake`` task ``cover_auto``
     - An automatic request that starts, and a request that a preemption
       aborts.
     - As ``answers``, with end 1 only answering (no commit, ``auto_en``
       clear), every path locked and in the window, and a channel that loses
       nothing and delivers at the frame starts. That narrows the search but
       not the unit at end 0.
   * - ``resize_handshake`` task ``bound``
     - Every handshake, from a commit or from the decision, ends (DONE,
       REFUSED, NACKED, TIMEOUT or PREEMPTED) by the (T + 2L + R + 3)-th
       frame start after its commit, and a preempted one also by the
       (L + 2)-th frame start after the preemption.
     - The resize harness above, with frames of 16 to 18 cycles. Proved by
       induction with the invariants of `Proving the bound`_.
   * - ``resize_handshake`` task ``bound_long``
     - The same with the product's bound, T + 2L + R + 2 frame starts, for
       commits, and T + 2L + R + 3 for automatic requests, whose check can
       span two frame starts of 22 cycles.
     - As ``bound``, with frames of 22 to 31 cycles, so that the check of a
       commit spans one frame start.

Every harness holds reset in the first cycle only. The mapper harnesses also
exclude traces in which the mapper reports an overflow or an underflow of the
GMP buffer, because an underflow sends stuff in a data place by design.

What is cut
-----------

The stripe, the line and the two aligners are not in the deskew proof. The
whole chain did not fit in a bounded proof of a few minutes, and we replaced
it with free writers that write what the aligners would: consecutive
``{seq, word}`` positions of one stream, at any skew.

The deskew's first aligned row leaves 60 cycles after reset at this size,
because the read pointer R is placed some 32 words ahead of the latest path
and waits for it. Bounded proofs get little past that point in minutes. With
the write positions free, both ABC's ``bmc3`` and Yices stall around step 45,
and PDR had not converged after 12 minutes. With path 0 at one start and only
the skew free (±22 words, both paths written every cycle up to step 50),
``bmc3`` reached step 60 in 215 s and then took over two minutes a step. So
``place`` proves the symbolic start to depth 44, which covers lock, placement
and the wait for every skew and cadence, and ``rows`` proves the rows by
k-induction.

The induction assumes the properties in six cycles in a row from any state
and proves them in the next. The two properties alone are not inductive,
because a state that no run reaches (a RAM row holding an older word, say)
passes them for six cycles and fails later. The harness therefore states
invariants that tie the state to the writers, and ``rows`` proves them
together with the properties:

* For each path, the held first word of a pair, the run (start, length and
  write position) and the writes still in the pipeline agree with the
  writer's position.
* Each path's RAM holds the last pairs of the run, at most 16, below the
  oldest pending write. The harness counts the pairs written since the run
  began, because the design keeps no such count.
* Each stage of the write pipeline holds its pair for its own row, and a
  write waits at most one slot.
* A read in flight is of a pair that the RAM holds, the buffer reads row R in
  the slot after the request, and the data read is the pair at R.
* R is even, R + 2 and R + DESKEW_WORDS move with it, R is never placed while
  it runs, and between realignments every row follows the row before.

A read issued in the cycle of a realignment is dropped without moving R, so
the pointer invariants hold for reads that are still live only. A depth of 4
was not enough for the pointer order, and 6 closes. The row proof also cuts
these signals of ``bl_deskew`` to free values:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Signal
     - Why it can be freed
   * - ``u_ctl.u_place.place_r_pos``, the position at which R is placed
     - Assumed to be a frame start, which every placement the design computes
       is. A free one puts R anywhere, ahead of, among or behind the paths.
   * - ``u_ctl.u_place.delay_r``, the latency D, and ``u_ctl.u_place.place_ok_r``, the
       fixed-latency wait
     - The pacing and the window edges then take any offset from R, and a
       placement can be refused and retried.
   * - ``u_skew.o_fit_members`` and ``u_skew.o_fit_standby``, the skew checks
     - They only decide holds and alarms. Free values add holds, alarms and
       realignments.

Each free value only adds behavior, so the properties hold for the placement
that the design computes, and the placement's arithmetic on 20-bit positions
stays out of the proof. Because R can be placed anywhere and the writers can
be any distance apart, ``rows`` covers every skew, not only the window of
DESKEW_WORDS − 2 × guard = 28 words at guard 2,
both latency modes and every order of locks, unlocks and realignments.
``rows_cover`` shows that rows with both paths valid still leave under these
assumptions, and ``cover`` shows it for the placement that the design
computes.

The row proof leaves out a frame whose identifiers disagree, which ends a
run, because the harness checks no identifiers and its writers never break a
run. Pauses, which also end a run, are covered by the ``gaps`` task. The deskew unit tests cover it, and their testbench compares every valid
word with the word that was sent.

The ``jumps`` tasks check the placement alone, so the harness leaves the row
checks out of them and the RAM drops out of their proof. With path 1 at any
skew the bounded run took 9 minutes or more to reach step 40, even with both
writers writing every cycle, so the writers start from the two starts of
``cover`` and write every cycle, and the latency mode is tied to minimum
latency, which takes the fixed-latency logic out of the proof. Two signals
of ``bl_deskew`` are cut to free values:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Signal
     - Why it can be freed
   * - ``u_ctl.realign``, the realignment
     - Assumed only while R is placed, as the design has it. A free one
       realigns in any cycle, as the command, the merge, the loss of every
       pacing path or a starved R can, and the first placement after a
       realignment comes at step 52.
   * - ``u_ctl.ptr_r``, R
     - The placement reads R only for the base of the snapshot, which the
       anchor's margin adds back, and for the rule that R never moves back,
       which only moves the new R ahead.

The count and order proofs take a row every cycle, and the stall proof frees
the lane values, so the rule itself (which lane of which row carries data) is
only checked in simulation. The map-to-demap proof takes rows every cycle and
loses no JC, and the demapper's handling of a lost JC is left to its unit
tests.

The resize proofs cut these signals of both ends to free values:

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Signal
     - Tasks
     - Why it can be freed
   * - ``holding_r``, the hold-off after a transmit reset
     - all
     - The harness has no transmit reset after the first cycle, so no answer
       from before a reset exists. A free hold-off only allows more requests.
   * - ``u_check.pass_r``, the commit check's verdict
     - all
     - Every commit the harness can make passes the checks (at most 3 slots
       on 183/16 slots per member, a slope step of at most one slot on frames
       of at most 31 cycles). A free verdict adds refusals.
   * - ``started_r``, the end of the bring-up
     - ``answers``, ``frame``, both covers
     - The bring-up and the hold-off would put the first handshake some 500
       cycles after reset. A free flag lets any commit open a handshake or
       apply directly as a bring-up. A bring-up sends no message and is not
       followed by the epoch checks.
   * - ``u_check.iter_r``, the check's shift-and-add count
     - ``answers``, ``frame``, both covers
     - The check still runs its steps and ends once per commit, but its
       middle step can take any number of cycles instead of 16.

Cutting a signal to a free value only adds behavior, so a property that
holds with the cut holds without it. The ``answers``, ``frame`` and both
cover tasks also run frames of 8 to 18 cycles, which contains the 16 to 18 of
the other tasks. They are not used for the bound, because the 22-cycle commit
check can then span three frame starts.

One more signal is cut and then assumed, which narrows the behavior instead:

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Signal
     - Tasks
     - Assumed
   * - ``u_check.slope_ok_r``, the check's slope verdict
     - all
     - True. Every slope of the harness passes the slope check at frames of
       at most 31 cycles, since 25 × 256 × 31 is far below
       (``cm_step_max`` − 8) × 9 × 2^13, so this is what the check gives.
       Without the assumption the induction starts from states in which the
       check's product is out of range and the automatic slope is halved.

The halving of the automatic slope is therefore not reached in the proofs,
and the resize unit tests cover it.

Every resize task assumes that the next transaction number is free
(``next_held`` of the requester low). With a timeout of 4 a hold lasts 24
frame starts, and the 15 other numbers cannot be used in that time at
these frame lengths, since each takes a commit check and an answer, a
preemption and a second check, or a timeout. We did not prove that bound, so
the assumption stands as a cut. Without it the induction starts in an
automatic check that waits out a hold, which breaks the bound invariants.
The hold itself is checked by the assertions of ``bl_resize_hold`` and by
the ``resize_txn_hold_*`` unit tests, which also compare ``TXN_HELD`` with
the testbench's own hold in every resize test.

The model check of the resize protocol document (``make model``) covers the
handshake with transmit and receive resets, which the proofs here leave out.

Proving the bound
-----------------

No bounded run reaches the end of a long request. The longest one of the
formal build takes 23 frame starts, some 400 cycles. PDR had not decided the
property after 9 minutes, nor an earlier, false form of it after 25 minutes
(see `Simulation of the same properties`_). So the ``bound`` tasks use
k-induction at depth 8, and the harness asserts a set of invariants beside
the bound, which are proved with it. The main ones compare the frame starts
f that a handshake has had with the most that its phase can still take. A is
the number of frame starts up to the armed switch frame, that one included,
and C is that of the request, commit or automatic.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Phase
     - Invariant
   * - CHECK
     - f ≤ C, and the frame starts counted fit, at least 16 cycles apart,
       into the cycles that the check has run. The harness reads those cycles
       from the state of the check (3 to settle, 1 to wait, 16 to multiply,
       1 to decide and 1 with the result, and for an automatic request 1
       before the check starts).
   * - REQ
     - f + ``timer_r`` ≤ T + C, and the timer is at zero only while the
       arming of S waits, at most two cycles after a frame start.
   * - SWITCH
     - f + A ≤ T + C + L + 1, with A from 1 to L + 1.
   * - RAMP
     - f + the steps left ≤ T + C + L + R.
   * - REMOVE
     - f ≤ T + C + L + R until E is armed, then f + A ≤ the bound.

After a preemption, with p the frame starts since it, the phases add these:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Phase
     - Invariant
   * - CHECK
     - p ≤ f, and f ≤ C holds as above. The check still runs.
   * - REQ
     - The ACK was taken and the arming waits, p ≤ 1, and p = 1 only within
       two cycles of a frame start.
   * - SWITCH
     - p + A ≤ L + 2, with one frame start more when the ramp's stop is not
       fixed yet and S is next. The stop is not fixed yet only while p ≤ 1.
   * - RAMP
     - p = 0 while the stop is not fixed, otherwise p ≤ L + 1.
   * - REMOVE
     - As REQ until E is armed, then p + A ≤ L + 2.

The others tie the unit's registers to each other and to the harness: the
lead, the frame number that S is counted from, the target, its parity field
and slope against the harness's record of the request, the slots in force
with their fraction, a ramp that lies between the old and the new slots with
a step of the slope or of the rest, the members armed for S, the progress of
the check, the first cycle of an automatic request, the preemption and the
ramp's stop flag. Before S, the members and the parity field in force are
those of the start, no S is named and the request channel shows the number
of the open request. The ``held`` task proves its properties with the same
invariants. The depth of 8 covers the three registered
stages that work out the next ramp step between frame starts, so these need
no invariant of their own. The bring-up is not a reconfiguration and is not
in the proof. Simulation checks its bound with the others.

The invariants are also one concurrent assertion of the harness,
``a_bound_invariants``, which every resize simulation test checks on both
ends.

Takeover of a held number
-------------------------

The ``held`` task checks that a held number stays on the channel unchanged,
but an ABORT right after a preemption in REQ passes it, because the number
is then no longer held. The ``takeover`` task watches the channel from the
preemption itself instead. The harness starts a watch in the cycle the
requester goes from REQ to IDLE on a preemption and ends it with the REQ
phase that follows. It notes the cycle in which one of the specified
give-up cases holds while it watches, and an ABORT on the channel during
the watch must come in the cycle after such a note. Its invariants tie the
watch to ``takeover_r``, the note to the ABORT that follows it, a takeover
in CHECK to an automatic request with nothing armed, and the end of a check
to a cycle without a restart. The same property is the concurrent assertion
``a_takeover_given_up`` (with ``a_takeover_watched`` and
``a_takeover_started`` for the invariants), which every resize simulation
test checks on both ends. ``formal_sva_resize_failing`` and
``_failing_lossy`` count the takeovers and the held numbers given up and
fail below three of each.

We checked that the property catches the old rule on a copy of the tree
outside the repository, in which ``bl_resize_req`` sets ``last_r`` to ABORT
instead of holding the number when a preemption ends REQ:

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Run
     - RTL
     - Copy that sends ABORT
   * - ``takeover`` (k-induction, depth 8)
     - pass, 9 s
     - base case passes (no preemption within 8 cycles of reset), the
       induction fails on ``take_abort`` without a give-up: not proved
   * - BMC of the main assertion alone with the assumptions and cut points
       of ``cover_auto``, depth 48, run on the copy only
     - not run
     - fails at step 44: the ABORT follows the preemption of step 42 with
       no give-up (665 s at a load average of 80)
   * - ``formal_sva_resize_failing`` and ``_failing_lossy``, simulator
     - pass (4 and 7, 6 and 10 takeovers, 27 to 42 given up)
     - fail: 66 and 94 assertion failures, all of them
       ``takeover_given_up`` and ``takeover_watched``, none of the older
       properties
   * - The same tests in Verilator (the coverage build)
     - pass (4 and 7 takeovers, 42 and 28 given up)
     - fail: ``a_takeover_given_up`` on end 1, at the first failure, in
       both tests

Parity rebuild
--------------

With a parity member in force, ``bl_reasm`` rebuilds one erased data lane of
a payload row from the parity word and the other lanes, in one register
stage after the merge. We prove that at four paths and 16-word frames, the
smallest size at which three data members and a parity path fit. The deskew
is not in this proof. Its rows are covered by the ``rows`` task above, so the
harness drives the merge's row inputs directly.

``formal/bl_fv_rebuild.sv`` is a miter. Two copies of ``bl_reasm`` take the
same rows in the same cycles. The first sees every path valid in every row,
and the second sees ``i_row_path_valid`` low for at most one path in a row.
Their merged rows must be the same. The failure reports play no part here:
``i_aligned`` is tied high and the report outputs are left open.

The harness writes the rows as a far end would. Row 0 of every path carries
the FAS, the sequence number, the path's own MEMBER index with an empty
failure report, the ID CRC and the new copy of the next frame's JC, and row 1 carries the repeat copy of the
frame's own JC, so both copies agree. Each payload row carries free words on
the data members and on the paths outside the membership, and the parity path
carries the XOR of the data members' words. The JC of each frame is free
under these rules:

* the mask is not empty and holds built paths only, and Cm fits the payload
  of the mask
* with PV set, PIDX is any of the four paths outside the mask
* with PV clear, the parity field is zero.

The JC is drawn at every row 0 for the frame after, so parity can appear,
move to another path or go at any frame boundary, always through the JC as
the specification has it. Rows come at a free cadence, and the read pointer
can jump anywhere at any row, as a realignment makes it.

Erasures
~~~~~~~~

Any one of the four paths can be erased in a row, the parity path and paths
outside the mask included. Rows 0 and 1 are never rebuilt, so we handle them
as the merge does:

* A path erased in row 0 fails its identifier check, and the merge then
  treats its words as erased in every payload row of that frame. The harness
  counts it as the erased path of the whole frame: no other path can be
  erased in that frame's payload rows. Row 0 can have a path erased only when
  the frame's JC has PV set.
* A path erased in row 1 only loses its repeat JC copy and its messages, so
  row 1 can have one path erased in any frame.
* A payload row can have a path erased only when the frame's JC has PV set.
  Without parity an erased lane leaves flagged, as it must, and the two
  copies then differ on purpose.

Every frame keeps at least three good copies of its JC, so the vote never
loses a frame here. A frame that is JC lost is demapped with the previous
JC and every entity marked, and the proof does not cover the rebuild then.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Assertion
     - Holds when
   * - ``same_control``
     - ``o_pay_valid`` and ``o_pay_first`` of both copies are equal in every
       cycle.
   * - ``same_row``
     - On a merged row, ``o_pay_data`` and ``o_pay_err`` of both copies are
       equal. An erased data lane must come back with the word that was sent
       and without an error flag, unless the frame is marked after a jump,
       and then it must be marked like the others.
   * - ``no_par_event``
     - Neither copy pulses ``o_evt_par_mismatch`` or ``o_evt_par_unrec``,
       and the copy without erasures pulses no ``o_evt_rebuilt``.

What is cut
~~~~~~~~~~~

With the whole overhead check and whole words in the proof, the bounded run
stalled on the first merged row (step 8) for more than ten minutes, under
smtbmc with Yices and with ``abc bmc3`` alike. The solver had to show that a
16-bit CRC recomputed on the registered row equals the one the harness wrote,
through the input register's hold multiplexer, for every copy and
identifier. So the proof cuts three signals in both copies and assumes them
true on every valid path, which is what the real checks give on the rows
that the harness writes:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Signal
     - Assumed
   * - ``id_pass``, the identifier check of row 0
     - equal to ``a_path_valid_r``
   * - ``new_crc_ok``, the CRC check of the new JC copies
     - all ones
   * - ``rep_crc_ok``, the CRC check of the repeat copies
     - all ones

The checks themselves are covered by the unit tests of ``bl_reasm`` and by
the simulation below, which keeps them.

With the checks cut and all 128 bits free, ``abc bmc3`` still stalled at
the same step. So the payload words keep only their low 4 bits free
(``FV_DATA_BITS``) and the others zero. Every bit of an entity goes through
the same lane select and the same XOR, which are written on whole words, so
4 bits show a wrong lane or a lane missing from the tree as well as 128. The
overhead rows keep all their bits. With 8 bits, ``equal`` took 366 s to
depth 38 on its own and ran past the 600 s limit of ``make formal`` beside
the other proofs, so it now keeps 4 bits and stops at depth 32.

Runs
~~~~

The proof is bounded. Steps count cycles from the reset cycle, and with a row
in every cycle, row 0 of the first frame enters at step 1 and its first
payload row leaves the merge at step 8.

.. list-table::
   :header-rows: 1
   :widths: 20 16 10 54

   * - Task
     - Engine
     - Depth
     - Reach
   * - ``equal``
     - abc bmc3
     - 32
     - A row in every cycle, no jump. The first frame whole and the second
       up to its payload row 9 (step 31), each with its own free JC, so the
       second frame's parity can sit on another path or be switched on or
       off.
   * - ``cadence``
     - smtbmc bitwuzla
     - 13
     - Free cadence and jumps. The first merged rows after reset, up to
       step 12, with any gaps between the overhead rows and the payload.
   * - ``cover``
     - smtbmc yices
     - 40
     - A rebuilt word with three data members and the parity on each of the
       four paths (step 8), and a rebuilt word in a merged frame whose parity
       path is not that of the frame before (step 24).

These times are from ``make formal`` on the merged ``bl_reasm``, four tasks
at a time on the shared machine at a load average of 15 to 40. The three
tasks run at once on their own took 184 s, 180 s and 31 s.

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - Task
     - Result
     - Time
   * - ``equal``
     - pass
     - 453 s
   * - ``cadence``
     - pass
     - 371 s. With 8 bits, one more step took over three minutes on its own,
       so the task stops there.
   * - ``cover``
     - pass
     - 50 s

``cadence`` ran on ``abc bmc3`` at first. Run side by side on a machine at a
load average of 20 to 45, the task took 76 s of CPU time with ``abc bmc3``,
195 s with smtbmc and Yices and 46 s with smtbmc and Bitwuzla, so it now
runs on Bitwuzla at the same depth. The same comparison for ``equal`` gave
77 s with ``abc bmc3`` and 103 s with Bitwuzla, so ``equal`` keeps ABC.

The proof is bounded only. PDR (``abc pdr``) on the ``equal`` setup ran for
20 minutes without a result. An induction proof would need invariants that
tie the vote, the lane order and each pipeline stage of both copies to the
rows that the harness sent, and the harness does not state them yet.

Planted faults
~~~~~~~~~~~~~~

Two copies of ``bl_reasm_rebuild`` were run in the build folder, not in the
product. One puts the rebuilt word on the lane after the erased one, and the
other leaves lane 1 out of the XOR tree. ``equal`` fails on both at step 8,
the first merged row after reset, in 37 s and 36 s. On the second fault,
``no_par_event`` fails as well, because the copy without erasures then
counts a mismatch. Both fail ``formal_sva_rebuild`` and
``formal_sva_rebuild_held`` in simulation.

Leaving lane 3 out of the tree is not a fault at four paths. With a parity
path there are at most three data members, so lane 3 always carries the
stuff entity, which is zero. The same holds for lane 7 at eight paths.

Simulation
~~~~~~~~~~

``dv/unit/formal_sva/tb_fv_rebuild.sv`` drives the harness with random rows
of full 128-bit words, with the identifier and CRC checks in place, and the
three properties are concurrent assertions there, with one more that checks
that the stimulus keeps the rules above.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``formal_sva_rebuild``
     - 50,000 cycles, a new random JC every frame (parity in 85 % of them),
       rows in 90 % of the cycles, a jump in 0.2 % of the rows and a path
       erased in 60 % of the rows. At least 1,000 words must be rebuilt,
       with the parity on each of the four paths.
   * - ``formal_sva_rebuild_held``
     - Three data members and the parity on a random path for the whole
       run, a row in every cycle, no jump, a path erased in 80 % of the
       rows.

Automatic shrink decision
-------------------------

``bl_resize_auto`` takes the far end's failure reports, counts for every path
in force the judged reports in a row that mark it and shows the target that
removes the failed paths. We prove it on its own at four paths, the smallest
size at which two data members can fail together beside a parity path.
``formal/bl_fv_resize_auto.sv`` drives it from free inputs and a small model
of the requester, and ``formal/resize_auto.sby`` holds the tasks.

Every input of the decision is free in every cycle: both resets,
``auto_en``, the hold-off (0 to 4), ``slots_per_path``, the received frame
with its report and flag, and the slots, members and parity field in force.
The parity field has the form that the requester holds, all zero without PV
and otherwise on a built path outside the data members, beside at least one
data member. The requester model takes a target only while the decision shows
it as due and valid and no automatic request is open, keeps the request open
until a free end, and may preempt it once while the decision flags a newly
failed path. It hands the decision the paths that the open request removes,
as ``bl_resize`` does, and the restart of the counts is free.

The harness keeps its own count for each path: the judged reports in a row
that marked the path, from zero after a reset, while ``auto_en`` is clear and
while the path is outside the membership in force. Unlike the decision's
count it never starts over on a failed or preempted request. A path is
licensed to leave when that count has reached the hold-off in force two
cycles before, because the decision registers the hold-off and its failed
flags, or when a preempted automatic request was removing it. Such a path
stays licensed until the next target is taken. The count runs on the reports
that the decision judged (``o_taken`` without ``o_set_aside``), and the
``taken`` task checks on its own that these are the reports that the
specification takes and sets aside. A report that is set aside changes no
count by the specification, so it is left out of the harness's count too.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Holds when
   * - ``keeps_member``
     - A target shown as due and valid that is not impossible keeps at least
       one data member, and every path of it is a data member in force.
   * - ``earned``
     - Every data member that such a target removes is licensed, and so is
       the parity path of a parity removal.
   * - ``due_earned``
     - DUE is high only while a member or the parity path in force is
       licensed.
   * - ``slots``
     - A data removal asks for min(S_in, floor(``slots_per_path`` × N_rem /
       16)) slots, at least one, so never more than in force nor more than
       the remaining members carry, and keeps the parity field. A parity
       removal keeps the slots and members and clears the parity field.
   * - ``impossible``
     - A target is marked impossible exactly when it is a data removal that
       leaves no member or no slot.
   * - ``held``
     - A target keeps its mask, parity field, slots and kind in every cycle
       in which it stays valid, so the decision shows one target at a time.
   * - ``preempt_new``
     - During an open automatic request the decision flags a newly failed
       path only for a licensed member outside that request.
   * - ``taken``
     - The decision takes and sets aside exactly the reports that the
       specification does.

The first seven are the ``decision`` task and the last is the ``taken``
task. The ``cover`` task reaches the take of a data removal, of a parity
removal, of an impossible target, of a removal of two paths at once and of a
target that removes a path only because a preempted request was removing it.

Runs
~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 16 12 56

   * - Task
     - Engine
     - Depth
     - Result
   * - ``decision``
     - abc pdr
     - unbounded
     - pass, 203 s with little else running and 961 s in the whole run
   * - ``taken``
     - abc pdr
     - unbounded
     - pass, 3 s
   * - ``cover``
     - smtbmc yices
     - 30
     - pass, 5 s. The first four at step 7, the carried path at step 12.

The ``taken`` task found two faults in the first version of the decision,
against rules that the specification gained after it, and both are fixed.
That version took a report while no data member was in force (step 1 of the
trace, with members 0, RV set and the flag high), and it did not take the
first report after ``auto_en`` was set again when its RT equalled that of the
last report taken before. In an earlier form of the harness, whose count ran
on the specification's reports, the first fault let a report taken in the
cycle before a bring-up's S count for the new parity path.

Four copies of ``bl_resize_auto`` with a planted fault were run through the
``decision`` task, and each failed:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Found
   * - A path is failed one report before the hold-off
     - ``due_earned`` at step 3, 12 s
   * - The target slots are ``slots_per_path`` × N_rem / 8
     - ``slots`` at step 8, 24 s
   * - The target is shown after 2 steady cycles instead of 3
     - ``keeps_member`` and ``earned`` at step 7, 16 s
   * - The parity path is not part of the open request
     - ``preempt_new`` at step 11, 24 s

The proof leaves out the requester itself, which the resize proofs cover
with the decision inside, and a hold-off above 4. The count of the harness
saturates at 7, so larger hold-offs are left to simulation.

Simulation
~~~~~~~~~~

``dv/unit/formal_sva/tb_fv_resize_auto.sv`` drives the harness with random
reports, one every 12 to 40 cycles. Each path that the test marks as failed
is set in 95 % of the reports and any other in 3 %, and 3 % of the reports
set every path. RT repeats in 15 % of them, and RV and the flag are low in
5 %. The requester takes a shown target in 30 % of the cycles, ends an open
request in 0.5 % of them, applies the target of 70 % of those it ends, and
preempts in half the cycles that flag a new failure. ``auto_en`` and the
hold-off change together now and then, and either side is reset every
50,000 cycles on average. The checks are concurrent assertions, beside the
unit's own.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Case
   * - ``formal_sva_resize_auto``
     - 400,000 cycles at four paths, hold-off 0 to 4, and memberships
       without a data member in 10 % of the software changes. At least 20
       data removals and 2 each of parity removals, impossible targets,
       removals of two paths, preemptions and set-aside reports, and 1
       carried removal.
   * - ``formal_sva_resize_auto_8p``
     - The same at eight paths with a hold-off of 0 to 12.

Time-of-day arithmetic
----------------------

``formal/bl_fv_tod_arith.sv`` runs ``bl_tod_arith`` at small widths: 5-bit
seconds, 4-bit nanoseconds with ten nanoseconds to the second, 2 fraction
bits, a range of ±4 s, 9-bit measurements, a 4-bit asymmetry and 4-bit
digits. The widths are parameters of the unit, so the harness reads the same
RTL as the product, which keeps the specification's widths and 32-bit
digits. Three digits hold every intermediate at both sizes, so the proof
runs the same carry handling between digits as the product.

The times, measurements and asymmetry are free, nanoseconds above the
modulus included, and a job may start in any cycle in which the unit is
idle. The harness assumes only that the inputs hold still while the unit is
busy. At the start of each job it computes the specification's formulas on
32-bit integers (the saturation, the exact range edge of ±4 s and the
halving toward minus infinity included), and when the job is done it
asserts that the unit gave the same values. It also asserts that busy
follows the job, that a job ends within 36 cycles, and two small invariants
of the digit and bit counters that the induction needs.

Both tasks are proved by k-induction at depth 40, longer than the longest
job, so they hold for jobs at any distance from the reset. A copy of the
unit that treats a difference of exactly 4 s as out of range fails
``meas`` at step 8, and one that does not halve the offset fails
``sample``.

Time-of-day stamp pairing
-------------------------

``formal/bl_fv_tod_pair.sv`` runs ``bl_tod_rx`` at two paths with every
input free: arrival strobes with any sequence numbers, merged frames with
any sequence number, TD and flag at least eight cycles apart, lock,
identifier, realignment and enable events, and the arithmetic's handshake.
The harness ties each stamp to its frame by assuming that the low 16 bits
of the seconds of ``i_tod`` equal the sequence number of the arrival taken
in that cycle. It asserts that whenever a measurement starts, the arrival
time handed to the arithmetic carries the sequence number of the time
frame of the message just completed (the frame 117 last merged, with bits
6:0 cleared), so a measurement never pairs stamps of two time frames. Two
invariants carry the induction: every valid slot's time carries its own
sequence number, and during the check cycles no frame has been merged since
the completing one.

The task is proved by k-induction at depth 8. A message needs 116 merged
frames, so no start is reachable within a depth that a solver can cover,
and the harness has no cover task. The simulation test
``formal_sva_tod_pair`` reaches some 70 starts with the same assertions, and
a copy of the unit that compares only 15 bits of the sequence number fails
the induction step.

Results
-------

The times below are wall-clock times of one ``make formal`` run, four tasks
at a time, on a shared machine with a load average of 10 to 20, so they are
upper figures. The whole run took 467 s and exited with status 0. Under a
load average of 25 to 45 the same run took 895 s. Steps count clock cycles
from the reset cycle. With rows taken every cycle the mapper's first row
leaves at about step 10 and its frames end at about steps 23, 37 and 51, and
the first demapped beat leaves the demap FIFO at about step 27.

The four ``stripe_deskew`` tasks were run again on their own, two at a time
under a load average of 20 to 25, and their times come from that run.

.. list-table::
   :header-rows: 1
   :widths: 26 14 10 10 40

   * - Run
     - Engine
     - Depth
     - Result
     - Time and reach
   * - ``gmp_map_count`` ``count``
     - abc bmc3
     - 44
     - pass
     - 267 s. Two whole frames with their Cm checks and the start of a
       third. With smtbmc and Yices this task ran past the 600 s limit
       under the heavier load.
   * - ``gmp_map_count`` ``order``
     - smtbmc yices
     - 22
     - pass
     - 202 s. About twelve rows of the first frame.
   * - ``gmp_map_count`` ``order_stall``
     - smtbmc yices
     - 20
     - pass
     - 164 s. About ten row transfers with free stalls.
   * - ``map_demap``
     - smtbmc yices
     - 32
     - pass
     - 192 s. The first demapped beats and the Cm of the first two frames.
   * - ``stripe_deskew`` ``place``
     - abc bmc3
     - 44
     - pass
     - 150 s. Lock, placement and the wait before the first read, for every
       skew and cadence. No row leaves this early.
   * - ``stripe_deskew`` ``cover``
     - smtbmc yices
     - 75
     - pass
     - 207 s (release 1.3). The first row with both paths valid leaves at
       step 58 with path 1 ahead and at step 64 with path 1 behind.
   * - ``stripe_deskew`` ``rows``
     - smtbmc bitwuzla
     - unbounded
     - pass
     - 177 s. k-induction at depth 6, with the base case over the first six
       cycles from reset.
   * - ``stripe_deskew`` ``rows_cover``
     - smtbmc yices
     - 50
     - pass
     - 150 s. Both rows leave at step 44, and no such row can leave
       earlier.
   * - ``resize_handshake`` ``held``
     - abc pdr
     - unbounded
     - pass
     - 21 s.
   * - ``resize_handshake`` ``answers``
     - smtbmc yices
     - 32
     - pass
     - 79 s. The first answers from the far end are taken (a NACK can end
       a request at step 30).
   * - ``resize_handshake`` ``frame``
     - smtbmc yices
     - 38
     - pass
     - 179 s. The earliest switch frame (step 33) and its arrival at the
       far end.
   * - ``resize_handshake`` ``cover``
     - smtbmc yices
     - 50
     - pass
     - 64 s. Requests end NACKED at step 30, in DONE after a switch at
       step 33 and in TIMEOUT at step 34.
   * - ``resize_handshake`` ``bound``
     - smtbmc yices
     - unbounded
     - pass
     - 17 s, k-induction at depth 8.
   * - ``resize_handshake`` ``bound_long``
     - smtbmc yices
     - unbounded
     - pass
     - 17 s, k-induction at depth 8.

The resize rows were measured again after the bound proofs came in, two
tasks at a time at a load average of 15 to 30: ``held`` 37 s, ``answers``
146 s, ``frame`` 258 s, ``cover`` 124 s (reached at steps 30, 33 and 34 as
before) and both bound tasks 17 s. All passed.

With the failure reports free the resize tasks grew, and three were changed
to stay within the limit of ``make formal``. Under PDR ``held`` took 27
minutes, so it is now proved by k-induction at depth 8 with the invariants
of the bound. ``answers`` took 924 s with Yices, so it and ``frame`` now run
``abc bmc3`` at the same depths. In the whole run the cover task with all six
statements ran past 1,800 s, after it had reached the first four within 10
minutes, so the two automatic statements are a task of their own,
``cover_auto``, and ``cover`` keeps the reports off as before. The figures
below are from one run of the whole ``make formal``, two tasks at a time, at
a load average of 30 to 68 while another full proof run shared the machine.

.. list-table::
   :header-rows: 1
   :widths: 26 14 10 10 40

   * - Run
     - Engine
     - Depth
     - Result
     - Time and reach
   * - ``resize_handshake`` ``held``
     - smtbmc yices
     - unbounded
     - pass
     - 50 s, k-induction at depth 8.
   * - ``resize_handshake`` ``answers``
     - abc bmc3
     - 32
     - pass
     - 223 s.
   * - ``resize_handshake`` ``frame``
     - abc bmc3
     - 38
     - pass
     - 214 s.
   * - ``resize_handshake`` ``cover``
     - smtbmc yices
     - 50
     - pass
     - 110 s, run again after the split. Reached at steps 30, 30, 33 and
       34 as before.
   * - ``resize_handshake`` ``cover_auto``
     - smtbmc yices
     - 50
     - pass
     - 448 s, run after the split. An automatic request starts at step 41
       and a preemption aborts a request at step 42.
   * - ``resize_handshake`` ``bound``
     - smtbmc yices
     - unbounded
     - pass
     - 50 s, k-induction at depth 8.
   * - ``resize_handshake`` ``bound_long``
     - smtbmc yices
     - unbounded
     - pass
     - 72 s, k-induction at depth 8.
   * - ``resize_auto`` ``decision``
     - abc pdr
     - unbounded
     - pass
     - 961 s (203 s with little else running).
   * - ``resize_auto`` ``taken``
     - abc pdr
     - unbounded
     - pass
     - 6 s.
   * - ``resize_auto`` ``cover``
     - smtbmc yices
     - 30
     - pass
     - 11 s, reached at step 12.
   * - ``tod_arith`` ``meas``, ``sample``
     - smtbmc yices
     - unbounded
     - pass
     - 104 s and 164 s, k-induction at depth 40, run with the ``cover`` task
       and ``tod_pair`` beside them on a machine shared with other work.
   * - ``tod_arith`` ``cover``
     - smtbmc yices
     - 40
     - pass
     - 22 s. Saturation either way at step 7, a negative measurement in range
       at step 35 and a sample at step 14.
   * - ``tod_pair`` ``pair``
     - smtbmc yices
     - unbounded
     - pass
     - 14 s, k-induction at depth 8.

The other tasks of that run passed in 1.0 to 2.9 times the times of the
first table, and ``stripe_deskew`` ``gaps``, which the table does not list,
in 1,134 s. The exception was ``stripe_deskew`` ``rows_cover``, an unchanged
task, which ran past the 1,800 s limit at the highest load and had taken
150 s before. Run again on its own at a load average of 15, it passed in
100 s. The seven resize tasks were then run once more on the final harness,
three at a time at a load average of about 15, and all passed: ``held``
91 s, ``answers`` 183 s, ``frame`` 176 s, ``cover`` 181 s, ``cover_auto``
661 s, ``bound`` 57 s and ``bound_long`` 21 s.

After the takeover of a preempted request's number and the answers that
echo the request, the harness holds the unit's request registers and the
held number in ``inv_phase``, and every resize task and the three tasks of
``resize_auto`` were run again, one at a time on the shared machine. All
passed: ``held`` 17 s, ``bound`` 14 s, ``bound_long`` 16 s, ``answers`` 57 s,
``frame`` 55 s, ``cover`` 56 s (reached at steps 30, 30, 33 and 34),
``cover_auto`` 290 s (steps 41 and 42), ``decision`` 112 s, ``taken`` 1 s and
``cover`` 3 s.

As a check that the proofs can fail, a copy of ``bl_gmp_map`` that reads each
lane's entity one place too far in the realignment buffer was run through the
``order`` task, which found the fault at step 11 in 10 s. In simulation, a
mapper whose data test reads ``<=`` instead of ``<``, and a deskew that returns
the high word of a pair for the low one, both fail their tests. An early
version of the resize harness named the switch frame from the SWITCH that the
request channel still repeats from the last transaction, and its switch
frame check failed on it in simulation at once. A copy of ``bl_resize`` that
sends S − 1 in its SWITCH messages while it arms S fails the switch frame
assertion in ``formal_sva_resize_clean`` on every handshake, and the
``frame`` task finds it at step 28 in 23 s. The mutant row that clears the
responder's record on a new request (M30) fails the three resize tests, but
through the responder's own assertion, not through these checks.

Two copies of ``bl_resize`` were run against the bound. One loads the REQ
timer with ``resize_timeout`` + 1, the other names S one frame later
(``lead_next_r`` = lead + 2). The ``bound`` task fails on both: the late S at
step 3 of the base case, where the lead invariant breaks, and the long timer
in the induction step, where the timer exceeds T. Both fail in simulation as
well. The late S breaks ``a_request_bounded`` in all four resize tests, and
the long timer breaks it in ``formal_sva_resize`` and
``formal_sva_resize_lossy``, where an ACK can arrive in the extra frame
(``formal_sva_resize_worst`` delivers the ACK on the T-th frame start, so
there only ``a_bound_invariants`` fails). The harness with the bound one
frame shorter, T + 2L + R + 2, fails ``bound`` in the induction step and
``formal_sva_resize_worst`` on its first shrink.

A copy of ``bl_resize`` whose ramp never sees the stop runs a preempted ramp
to its end. The ``bound`` task fails on it in the induction step, on the
preemption invariants, in 27 s, and ``formal_sva_resize_failing`` fails at
once on ``a_preempt_bounded``, the concurrent form of the preemption bound,
and on ``a_bound_invariants``.

Two copies of ``bl_deskew_ctl`` fail ``rows``: one reads the row before R
(``o_rd_row`` one less) and one steps R by four words while its bounds step by
two. Their base case passes, because no row leaves in the first six cycles,
and the induction fails after about 90 s, the first on a path invariant and
the second on a control invariant. In a bounded run from one start
(path 1 22 words ahead, ``bmc3``) the same copies fail the stale-word check at
step 55 and the order check at step 57, and in simulation
``formal_sva_deskew_min`` fails on both.

Sequence jumps
~~~~~~~~~~~~~~

The ``jumps`` tasks were first run on the deskew of release 1.3.2. There
``jumps`` fails at step 33, the first placement: path 0, the latest path at
the snapshot of step 16, jumps 11,362 frames forward at step 29, and R is
placed from its old position at 0x04A00, 181,760 words behind its new write
position 0x31002. ``jumps_cover`` reaches the placements with the paths on
either side of a jump (steps 33 and 52), but not the two after a voided
placement, since 1.3.2 never voids one. On the mended deskew (release 1.3.3)
all seven ``stripe_deskew`` tasks pass. They were run three at a time on an
otherwise quiet machine, so these times are lower figures.

.. list-table::
   :header-rows: 1
   :widths: 26 14 10 10 40

   * - Run
     - Engine
     - Depth
     - Result
     - Time and reach
   * - ``stripe_deskew`` ``jumps``
     - abc bmc3
     - 53
     - pass
     - 46 s. The first placement (step 33), placements retaken after a jump
       and a placement after a realignment (step 52).
   * - ``stripe_deskew`` ``jumps_cover``
     - smtbmc yices
     - 62
     - pass
     - 27 s. A placement with the paths on either side of a jump at step 33
       and after a realignment at step 52, a placement after a voided one
       at step 41 and after a realignment at step 60.
   * - ``stripe_deskew`` ``place``
     - abc bmc3
     - 44
     - pass
     - 22 s.
   * - ``stripe_deskew`` ``cover``
     - smtbmc yices
     - 75
     - pass
     - 61 s, reached at steps 54 and 60.
   * - ``stripe_deskew`` ``rows``
     - smtbmc bitwuzla
     - unbounded
     - pass
     - 39 s, k-induction at depth 6.
   * - ``stripe_deskew`` ``rows_cover``
     - smtbmc yices
     - 50
     - pass
     - 110 s, both rows at step 44.
   * - ``stripe_deskew`` ``gaps``
     - smtbmc bitwuzla
     - unbounded
     - pass
     - 54 s, k-induction at depth 6.

Open proofs
-----------

The bound proofs leave out the bring-up, which is not a reconfiguration, and
its bound is checked in simulation only (``formal_sva_resize*``). A failure
of a member during the bring-up's ramp preempts it as well, and that too is
checked in simulation only.

The resize proofs assume that the slope check passes, so an automatic
request whose slope is halved, and whose check then runs 23 cycles for each
slope tried, is not in them. Its bound is longer by the frame starts of the
extra checks and by the slower ramp, and the resize unit tests cover it.
The decision is proved with a hold-off of at most 4, and the resize proofs
leave the hold-off free but reach only short runs of reports. The
product's bound is proved on frames of 22 to 31 cycles (``bound_long``), the
longest that the harness's frame counter holds, and not on the product's
frames of some 512 cycles. Nothing in ``bl_resize`` depends on the frame
length beyond the number of frame starts within the commit check.

The switch frame checks of ``frame`` hold to depth 38. That passes the
earliest switch frame (step 33) and its arrival at the far end, but no later
handshake, and the later ones are checked in simulation only, on more than
four hundred handshakes per test. The model check covers the same property
for the protocol.

The deskew row proof leaves out frames whose identifiers disagree, which end
a run (see `What is cut`_).

Simulation of the same properties
---------------------------------

The harnesses compiled without ``FORMAL`` carry the properties as concurrent
assertions, and the testbenches ``tb_fv_map``, ``tb_fv_deskew`` and
``tb_fv_resize`` drive them with random traffic on fixed seeds. There the full
RAMs are used, every entity's tag is compared, the mapper's data lanes are also
checked against a running remainder (j × Cm) mod P, and the resize checks run
in both directions on the real units, with no cut point, bring-up and hold-off
included. The deskew harness also carries the invariants of ``rows`` as
concurrent assertions, with the real placement.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Case
   * - ``formal_sva_map_2p_16``, ``formal_sva_map_4p_32``
     - Mapper at two paths and 16-word frames, and at four paths and 32-word
       frames
   * - ``formal_sva_map_demap_2p_16``, ``formal_sva_map_demap_8p_16``
     - Mapper into demapper at two and eight paths
   * - ``formal_sva_deskew_min``, ``_min_slow``, ``_skew_max``,
       ``_skew_min``, ``_fixed``
     - Deskew at random skews, at ±22 words, with a 60 % write cadence and in
       fixed-latency mode
   * - ``formal_sva_deskew_realign``
     - A realignment request from the merge every 3,000 cycles
   * - ``formal_sva_deskew_window_late``, ``_window_early``
     - Path 1 28 words behind and ahead, the whole window at guard 2, with
       every word written. At least a quarter of the rows must have both
       paths valid, as in every deskew test.
   * - ``formal_sva_deskew_window_late_jitter``, ``_window_early_jitter``
     - The same skews with the default 95 % write cadence, past the limits
       that jitter leaves (deskew unit document, "Cadence jitter"). The late
       case checks that every word's valid flag matches the window flag at
       its read, and no stale word or order check may fire in either.
   * - ``formal_sva_deskew_jitter_edge_late``, ``_jitter_edge_early``
     - Guard 4 and the 95 % cadence at the jitter limits, 19 words behind
       and 24 ahead. Every row after alignment must have both paths valid.
   * - ``formal_sva_resize``
     - 200,000 cycles, random commits at both ends, 20 % of the messages lost,
       paths out of lock or window now and then. At least 20 handshakes must
       end in DONE and 5 in NACKED.
   * - ``formal_sva_resize_clean``
     - No loss and every path locked. At least 100 handshakes must end in DONE.
   * - ``formal_sva_resize_lossy``
     - 60 % of the request copies (at most two in a row) and 70 % of the
       answers lost. At least 5 handshakes must end in DONE and 5 in TIMEOUT.
   * - ``formal_sva_resize_worst``
     - 50,000 cycles of the longest request at end 0 only: frames of 16
       cycles, a commit three cycles before a frame start, the ACK let
       through only on the T-th frame start of REQ, and at slope 64 a grow
       from 0 to 3 slots on both paths in turn with a shrink to 0 slots that
       removes a path. At least 20 requests must end on the frame start of
       their bound.
   * - ``formal_sva_resize_failing``
     - As ``formal_sva_resize``, with failure reports at both ends and
       ``auto_en`` set. Every 250 cycles on average the failed path of each
       direction changes (none in a quarter of the changes). At least 50
       automatic requests must end in DONE, and at least 20 requests must be
       preempted before their ACK and 20 after it.
   * - ``formal_sva_resize_failing_lossy``
     - The same with 40 % of the request copies and of the answers lost. At
       least 10 switches, 10 automatic requests done and 5 preemptions of
       each kind.

Every resize test also fails if fewer than half of its switches were followed
to the far end's frame S.

Each resize test also reports how many requests ended on the frame start of
their bound. Random draws rarely reach it. In the simulator no request of the
three random tests did, and in Verilator one request each of
``formal_sva_resize`` and ``formal_sva_resize_lossy`` did. An earlier harness
read the count of the request before on the first cycle of a new one, so it
failed in Verilator on the request after such a worst case and never in the
simulator. ``formal_sva_resize_worst`` ends all 72 of its shrinks on their
bound in both.
