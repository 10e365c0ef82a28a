GMP control (bl_gmp_ctl)
========================

``bl_gmp_ctl`` plans the justification control word two frames ahead. In the
cycles after the frame start of frame s it computes JC(s+2), and
``bl_stripe`` takes that value at the next frame start as the new copy of
frame s+1. Cm predicts the container entities that the NCO will produce over
frame s+2 from the slots that frame will have and the averaged frame period,
adds one eighth of the GMP buffer fill error, and is then held within the
step bound and within P of frame s+2. The member mask and the parity field
of JC(s+2) come from the membership schedule of ``bl_resize``.

Everything below is exact. It is written so that a per-frame model of the
unit can be built from the ports alone, and every division is a floor
(an arithmetic shift right, also for negative values).

Ports and sampling
------------------

Cycle 0 is the cycle in which ``i_frame_start`` is high for frame s, and
cycle k is k clock cycles later. Each input is read in one cycle only, the
one given below. Frame starts must be at least FRAME_WORDS cycles apart, so
the sequence of one frame always ends before the next frame starts.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Read in cycle
     - Use
   * - ``i_frame_start``
     - 1
     - 0
     - Starts the sequence and the frame-period measurement
   * - ``i_frame_seq``
     - 16
     - 0
     - s, the sequence number of the frame that starts
   * - ``i_gmp_fill``
     - 16
     - 0
     - F, the GMP buffer fill in entities
   * - ``i_cont_valid``
     - 1
     - 0
     - c, a container beat in this cycle (not in F yet)
   * - ``i_nco_phase``
     - 20
     - 0
     - φ, the container NCO accumulator, in 1/589,824 of a beat
   * - ``i_slots_q``
     - 15
     - 1
     - Q, the slots of frame s in 1/256 slot
   * - ``i_slot_step_q``
     - 16, signed
     - 1
     - D, the next step of the scheduled or running ramp in 1/256 slot
   * - ``i_slots_target``
     - 7
     - 1
     - G, the slot target that ``bl_resize`` accepted
   * - ``i_switch_armed``
     - 1
     - 1
     - A switch frame is scheduled
   * - ``i_switch_seq``
     - 16
     - 1
     - S, the scheduled switch frame
   * - ``i_mask_old``, ``i_mask_new``
     - 8
     - 2
     - Member masks before and from S
   * - ``i_par_old``, ``i_par_new``
     - 8
     - 2
     - Parity fields (PV, reserved, PIDX) before and from S
   * - ``i_cfg.cm_step_max``
     - 12
     - 4
     - m, the step bound
   * - ``o_jc_next``
     - 32
     - from 7
     - JC(s+2), held until cycle 6 of the next frame

``bl_resize`` moves ``i_slots_q`` and ``i_slot_step_q`` only in the cycle
after a frame start or when it arms the schedule, which is never within two
cycles of a frame start, and it disarms the schedule at the frame start of
S. The samples of cycle 1 therefore see one consistent state of the ramp
and the schedule.

Control law
-----------

The law below gives Cm(s+2) and the mask of JC(s+2) from the inputs of
frame s and from two values carried between frames: the averaged frame
period A and the previous result Cm(s+1), which is the Cm this unit
computed in frame s − 1.

Frame period
~~~~~~~~~~~~

A 32-bit accumulator counts k = 25/288 entities per slot and cycle as the
constant K = 91,022 (25/288 × 2^20, rounded). Its reset value is 0. In
every cycle it does the first of:

* in a frame-start cycle, it loads K
* if it is below 2^31, it adds K
* otherwise it holds

In cycle 0, before that update, its value is taken as the measurement M(s).
For a frame start T cycles after the previous one this gives
M = K × min(T, 23,594), so a pause reads as a long frame of 23,594 cycles.
After the reset the count starts at 0 in the first cycle with the reset
released.

The average A (32 bits, Q12.20 entities per slot and frame) is 0 out of
reset. The first measurement after the reset is thrown away, because it
counts from the reset and not from a frame start. In cycle 2 of each later
frame we update

.. code-block:: text

   A ← M(s)                        at the second frame start after the reset
   A ← A + floor((M(s) − A) / 8)   at every frame start after that

The difference is formed with 33 bits, so it never wraps. For the product
we keep kt = floor(A / 4,096), 20 bits in Q12.8. Frame s uses the A that
was in force before its own update, so its product carries the periods up
to the one measured at the frame start of s − 1. Until the third frame
start after the reset kt is 0, so the first plans carry the fill correction
alone.

