GMP control (bl_gmp_ctl)
========================

``bl_gmp_ctl`` plans the justification control word two frames ahead. In the
cycles after the frame start of frame s it computes JC(s+2), and
``bl_stripe`` takes that value at the next frame start as the new copy of
frame s+1. Cm predicts the container entities that the NCO will produce over
frame s+2, adds one eighth of the GMP buffer fill error, and is then bounded
by the step limit and by P of frame s+2. The member mask of JC(s+2) comes from
the membership schedule.

Control law
-----------

With σ the predicted slot count of frame s+2, k = 25/288 entities per slot
and cycle, T the averaged frame period in cycles, F the GMP fill at the frame
start of s and F0 = 1,024 the fill target, we compute

.. code-block:: text

   Cm_raw   = round(σ × k × T + (F − F0) / 8)
   Cm_step  = min(max(Cm_raw, Cm(s+1) − cm_step_max), Cm(s+1) + cm_step_max)
   Cm(s+2)  = min(max(Cm_step, 0), P(s+2))

``cm_step_max`` comes from the active configuration. If the step bound and
P disagree, P wins, so Cm can fall by more than the bound when the members
of frame s+2 carry less than Cm(s+1). A shrink ramps down before it removes
paths, so in normal use this never happens.

The slot prediction is σ = slots_q + 2 × slot_step_q, read in the cycle after
the frame start of s, when ``i_slots_q`` already holds the slots of frame s.
If the committed target (``cfg.slots``) lies between slots_q and that value,
σ is the target instead. A target that the ramp does not follow can therefore
cost at most two steps of prediction, never more.

The frame period is measured without a divider. An accumulator adds k in
Q12.20 every cycle and restarts at each frame start, so at a frame start it
holds k × T of the frame that just ended. It stops counting once its top bit
is set (about 23,600 cycles), so a long pause reads as a long frame. The
first period after reset is discarded, the second is taken as it is, and
later ones are averaged with a weight of 1/8.

The fill is read at the frame start, with the NCO phase added as the
fraction of the beat in progress (phase / 4,608 sixteenths of an entity,
where 7/64 × 65/64 stands for 1/9). A beat that wraps in that very cycle is
not in ``i_gmp_fill`` yet, so ``i_cont_valid`` adds its eight entities.

Fixed-point formats
-------------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Note
   * - k per cycle
     - Q12.20, 91,022
     - 25/288 × 2^20 rounded, 2.4 × 10^-6 low
   * - k × T, averaged
     - Q12.20
     - truncated to Q12.8 for the product
   * - σ
     - Q7.8
     - saturated to 0 and 127.996 slots
   * - σ × k × T
     - Q20.4
     - three radix-8 rows, 26 bits at most per add
   * - fill with phase
     - Q16.4
     - unsigned
   * - fill correction
     - Q17.4 signed
     - (fill − F0) / 8, plus the half for rounding
   * - Cm before limits
     - 22-bit signed integer
     - compared in parallel with both bounds and with P

Sequence
--------

The arithmetic runs in six steps after the frame start, each at most one add
of 26 bits with its multiplexer. JC(s+2) is on ``o_jc_next`` seven cycles
after the frame start, which fits FRAME_WORDS / 2 for every legal frame size.

.. list-table::
   :header-rows: 1

   * - Cycle after the frame start
     - Work
   * - 0
     - latch k × T, fill, phase and the beat flag, sequence + 2
   * - 1
     - σ, 7 × phase, period difference, switch decision
   * - 2
     - three partial products, phase fraction, period average, member mask
   * - 3
     - partial products summed, fill with phase, 3×, 5× and 7× k × T, member count
   * - 4
     - product, fill correction, P, step bounds
   * - 5
     - raw Cm
   * - 6
     - limits applied, JC(s+2) registered

The multiples of k × T are refreshed in cycle 3, after cycle 2 has read them,
so one frame's product always uses one consistent table.

Out of reset ``o_jc_next`` holds Cm 0 and ``i_mask_old``, following the input
until the first computation ends.

Stability
---------

With an exact feed-forward, let e(n) be the fill error at the start of frame
n. Frame n adds its inflow and removes Cm(n), and Cm(n) corrects e(n − 2), so

.. code-block:: text

   e(n+1) = e(n) − e(n−2) / 8
   z^3 − z^2 + 1/8 = (z − 1/2)(z^2 − z/2 − 1/4)

