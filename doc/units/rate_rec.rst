Rate recovery (bl_rate_rec)
===========================

The rate recovery reads the demap FIFO at the container rate of the far end. The far end
never sends that rate, but every frame tells us how many container entities it carried
(Cm) and we can count how many cycles the frame took to arrive (T_f). A DDA adds
Cm + δ every cycle against a modulus of 8 × T_f and pops one beat on each wrap, which gives
(Cm + δ) / T_f entities per cycle without a divider. Cm feeds the rate forward, so a slot
ramp is followed in the frame it starts. The correction δ comes from a proportional plus
integral loop on the FIFO fill, updated once per frame. It only removes what the feed
forward leaves over, such as the phase of the frame reports and the rows held by a deskew
slew.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Meaning
   * - ``i_cfg.rr_kp_shift``, ``i_cfg.rr_ki_shift``
     - in
     - Loop gains as right shifts, kp = 2^−rr_kp_shift and ki = 2^−rr_ki_shift
   * - ``i_frame``
     - in
     - One pulse per demapped frame, from the demapper at the frame's first payload row
   * - ``i_frame_cm``, ``i_frame_lost``
     - in
     - Cm the demapper used for that frame, and whether the frame lost its JC
   * - ``i_fill``
     - in
     - Demap FIFO fill in entities
   * - ``o_rd_en``
     - out
     - Pops one beat of the demap FIFO

Loop
----

T_f comes from T_meas(n), the number of cycles between frame reports n − 1 and n. It is
clamped to at least FRAME_WORDS, because no frame can arrive faster than one row per cycle,
and a frame cut short by a realignment would otherwise set a wildly high rate for one frame.
It may also grow by no more than an eighth per frame, so a frame stretched by a hold or an
outage does not slow the reads for the whole next frame (see "Stretched frames" below). At
every frame report n the loop takes the report's Cm(n), the fill F(n) seen in that cycle
and T_f(n), and computes in turn, one step per cycle:

.. list-table::
   :header-rows: 1
   :widths: 10 60 30

   * - Step
     - Equation
     - Format
   * - period
     - T_f(n) = max(FRAME_WORDS, min(T_meas(n), T_f(n−1) + floor(T_f(n−1) / 8))), taken in
       the report's cycle
     - cycles, 18 bits
   * - error
     - e(n) = clamp(F(n) − F_t, −4096, 4095)
     - integer entities, 13 bits signed
   * - terms
     - p(n) = e(n) × 2^−kp_shift, i(n) = e(n) × 2^−ki_shift
     - Q13.16 entities per frame
   * - integrator
     - I(n) = 0 when T_f(n) was capped below max(FRAME_WORDS, T_meas(n)), otherwise
       I(n) = I(n−1) when the frame lost its JC, when Cm(n) = 0, or when e(n) < 0 and
       Cm(n−1) + δ(n−1) < 0, otherwise I(n) = clamp(I(n−1) + i(n), −2048, 2048 − 2^−16)
     - Q12.16, 28 bits signed
   * - correction
     - δ(n) = clamp(I(n) + p(n), −4096, 4096 − 2^−16)
     - Q13.16, 29 bits signed
   * - rate
     - ρ(n) = clamp(Cm(n) + δ(n), 0, 8 × T_f(n) − 2^−8), truncated to 8 fraction bits
     - Q21.8 entities per frame
   * - DDA
     - add ρ(n) every cycle, pop and subtract 8 × T_f(n) on reaching it
     - 30-bit accumulator

The cap T_f + (T_f >> 3) is a shift and one 18-bit add. We register it in the cycle after
T_f changes (``tf_cap_r``), so the report cycle only compares the measured period with it and
picks one of the two, which adds one 19-bit compare to the path that loaded T_f before. The
next report is at least FRAME_WORDS cycles away, so the cap has always settled by then, and
the update steps that follow are unchanged.

The fill target F_t is half the demap FIFO, 4 × DEMAP_BEATS entities (1,024 at
FRAME_WORDS = 512, 512 for frames below 256 words and 2,048 from 1,024 words on). The
depth is set in ``bl_gmp_demap`` and repeated here, so the two must change together. A frame whose JC was
lost still moves the proportional term, because its fill is real, and it still feeds its Cm
forward, because the demapper filled the FIFO with exactly that many entities.