Slot prediction
~~~~~~~~~~~~~~~

σ is the slot count of frame s+2 in 1/256 slot. We count how many ramp
steps will fall between frame s and frame s+2, using the schedule:

.. code-block:: text

   n = 2   if i_switch_armed = 0, or (s + 1 − S) mod 2^16 < 2^15
   n = 1   otherwise, if (s + 2 − S) mod 2^16 < 2^15
   n = 0   otherwise

So a ramp that starts at S is counted once in frame S − 2, twice from frame
S − 1 on, and not at all before. With a = Q + n × D and t = 256 × G:

.. code-block:: text

   σ = t   if D > 0 and Q ≤ t < a
   σ = t   if D < 0 and a < t ≤ Q
   σ = a   otherwise
   σ = min(max(σ, 0), 32,767)

The target stops the prediction where the ramp stops. ``bl_resize`` shows
the first step on D from the arming of S on, so the first frame of a ramp,
its last short step and a ramp of a single step are all predicted exactly.

Product
~~~~~~~

.. code-block:: text

   X = floor(σ × kt / 4,096)

X is Cm's feed-forward part in 1/16 entity. It is at most 2^23, so the 24-bit
register never wraps. The hardware forms it from three rows of radix-8
partial products, and their truncations add up to exactly this floor.

Fill correction
~~~~~~~~~~~~~~~

The NCO phase adds the fraction of the beat in progress to the fill, in
1/16 entity. The exact value is φ / 4,608, which we approximate as
floor(φ / 512) × 7/64 × 65/64:

.. code-block:: text

   x    = 7 × floor(φ / 512)
   φ16  = floor((x + floor(x / 64)) / 64) mod 128
   W    = 16 × F + 128 × c + φ16
   E    = floor((W − 16,320) / 8)

A beat that wraps in cycle 0 is not in ``i_gmp_fill`` yet, which is why c
adds its eight entities (128 sixteenths). The constant 16,320 is 16 × 1,024
(the fill target F0 = 1,024 entities, half the buffer) less 64, and the 64
becomes the rounding half of Cm after the division by 8. E is in 1/16
entity and signed.

Raw Cm, bounds and P
~~~~~~~~~~~~~~~~~~~~

.. code-block:: text

   R    = floor((X + E) / 16)
   L    = Cm(s+1) − m
   H    = Cm(s+1) + m
   B    = L if R < L,  H if R > H,  R otherwise
   Cm(s+2) = P if B > P,  0 if B < 0,  B otherwise

R is rounded to the nearest entity, halves up, because of the 64 in E. The
step bound is applied first and P last, so Cm ≤ P always holds, and Cm may
fall by more than m when the members of frame s+2 carry less than Cm(s+1).
A shrink ramps down before it removes paths, so this does not happen in
normal use. Cm(s+1) is 0 for the first computation after the reset.

Member mask and P
~~~~~~~~~~~~~~~~~

.. code-block:: text

   u     = i_switch_armed and (s + 2 − S) mod 2^16 < 2^15     (cycle 1)
   mask  = (u ? i_mask_new : i_mask_old) and the NUM_PATHS built paths  (cycle 2)
   par   = u ? i_par_new : i_par_old                            (cycle 2)
   P     = popcount(mask) × (FRAME_WORDS − 2)

JC(s+2) is {Cm(s+2), mask, par}. The parity field thus switches at the same
frame S as the mask, and it is passed on as it comes, because ``bl_resize``
refuses a parity path that is not built. P counts data members only. Out of
reset, and until the first sequence after the reset has ended,
``o_jc_next`` is Cm 0 with the mask ``i_mask_old`` (built paths only) and
the parity field ``i_par_old`` of the current cycle. The assertion
``a_parity_apart`` fails when ``o_jc_next`` names one of its data members as
the parity path.

Example
~~~~~~~

At r = 0.8715 a frame of 512 words lasts 587.5 cycles on average. Take A
at 587.5 × K = 53,475,425, so kt = 13,055 (51.0 entities per slot and
frame, times 256). With 80 slots in force and no ramp (Q = 20,480, D = 0)
and the fill at its target (F = 1,024, c = 0, φ = 0) we get
X = floor(20,480 × 13,055 / 4,096) = 65,275, E = 8 and
R = floor(65,283 / 16) = 4,080, which is the ideal
80 × 25/288 × 587.5 = 4,079.86 rounded. A fill of 1,104 entities, 80 above
the target, gives E = 168 instead, which adds 10 entities.

