Delineation (bl_decap)
======================

The delineation takes the container beats that the rate recovery pops from the demap FIFO,
finds the packet headers in them, and sends the packets to the egress client realigned to
byte 0 of the beat. Beats come at most one per cycle with any gaps, and neither side can be
held back. The unit has three parts, each in its own file: the delineation proper
(``bl_decap_delin``), the extraction and realignment (``bl_decap_extract``) and the egress
queue (``bl_decap_queue``).

Every header starts on a 4-byte boundary of the container, and a beat is eight whole
entities, so the receive beat boundaries lie on that grid too, whatever the beat phase. A
header is therefore always one of the 32 words of a beat and never straddles two beats. We
number the words of a beat 0 to 31, word w being bytes 4w to 4w + 3.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - Work
   * - input
     - The beat and its eight entity error flags are registered
   * - header table
     - For each of the 32 words, the header check, the length rules and the position of the
       next header
   * - tracker
     - Candidates confirmed inside the beat, slots for candidates whose next header lies
       in a later beat, and the chain table
   * - walk
     - The chain in lock, the hunt's entry into lock, and the byte ranges of the packets in
       the beat
   * - rotate low
     - Three rotators turn the beat by the low two bits of their word counts; the carry mask
       and the open packet's byte count are formed
   * - rotate high
     - The rotators finish, the egress beats are merged and written to the queue
   * - queue
     - A four-beat tail, the RAM banks and a four-beat head, one beat out per cycle into the
       egress register

A beat taken in cycle 0 has its first egress beat on the egress port in cycle 8 when the
queue is empty.

Header table
------------

For word p of a beat the table holds whether the header there is good, and where the next
one would be. A header is good when its CRC matches, the reserved bit is clear and the
length is legal (64 to 9,216 for a packet, a multiple of 4 of at least 64 for an idle unit).
The next header lies 1 + ceil(len / 4) words on for a packet and 1 + fill / 4 words on for an
idle unit. We keep that position less one beat, reach = p + 1 + words − 32, as a signed 14-bit
value. Its sign says that the next header is in this beat, its low five bits give the word,
and the bits above give the number of beats to skip after the next one. The table also keeps
the pad (0 to 3 bytes), the idle flag, and for a unit that ends in this beat its last byte.

As an example, a 100-byte packet with its header at word 20 has words = 25 and reach = 14:
its next header is at word 14 of the next beat, its body ends at byte 4 × 46 − 0 = 184 from
the start of this beat, so 56 bytes in the next one.

This is the feed-forward stage of the design review (DR-9). All of the adds sit here, in
parallel for the 32 words, and the chain loop further on only selects from the tables.

Chain table
-----------

In the tracker stage we also work out, for every word p, where the chain would end in this
beat if its first header were at p. When the header at p is good and points into the same
beat, entry p takes the next position, flags and pad of that second header. Otherwise it
takes those of the header at p. The entry also says whether there is a second header, whether
the header at p is bad, and whether either of the two is. The walk then needs one select per
beat where it used to need two in a row (design review finding DR-9).

A good header that points into its own beat points at least 17 words on (a 4-byte header and
a 64-byte packet or idle fill), so the second header of entry p can only be one of words
p + 17 to 31. Only words 0 to 14 have a second header at all, and entry p selects among
15 − p words, 120 in all instead of 32 × 32. An assertion checks in the walk that every
second header is at least 17 words behind the first.

For example, a 64-byte packet with its header at word 3 has words = 16 and reach = −12, so
its next header is word 20 of the same beat. If word 20 holds a 100-byte packet, its reach is
14, and entry 3 of the chain table says: a second header at word 20, next header at word 14
of the next beat, data before it, pad 0.

Hunt and lock
-------------

A good header is a candidate, and the header it points at confirms it. The receiver then
locks at the confirming header and delivers packets from there on, because the candidate's
own packet has already gone by.

* A candidate whose next header lies in the same beat is confirmed at once. The tracker
  marks every such pair and passes on the one with the lowest candidate word.
* A candidate whose next header lies in a later beat takes one of four slots, which counts
  down the beats and checks the header when its beat arrives. Up to two new candidates a
  beat are taken, the lowest and the highest; a candidate that finds no free slot is
  dropped. On clean traffic a beat holds at most one true header that points past it, so
  the slots only fill up with false candidates from packet data.

