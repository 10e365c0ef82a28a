Ingress pacing and encapsulation (bl_encap_pace)
================================================

``bl_encap_pace`` takes client packets from the ingress AXI4-Stream, stores
each one whole in the packet RAM, and packs them behind their headers into
the container. A container beat leaves on every wrap of the container NCO,
whatever the client does, so the unit always has a few packed beats ready.
When no packet is ready at a header position it writes an idle unit. The
client is paced by ``o_ing_tready``, which follows the room in the packet
RAM and so, over time, the container rate.

The unit is five files. ``bl_encap_pace_wr.sv`` checks the client beats and
writes the packet RAM, ``bl_encap_pace_rd.sv`` reads it back under the read
limit, ``bl_encap_pace_pack.sv`` builds the container beats, and
``bl_encap_pace.sv`` holds the RAM, the descriptor FIFO and the NCO. The
package ``bl_encap_pace_pkg.sv`` has the descriptor type and the idle unit
size.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Stage
     - Work
   * - Input register
     - the accepted beat, its tkeep and tlast
   * - Check and write
     - tkeep and length checks, the beat goes into the low half of the row
       register or writes a whole row, a good tlast commits the packet
   * - Commit
     - length and header check of the packet into the descriptor FIFO
   * - Read
     - a row read is asked for, and two cycles later the row lands in the
       row queue
   * - Decide
     - the packer picks the next step and advances its word pointer, masks
       the tail bytes of a last beat and rotates by whole groups of eight
       words
   * - Write
     - rotation by the remaining zero to seven words and write into the
       assembly buffer
   * - Move
     - a full beat goes to the four-beat prefetch
   * - NCO
     - on a wrap the prefetch head leaves as ``o_cont_data``

The NCO's step register takes one compressed add of 21 bits, and its
accumulator two plain adds side by side and a select. The packer's decision
stage chains a 9-bit subtraction, a comparison and a 9-bit add, which is less
than one 32-bit add. The 1,024-bit rotation is split over
the decide and write stages.

Packet RAM and descriptors
--------------------------

The packet RAM is ``bl_ram_2slot`` with 512 beats, stored as 256 rows of two
beats, which is eight ``fakeram7_256x256`` macros in the layout build. It
holds 64 KiB, so seven packets of 9,216 bytes. Beats are stored one after
the other with no gap between packets, so a 64-byte packet takes half a row
and the next packet starts in the other half. A packet's bytes sit in its
beats exactly as they came from the client, starting at byte 0 of its first
beat.

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Kind
   * - Packet RAM
     - 256 × 2,048 bits
     - ``bl_ram_2slot`` on ``bl_ram_sp``
   * - Descriptor FIFO
     - 32 × 46 bits (header word, beats, index of the last byte)
     - ``bl_fifo_flop``
   * - Row queue of the reader
     - 2 × 2,048 bits, plus the current row
     - ``bl_fifo_flop`` and flops
   * - Read history
     - 511 bits
     - flops
   * - Assembly buffer
     - 128 words of 32 bits
     - flops
   * - Prefetch
     - 4 × 1,024 bits
     - ``bl_fifo_flop``

The writer keeps three pointers in beats: the write pointer, the commit
pointer at the end of the last good packet, and the visible pointer up to
which the RAM holds committed beats. A beat that arrives for the low half of
a row waits in a row register, and the beat for the high half writes the
whole row, so rows are written at most every other cycle. A good packet is
committed at its tlast and its descriptor goes into the FIFO one cycle later.

A bad packet is dropped by setting the write pointer back to the commit
pointer, which reclaims its space at once. The checks are those of the
interface: every beat before the last has tkeep all ones, the last beat has
tkeep contiguous from byte 0 with at least one byte, a single-beat packet
has at least 64 bytes, and a packet has no 73rd beat. A packet found bad
before its tlast is thrown away up to its tlast. ``o_evt_pkt_drop`` pulses
once per dropped packet, when it is found bad, and ``o_evt_pkt_in`` once per
committed packet.

Two cases need care because the RAM has no write mask. When a packet ends in
the low half of a row, the row is written with only that half valid as soon
as the port is free, so that the reader need not wait for the next packet.
The row is written again, whole, when the next packet's first beat arrives.
We hold the partial write back while a beat is on its way, which keeps the
writes at most every other cycle. And when a dropped packet had started in
the high half of such a row, the row register has lost the committed low
half, so we keep a copy of that beat to rebuild the row.

``o_ing_tready`` is a register ANDed with the reset input, so it is low in
every reset cycle and high in the first cycle after reset. The register is
set while at least four beats of the RAM are free, which covers the beat
after next and the rest of its row, and at least four descriptor entries are
free for the packets that can still end before it.