Registers and formats
---------------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Register
     - Format
   * - Period accumulator, M
     - ``kt_acc_r``, ``kt_meas_r``
     - 32 bits unsigned, Q12.20
   * - Average A
     - ``kt_avg_r``
     - 32 bits unsigned, Q12.20
   * - kt
     - upper 20 bits of ``kt_avg_r``
     - Q12.8
   * - σ
     - ``sigma_r``
     - 15 bits unsigned, Q7.8
   * - X
     - ``product_r``
     - 24 bits unsigned, Q20.4
   * - φ16
     - ``phase16_r``
     - 7 bits unsigned, 1/16 entity
   * - W
     - ``fill16_r``
     - 21 bits unsigned, Q17.4
   * - E
     - ``corr_r``
     - 22 bits signed, Q18.4
   * - R
     - ``raw_r``
     - 22 bits signed integer
   * - L, H
     - ``low_r``, ``high_r``
     - 18 bits signed integer
   * - P, Cm
     - ``p_r``, ``cm_last_r``
     - 16 bits unsigned integer

Sequence
--------

The arithmetic runs in seven cycles after the frame start, each with at
most one add of 26 bits and its multiplexer. JC(s+2) is on ``o_jc_next`` in
cycle 7, which fits FRAME_WORDS / 2 for every legal frame size.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - M latched, F, c, φ latched, s + 1 and s + 2
   * - 1
     - σ (the three cases of n side by side), 7 × floor(φ / 512), M − A,
       switch decision u
   * - 2
     - three partial-product rows, φ16, A updated, mask and parity field
   * - 3
     - rows summed, W, 3×, 5× and 7× kt refreshed, member count
   * - 4
     - X, E, P, L and H
   * - 5
     - R
   * - 6
     - B and the clamp to 0 and P, JC(s+2) registered

The multiples of kt are refreshed in cycle 3, after cycle 2 has read them,
so one frame's product always uses one consistent table.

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
entities a frame. ``bl_resize`` arms the switch frame S at least three
frames ahead and shows the first step on ``i_slot_step_q`` from then on, so
the prediction counts the first step in frame S − 2 and follows the ramp
from its first frame, the last short step included. The fill then only
carries the rounding of each frame.

A ramp that starts without a schedule (``i_switch_armed`` low, with D
appearing only in the cycle after the frame start of S − 1) is counted
twice from that frame, so JC(S) misses one step. A ramp whose first step
lands in the same frame as D appears misses up to three. The 13 entities
of headroom under the bound of 64 then take several frames to catch up.
``bl_resize`` never drives either case, but the unit tests use them as the
worst case for the fill swing, which they measure at 495 to 1,528 entities
(table below). The GMP buffer holds 2,048 entities, with the target in the
middle.

A ramp that turns round half-way costs more, because Cm must change its
slope by two steps. ``bl_resize`` runs one reconfiguration at a time, and a
new one needs a whole handshake, so ramps are always separated by frames at
a constant slot count. In a run of the closed-loop testbench that turned a
ramp round with one constant frame between, the fill came down to 61
entities but did not run dry.

Verification
------------

The testbench ``dv/unit/bl_gmp_ctl/tb_gmp_ctl.sv`` closes the loop around the
unit with its own models: a container NCO, a slot ramp, a line cadence at
rate r with random holds, and a GMP fill that takes Cm(n) evenly over the
payload rows of frame n. It also carries a model of the control law written
from this note alone. The model reads the ports in the cycles given in
`Ports and sampling`_ and compares its JC(s+2) with ``o_jc_next`` in cycle 7
of every frame, bit for bit, the parity field included. On top of that the
testbench takes JC as ``bl_stripe`` does and checks every frame that JC did
not change after half a frame, that the mask and the parity field follow the
schedule, that Cm ≤ P and that the step bound holds (or Cm = P). It fails
the test if the fill leaves 64 to 1,984 entities. The ideal Cm comes from
the reference model's ``ideal_cm`` with the frame period measured by the
testbench.

