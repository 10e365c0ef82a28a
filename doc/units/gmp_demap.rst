Demapper (bl_gmp_demap)
=======================

The demapper takes the merged payload rows of each aggregate frame, picks out the entities
that carry data under the frame's Cm and member mask, packs them into 1,024-bit container
beats in order and queues them in the demap FIFO. The rate recovery reads the FIFO at the
container rate, and the delineation takes the beats from there.

Placement arithmetic
--------------------

Entity j of a frame sits in payload row (j − 1) div Na on lane (j − 1) mod Na and carries
data when (j × Cm) mod P < Cm. For row r and lane k that value is

   (r × Na × Cm + (k + 1) × Cm) mod P = (base(r) + m(k + 1)) mod P,

with m(i) = i × Cm mod P and base(r + 1) = (base(r) + m(Na)) mod P. Both operands are
below P, so each lane and the base need one add and one conditional subtraction. We compute
a + b and a + (b − P) side by side and keep the second when it is not negative, which is one
add deep. For that we keep every multiple both as m and as m − P.

The table m(1) to m(NUM_PATHS) is built at the frame's first payload row by doubling: the
first stage reduces Cm itself (m(1) is Cm, or 0 when Cm = P), and each further stage adds
m(h) to m(1) … m(h) to get m(h + 1) … m(2h). That takes 1 + log2(NUM_PATHS) cycles, four at
eight paths, while the rows wait in a delay line of the same length. The last table stage
only changes when the new frame's first row reaches it, so rows of the previous frame still
in flight see their own table, and a frame cut short after a single row is still handled.