Reading and the read limit
--------------------------

The reader asks for one row every other cycle at most, for the committed
beats between its read pointer and the visible pointer, and only while the
current row, the row queue and the reads in flight add up to at most three
rows. Its read offers fall just before the read slots of the RAM wrapper, so
a row lands two cycles after it was asked for. A row that lands while the
queue is empty and the current row is used up goes straight into the current
row. The packer takes one beat per cycle from the current row, low half
first. The reader tells the packer how many beats it holds or has asked for,
and whether at least eight committed beats lie ahead of its read pointer, in
which case every further read returns a whole row.

The read limit works on a sliding window of 512 read offers, which is 1,024
cycles. A shift register of 511 bits remembers which of the last 511 offers
were taken, and an offer is refused when all of them were. So no 1,024
consecutive cycles hold more than 511 row reads, that is 1,022 stored beats,
0.2 % below one beat per cycle. That margin is twenty times the 100 ppm
between the clocks of the two ends. A stored beat becomes one egress beat at
the far end, so its egress never needs more than one beat per cycle over
time. The limit only refuses a read after 511 reads in a row, so it costs
nothing while the reader is not the bottleneck.

Container NCO
-------------

The NCO registers 25 × ``i_slots_q`` and the same value less the modulus
2,304 × 2^8 in one stage, so ``i_slots_q`` is used by the add of the next
cycle, as the ramp expects. Each cycle then adds both to the accumulator and
keeps the sum that lies in range, and the second one being in range is a
wrap. ``o_cont_valid`` and ``o_nco_phase`` are the wrap and the accumulator
from that add, so ``o_nco_phase`` in a cycle with ``o_cont_valid`` is the
phase just after the wrap. The step is below the modulus at every slot count
up to 92, so there is at most one wrap per cycle. At 80 slots the NCO wraps
on 0.868 of the cycles.

The NCO only starts adding once the prefetch is full after a reset, which
takes about ten cycles. Until then ``o_nco_phase`` is zero. In the system the
ramp starts at zero slots after a transmit reset, so this costs nothing.

Packing
-------

The packer works in four-byte words, the grain of every header position. It
keeps a word pointer into the container, and every cycle it may take one
step, which adds words at the pointer:

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Step
     - Words
     - When
   * - Middle beat
     - 32 data words
     - a packet is open and its next beat is not its last
   * - Last beat
     - the packet's last words, then the next header
     - a packet is open and its last beat is here
   * - Header
     - one packet header
     - no packet is open and the next one is held
   * - Idle
     - one idle unit
     - no packet is open and none is held

The header after a last beat is a packet header when the next packet is
ready and an idle unit when it is not, and with an idle unit the next step
starts at a header position with no packet open. An idle unit is a header
with 120 bytes of fill (field 0x8078, header check 0xF908), 31 words in all.
A step takes at most one stored beat and adds at most 64 words.

A stored packet is ready for its header once the reader holds or has asked
for its first two beats (its only beat, if it has one). Those arrive within
two cycles, and the reader streams the rest in whole rows. Close behind the
writer, with fewer than eight committed beats ahead of the reader, the rows
may come one beat at a time, because the row at each packet boundary is read
once for each half. There we ask for all beats of a packet of up to four
beats, so that such a packet cannot stall the packer inside it. A stored
packet that is not ready yet is waited for while at least 160 written words
wait for the NCO (five beats). Below that the packer writes an idle unit in
its place, so that the NCO never runs dry while the reader catches up.

A step writes every word in its range, with data, a header or zero. The data
of a packet is rotated by the word position of its header plus one, the tail
bytes of its last beat beyond the packet length are cleared, and words past
the last data word belong to the next header or the fill. The assembly
buffer holds 128 words, and a step goes ahead only when all of its words fit
behind the words not yet moved out, counting the beat that moves out in the
same cycle. Full beats move to the prefetch, one per cycle. When the
prefetch is empty the NCO takes a full beat straight from the assembly
buffer instead, so every full beat counts as ready.

Short packets are read at one stored beat each, so at 80 slots the packet
RAM reads, not the container, set their rate. A 64-byte packet fills 17
words of the container, and one packet per cycle is 17 words per cycle where
the NCO takes 27.8. Left alone, the packer would fall behind the NCO. So
while fewer than 128 written words wait for the NCO, an idle unit goes in
ahead of the next packet header, if it fits in the assembly buffer. It is
left out rather than stall the step. Apart from the few cycles in which a
newly stored packet's first beats are read, this is the only case in which
the container carries idle while a whole packet is stored.