The roots are 0.5, 0.809 and −0.309. All lie inside the unit circle, and the
dominant root is real, so a fill error dies away in about five frames without
ringing. A gain of 1/4 would give a complex pair of magnitude 0.77, which
rings, and 1/16 would take twice as long.

A bias b in the feed-forward (the rounding of k, the 1/9 approximation) only
moves the fill by 8b. It does not move the mean Cm, because the fill stays
bounded and every entity that comes in leaves as data. Over 1,000 frames the
mean Cm equals the mean inflow to within the fill change over that time
divided by 1,000.

Ramps
-----

During a ramp of one slot per frame at r = 0.8715, the ideal Cm moves by 51
entities a frame, and the prediction follows it exactly. When a ramp starts,
Cm(s+1), and Cm(s) if the first step lands at once, are already on the line,
so the first frames of the ramp miss up to three steps. The 13 entities of
headroom under the bound of 64 then take several frames to catch up. That
transient, not the loop, sets the fill swing, which the unit test measures
at 496 to 1,526 entities in the worst case (table below). The GMP buffer
holds 2,048 entities, with the target in the middle.

A ramp that turns round half-way costs more, because Cm must change its
slope by two steps. ``bl_resize`` runs one reconfiguration at a time, and a
new one needs a whole handshake, so ramps are always separated by frames at
a constant slot count. In a run of the closed-loop testbench that turned a
ramp round with one constant frame between, the fill came down to 61
entities but did not run dry.

Verification
------------

The testbench ``dv/unit/bl_gmp_ctl/tb_gmp_ctl.sv`` closes the loop around the
unit with its own models: a container NCO, a slot ramp that moves only in
the cycle after a frame start, a line cadence at rate r with random holds,
and a GMP fill that takes Cm(n) evenly over the payload rows of frame n. It
takes JC as ``bl_stripe`` does and checks every frame that JC did not change
after half a frame, that the mask follows the schedule, that Cm ≤ P and that
the step bound holds (or Cm = P). It fails the test if the fill leaves 64 to
1,984 entities. The ideal Cm comes from the reference model's ``ideal_cm``
with the frame period measured by the testbench.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Result of the run
   * - gmp_ctl_average_80
     - 80 slots, r = 0.92, 1,000 frames
     - mean Cm 3,864.737, ideal 3,864.743, fill 994 to 1,056
   * - gmp_ctl_average_80_r1
     - 80 slots, r = 1
     - mean 3,555.556, ideal 3,555.556
   * - gmp_ctl_average_2p_16
     - 2 paths, 16-word frames, 16 slots
     - mean 24.154, ideal 24.154
   * - gmp_ctl_average_1p_64
     - 1 path, 64-word frames, 8 slots
     - mean 48.309, ideal 48.309
   * - gmp_ctl_ramp_fastest
     - 0, 80, 8, 80, 1 slots at one slot a frame, r = 0.8715
     - fill 877 to 1,149, largest step 64
   * - gmp_ctl_ramp_fastest_now
     - as above, first step in the same frame as the slope
     - fill 496 to 1,526, largest step 64
   * - gmp_ctl_ramp_jitter
     - as above with 10 % line holds
     - fill 506 to 1,530, largest step 64
   * - gmp_ctl_member_to_2p
     - 8 to 2 members at 40 slots
     - Cm drops to P of the new mask at the named frame
   * - gmp_ctl_member_to_4p
     - 8 members to the upper 4
     - mask and Cm ≤ P at the named frame
   * - gmp_ctl_rand_init
     - random initial state
     - as gmp_ctl_average_80

A second testbench, ``dv/unit/bl_gmp_ctl/tb_tx_loop.sv``, closes the loop
through the real ``bl_gmp_map`` and ``bl_stripe``. Its container is numbered
entities from an NCO model, and the lines run at one rate with random phases
and holds. Every frame is rebuilt from the words on the lines with the
reference model's ``merge_rows`` and ``demap_frame`` and compared with the
container, entity by entity. Any GMP overflow or underflow, transmit underrun
or stuck alarm fails the test.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Result of the run
   * - gmp_loop_8p_ramps
     - 8 paths, 0 to 80 to 8 to 80 slots at one slot a frame, r = 0.8715
     - 270 frames, 600,740 entities in order, fill 879 to 1,154
   * - gmp_loop_4p_64
     - 4 paths, 64-word frames, 36 and 4 slots
     - 1,000 frames in order
   * - gmp_loop_2p_16
     - 2 paths, 16-word frames, 16 and 4 slots
     - 3,000 frames in order

All 13 tests pass with ``make test TESTS='gmp_ctl* gmp_loop*'``.
