GMP mapper (bl_gmp_map)
=======================

``bl_gmp_map`` turns the container into payload rows. Container beats go
into the GMP buffer, come back a pair at a time through a small stage, and
reach a realignment buffer of 16 entities. For every frame we prepare the
multiples k × Cm mod P of its JC, so each row decides its data lanes with one
add and one conditional subtraction per lane, and the data entities are then
taken from the realignment buffer in container order. One row of NUM_PATHS
lanes can leave every cycle.

The rule
--------

Entity j of an aggregate frame (j = 1 to P) carries data when
(j × Cm) mod P < Cm. Lane k of row r holds entity j = r × Na + k + 1, so its
value is

.. code-block:: text

   (j × Cm) mod P = (base(r) + m(k+1)) mod P
   base(r)        = (r × Na × Cm) mod P
   m(i)           = (i × Cm) mod P

Both terms are below P, so one conditional subtraction reduces the sum. The
row base moves by m(Na) per row, again with one conditional subtraction.

This gives exactly Cm data entities per frame. The condition is the same as
floor(j × Cm / P) − floor((j − 1) × Cm / P) = 1, because the two floors
differ by one exactly when the remainder of j × Cm wraps past P, that is when
it is below Cm. Summed over j = 1 to P the differences telescope to
floor(P × Cm / P) = Cm. For example, P = 8 and Cm = 3 give the values 3, 6,
1, 4, 7, 2, 5 and 0, so entities 3, 6 and 8 carry data. Cm = 0 gives no data
and Cm = P gives data everywhere. With no member, P = 0 and every lane is
stuff.

Data path
---------

The GMP buffer is ``bl_ram_2slot`` with 256 beats, stored as 128 rows of two
beats (two banks of eight ``fakeram7_64x256`` macros in the layout build). A
beat that arrives first waits in a holding register, and the second beat of
the pair writes the row. The buffer counts its unread rows. A beat is taken
while fewer than 128 rows are unread, and a beat that arrives when all are
unread is dropped and pulses ``o_evt_overflow``.

A read of one row is asked for, at most every other cycle, when the four-beat
stage will have room for the pair once every beat in flight has landed. A
row returns two or three cycles after the request, depending on the slot
phase of the RAM. To cover that latency at eight entities a cycle, a pair
that lands on an empty stage passes its first beat straight on.

The realignment buffer holds 16 entities in two halves of one beat each. Lane
k of a row reads the entry at the read pointer plus the number of data lanes
below k. A beat is written into the free half when at most eight entities
remain after the current row. We keep 16 entries for every path count,
which is 8 + N at eight paths.

Row pipeline
------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - lane values base + m(k+1), reduced by the sign of base + m(k+1) − P
   * - 2
     - data flags (value < Cm and lane below Na), prefix counts, row demand
   * - 3
     - entities taken from the realignment buffer into the output register

All stages move together when the output register is empty or taken. Row 0
of a frame reads the prepared table directly, so a frame boundary costs no
cycle.

The JC queue holds two entries. ``bl_stripe`` loads the first frame's JC in
the first cycle after reset and JC(s+1) at the frame start of s, and the row
generator takes the head at row 0 of each frame. The table of the head is
prepared in NUM_PATHS + 3 cycles (Cm and P, then Cm − P and Cm − 2P, then one
multiple per cycle, then the row step). In steady operation JC(s+1) arrives
nearly a frame before it is needed. At 16-word frames and eight paths the
margin is only a few cycles, and a late table would cost a row cycle, not
data.

Fill and events
---------------

``o_gmp_fill`` counts the data entities held between the container input and
the output register: the holding register, the unread RAM rows, the beats in
flight, the stage and the realignment buffer. It is registered, so it trails
by one cycle.

A row is never held back for lack of data. When the realignment buffer holds
fewer entities than the row needs, the row takes what there is, the missing
data lanes carry stuff, and ``o_evt_underflow`` pulses. The container stream
is then short by the missing entities, which the far end sees as errored
packets.

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Kind
   * - GMP buffer
     - 128 × 2,048 bits
     - ``bl_ram_2slot`` on ``bl_ram_sp``
   * - Holding register, stage
     - 1,024 and 4 × 1,024 bits
     - flops
   * - Realignment buffer
     - 16 × 128 bits
     - flops
   * - JC queue, tables
     - 2 × 32 bits, 2 × NUM_PATHS × 36 bits
     - flops

Verification
------------

The testbench ``dv/unit/bl_gmp_map/tb_gmp_map.sv`` plays the striper. It
loads the JCs on the contract's schedule, takes rows with a random ready,
and feeds container beats of numbered entities while its own fill model
stays below 1,200. Every lane of every row is checked against the reference
model's ``is_data`` and against the next container entity, stuff lanes must
be the stuff entity, and each frame must hold exactly Cm data entities. The
fill output is checked against the model to within 16 + 2 × NUM_PATHS.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - gmp_map_8p_512, 4p, 2p, 1p
     - random masks and Cm, with Cm = 0, Cm = P and no member in every run
   * - gmp_map_8p_16, 4p, 2p, 1p
     - the same at 16-word frames, 200 frames
   * - gmp_map_full_rate
     - Cm = P on eight lanes, line always ready
   * - gmp_map_p_change, gmp_map_p_change_16
     - member count halves at frame 7
   * - gmp_map_underflow
     - no container after frame 2, rows still leave every cycle
   * - gmp_map_overflow
     - no rows taken, the buffer fills and drops beats
   * - gmp_map_reset
     - reset in mid-traffic, then the whole check again
   * - gmp_map_rand_init
     - random initial state
   * - gmp_map_macro
     - the buffer on the models of the ``fakeram7_64x256`` macros

All 16 pass with ``make test TESTS='gmp_map*'``, with no overflow, no
underflow and no row held back in the data tests.