While hunting, the walk locks at the first confirmation that comes along. A slot's
confirmation goes before a pair inside the beat, because its candidate is older. The
reference model tries candidates strictly in stream order and so waits for an older
candidate whose next header is far off; we cannot hold the data for that long, so we take
the younger one that confirms first. Both follow the specification. On clean traffic they
lock at the same header, and on damaged traffic the design can deliver a packet earlier
than the model. The model locks elsewhere only when the older false candidate also
confirms, which our tests never produced.

In lock the walk follows the chain. The register state is the word of the next header,
the number of beats until it arrives, a flag that it is in the coming beat, and the kind and
pad of the unit before it. At the start of the walk stage we form, for each of the 32 words,
the state that the walk would load if the beat's first header were there: the state from the
chain table entry, the relock into a confirmed pair behind a failed first header, or the old
state with the lock cleared after a failure. All of that comes from registers. For a beat that
holds the next header at word q0 the walk then only selects entry q0 with ``word_r``, so the
loop is one 32-way select and the choice of taking it. A unit is at least 17 words long, so a
beat never holds a third header. A beat with no header only counts down.

The hunt selects the same entries with the slot's target word instead. The second header of
the lowest pair confirmed inside the beat is picked in the tracker stage and registered, so
its state is ready at the start of the walk stage as well.

A header that fails in lock returns the unit to hunt, counted in ``o_evt_hec_err``, and the
hunt resumes at the word after the failed header, as it does in the model:

* a confirmed pair behind the failed header in the same beat locks again at once; that can
  only happen behind the first header of a beat, since two units do not fit behind the
  second;
* slots of earlier beats are cleared, and slots taken from the failing beat stay only when
  their candidate lies behind the failed header. The tracker is one stage ahead of the walk,
  so it clears the slots in the cycle of the failure and the walk ignores their
  confirmations of the following beat.

A header failure happens where a unit ends, so it cuts no packet. The packet before the
failed header has already been delivered whole.

Extraction
----------

A packet's body starts on a word boundary, one word after its header. If its header is at
word h, every beat of the packet is turned by r = (h + 1) mod 32 words, word j of the result
being word (j + r) mod 32 of the beat. The turned beat holds the packet's bytes of this beat
from word 32 − r on, and the bytes that belong to its next egress beat from word 0. An
egress beat is therefore the previous turned beat (the carry) in words below 32 − r and the
current turned beat above. At r = 0 the beats line up and the carry is empty.

One input beat can close the packet that runs into it, hold a whole packet behind a second
header and open a third, each with its own r. Three rotators work side by side, one for
each, in two stages of four and eight ways. From one input beat come up to three egress
beats:

#. the beat that the carry completes, or the open packet's last beat when it ends before
   the carry is full;
#. the rest of the open packet when its end lies beyond that, with its own ``tkeep``;
#. the whole packet behind the first header.

For example, take 64-byte packets back to back, with a header at word 19 of one beat. In
the next beat that packet ends in word 3, the next header is at word 4, its packet fills
words 5 to 20, and another header is at word 21. That beat gives the last beat of the first
packet (12 carried words and 4 new ones), the whole second one, and leaves the third in the
carry, turned by 22 words.

Idle fill and pad bytes are never copied. A packet is marked errored on its last beat
(``o_egr_tuser``) when an entity with its error flag set holds any byte of the packet's
header or body. The walk gives each packet's byte range in the beat, and an 8-bit entity
mask of that range picks the flags.

Egress queue
------------

The queue absorbs the bursts of the demap FIFO and the rate recovery, which deliver
container beats with a jitter of several beats while one container beat can hold two packet
ends. Its beats sit in three places, in order:

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Part
     - Beats
     - Role
   * - tail
     - 4 (flops)
     - Takes the up to three beats of one input beat in order
   * - RAM
     - 256
     - Two ``bl_ram_2slot`` banks of 64 rows, a row being two beats; row n lies in bank
       n mod 2
   * - head
     - 4 (flops)
     - Sends one beat per cycle into the egress register, which holds one more

While the RAM holds nothing, neither stored nor on its way back, the tail hands its beats
straight to the head, one or two per cycle. Once the head cannot take two, the tail writes
its two oldest beats to the next RAM row instead, and from then on every beat goes through
the RAM until it has emptied. The tail can write a row every cycle because consecutive rows
alternate between the banks, and each bank takes a write every other cycle. That gives
two beats per cycle into the RAM, which covers a run of container beats that each close two
64-byte packets (32 / 17 egress beats per cycle).