The ramp modes move the slots without a schedule, as the worst case of
`Ramps`_. The schedule mode drives the ramp as ``bl_resize`` does: the
target and the first step appear when S is armed three frames ahead, and
refused commits change only ``cfg.slots``. There the testbench also checks
that the σ of every frame equals the slots that frame s+2 then has.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Result of the run
   * - gmp_ctl_average_80
     - 80 slots, r = 0.92, 1,000 frames
     - mean Cm 3,864.732, ideal 3,864.736, fill 993 to 1,056
   * - gmp_ctl_average_80_r1
     - 80 slots, r = 1
     - mean 3,555.556, ideal 3,555.556
   * - gmp_ctl_average_2p_16
     - 2 paths, 16-word frames, 16 slots
     - mean 24.152, ideal 24.156
   * - gmp_ctl_average_1p_64
     - 1 path, 64-word frames, 8 slots
     - mean 48.307, ideal 48.309
   * - gmp_ctl_ramp_fastest
     - 0, 80, 8, 80, 1 slots at one slot a frame, r = 0.8715
     - fill 871 to 1,151, largest step 64
   * - gmp_ctl_ramp_fastest_now
     - as above, first step in the same frame as the slope
     - fill 495 to 1,528, largest step 64
   * - gmp_ctl_ramp_jitter
     - as above with 10 % line holds
     - fill 504 to 1,523, largest step 64
   * - gmp_ctl_member_to_2p
     - 8 to 2 members at 40 slots
     - Cm drops to P of the new mask at the named frame
   * - gmp_ctl_member_to_4p
     - 8 members to the upper 4
     - mask and Cm ≤ P at the named frame
   * - gmp_ctl_rand_init
     - random initial state
     - as gmp_ctl_average_80
   * - gmp_ctl_schedule
     - bring-up to 40 slots, ramps to 48, 44 (slope 96), 45, 44 and 50
       (slope 200) as ``bl_resize`` schedules them, commits of 20, 80 and 10
       slots refused, one of them while S is armed, r = 0.8715
     - every prediction exact, fill 1,004 to 1,036
   * - gmp_ctl_schedule_jitter
     - as above with 10 % line holds
     - every prediction exact, fill 994 to 1,081
   * - gmp_ctl_parity
     - seven members, parity on path 7 added at frame 100 and removed at
       frame 120, 40 slots
     - parity field switches at both frames
   * - gmp_ctl_parity_2p_16
     - 2 paths, 16-word frames, parity on path 0 from frame 300 to 400
     - as above

Every test above also passes the bit-exact comparison with the model, in
every frame.

A second testbench, ``dv/unit/bl_gmp_ctl/tb_tx_loop.sv``, closes the loop
through the real ``bl_gmp_map`` and ``bl_stripe``. Its container is numbered
entities from an NCO model, and the lines run at one rate with random phases
and holds. Every frame is rebuilt from the words on the lines with the
reference model's ``merge_rows`` and ``demap_frame`` and compared with the
container, entity by entity. With a parity path, every payload word of that
path must equal the XOR of the member words of its row, and the parity field
of every JC must be the one driven. Any GMP overflow or underflow, transmit
underrun or stuck alarm fails the test.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Result of the run
   * - gmp_loop_8p_ramps
     - 8 paths, 0 to 80 to 8 to 80 slots at one slot a frame, r = 0.8715
     - 270 frames, 600,735 entities in order, fill 882 to 1,154
   * - gmp_loop_4p_64
     - 4 paths, 64-word frames, 36 and 4 slots
     - 1,000 frames in order
   * - gmp_loop_2p_16
     - 2 paths, 16-word frames, 16 and 4 slots
     - 3,000 frames in order
   * - gmp_loop_8p_parity
     - 7 members and the parity on path 7, 0 to 64 to 8 to 64 slots,
       r = 0.92
     - 270 frames in order, fill 914 to 1,128, every parity word equal
   * - gmp_loop_4p_64_parity
     - 3 members and the parity on path 1, 64-word frames, 24 and 4 slots
     - 1,000 frames in order, every parity word equal

The unit is also driven through its ports alone by
``dv/unit/bl_gmp_ctl_law/tb_gmp_ctl_law.sv``, where every JC is compared with
the reference model of the control law. That model has no parity field, so
the testbench checks the parity field on its own against the switch rule
above, in every cycle, while reconfigurations add, move and remove the
parity with the members.

All 32 tests, the 13 ``gmp_ctl_law_*`` tests included, pass with
``make test TESTS='gmp_ctl* gmp_loop*'``.