Over one frame the pops exceed the data by δ(n), so the fill error moves by about −δ(n)
from one report to the next, as long as ρ(n) stays above its clamp at 0 (see "Frames
without reads" below). The closed loop then has the characteristic equation
z² − (2 − kp − ki) z + (1 − kp) = 0, which is critically damped near ki = kp² / 4. With the
reset gains (kp = 2^−4, ki = 2^−8) the poles have a magnitude of 0.968, slightly underdamped, with
a time constant of about 30 frames. Shifts of 4 and 10 are critically damped and a little
quieter against jitter.

Quantization bound
------------------

Every loop quantity above the DDA is exact. The error is a whole number of entities, and
no gain shift exceeds 15, so e × 2^−shift always fits the 16 fraction bits. The only
rounding is the truncation of ρ to 8 fraction bits for the DDA, so for the same inputs the
RTL's per-frame rate lies below a double-precision model of the same equations by less than
2^−8 = 0.0039 entities per frame, and never above it:

   0 ≤ ρ_model(n) − ρ_RTL(n) < 2^−8 entities per frame.

With shifts of at most 8 the terms have no more than 8 fraction bits, and the two rates are
equal. The DDA then realizes ρ_RTL exactly over time, to within one beat of phase.

Starting, holding and stopping
------------------------------

After reset we do not read. Once a frame report has been seen and the fill has reached
F_t, the DDA starts at the last report's Cm with δ = 0 and the integrator cleared, and the
loop runs from the next report on. Until a second report has measured a period, T_f is
taken as FRAME_WORDS, the fastest line. That first measured period is taken with the
FRAME_WORDS floor alone and not capped, because the FRAME_WORDS placeholder says nothing about
the line (a line at r = 0.6 would otherwise need five frames to be believed).

A wrap that finds fewer than 72 entities in the FIFO is held, and the accumulator keeps its
value until the pop can be made. The 72 entities cover a partial beat, an unpaired beat,
five beats still on their way to the read side of the FIFO and the pop already issued, so a
pop always finds a whole beat and the FIFO never underflows through us.

When no frame report comes for 2^18 − 1 cycles (a lost line or a realignment that never
completed), we stop reading, clear the integrator and wait for the FIFO to reach its target
again, as after reset. The saturated period counter also drops the cap, so the first period
measured after the stop is again taken with the floor alone.

Frames without reads
--------------------

A container of zero slots brings frame reports with Cm = 0 and no data. The fill then stays
where it is, usually just below the 72-entity floor when the line was dark before the new
container started, and the fill error sits near −960 frame after frame. Nothing the loop
does can move it, because ρ is already clamped at 0. If the integrator took that error, it
would lose some 3.7 entities per frame at the reset gains, 560 over 150 frames, and once Cm
ramped up the reads would lag the data by that much until the FIFO overflowed. Two holds
prevent this.

* A frame with Cm = 0 leaves the integrator unchanged, because there is no residual rate to
  learn without a container.
* A frame whose fill error is negative leaves the integrator unchanged when the rate of the
  frame before was clamped at 0 (Cm(n−1) + δ(n−1) < 0). The reads had stopped in that
  frame, so a low fill could not have been answered by reading slower.

The first hold alone is not enough. On a slow ramp the proportional term keeps ρ at 0 for
many frames after Cm turns non-zero, and the integrator winds down in those frames instead.
At 1/256 slot per frame from zero slots the fill would then overshoot its target by about
1,390 entities at the reset gains, more than the 1,088 that fit (``rate_rec_zero_slow``).
With both holds the same run overshoots by 77.

The proportional term needs no such rule. It is what refills the FIFO from its floor, and
the clamp keeps it from asking for negative reads. A positive fill error is learned after a
clamped frame as usual, because it moves the integrator back towards reading.

We keep the clamp of the last update in a flag (``starved_r``), set in the cycle that loads
the DDA rate and cleared while the unit fills, and read a whole frame later. The model takes
the clamp from its own double-precision rate. Because δ is exact in both and Cm is a whole
number, Cm + δ < 0 in the model exactly when the truncated rate of the RTL is negative, and
the two always agree on the hold.

For example, take the line at r = 0.92 with 80 slots and the fill at F_t
(``rate_rec_zero_slots``). The line goes dark for 20,000 cycles and the reads empty the FIFO
to the floor. The far end then sends 150 frames at zero slots, the first one capped so that
it clears the integrator, and ramps up at one slot per frame to 40 slots. Over the zero-slot
frames ρ = 0 and the integrator stays at 0. As the ramp starts, δ is p alone at about −60,
so the first frame (Cm = 48) is read at 0 and the second (Cm = 97) at 39.9 entities. From
there the loop refills the FIFO as after a hold, and the fill overshoots its target by at
most 276 entities.

Stretched frames
----------------

A frame report that comes late because R held, or because no path delivered anything for a
while, is not a sign that the line slowed down. Before the cap we took such a period as it
was, and the next frame was read at a fraction of the line's rate, which overflowed the demap
FIFO. A data member that paused for 1,000 cycles in minimum latency, or the relock after an
outage of every path, was enough.

The cap handles every such case without any signal from the deskew. A hold of R for a late
member or a provisional run, a slew, or an outage of every path before or after a
realignment all look the same to us, as one long period that is capped at an eighth above
the last one. A deskew slew of one row in eight stretches the frame by at most an eighth and
stays within the cap (the largest ratio in ``rate_rec_slew8`` is 1.122). A real line does not
slow by an eighth in one frame. A true step of the line period by a factor f is followed in
at most ceil(log(f) / log(9/8)) frames. Meanwhile the reads run ahead and the fill falls,
at worst to the 72-entity floor, where the pops are held. The FIFO does not underflow.

We looked at counting only the cycles in which R may move, and rejected it. It needs a hold
signal carried from the deskew through the merge to this unit, and it cannot tell an outage
of every path from the cadence of a slow line.

When a period is capped we also clear the integrator. The fill that the stretched frame lost
is data that never arrived rather than a rate error, and the integrator would otherwise
carry the deficit as a negative rate and repay it as an overshoot. Over the 20 outages of
``top_relock20`` a kept integrator wound up to about −116 entities per frame and the fill then
overshot by more than 1,000 entities and overflowed the FIFO. With the clear, each outage costs
the same overshoot of some 150 entities, however many come in a row.

For example, take 80 slots at r = 0.92, so frames of 556 or 557 cycles, Cm = 3,865 and a
fill of F_t at 1,024 entities (``rate_rec_hold``). The line holds for 1,000 cycles at row
128 of a frame. The reads go on at the full rate and drain the FIFO to the floor within some
140 cycles, and from then on the pops are held. The next report measures 1,556 cycles and
sees a fill error of −939. T_f becomes 556 + 69 = 625 instead of 1,556 and δ is p alone at
−58.7, so the next frame reads about 3,390 entities in its 557 cycles while 3,865 arrive. The
fill rises by 465 to an error of −474. The next report measures 557 cycles, which is
taken at once, and from there the loop closes the error at 25 to 40 entities per frame. It
crosses the target 20 frames after the hold and overshoots by at most 146. With T_f at 1,556
the same frame would have been read at 36 % of the line and the FIFO overflowed.

Fill wander
-----------

We judge the wander on the fill sampled at each frame report, the sample the loop itself
uses. Within a frame the fill also ripples, because the two overhead rows bring no data,
rows arrive up to eight entities at a time and beats leave eight at a time. A row that
arrives j cycles late leaves the fill about j × Cm / T_f entities low, about 7 entities per
cycle at 80 slots, and no rate loop can remove that. The ±32 target therefore holds for a
row cadence that stays within a few cycles of its average, which the tests model as rows
due at the line rate and each delayed by up to 3 cycles (5 in the slow-line case).

Results
-------

Each test runs the unit on a testbench model of the demap FIFO, fed by rows at the line
rate whose data entities follow the placement rule, and writes one trace line per frame
report. At the end the testbench runs ``dv/unit/bl_rate_rec/rate_loop_model.py`` on the
trace. The trace carries the raw cycle count between reports as well as the T_f that the
unit took. The model applies the floor and the cap to the raw count itself, recomputes the
loop in double precision from the traced Cm, lost flag and fill, and fails the test when
any T_f differs from its own, when any updated frame's rate falls outside the bound, when
the sampled fill leaves ±32 entities in the steady window, or when the pops differ from the
traced rate by more than 4 beats. The testbench itself fails a test on any overflow or
underflow of its FIFO model, and in the step tests when T_f needs more frames than the bound
to reach the new period. The table shows the runs of ``make test TESTS='rate_rec_*'`` at 8
paths and 512-word frames unless noted, with the reset gains unless noted.

.. list-table::
   :header-rows: 1
   :widths: 22 38 14 13 13

   * - Test
     - Case
     - Rate difference (largest)
     - Sampled fill error (largest)
     - Fill within frames
   * - rate_rec_steady
     - 80 slots, r = 0.92
     - 0
     - 10
     - −15 to 28
   * - rate_rec_steady_r80
     - 60 slots, r = 0.80, jitter 5
     - 0
     - 13
     - −18 to 38
   * - rate_rec_ramp
     - 80 to 8 to 80 slots at one slot per frame, then steady
     - 0
     - 15
     - −14 to 29 (32 during the ramp)
   * - rate_rec_lost_cm
     - every 7th frame JC lost
     - 0
     - 11
     - −13 to 30
   * - rate_rec_slew
     - one row held every 16 rows for 75 frames
     - 0
     - 12
     - −16 to 33
   * - rate_rec_slew8
     - one row held every 8 rows for 75 frames
     - 0
     - 11
     - −16 to 30
   * - rate_rec_outage
     - no rows for 270,000 cycles, then restart
     - 0
     - 15
     - −13 to 31
   * - rate_rec_fine_gains
     - shifts 4 and 10
     - 0.0029
     - 8
     - −12 to 29
   * - rate_rec_fast_gains
     - shifts 2 and 6, every 5th frame lost
     - 0
     - 14
     - −17 to 33
   * - rate_rec_4p_f64
     - 4 paths, 64-word frames, ramp
     - 0
     - 6
     - −8 to 13
   * - rate_rec_2p_f16
     - 2 paths, 16-word frames, every 9th frame lost
     - 0
     - 5
     - −6 to 8
   * - rate_rec_hold
     - no rows for 1,000 cycles once
     - 0
     - 15
     - −14 to 33
   * - rate_rec_hold_r1
     - the same at r = 1
     - 0
     - 7
     - −4 to 22
   * - rate_rec_hold_repeat
     - no rows for 1,000 cycles every 4 frames, 8 times
     - 0
     - 14
     - −16 to 32
   * - rate_rec_gap
     - no rows for 20,000 cycles, then rows again
     - 0
     - 13
     - −16 to 32
   * - rate_rec_gap_repeat
     - no rows for 12,000 cycles every 18 frames, 20 times
     - 0
     - 16
     - −13 to 33
   * - rate_rec_step_r80
     - 60 slots, r = 0.92 to 0.80 for 100 frames, then back
     - 0
     - 10
     - −16 to 21
   * - rate_rec_step_r60
     - 45 slots, r = 1 to 0.6
     - 0
     - 16
     - −19 to 33
   * - rate_rec_zero_slots
     - no rows for 20,000 cycles, 150 frames at zero slots, then one slot per frame up to 40
     - 0
     - 8
     - −10 to 16
   * - rate_rec_zero_slow
     - the same, then 1/256 slot per frame up to 4 slots
     - 0
     - 4
     - −5 to 5
   * - rate_rec_zero_2p_f16
     - 2 paths, 16-word frames, no rows for 3,000 cycles, 400 frames at zero slots, then one
       slot per frame up to 7.5
     - 0
     - 5
     - −5 to 7

The slew is the hardest case for the loop. The period grows while rows are held, and the
DDA only learns it one frame later, so the fill dips by about one frame's worth of held
rows before the loop and the new T_f catch up, and it overshoots by as much when the slew
ends. The sampled fill moved by −235 to +228 entities at one row in 16 and by −475 to +428
at one row in 8, which the 1,024-entity target absorbs. Slews steeper than one row in 8
have not been run.

Every hold and gap was capped once, and the capped frame was followed by one taken in full.
After each one the sampled fill fell to between −939 and −954 and overshot by at most 153
entities. The step from r = 0.92 to 0.80 (f = 1.15) was capped for one frame against a bound
of two, and the step from r = 1 to 0.6 (f = 1.667) for four frames against a bound of five.
In the second one the fill sat on the floor for those frames and overshot by 296 afterwards.
After the zero-slot frames the fill overshot its target by at most 276 entities in
``rate_rec_zero_slots``, 77 in ``rate_rec_zero_slow`` and 37 of the 576 that fit in
``rate_rec_zero_2p_f16``. No test overflowed or underflowed the FIFO. At 16-word frames the
cadence jitter of up to 3 cycles is more than an eighth of a 17-cycle frame, so the cap also
acts on jitter there (two frames in ``rate_rec_2p_f16``) at no visible cost.

The old period rule fails ``rate_rec_hold``, ``rate_rec_hold_r1``, ``rate_rec_hold_repeat``,
``rate_rec_gap`` and ``rate_rec_gap_repeat`` on a FIFO overflow in the frame after the first
hold or gap. The two step tests fail on their check that the cap acted, and ``rate_rec_2p_f16``
fails the model's comparison of T_f, because the old rule takes the jitter in full.
A loop without the two integrator holds overflows the FIFO in ``rate_rec_zero_slots`` and
``rate_rec_zero_slow``, and its rates differ from the model in ``rate_rec_zero_2p_f16``.
With the Cm = 0 hold alone, ``rate_rec_zero_slow`` still overflows.