The head asks for a row every other cycle, always in the cycle before a read slot of the
banks, so the row lands exactly two cycles later. It asks only when its own beats, the row
already on its way and the new one, less the beat leaving this cycle, fit in its four
places. With that fixed latency four places are just enough to send a beat every cycle
from the RAM. The queue mirrors the banks' slot phase in its own flop, and an assertion
checks that every row lands when expected.

A beat in the RAM is the data, a keep count, the last flag and the errored flag, padded from
1,034 to 1,152 bits so that a row of 2,304 bits is nine 256-bit macro columns. Each bank maps
to nine ``fakeram7_64x256`` macros. One bank would give a single beat per cycle into the RAM,
which the bursts exceed, so we take two banks of 64 rows, the smallest macro depth.

An empty queue adds three cycles from the input to the egress register, one more than a
plain flop queue. The egress control and events stay registered, and the egress valid is low
in reset.

The egress carries at most one beat per cycle, so the input may carry no more than that on
average. The far end's packet RAM reads at most 1,022 stored beats in 1,024 cycles when its
clock is 100 ppm slower, so 64-byte packets back to back reach us at up to 0.998 egress beats
per cycle, and the queue only has to hold the bursts. For example, a burst of 16 container
beats at one per cycle brings 30 egress beats in 16 cycles and leaves 14 in the queue. Runs
of 290 container beats of 64-byte packets at one per cycle fill it to 259 of 264 beats.

The specification derives the worst-case fill, 231 beats, mostly from the delay of the
far end's GMP buffer and our demap FIFO, which shrinks as the container grows. ``o_fill`` gives the beats held in the tail, the RAM
(stored and on their way to the head) and the head, one cycle late, and the register block
keeps its highest value in ``EGR_FILL_MAX``.

An overflow is never expected in normal operation. It happens when the tail has no room,
which needs a full RAM. The beats that find no room are dropped and ``o_evt_overflow``
pulses:

* a dropped beat that is not a packet's last one marks its packet, which ends errored later;
* a dropped last beat takes the place of the packet's latest beat in the queue, marked
  errored, so that the packet still ends with ``o_egr_tlast``. When nothing is taken in that
  cycle the tail is full and none of it leaves, so that latest beat is still in the tail;
* when none of the packet's beats is in the queue, the packet is lost whole. It is then
  missing from ``o_evt_pkt_out``.

Resets
------

``i_rst_n`` clears the pipeline valid flags, the walk, the slots, the open packet and the
queue. The unit hunts again from the first beat after the reset, which it takes in the
first cycle. A packet that was leaving stops without its last beat.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``i_beat_valid``, ``i_beat_data``, ``i_beat_err``
     - in
     - A container beat, byte b in bits 8b + 7 : 8b, and its entity error flags
   * - ``o_egr_tvalid``, ``o_egr_tdata``, ``o_egr_tkeep``, ``o_egr_tlast``, ``o_egr_tuser``
     - out
     - Egress beat, with no backpressure
   * - ``o_locked``
     - out
     - The walk is in lock
   * - ``o_evt_pkt_out``, ``o_evt_pkt_err``
     - out
     - A packet ended on the egress, and one that ended marked
   * - ``o_evt_hec_err``
     - out
     - A header failed in lock
   * - ``o_evt_overflow``
     - out
     - The queue dropped beats in this cycle
   * - ``o_queue_fill``
     - out
     - Beats held in the egress queue in the cycle before

Assertions
----------

The delineation checks that no third header follows a good second one in a beat, that a
lock inside a beat is never on a unit that ends in the same beat, that no confirmed pair lies
behind a failed second header, and that a packet that starts in a beat follows the end of
the one before. The extraction checks that the walk and the carry agree on the open packet,
that a whole packet inside a beat is 64 to 124 bytes long, and that every ``tkeep`` count is
1 to 128. The queue checks its counts, that a RAM row lands exactly when the head expects it
and never beside beats from the tail, the order of the beats it is given, ``tkeep`` from byte
0 up, full beats before the last, and that the egress control is never unknown.

Tests
-----

The testbench ``tb_decap`` builds container byte streams with the reference model's
encapsulator (``bl_tlm_encap``), feeds them as beats, and runs the model's delineation
(``bl_tlm_decap``) on exactly the beats that the unit takes. Packets out are paired in order
with the model's, bytes and mark, and every packet that the model delivers must come out.
The event counts, the header failures and the lock state at the end are compared as well,
and no test but the overflow test may overflow. Behind each stream come idle units, so
that candidates still open at its end are settled. The tests that check against packets
sent rather than against the model say so below. Most tests pace their input so that the
egress beats of each input beat fit a token bucket of four beats that fills at 1,023 / 1,024
beat per cycle. The burst and rate tests instead deliver beats in bursts at one per cycle,
and read the queue's fill from inside the design.