As a check on the arithmetic, take two members, six payload rows and Cm = 5 (P = 12). The
table is m(1) = 5, m(2) = 10, and the base runs 0, 10, 8, 6, 4, 2. Row 1 gives 10 + 5 = 15
→ 3 and 10 + 10 = 20 → 8, so lane 0 carries data (3 < 5) and lane 1 does not, which is
entity 3 of the specification's example.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Stage
     - Work
   * - frame setup
     - JC in force (the previous frame's when the JC was lost), Na, P from a constant table,
       Cm − P, m(1), the frame report ``o_frame``
   * - doubling
     - log2(NUM_PATHS) stages of the multiples table, rows in the delay line
   * - lane values
     - (base + m(k + 1)) mod P for every lane, base moved by m(Na)
   * - data mask
     - value < Cm on lanes below Na, error flag of the lane or of a lost frame
   * - packing
     - data lanes of the row moved down to positions 0 … count − 1, in lane order
   * - beat assembly
     - packed entities appended behind the partial beat, a beat out on every eighth
   * - FIFO
     - beats paired and written as rows of ``bl_ram_2slot``

A row reaches the FIFO 5 + log2(NUM_PATHS) cycles after it enters, and rows may come every
cycle. A frame with Cm = P at eight members therefore fills the FIFO at one beat per cycle.

Demap FIFO
----------

The FIFO holds DEMAP_BEATS beats, FRAME_WORDS / 2 kept within 128 to 512, so 256 beats
(2,048 entities) at the default size. Its data sits in a ``bl_ram_2slot`` of 1,024-bit beats, rows
of two, which maps onto the fakeram macros, and its eight error flags per beat sit in a
twin of the same depth that is small enough for flops. The write side holds the first beat
of a pair and writes both with the second. The read side prefetches rows into two pair
registers as soon as a row has been written. It asks for a row only when the row fits,
together with every row still on its way and counting the beat popped in this cycle as
gone, and a row that returns while nothing is held goes straight to the output. That keeps
one pop per cycle with a fixed latency: ``o_beat_valid`` follows ``i_rd_en`` by one cycle.

``o_fill`` counts entities from the partial beat on: the partial beat, the unpaired beat,
the RAM rows, the pair registers and a beat between the assembly and the FIFO. A pop is
served when a whole beat has reached the read side, so the rate recovery reads only while
the fill is at least 72 entities (see the rate recovery note). A pop that finds no beat
pulses ``o_evt_underflow`` and gives none. A pair that finds the RAM full is dropped whole,
the fill loses its 16 entities and ``o_evt_overflow`` pulses once. The delineation reads
across the gap as if nothing were missing, so the first entity of the next pair written is
flagged errored, and the packet that lost bytes leaves marked. An unpaired beat waits for
its partner, which the container's idle fill always brings, so only the last 15 entities
before the container stops stay behind.

Special frames
--------------

* A frame whose JC was lost is demapped with the previous frame's JC, kept here and not
  taken from the merge, and every entity of it is flagged errored. ``o_frame`` reports the
  Cm used and the lost flag.
* Na = 0 gives P = 0 and no data. Cm = 0 gives no data and Cm = P makes every lane below Na
  data.
* A Cm above P cannot come from a good mapper. It is clamped to P so that the table stays
  reduced, and the merge treats such a JC as lost anyway.
* Rows that arrive before the first frame start after reset are dropped.
* A frame's first row may follow the last row of the frame before in the next cycle, with
  another Na and Cm. The frame values change when the new first row leaves the delay line,
  while the last row of the old frame is one stage ahead in the mask stage, which has
  already taken the old values. Each row therefore carries its own Na and Cm into the checks
  of the assertions as well.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Meaning
   * - ``i_pay_valid``, ``i_pay_first``
     - in
     - A payload row, and the frame's first payload row (member word 2)
   * - ``i_pay_data``, ``i_pay_err``
     - in
     - Lanes in rank order and their error flags
   * - ``i_pay_jc``, ``i_pay_jc_lost``
     - in
     - The frame's JC, read with ``i_pay_first``, and its lost flag
   * - ``i_rd_en``
     - in
     - Pops one beat
   * - ``o_beat_valid``, ``o_beat_data``, ``o_beat_err``
     - out
     - The popped beat one cycle after the pop, entity e in bits 128e + 127 : 128e
   * - ``o_fill``
     - out
     - Fill in entities
   * - ``o_frame``, ``o_frame_cm``, ``o_frame_lost``
     - out
     - One pulse per frame, one cycle after its first row, with the Cm used and the lost
       flag
   * - ``o_evt_overflow``, ``o_evt_underflow``
     - out
     - A dropped pair, a pop of an empty FIFO

Assertions
----------

The unit checks that every frame that ran its full row count yielded exactly its Cm data
entities, that the table is ready when a frame's first row needs it, that no row yields more
data than its frame's Na, and that ``o_fill`` equals the beats held from the assembly stage to the pair
registers. The FIFO checks that the prefetch never holds more than its two pair registers,
that row requests are at least two cycles apart and that each returns within two or three
cycles.

Tests
-----

The testbench maps random frames with the reference model's mapper (``map_frame`` of
``bl_tlm_pkg``) from a stream of numbered entities and drives the rows with random gaps,
lane errors, lost frames and frames cut short. Every beat that comes out is compared with
the container entity stream, entity by entity with its error flag. Lost and cut frames are
compared with the model's ``demap_frame`` instead, fed with the previous JC. Each frame's
report, the final fill and the absence of underflow are checked too. Cm is drawn from 0,
1, P − 1, P and random values, with masks of every size including the empty one and an
occasional Cm above P. Each test also resets the unit in mid-frame and restarts it with its
first row in the first cycle out of reset.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - Test
     - Case
     - Beats checked
   * - gmp_demap_8p
     - 8 paths, 512-word frames
     - 2,153
   * - gmp_demap_8p_f128
     - 8 paths, 128-word frames
     - 2,800
   * - gmp_demap_4p
     - 4 paths, 64-word frames
     - 706
   * - gmp_demap_2p_f16
     - 2 paths, 16-word frames (the formal size)
     - 234
   * - gmp_demap_1p
     - 1 path, 32-word frames
     - 128
   * - gmp_demap_back_to_back
     - frames with no gap between them, 15 % cut short
     - 322
   * - gmp_demap_gapless_8p, gmp_demap_gapless_4p
     - every frame's first row in the cycle after the last row of the frame before, so the
       member count changes between adjacent rows (8 paths with 16-word frames, and 4 paths
       with 32-word frames and cut frames)
     - 513 and 574
   * - gmp_demap_slow_read
     - reader at 60 % of its chances, gaps of up to 3 cycles
     - 1,635
   * - gmp_demap_all_lost
     - half the frames lost, 20 % lane errors
     - 1,256
   * - gmp_demap_rand_init
     - random initial state of the unit
     - 356
   * - gmp_demap_overflow, gmp_demap_overflow_2p
     - no reader until pairs are dropped, then the head of the stream read back and an
       empty FIFO read
     - 132 each
   * - gmp_demap_overflow_mark, gmp_demap_overflow_mark_2p
     - no reader until pairs are dropped, then the reader keeps pace while frames go on:
       the stream misses whole pairs only, as many as overflows were counted, and the
       entity after them is flagged
     - 470 and 191