Throughput
----------

At 80 slots the container carries 111.1 bytes per cycle. Back-to-back
packets of L bytes are then held to the lowest of three rates: the container
rate divided by 4 + L rounded up to four bytes, the read limit of 0.998
beats per cycle divided by the packet's stored beats, and the client's one
beat per cycle. The read limit sets the rate for lengths of 64 to 104, 129 to
216, 257 to 328, 385 to 440, 513 to 552, 641 to 660 and 769 to 772 bytes,
and the container sets it for all others. The table gives measured rates
from ``encap_rate_sizes``, over 4,000 cycles after each length has settled.

.. list-table::
   :header-rows: 1

   * - Length (bytes)
     - Expected (packets per cycle)
     - Measured
     - Packet units in the container
   * - 64
     - 0.9980
     - 0.9980
     - 61 %
   * - 104
     - 0.9980
     - 0.9980
     - 97 %
   * - 108
     - 0.9921
     - 0.9920
     - 100 %
   * - 129
     - 0.4990
     - 0.4990
     - 60 %
   * - 300
     - 0.3327
     - 0.3330
     - 91 %
   * - 1,500
     - 0.0739
     - 0.0737
     - 100 %
   * - 9,216
     - 0.0121
     - 0.0120
     - 100 %

The test checks 25 lengths to within 1 % of the expected rate.

``encap_dr1_80slots`` runs 80 slots with the client always valid. With
9,216-byte packets back to back the container carried no idle unit at all
after the first packet, and 152 packets took 12,612 cycles. With 64-byte
packets back to back the rate was 0.9982 packets per cycle, which is the read
limit, and at most 1,022 stored beats were read in any 1,024 cycles. With the
two sizes mixed at random no idle unit followed a 9,216-byte packet while the
next packet was stored. The packet RAM, the descriptor FIFO
and the prefetch neither overflowed nor underflowed, and a beat left on every
wrap.

Verification
------------

The testbench ``dv/unit/bl_encap_pace/tb_bl_encap_pace.sv`` drives the client
with random packets and gaps and with bad packets of every kind (short, long,
a tkeep hole in a middle beat, a hole or an empty last beat). It checks the
NCO against its own model, phase(t) = phase(t − 1) + 25 × slots(t − 2) modulo
2,304 × 2^8 with one beat per wrap, from the first cycle in which the NCO
moves, and it requires that to happen within 24 cycles of reset. A decoder
written from the encapsulation rules follows the header chain from byte 0 of
the first beat. It checks every header check, the reserved bit, the length
range, the fill size and zero fill of idle units, zero padding, every byte of
every good packet in order, headers at least 68 bytes apart and at most two
headers in any 128 bytes. The event counts must equal the good and bad
packets sent. Every test ends with a drain and fails on a packet that never
came out. For the DR-1 checks a packet counts as waiting from 32 cycles after
its last beat was taken, which covers the write, the read and the beats that
the prefetch holds ahead of the NCO.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Case
   * - encap_smoke
     - 40 slots, 200 mixed packets with gaps
   * - encap_random, encap_random_init
     - 80 slots, 400 packets of mixed length, 10 % bad, the second from a
       random start state of the unit
   * - encap_uniform
     - 61 slots, lengths uniform in 64 to 9,216 bytes
   * - encap_slots1
     - one slot, short packets, 20 % bad
   * - encap_maxslots1, encap_maxslots8
     - MAX_SLOTS of 1 and 8 at the full slot count
   * - encap_ramp
     - slots ramped from 0 to 80, 8, 80 and 23.3 in random fractional steps
   * - encap_bad
     - half the packets bad
   * - encap_sweep
     - every length from 64 to 900 bytes in turn, back to back
   * - encap_reset
     - three resets of one to seven cycles in mid-traffic, each followed by a
       transfer in the first cycle after it
   * - encap_rate_sizes
     - packet rate of 25 lengths against the expected rate
   * - encap_dr1_80slots
     - 9,216-byte, then 64-byte, then mixed packets back to back at 80 slots
   * - encap_dr2_idle
     - sparse short packets at 80 slots, about 48,000 idle units checked
   * - encap_r2_1_readlimit
     - 64-byte packets back to back for 100,000 cycles, at most 511 row reads
       in every window of 1,024 cycles

The testbench also builds and runs in Verilator. Synthesis of the unit alone
at the slow ASAP7 corner, with the packet RAM as macros, met 2,222 ps by the
tool's layout estimate (81,800 cells, 22,900 of them registers). Its latest
path runs from the descriptor FIFO's read pointer through the step decision
and back to the FIFO. The unit has not been placed and routed on its own.