Every test passed in the simulator as registered in ``tests.list``, and so did eight further
seeds of every scenario but the overflow test and the random initial state. The same
testbench built with Verilator passed the random, reset, overflow, burst and rate scenarios
on one seed each.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Case
     - Result
   * - decap_random
     - 400 packets of 64 to 9,216 bytes with idle units, random gaps
     - 399 whole, the first one lost to the hunt
   * - decap_random_init
     - the same from a random initial state of the unit
     - 400 whole
   * - decap_errors
     - one entity in 400 errored; each packet out is also checked against the entities
       of the stream that it covers
     - 299 out, 72 marked
   * - decap_errors_dense
     - the same with one entity in 12 errored and packets of 64 to 128 bytes, so that
       errors border many headers and packet ends
     - 2,000 out, 898 marked
   * - decap_hec
     - a header CRC broken every 12 to 30 packets, in lock; the packet before each one must
       come out whole
     - 28 failures, 547 of 600 out
   * - decap_slips
     - short packets, one entity dropped or a garbage entity inserted about every 150
       entities; every branch of the walk must be reached
     - 704 slips, 417 failures, 18 relocks in the failing beat
   * - decap_reset
     - six resets of two cycles in mid-traffic, a beat in the first cycle after each
     - 278 out, 6 cut
   * - decap_dr2_phase
     - sparse traffic entered at each of the 32 word offsets of a beat, then four lost-Cm
       frames (64-word frames on eight members, demapped with the previous JC); after the
       entry, and from one longest unit past each lost frame, every packet but the first
       complete one must come out whole
     - all 36 runs as required
   * - decap_back_to_back
     - 60,000 packets of 64 bytes at 17 / 32 × 1,023 / 1,024 beat per cycle, unpaced
     - no overflow, egress busy in 99.8 % of the cycles
   * - decap_burst
     - three runs of 290 beats of 64-byte packets at one beat per cycle, each filling the
       queue to within 16 beats of its 264, with gaps that let it drain
     - no overflow, 1,636 of 1,637 out, peak 259 beats
   * - decap_r2_1_rate
     - 200,000 packets of 64 bytes at 17 / 32 × 1,022 / 1,024 beat per cycle, in bursts of
       4 to 16 beats at one per cycle, over 200,000 cycles
     - no overflow, peak 33 beats
   * - decap_overflow
     - packets of 64 to 400 bytes back to back at one beat per cycle; checked against the
       packets sent: each one out whole or marked, and the mark counted
     - 975 overflows, 2,687 of 3,000 out, 718 marked
   * - decap_queue_random
     - the queue alone (``tb_decap_queue``), up to three beats a cycle within 32 / 17 beats
       per cycle over time, light bursts and runs through the RAM; every beat out compared
       with the beats pushed, and ``o_fill`` with the beats pushed less the beats out
     - 32,263 beats, peak 141, head full beside a single tail beat 340 times

Against the earlier queue of four flop beats, decap_burst and decap_r2_1_rate both overflow
within the first 700 cycles. The unit benches check ``o_queue_fill`` as well: ``tb_decap`` against the queue's counts
in the cycle before and ``tb_decap_queue`` against its own count of the beats.

A write of a second head entry that was not passed on (mutant M32) changes nothing. The
extra entry lands on a free place, on the place that is popped in the same cycle, or, with
the head full and one beat in the tail, on the second oldest head beat. The tail slot that
it copies then still holds that same beat, because the tail takes every beat in order into
a ring of four. ``decap_queue_random`` reaches that case 340 times without a difference.
No proof of this was run.

When a dropped packet end finds nothing taken in its cycle, its
packet's latest beat is rewritten inside the tail. That case needs two cycles in a row
without a RAM row freed while the tail is full, and no test reached it.

Synthesis of the unit with the RAM queue, at the ASAP7 slow corner (RVT, SS), meets the
2,222 ps clock by 35 ps with the estimate of the layout (``make pnr-bl_decap``). Its latest
paths are now the tracker's choice of new slot candidates (``s1_row`` to ``slot_pos_r``),
and no longer the walk. The implementation notes give the slack of the chain loop and the
layout figures.
