Specification
=============

Bolan-IMUX carries one packet client over up to eight line paths. On the
transmit side we wrap the client's packets into a constant-rate container of
1 to 80 slots of 5 Gb/s, cut the container into 16-byte entities, spread them
over member frames with a justification count Cm, and send one member frame
per path. On the receive side we find the frames on each path, hold every
path in its own buffer until the slowest one has caught up, merge the paths
back into one stream, take the container out at its recovered rate and cut
the packets out again. The container can grow, shrink and move to other paths
in service without losing a packet.

The design borrows three ideas from OTN: a flexible container built from
slots, the generic mapping procedure, and hitless adjustment of the
container. The frame, the overhead, the encapsulation and the resize
messages are our own, and the design claims no conformance to OTN.

Everything runs on one 450 MHz clock. The client, the container and the
paths are gapped cadences inside that clock, so there is no clock crossing
anywhere. The pins and registers are specified in the interface document,
and what passes between the units in the microarchitecture document.

Rates and sizes
---------------

An entity is 16 bytes, one 128-bit word of a member frame, and a container
beat is eight entities (1,024 bits). One slot is exactly 25/288 entities per
clock cycle, so 80 slots are 6.94 entities or 0.868 beats per cycle. A path
runs at r words per cycle with r at most 1, where r = 1 is 57.6 Gb/s. The
line decides r, and every path of one direction runs at the same rate over
time.

A member frame is FRAME_WORDS words (512 by default), of which two are
overhead, so a member carries FRAME_WORDS − 2 entities per frame. The
aggregate frame of Na members carries P = (FRAME_WORDS − 2) × Na entities
(4,080 with eight members) and lasts T_f = FRAME_WORDS / r cycles. The ideal
Cm for a container of S slots is S × 25/288 × T_f. At 80 slots and r = 0.92
that is about 3,865 of 4,080. One member carries r × 11.475 slots, so eight
members carry 80 slots only while r is at least 0.8715 (50.2 Gb/s).

Member frame
------------

Every sending path sends frames of FRAME_WORDS words. Word 0 and word 1 are
overhead, and words 2 to FRAME_WORDS − 1 are payload. Bit 127 is the most
significant bit of a word.

.. list-table:: Overhead word 0
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Contents
   * - 127:96
     - FAS
     - Frame alignment pattern 0xB5E3_1C4A
   * - 95:80
     - SEQ
     - Frame sequence number, counting modulo 2^16
   * - 79
     - RV
     - Report valid: the sender's receiver is aligned (see `Automatic
       shrink on path failure`_)
   * - 78
     - RT
     - Report toggle: inverts with every frame that leaves the sender's
       deskew
   * - 77
     - TM
     - Time marker: set in word 0 of a time frame on the time path k only
       (see `Time-of-day transfer`_)
   * - 76:75
     - TD
     - Time channel: two bits of the time message, zero outside the message
       frames
   * - 74:72
     - MEMBER
     - Physical index p of the path that sends the frame
   * - 71:64
     - RDEF
     - Failure report: bit q set when the sender's receive path q was not
       valid at its read pointer in the frame that RT names
   * - 63:48
     - ID CRC
     - CRC over bits 95:64 (SEQ, RV, RT, TM, TD, MEMBER and RDEF)
   * - 47:0
     - JC new
     - JC(n+1): JC word in 47:16, its CRC in 15:0

.. list-table:: Overhead word 1
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Contents
   * - 127:80
     - JC repeat
     - JC(n): JC word in 127:96, its CRC in 95:80
   * - 79:40
     - Request channel
     - Message in 79:56, its CRC in 55:40
   * - 39:0
     - Response channel
     - Message in 39:16, its CRC in 15:0

.. list-table:: JC word (32 bits) and message (24 bits)
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Contents
   * - JC 31:16
     - Cm
     - Data entities in the frame, 0 to P
   * - JC 15:8
     - mask
     - Member mask: bit p set means path p is a member
   * - JC 7
     - PV
     - Parity valid: path PIDX is the parity member of this frame
   * - JC 6:3
     - reserved
     - Zero
   * - JC 2:0
     - PIDX
     - Parity path index, zero when PV is zero
   * - msg 23:20
     - type
     - Requests: 0 none, 1 REQ, 2 SWITCH, 3 ABORT, 6 PREQ. Answers have bit
       3 set, bit 2 set for an answer to a PREQ and the answer in bits 1:0
       (0 accepted, 1 bad request, 2 added path not hunted or not locked,
       3 added path outside the deskew window): 8 ACK, 9 NACK, 10 NACK_LOCK,
       11 NACK_WINDOW, and 12 PACK, 13 PNACK, 14 PNACK_LOCK, 15 PNACK_WINDOW
       for a PREQ. Codes 4, 5 and 7 are not sent, and a received one is
       ignored.
   * - msg 19:16
     - txn
     - Transaction number
   * - msg 15:0
     - arg
     - REQ: target slots in 15:8 and target mask in 7:0. PREQ: target
       parity field (PV, reserved, PIDX as in JC 7:0) in 15:8 and the member
       mask in force in 7:0. SWITCH: the sequence number S. Every answer,
       accepting or not, echoes the argument of the request it answers.
       The other types and the transaction numbers are used as the resize
       protocol note describes.

Every CRC in the design, the header check included, is CRC-16-CCITT with
polynomial 0x1021 and initial value 0xFFFF, computed most significant bit
first without reflection or final XOR. For example, the ID CRC of sequence
number 0 on path 3 with an empty report (RV, RT and RDEF zero) is 0xD193.
Bits 79:72 are the MEMBER byte of the hunt and of the read-time check below,
which compare only its index bits 74:72 with the path.

Frame n carries JC(n+1) as the new copy and JC(n) as the repeat copy, so
the receiver gets two chances at every JC, one frame apart. Every sending
path, member or standby, sends the frame with the same sequence number at the
same row, so all frames leave aligned. A standby path carries the same
overhead as a member, with the stuff entity (all zeros) in every payload
word.

Entity placement
----------------

The entities of one aggregate frame are numbered j = 1 to P. Entity j sits in
payload row (j − 1) div Na, where payload row 0 is member word 2, and on lane
(j − 1) mod Na. Lane k goes to the member of rank k, the path with the k-th
lowest set bit of the frame's JC mask. Entity j carries data when
(j × Cm) mod P < Cm and the stuff entity otherwise. This sigma-delta rule
gives exactly Cm data entities per frame, spread as evenly as they can be.
Data entities are taken from the container in order. Container entity c
holds container bytes 16c to 16c + 15, with byte k in bits 8k + 7:8k of its
member word. With Na = 0 there is no payload (P = 0) and no data.

As a small example, take two members and six payload rows, so P = 12, and
Cm = 5. The products 5j mod 12 for j = 1 to 12 are 5, 10, 3, 8, 1, 6, 11, 4,
9, 2, 7, 0, so entities 3, 5, 8, 10 and 12 carry data. Container entities
c0 to c4 go to row 1 lane 0, row 2 lane 0, row 3 lane 1, row 4 lane 1 and
row 5 lane 1.

The mapper places one row of Na entities per cycle. At the start of a frame
it has the multiples k × Cm mod P for k = 1 to Na ready, and each row adds a
running base that moves by Na × Cm mod P per row, so every step is one add
and one conditional subtraction. The demapper uses the same arithmetic.

Encapsulation
-------------

Packets travel in the container behind a four-byte header. Bytes 0 and 1 of
the header hold a 16-bit length field, most significant byte first, and bytes
2 and 3 hold the header check, a CRC over the length field, most
significant byte first. Bit 15 of the
length field is the idle flag, bit 14 is reserved as zero and bits 13:0 are a
length in bytes.

* A data packet is its header, its bytes, and zero padding up to a multiple
  of four bytes. The next header follows at header + 4 + the length rounded
  up to a multiple of 4. A 64-byte packet has the field 0x0040 and the header
  check 0x55CB.
* An idle unit is a header with the idle flag and a fill length, a multiple
  of 4 of at least 64, followed by that many zero bytes. The next header
  follows at header + 4 + fill. A minimum idle unit has the field 0x8040 and
  the header check 0x4E53.

The transmit side writes an idle unit whenever no whole packet is ready at a
header position. The container starts with a header at byte 0 of its first
beat after the transmit reset, and every header starts on a 4-byte boundary
of the container byte stream. Because each header names the next one, the
receiver can follow the chain from any beat phase, and beat boundaries on the
transmit side mean nothing at the receiver. Headers are at least 68 bytes
apart, because the shortest unit is a 64-byte packet or fill behind its
header. Three headers would span at least 2 × 68 + 4 = 140 bytes, so any
128-byte window of the container, and therefore any beat the receiver sees,
holds at most two headers.

The transmit side stores a packet whole before it writes its header, because
the header holds the length. A packet outside 64 to 9,216 bytes, or with a
gap in its byte enables, is dropped whole and counted.

The receiver hunts by checking a header at all 32 four-byte positions of a
beat. A header counts as good when its check matches, its reserved bit is
zero, and its length is legal (64 to 9,216 bytes for a packet, a multiple of
4 of at least 64 for an idle unit). The receiver locks when the header that
a good header points at is good too, and delivers packets from that second
header on, since the packet behind the first one has already gone by. In
lock it follows the chain, at most two headers per beat. A bad header in lock
returns it to hunt, and the units up to the next lock are lost. The packet
before the bad header has already left whole, since a header is only
expected where a unit ends. A packet that holds any byte of an errored entity
leaves marked errored.

GMP control
-----------

The transmit side chooses Cm for every aggregate frame. Cm(n+1) is computed
during frame n − 1, so there is a whole frame for the arithmetic. It
predicts the container entities that the NCO will produce over frame n + 1
from the measured frame period and the ramp that the resize controller has
scheduled, counted from the ramp's first frame and stopped at its accepted
target, and corrects that by the error in the GMP buffer fill. A ramp that a
preemption stops (see `Preemption`_) shows as its target the slots where its
last step lands, rounded to a whole slot in the ramp's direction, so the
plan stops with it. Where the ramp stops on a fraction of a slot, one Cm
can miss the inflow by up to that step, which the fill correction takes
out. Two limits then apply. Cm never exceeds
P(n+1), the payload of the members that frame n + 1 will have, and the step
from Cm(n) to Cm(n+1) never exceeds ``cm_step_max`` in either direction. Its
default of 64 lies above the 51 entities per frame of the fastest ramp at
r = 0.8715. Should the two limits ever conflict, Cm ≤ P wins, but a shrink
ramps down before it removes paths, so they do not meet in normal use. The
control law and its gains are in the GMP control unit note
(``doc/units/gmp_ctl.rst``).

A ramp of s slots per frame changes the ideal Cm by s × 25/288 × T_f per
frame, so a steep slope at a slow line would ask for steps the limit cannot
give, and the GMP buffer would run dry. We therefore refuse a slope at commit
when s × 25/288 × T_f, with the measured T_f, exceeds ``cm_step_max`` − 8.
The 8 entities are left for the fill correction. With the default limit,
one slot per frame is accepted for r ≥ 0.80 (55.6 entities per frame) and
refused at r = 0.6 (74 entities per frame).

Rate recovery
-------------

The receiver reads the demap FIFO at the recovered container rate. A DDA adds
Cm(n) + δ per cycle against a modulus of 8 × T_f, with T_f the measured
receive frame period, and pops one beat on each wrap, which gives Cm / T_f
entities per cycle without a divider. δ comes from a proportional plus
integral loop on the FIFO fill error e(n), updated once per frame, with gains
set by ``rr_kp_shift`` and ``rr_ki_shift``. Cm feeds the rate forward, so a
ramp is followed within a frame and the loop only removes the residual. The
rate ρ(n) = Cm(n) + δ(n) is clamped at 0. The integrator only learns from
frames in which the reads could follow the loop:

   I(n) = 0 when T_f(n) was capped (see below), otherwise

   I(n) = I(n−1) when the frame lost its JC, when Cm(n) = 0, or when e(n) < 0
   and Cm(n−1) + δ(n−1) < 0, otherwise

   I(n) = clamp(I(n−1) + e(n) × 2^−rr_ki_shift, −2048, 2048 − 2^−16)

A frame without a container has no residual to learn. A low fill after a
frame whose rate was clamped at 0 could not be answered by slower reads,
because the reads had already stopped. Without these holds the integrator
winds down while a new container starts at zero slots with the FIFO at its
floor, and holds the reads back once Cm ramps up until the FIFO overflows.
The other equations and the quantization bound are in the rate recovery unit
note, and a NumPy double-precision model of the loop is the reference that
the design is compared with frame by frame.

T_f is taken from the cycles T_meas(n) between frame reports n − 1 and n,
but it may grow by at most an eighth per frame:

   T_f(n) = max(FRAME_WORDS, min(T_meas(n), T_f(n−1) + floor(T_f(n−1) / 8)))

The first period measured after a start (reset, or the stop after 2^18 − 1
cycles without a report) is taken with the FRAME_WORDS floor alone. A
shorter period is taken at once. A report whose period was capped clears the
integrator, as given above, because the fill that the stretched frame lost is
data that never arrived, not a rate error.

A true step of the line's frame period by a factor f > 1 is followed in
steps of an eighth, so T_f reaches the new period within
ceil(log(f) / log(9/8)) frames (2 frames for r = 0.92 to 0.80, 5 frames for
r = 1 to 0.6). The truncation of T_f / 8 can add one frame where f lies just
below a power of 9/8. Meanwhile the reads run ahead of the data and the
fill falls. Where it reaches 72 entities the pops are held there, so the
demap FIFO never underflows and the egress sees gaps instead. Once T_f has
caught up, the loop refills the FIFO to its target with its usual time
constant, about 30 frames at the reset gains, and overshoots it by a few
hundred entities at most.

Alignment
---------

Each receive path is aligned on its own. The method follows the content
identifiers of "Modeling of Synchronous Data Streams Processing in the RPC
Muon Trigger System" (sections III and VI): every frame carries its sequence
number and member index under a CRC, the receiver checks them against what it
expects, and a path is switched off and counted for as long as they
disagree.

A candidate is a word whose FAS matches and whose ID CRC is good. A path
hunts on every word and locks after three candidates FRAME_WORDS words apart
whose sequence numbers are consecutive and whose member index (MEMBER bits
2:0) equals the path index. Requiring the CRC and the index keeps a path from locking on
client payload that happens to repeat the FAS. The path writes its words to
the deskew buffer from its first candidate, provisionally until it locks, so
its buffer is as full as possible when alignment starts.

In lock, every frame's word 0 is checked.

* A frame whose word 0 fails the FAS or the ID CRC is bad. Four consecutive
  bad frames return the path to hunt.
* A frame with a good FAS and CRC but a sequence number other than the
  previous plus one, or a wrong member index, disagrees. The path is disabled
  for that frame and the frame is counted, and the next frame is checked
  against the sequence number just received plus one. Four consecutive
  disagreeing frames also return the path to hunt, and the new hunt starts one
  word after the old frame position, so that a false lock is not found again
  at once.
* ``los_cycles`` consecutive cycles without a valid word are a loss of
  signal, and the path unlocks.
* A candidate for word 0 (good FAS and ID CRC, the path's own member index)
  that arrives off the frame position after a pause of at least eight cycles
  without a valid word within the frame means that words were lost, as when
  the far end restarts its transmitter in mid-frame. The alignment error is
  counted and the path is disabled from that word until a frame agrees again,
  so the rest of the cut frame is never passed as valid. Without the pause
  such a candidate is taken as client payload and ignored. A word slip with no
  pause is described below.

A word slip without a pause
~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a locked path loses or gains k words (0 < k < FRAME_WORDS) and its valid
cadence has no pause of eight cycles or more, the aligner cannot see the slip
until the next word 0 check. Call the frame in which the slip happens frame n.
The path then goes through these steps, as long as no such pause follows.

#. The words of frame n after the slip keep the positions that the path
   counts for them, so they are written k words off. Like words with bit
   errors they are delivered as received, without an error flag, to the end
   of frame n. The next word 0 of the path turns up among them (at row
   FRAME_WORDS − k after a loss of k words), but client data may hold an
   exact copy of a word 0, so the merge does not act on it. A packet that
   holds one of these words can leave with wrong bytes and unmarked. A
   header among them can fail its check, which returns the delineation to
   hunt (``HEC_ERR``). When the far end restarts after a pause of fewer
   than eight cycles, every path slips at once and frames n + 1 to n + 3
   fail on every path, so the packet cut at the restart is marked as soon
   as it holds an entity of frame n + 1, and the realignment that follows
   (see `Deskew`_) marks the packet open at the pointer jump.
#. Word 0 of frames n + 1 to n + 4 is taken at the counted position, which
   now holds a payload word, so all four checks fail. Each counts once in
   the path's ``ALIGN_ERR`` and none in ``FRAMES_RX``, ``ID_MISMATCH`` or
   ``LOS``. The fourth check returns the path to hunt, so
   ``RX_STATUS.LOCKED[p]`` falls and ``LOCK_LOST`` is set.
#. The path goes on writing frames n + 1 to n + 3 at the counted positions,
   and their row 0 fails the identifier check at the read pointer. For each
   of these frames the path is invalid at R, its lanes are flagged errored,
   its JC copies stay out of the vote and ``ID_MISMATCH`` of the path counts
   once. Packets that hold an entity of the path's lanes are marked errored
   (``PKT_ERR``), and a header on such an entity can fail its check.
#. The fourth check sends the path to hunt, and the hunt takes the next true
   word 0.

   * After a loss of words that is word 0 of frame n + 5. The path writes
     nothing of frame n + 4, starts a new run at frame n + 5 and locks at
     frame n + 7. It is invalid at R from frame n + 4 until that lock, and
     valid again from the first row of the new run that R reads after it.
     The new run also makes the rows of frames n + 1 to n + 3 that R has
     not read yet invalid, so ``ID_MISMATCH`` counts three only when the
     path's margin to R is below FRAME_WORDS words, and fewer for a path
     further ahead of R.
   * After a gain it is word 0 of frame n + 4, which the hunt finds at once.
     The new run follows on from the old one, so the path is valid at R
     again from frame n + 4 on, and ``ID_MISMATCH`` always counts three.
     The path locks at frame n + 6.

   ``RX_STATUS.LOCKED[p]`` rises at the lock, and the deskew takes the path
   back as one that locks while R runs.

The other members are not touched. When the slipped path is the only member
valid at R, frames n + 1 and n + 2 have no valid member, and the deskew
realigns as described under `Deskew`_.

Deskew
------

Each path has a buffer of DESKEW_WORDS words (4,096 by default). A path
writes word w of frame s at address {s, w} modulo DESKEW_WORDS, and its write
position Wp is {s, w} of its latest word, a number of 16 + log2(FRAME_WORDS)
bits. One read pointer R = {s, w} reads the same address from every path.
The margin of a path is Wp − R modulo 2^(16 + log2 FRAME_WORDS), and the word
at R is valid only while

   ``guard_words`` ≤ Wp − R ≤ DESKEW_WORDS − ``guard_words``.

A word that is not written yet or already overwritten is therefore never
passed on as valid, whatever the buffer size, even with a buffer of one
frame. R moves by pairs while the paths write words, so the margin is taken
against R plus its word phase, the amount by which the most advanced pacing
estimate (defined below) is past R plus the latency, limited to −4 to +11
words. Without a pacing path the phase is zero. For the lower edge every
estimate but that of the measuring path counts two words less, or
``guard_words`` − 2 words less when the guard is below 4. The measuring
path is its home path while that path writes, and otherwise the
lowest-indexed writing path with an offset. The home path is the reference
in fixed latency and, in minimum latency, the path that R was last placed
from. An estimate counts for the phase from the second cycle after its
offset is stored. Cadence jitter of up to two words between the estimates,
under a guard of at least the jitter plus 2 words, therefore never makes
the measuring path late, and in fixed latency the reference keeps a margin
of exactly L. A path that stops writing falls late at most
two words after it would against the phase itself. The identifiers are
checked again at read time: at row 0 of each frame
the merge compares each path's FAS, ID CRC, sequence number and member index
with R, and a path that disagrees is invalid for that frame. At r = 1,
8 µs of skew is 3,600 words, which leaves 496 words of a 4,096-word buffer
for the guard and for jitter.

Alignment starts when every enabled path is locked, or ``align_timeout`` ×
FRAME_WORDS cycles after the first enabled path locked, in which case the
paths still unlocked are left out until they lock. It places R in one of two
modes, from the write positions of the locked paths as they stand when it
starts. R is placed about 2 × NUM_PATHS + 12 cycles later. If meanwhile a path
that the placement uses moves to a write position that does not follow its
last word, the placement is dropped and starts again from the positions of
that moment. This happens when a jump of the far end's sequence numbers
reaches the longest line only after the others have left the window and the
deskew has realigned, and it keeps R from being placed behind every path.

Minimum latency
   R is placed at the later of word 0 of the first frame that every aligned
   path holds and the latest path's write position less the guard, so the
   latency is the guard on the latest path and the accepted skew is
   DESKEW_WORDS − 2 × ``guard_words``. The latest path is then the home
   path and is judged against its own arrivals, so cadence jitter does not
   make it late. A line that delivers faster than the others for a while,
   as one does that catches up after its delay fell, takes R ahead of the
   latest path, and R then holds for the latest path as for a late member,
   in the first aligned frame as well. Every path is therefore valid at R
   from the first aligned frame on.

Fixed latency
   R trails the write position of the reference path ``ref_member`` by
   L = ``lat_frames`` × FRAME_WORDS + ``lat_words`` words. We store every
   locked path's offset to the reference at each alignment. If the reference
   is not locked, R is placed from another locked path's write position less
   its stored offset, so the latency is the same after every relock. If
   neither the reference nor a path with a stored offset is locked, alignment
   waits. If a pair is already due while R still waits after its placement,
   R and its target move one frame on before the first row leaves, because
   read slots lost there could never be made up at r = 1. After every
   placement and every relock of the reference, the reference is checked
   against R as described below, so R trails the reference by L, to a word,
   whenever the reference is locked and writes steadily.

Alignment is complete when R is placed and the first aligned frame leaves the
deskew, and ``RX_STATUS.ALIGNED`` then rises. Once aligned, R advances with
the paths that pace it. Every locked path with a stored offset that is not
out of range gives an estimate of the reference's write position, its own
word position plus its offset, and R reads the next row as soon as the most
advanced estimate has reached R plus the latency. Losing, regaining, adding or
removing a path therefore neither stalls R nor makes it jump, and a path that
stops writing while it is still locked neither holds R back nor freezes the
window. A path's offset is also stored whenever it locks inside the window
while R runs, measured against the measuring path, and it is discarded when
the path unlocks or goes out of range.

In lock the aligner moves a path's write position off its count only when
the far end's sequence numbers jump (two agreeing frames after a
disagreeing one). Such a path stops pacing in the cycle that its new
position shows, before that position reaches the estimates or the window,
and loses its offset, the reference's zero offset included. No new offset is
measured until it has been out of range or unlocked, or R is placed anew.
A jump reaches the paths one line delay after another, so each path leaves
the pacing set as the jump reaches it, while the paths not yet reached keep
R and the window where they were. When the jump reaches the last pacing
path, no path can pace and the deskew realigns once, from the new numbers.

A path whose line delay falls while it keeps lock delivers faster than the
others until it has caught up, so its estimate runs ahead of theirs, and it
must not take R with it. We call a path writing when it has written a word
in the last eight cycles. A pacing path leads when it is writing, its
estimate less that of every other writing pacing path, taken modulo
2^(16 + log2 FRAME_WORDS) as a signed number, is more than ``guard_words``,
and either at least two other pacing paths are writing or the path has
jumped and its one writing witness has not. A path has jumped when, at the
time that its previous word 0 and the frame period before it predict for its
next word 0, it has written more than ``guard_words`` words past that word
0. Only a frame that was within ``guard_words`` of its own prediction
updates the period, and a frame with a pause is not checked. In fixed
latency a path whose line has paused in lock (eight cycles or more without
a word) since its offset was taken is not counted as a writing path here,
until its offset is taken anew. A pause can mean that its line delay rose,
and its estimate then lags by the pause, so the other paths pausing together
would otherwise make the reference lead. A leading path
stops pacing at once. Its offset is discarded,
the reference's zero offset included, and no new one is measured until the
path has been out of range or unlocked, or R is placed anew. The reference
keeps a measured offset from then on until it relocks or R is placed anew.
A reference that relocks in fixed latency is at its true position, so it
keeps its zero offset and does not lead until it has been checked against R
as described below. For
example, with a guard of 16, three pacing paths whose estimates are 1,000,
1,004 and 1,021 give a leading third path, and 1,000, 1,004 and 1,020 do not.

While it is inside the window, a path that has stopped pacing keeps its
words valid, and a path that ran ahead for good leaves the window at the top
and goes out of range like any other. Before it stops pacing, R and the
window can run up to ``guard_words`` + 6 words ahead of the other paths, so
a path whose margin is below 2 × ``guard_words`` + 6 words can lose words to
it, and no other path can.

A path that is the only one with an offset paces alone. When exactly two
paths are writing with an offset, the path that moved is the one that has
jumped, so in a link of two paths the path that runs ahead stops pacing, the
latency stays the same to the word, and only that path goes out of range
once it leaves the window. A dark line that stays locked until its watchdog
fires never jumps. Until the jump is seen at the end of a frame, R and the
window can run ahead of the other path by what the moving line makes up in
two frame periods plus ``guard_words`` + 6 words, so the other path must
have that much margin above the guard to lose nothing. A line that makes up
no more than ``guard_words`` words in a frame period, and two paths that
move at once, are not told apart, and R follows the more advanced estimate.
Paths that are not writing do not count, so a dark line never makes a live
path lead, even when all the others have gone dark together, as long as the
guard is at least the cadence jitter plus 5 words (the deskew unit document,
"Leading paths").

Range is judged against R, never against the other paths. A locked, enabled
path whose margin leaves the window raises the out-of-range alarm and is
disabled, and its words reach the merge marked invalid, never stale. R never
moves backwards. It moves only as follows:

* In minimum-latency mode a locked standby path later than R plus the guard
  makes the deskew slew the latency up, holding R for one row at most once in
  every ``slew_rows`` rows, until that path's margin reaches the guard. This
  only stretches the receive frame period for a while, which the rate
  recovery follows through its measured T_f. Before it slews, the deskew
  checks that every active member would stay inside the window at the final
  R. If one would not, R is left alone, the standby path is alarmed and kept
  out of the window, and the far end's request to add it is refused.
* In minimum-latency mode, a locked member whose margin is below the guard
  while the skew of all locked members fits the window makes the deskew hold
  R at once, row after row, until the margin reaches the guard. While the
  merge gives an empty member mask, as before the first aligned frame has
  been merged, every path counts as a member for this and the rules below.
  That member's lanes are errored meanwhile. The late flag sees a hold five cycles after
  it, so up to two more read slots hold and the margin can end up to four
  words past the guard (the deskew unit document, "Cadence jitter", gives
  the skew this leaves under jitter). A row is held only if the earliest
  active member's margin after it is at most DESKEW_WORDS − ``guard_words``,
  so a hold never pushes an active member out of the window. A member that
  is late or has written nothing for eight cycles is also taken at the
  position it resumes at, its offset short of the most advanced estimate,
  and no row is held that would put it above DESKEW_WORDS − ``guard_words``
  there. This bound stays while the member is locked, even after it goes out
  of range. A member whose line goes dark and comes back at the same delay
  therefore relocks inside the window. If the row
  cannot be held, R runs on, and a member that is still late three read
  slots later goes out of range. For example, at r = 1 with a guard of 16
  and a member 3,964 words behind the earliest that pauses for 101 cycles,
  R holds by 100 words, which puts the earliest member at the top of the
  window, and the late member is then alarmed.
* In minimum-latency mode the latency is also slewed down. In a cycle without
  an arrival on the pacing path one extra row is read, at most once in every
  ``slew_rows`` rows, as long as the latest active member keeps its guard
  and every enabled member is locked. A member that is down keeps its
  latency, because it would otherwise relock late at its old position.
  Removing the most delayed path from the mask therefore gives its latency
  back slowly and does not block a later add.
  The latency of a removed path comes back only once it is disabled in
  ``RX_PATHS``, since a locked standby later than R keeps it.
* A realignment places R anew, as at first alignment. It happens on the
  ``REALIGN`` command, when no path can pace R (every enabled path is
  unlocked, out of range or without a stored offset, as after the loss of
  every path or once a jump of the far end's sequence numbers has reached
  every pacing path), when no
  member of the frame's mask is valid at R for two consecutive frames (as
  after a far-end transmit restart, whose sequence numbers jump while its
  paths relock one at a time), when R has had no pair due for
  2 × FRAME_WORDS consecutive cycles in each of which a pacing path was
  writing (as defined above), and in fixed latency when the check of the
  reference finds R late. The no-pair case covers every estimate lying
  behind R plus the latency, after which no row is read at all, so the rule
  on frames read at R never sees it. A cycle in which no pacing path writes
  starts the count
  again, so a pause of every line at once, after which the paths go on from
  where they stopped, never realigns. The reference is checked
  after every placement and every relock, once R is aligned and the
  reference has been locked for 16 cycles and has then written steadily for
  16 more. In the last 12 of those cycles its word position is compared with
  R plus the latency. With R on time it is 1 or 2 words past at r = 1. If
  it is 3 or more words past in every one of them, R is late. This happens
  after an outage in which some paths kept lock, because they count their
  words on as if none were lost and pace R late by the words lost, which R
  cannot make up at r = 1. The realignment places R at L behind the
  reference again, so the rows between the old and the new R are skipped.
  Every entity of every frame from the jump
  on is marked errored, up to and including the first frame that carries
  data entities by its Cm in force, so the packet cut at the jump leaves
  marked. A far end that restarts sends zero slots with an empty mask until
  its container is committed, and those frames are marked but carry no
  data, so the mark reaches the packet with the first data entity of the
  new container. The delineation follows the old chain of idle units until
  then, and the header that the chain expects inside the new container's
  first data fails its check, so a far-end restart counts one ``HEC_ERR``
  and costs the idle units up to the next lock.

  If instead the estimate of some other pacing path is 2 or more words past
  the reference's own in every one of those cycles, R is early, as when the
  reference comes back on a longer line. That path's offset is dropped and
  taken again against the reference, so R waits until the reference has
  caught up with it. An early R therefore costs no realignment and no mark,
  and the rows only leave later by the words that R was early.

After a line outage or a far-end restart the first frame after recovery is
the same on every path, so alignment completes within the four frames of
the target after the last lock on the default and the formal build. A
restart of this end's receive side alone is different. The paths then
start writing at the same moment but at different points of the frame
stream, and the latest path must first reach the first frame that the
earliest path holds. With 8 µs of skew at r = 1 that is 7.03 frames of
travel, which ends about 5 frames after the latest path's own lock (it locks
two frames after its first candidate). This exceeds the four frames of the
alignment target, cannot be avoided by any design, and is listed as a known
limit.

Merge, JC vote and demapping
----------------------------

The merge takes aligned rows. From rows 0 and 1 it reads every path's
overhead and votes JC(n) from every CRC-good copy among the paths valid at
R: the new copies read in frame n − 1 and the repeat copies read in frame n.
Good copies that disagree count as a loss, and so does a voted JC whose
parity field names a data member of its own mask, or has PV set with an
empty mask, because no conforming far end sends one. If there is no good
copy, the frame is JC lost, and it is demapped with the previous frame's JC while every
entity of it is marked errored. The payload rows go out in rank order, and a
lane carries an error flag when its member's word is invalid at R or its path
failed the identifier check of the frame. The content of a payload word never
sets the flag, since a client may send any bytes, copies of a word 0 among
them.

The demapper applies the placement rule with the voted Cm and mask, packs the
data entities into 1,024-bit beats with an error flag per entity and writes
them to the demap FIFO. The far end's messages are taken from the
lowest-indexed valid path whose copy passed its CRC.

Egress queue fill
~~~~~~~~~~~~~~~~~

The egress sends one beat per cycle at most and has no ready, so the
delineation holds its packets in an egress queue. Every beat that enters the
queue is one beat of a packet as the far end stored it, because both ends cut
a packet into 128-byte beats from its byte 0. The far end reads at most 1,022
stored beats in any 1,024 of its cycles, which is at most ρ = 1,022 / 1,024 ×
1.0001 = 0.9982 beats per cycle here when this end's clock is 100 ppm slower.
That is below the egress rate, so over time the queue drains. It fills only
where the time D from the far end's read to this queue gets shorter, because
beats read over some span then arrive in a shorter one. In any stretch of the
stream the queue grows by at most the drop of D in cycles plus two beats of
the far end's read limit.

Most of D sits in two buffers that are held at a fill in entities, not in
cycles: the far end's GMP buffer and our demap FIFO, at 1,024 entities each.
At a container rate of c entities per cycle they delay the stream by
2,048 / c cycles, so a growing container shortens D. While c is below
c_sat = 4.25 entities per cycle (49 slots), a container full of 64-byte
packets brings fewer than one beat per cycle, and the queue does not grow.
From there up to c_max = 6.94 entities per cycle at 80 slots, D drops by
2,048 × (1 / 4.25 − 1 / 6.94) = 187 cycles, and the beats read during that
ramp arrive 187 cycles closer together. The slope of the ramp does not
matter. A slower ramp only gives the queue more time to drain. To that we add
the ripple of the path from the far end's read to the queue, counted at the
densest load of one beat per 68 container bytes (4.25 entities).

.. list-table::
   :header-rows: 1
   :widths: 64 18 18

   * - Source
     - Entities
     - Beats
   * - Both buffers shortened by a ramp from 49 to 80 slots
     -
     - 187
   * - Demap FIFO wander under the rate loop (±32 entities)
     - 64
     - 15.1
   * - Far end's GMP buffer within a frame: two overhead rows and one
       payload row of eight entities
     - 24
     - 5.6
   * - Demap FIFO within a frame, for the same reason
     - 24
     - 5.6
   * - Container beats of eight entities, made at once at the far end and
       popped at once here
     - 16
     - 3.8
   * - Far end's read limit (2 beats in 1,024 cycles)
     -
     - 2
   * - Two packet ends in one container beat, which give up to three egress
       beats in one cycle
     -
     - 3
   * - Deskew reads in pairs and the line's valid cadence (5 cycles)
     -
     - 5
   * - Queue pipeline from its tail to its head
     -
     - 3

The sum, and so the worst-case fill, is 231 beats (230.1 rounded up). The
queue holds 264 beats, which leaves 33 beats of margin. The margin also
covers a GMP buffer that ends a ramp below its target, at one beat per 6.94
entities, for up to 229 entities. The queue cannot be much smaller in any
case. It must take two beats per cycle into its RAM in a run of 64-byte
packets (32 / 17 beats per container beat), which needs two banks, and two
banks of the shallowest RAM macro (64 rows of two beats) hold 256 beats.
``EGR_FILL_MAX`` reports the highest fill. A fill above 231 beats is a fault.

Resize and membership
---------------------

After the transmit reset the container is at zero slots with an empty member
mask, and every enabled path sends standby frames. The first commit with
slots above zero applies the committed member mask and starts the slot ramp
from zero at the committed slope without a handshake, because there is no
traffic yet to protect. The checks at commit listed below apply to it as
well.

Every later change of the slots or the members goes through a three-phase
handshake with the far end, carried in the request and response channels of
the overhead. This end commits the target and checks it. It sends REQ, the
far end answers ACK or NACK, and on ACK this end names a switch frame S at
least ``switch_lead`` frames ahead and sends SWITCH(S). At frame S the
transmitter changes its member mask and starts the ramp, and the far-end
receiver follows because JC(S) carries the new mask. The ramp then runs at
the committed slope until the target is reached. A growth adds paths before
it ramps up, and a shrink ramps down before it removes paths. A path to be
added must first be enabled as a standby so that the far end can lock and
deskew it. A removed path keeps sending standby frames until software
disables it.

The far end judges a request only on the paths that it adds. An added path
is one that is in the target mask but is not a receive member at the far
end, where the receive members are the mask of the JC in force on its
receive side (the member mask that ``RX_JC`` shows). Every added path must be enabled
in the far end's ``RX_PATHS``, locked, and inside its deskew read window
(``guard_words`` ≤ Wp − R ≤ DESKEW_WORDS − ``guard_words``, see `Deskew`_).
Otherwise the far end answers NACK_LOCK (not enabled or not locked) or
NACK_WINDOW (locked but outside the window). Paths that stay members are not
judged, because they already carry the container and a loss of one of them
is handled by alignment and the merge whatever the resize does. Paths that
are being removed are not judged either, so a failed path can always be
taken out. A request whose slots exceed MAX_SLOTS, whose mask holds a path
that is not built, or whose slots are above zero with an empty mask is
answered NACK (bad request) before any path is judged. The message rules, retries, timeout,
abort and the model-checking results are in the resize protocol note
(``doc/resize_protocol.rst``).

A commit is refused at once, without a message, when:

* a reconfiguration of this end is already open
* the next transaction number is held (see `Transaction numbers`_)
* ``slots`` exceeds MAX_SLOTS, or 16 × ``slots`` exceeds the member count
  times ``slots_per_path``
* ``slots`` is above zero and the member mask is empty
* the target mask holds a path that is not enabled or not built
* a ramp is needed and the slope is zero, above 256, or fails the slope check
  of `GMP control`_.

The two directions are independent, and each allows one reconfiguration at a
time. Sequence numbers are compared modulo 2^16, and ``SEQ_LOAD`` presets the
transmit sequence so that wrap can be tested.

Transaction numbers
~~~~~~~~~~~~~~~~~~~

Every request carries a 4-bit transaction number. It starts from 1 after
the transmit reset and advances by one, from 15 to 0 at the wrap, when a REQ
or PREQ is first sent, and a request always opens with the next number.
The far end answers by number, type and argument, and it keeps its record of
a request, repeating the answer, until ``resize_timeout`` + 16 of this end's
frames have arrived without a REQ or PREQ copy. It drops the record sooner
on an ABORT of that number or a request of another. The answers it sent
before then take up to a round trip to come back, so a number must not open
a new request while an answer to its earlier use can still arrive.

Every number is therefore held out of use when its transaction ends,
whether it was answered or not. A transaction ends when

* it completes (DONE) or its ramp is stopped by a preemption after the ACK,
* it is NACKed or its REQ or PREQ times out, or
* it was held after a preemption in REQ (see `Preemption`_) and no automatic
  request took it over, so that ABORT of it is sent: the automatic check
  refused the target, the target was not sent, the decision was cleared, or
  the kept timeout ran out during the check.

A request that is refused or preempted in its check opens no number and
ends none. The bring-up opens none either.

The hold lasts 2 × ``resize_timeout`` + 16 transmit frame starts, the far
end's give-up time plus a round trip, as after a transmit reset. It is
counted from the cycle in which the transaction ends, and the number can
open a request again from the cycle after the last of those frame starts.
For example, with ``resize_timeout`` = 10, number 5 that completes in frame
200 is held until the 36th frame start after its end, frame 236, has
passed. An answered number has to be held as well, because its closing
SWITCH copies can all be lost while the numbers after it are given up at
once. The far end would then still hold the record of the answered number
when the number came round.

A transmit reset clears every hold. This is safe, because for 2 ×
``resize_timeout`` + 16 frames after the reset every commit that would open
a request is refused and no automatic request starts (the resize protocol
note, "Hold-off after a transmit reset"). That hold-off is counted in the
same frame starts and ends a cycle later than a hold of the same length, so
every number that ended before the reset has been out of use for at least
its full hold when the first request after the reset opens, provided that
``resize_timeout`` is not lowered at the reset.

The hold limits the rate of reconfigurations. A number comes round after 15
others, so at most 16 reconfigurations can end within any 2 ×
``resize_timeout`` + 16 transmit frame starts. A software commit beyond
that is refused with ``TXN_HELD``, and an automatic request waits in its
check. With the reset ``resize_timeout`` of 256 that is 16 reconfigurations
in 528 frames, one every 33 frames on average. At eight paths and r = 1
(512 cycles per frame) the 528 frames take 270,336 cycles, about 600 µs.

While the next number is held, ``RSZ_STATUS.TXN_HELD`` is set and

* a software commit that would open a request is refused at once, with
  ``RESULT`` REFUSED and BUSY low, counted in ``RSZ_REFUSED`` like any other
  refusal, and
* an automatic request whose check passes stays in its check, which is run
  again until the number is free. Meanwhile BUSY is set and software commits
  that change the target are refused, as while any request is open. A
  preemption in that time aborts it when the running check ends.

A request that takes over a preempted request's number uses that number and
does not wait. In normal operation reconfigurations are far apart and the
hold is never seen. It is seen when software commits faster than the rate
above, or when numbers are given up quickly. That needs one of the settings
below, each with an automatic shrink that preempts software requests in REQ
at a short ``auto_holdoff``. None of them breaks the handshake, because every
number that ends is held and no answer to it is taken by a later request of
the same number.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Setting
     - Outcome
   * - A data member or the parity path in force with its
       ``tx_path_enable`` bit clear
     - Software commits are refused at the check. The automatic check
       refuses the target (``AUTO_REFUSED``), a held number is given up with
       ABORT and held, and every count starts over.
   * - ``auto_slope`` of 0
     - The automatic check refuses the slope, which is not halved from zero
       (``AUTO_REFUSED``). A held number is given up with ABORT and held.
   * - ``cm_step_max`` below 9
     - Every ramp is refused at the slope check. Software changes without a
       ramp (members only or parity) still run. The automatic check halves
       the slope down to 1 and then refuses it (``AUTO_REFUSED``), and a
       held number is given up with ABORT and held.
   * - ``slots_per_path`` so low that the remaining data members carry less
       than one slot
     - The automatic target is not sent (``AUTO_IMPOSSIBLE``). A held
       number is given up with ABORT and held.
   * - ``auto_en`` cleared while a number is held and no automatic request
       has started its check for it
     - The decision is cleared and no automatic request follows. The held
       number is given up with ABORT and held. An automatic request already
       in its check is open and runs on.
   * - Receive reset while a number is held and no automatic request has
       started its check for it
     - The decision and its counts are cleared. The held number is given up
       with ABORT and held. An automatic request already in its check is
       open and runs on.

Transmit pacing
---------------

The striping writes a whole row into the transmit FIFOs of every sending path
at once, when all of them have room, and the line pulls each path with its
own ready. The paths share the line's rate over time and differ only in
short-term phase, which the FIFOs absorb. A member FIFO must never underrun,
because a missing word would shift the rest of that path's frame and the far
end could not tell. Two rules keep it so. A path that is enabled joins at a
frame start and holds valid low until its FIFO holds exactly as many words as
the fullest FIFO of the running paths, or until it is full when no path runs.
It is then never fuller than the running paths and has the margin of the
fullest, and where the lines pull the paths under one cadence every sending
path offers the same row in every cycle, however often paths rejoin. A path
whose FIFO stays full while another sending path's
FIFO falls to its low-water mark is dropped from sending at once and alarmed,
so one dead line cannot starve the others. A running path whose enable is cleared,
and which is not a member in force, stops only at a frame boundary. It stops
after the frame whose last word is written while its enable is clear, then
sends the words already in its FIFO and goes quiet. A disable that is withdrawn before that last word
has no effect, and the path sends on without a gap. Once a path has
stopped, setting its enable again makes it join like a new path, at a later
frame start. An underrun is an assertion
failure in simulation. In silicon it stops that path's frames at once, so
the far end unlocks it, and it is counted and alarmed.

Parity member
-------------

One sending path of a direction can be its parity member. In every payload
row of a frame whose JC has PV set, path PIDX carries the XOR of the row's
Na data lanes, stuff entities included. The receiver can then rebuild any one
data member's word that is missing at the read pointer, so the loss of one
path anywhere in a frame loses and marks nothing. The parity member costs
one path of capacity: seven data members and a parity member carry 80 slots
only for r ≥ 0.9959, that is at r = 1.

Membership
~~~~~~~~~~

The membership of a direction is the data member mask plus the parity field
(PV and PIDX). The parity path must be enabled, sending and not a data
member, and at least one data member must exist, so a build with one path
has no parity. P, Na, the lane ranks, the capacity check and the
slots-per-path rule count data members only. The parity field travels in JC
bits 7:0 under the JC CRC, so both ends change it at the same frame S, as
they do the mask.

A parity add, a parity removal or a move of the parity to another path is a
reconfiguration of its own, committed with ``slots`` and ``tx_members``
unchanged and run through the same three phases with a PREQ in place of the
REQ. It has no ramp and completes at S. A data member never turns into the
parity member in one step: it is removed, then added back as parity. Until S
the future parity path is a standby that sends stuff, and from S a removed
parity path sends stuff as a standby until software disables it. The parity
path in force keeps sending whatever its ``tx_path_enable`` bit, like a
member. A failed data member is removed with parity in force by the ordinary
shrink and removal, during which its lanes are rebuilt.

The commit is refused at once (``RSZ_REFUSED``), in addition to the cases of
`Resize and membership`_, when the committed parity field has PV set and

* PIDX is not a built path, or its ``tx_path_enable`` bit is clear
* PIDX is set in the committed member mask, or that mask is empty,

and when the committed parity field differs from the one in force while
``slots`` or ``tx_members`` differ from the target in force as well, since
each reconfiguration changes one of the two. The bring-up after a transmit
reset takes slots, members and parity together without a handshake, with
the same checks.

The far end answers a PREQ with PNACK (bad request) when its reserved bits
are not zero, when its mask holds a path that is not built, or when PV is set
and PIDX is not built, is set in the mask or the mask is empty. A PREQ whose
parity path differs from the receive parity in force (the parity field that
``RX_JC`` shows) adds that path, which is judged exactly like an added data
path: enabled in ``RX_PATHS``, locked, and inside the deskew window, or
PNACK_LOCK or PNACK_WINDOW. A parity removal is not judged, and an accepted
PREQ is answered PACK. A REQ whose target mask holds the receive parity path
in force is answered NACK (bad request).

Transmit
~~~~~~~~

The striping forms the parity word of every payload row as the XOR of the
row's data lanes and writes it into the parity path's FIFO in the same row
write as the members. The overhead words of the parity path are those of any
path: its own MEMBER index, the common SEQ, both JC copies and both message
channels. The join, underrun and stuck-line rules of `Transmit pacing`_ apply
to it as to a member.

Receive
~~~~~~~

The deskew treats the parity path in force as a member for placement, pacing,
holds, slews, range and the two-frame realignment rule. The merge takes the
parity field of the JC with which frame n is demapped (the voted JC(n), or
the previous JC when frame n is JC lost). A data lane is erased in a row
when its path is invalid at R for that row, for any of the reasons of
`Deskew`_ and `Short gaps`_ below. Then, in every payload row:

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Parity word
     - Erased data lanes
     - Result
   * - valid
     - none
     - Passed unchanged. A row whose XOR over all data lanes and the parity
       word is not zero counts in ``PAR_MISMATCH``, because parity cannot
       locate a bit error.
   * - valid
     - one
     - That lane is rebuilt as the XOR of the parity word and the other data
       lanes, passed without an error flag and counted in the ``REBUILT``
       counter of its path.
   * - valid
     - two or more
     - The erased lanes keep their error flags, and the row counts in
       ``PAR_UNREC``.
   * - invalid
     - any
     - As without parity. A row with an erased data lane counts in
       ``PAR_UNREC``.

Rows 0 and 1 are overhead and are never rebuilt. The rebuild is one XOR tree
and a lane select in one added register stage of the merge, so the merged
rows reach the demapper one cycle later than without it. The JC vote and the
far-end messages take their copies from every valid path, the parity path
included.

Short gaps
~~~~~~~~~~

A gap in a path's valid cadence that is shorter than the loss-of-signal
watchdog can lose words without an unlock. In lock, a pause of eight cycles
or more without a valid word within a frame therefore ends the path's run at
the last word before the pause. The words after it start a new run that is
provisional and never valid at R. The run is confirmed when the path's next
word 0 arrives at the position the aligner counts for it, with a good FAS
and ID CRC, the previous sequence number plus one and the path's own member
index, and from then on its words, those after the pause included, are valid
at R like any others. A word 0 candidate off the counted position is handled
as described under `Alignment`_, and the provisional run is never confirmed.
A relock starts a new confirmed run. The words of the old run stay valid at
R up to the last word before the pause. With parity in force the words of a
provisional run are erased and rebuilt, so the gap is hitless. Without
parity they leave errored, so the packets that hold them leave marked and
none leaves with wrong bytes unmarked. When R reads a provisional word
before the next word 0 has arrived, that word stays erased even when the run
is confirmed later.

In minimum-latency mode without parity in force, R does not read a
provisional word early. It holds for a member whose word at R belongs to a
provisional run, at once and row after row, as it holds for a late member
(`Deskew`_), and under the same window condition: the skew of the locked
members must fit the window, and every held row must leave the earliest
active member inside. The hold ends when the run is confirmed, and the words
after the pause then leave valid. It also ends when the run is broken, as by
a word 0 off the counted position after lost words. R then runs on, and the
words of the broken run leave errored and the frame's packets marked, as
without the hold. A pause that loses no word therefore loses no packet as
long as the window allows the hold. If the room runs out first, R runs on
and the rest of the provisional words leave errored.

For example, take the latest member at r = 1, at its guard, pausing for
1,000 cycles after word 200 of frame s without losing a word. R holds for
it as a late member during the pause. The member then writes words 201 on as
a provisional run, and R holds at word 201 until word 0 of frame s + 1
confirms the run, which takes another 311 words. Every word leaves valid,
and the latency has grown by about 1,311 words. In general a pause raises
the latency by up to the pause plus the rest of its frame. The latency is
given back only by the slew down described under `Deskew`_, which at
r = 1 never finds a free read slot, so at r = 1 it stays until the next
alignment.

With parity in force R does not hold for a provisional run. Its words are
erased and rebuilt, and a late member's hold keeps its cap (`Late members
with parity`_). In fixed-latency mode R never holds, so a pause loses nothing
when the member's margin after the pause is at least the distance from the
pause to its next word 0 plus ``guard_words``. The run is then confirmed
before R reaches the first word after the pause. A member with less margin
loses the words that R reads before the confirmation.

Late members with parity
~~~~~~~~~~~~~~~~~~~~~~~~

In minimum-latency mode without parity, a late member holds R for as long
as the skew of the locked members fits the window and the earliest active
member stays inside, as described under `Deskew`_. With parity in force, a
member (data or parity) whose margin falls below the guard may hold R by at
most ``guard_words`` rows for each time it falls late. The count starts again once its margin is back at the guard, and
a member that locks or relocks while R runs starts with the whole count.
Beyond that its lanes are erased and rebuilt and R runs on. If the member is
still late when its next word 0 is confirmed, it goes out of range as
described under `Deskew`_ and raises the out-of-range alarm, and the
latency is not slewed down while it stays late. A dead line confirms no
word 0, so it unlocks when the loss-of-signal watchdog fires instead.
Cadence jitter is therefore still absorbed by a small ratchet of the
latency, and a dead path costs at most ``guard_words`` words of latency. In
fixed-latency mode R never holds, with or without parity.

Automatic shrink on path failure
--------------------------------

Each transmit direction can take a failed member out by itself. The far
end's receiver judges every path it receives and reports the result in the
overhead of its own transmit frames. When a member of this end's transmit
direction has been reported failed for ``auto_holdoff`` judged frames in a
row, this end's requester shrinks the container to what the remaining data
members carry and removes the failed path through the ordinary three-phase
handshake, with no software step. With the parity member in force the
failure is hitless already, and the shrink gives the remaining members the
protection of the parity again. Without parity the packets that touch the
failed path are lost or marked from the failure until the path leaves at
the removal frame E, and none after E.

The far end's responder sees an ordinary REQ or PREQ and answers it by the
rules of `Resize and membership`_, so the responder does not change. The
requester gains a second source of targets, and an automatic request that
follows a request preempted before its answer takes over that request's
transaction number (see `Preemption`_).

The failure report
~~~~~~~~~~~~~~~~~~

Every frame that leaves this end's deskew is judged. Path p is bad in a
frame when its row 0 of that frame was not valid at R or failed the
identifier check of the merge, for any reason (not locked, loss of signal,
identifiers that disagree, outside the window, not enabled). Judging stops
while the deskew is not aligned.

The striping samples the report at every transmit frame start, in the cycle
that fixes the frame's sequence number (the one that writes the last word of
the frame before), and puts it into word 0 of every sending path of that frame, under the ID CRC. The two
directions can run at different frame rates, so a report sums up the frames
judged since the previous sample. When at least one frame was judged since
then, RT inverts and bit p of RDEF is set when path p was bad in every one
of those frames. When none was judged, the report repeats the previous one
with the same RT and RDEF. Bits of paths that are not built are zero. RV is
set while this end's deskew is aligned (``RX_STATUS.ALIGNED``) at the
sample and a frame has been judged since it aligned. A far end that receives faster than it sends therefore never hides
a judged frame behind an unchanged RT, and a path counts as failed only
when every frame judged in the report's span was bad. At the
other end the merge takes the report from row 0 of the lowest-indexed path
whose identifier check passed, and hands it to the resize control once per
received frame, beside the far end's messages, with a flag that is low when
no path passed. Because the ID CRC covers the report, a corrupted report
fails the identifier check of its path and is never taken from it.

For example, path 2 of end A's transmit direction goes dark. End B's
merge finds row 0 of path 2 invalid in frame n of A, so B's next transmit
frame carries RDEF = 0x04 with RV set and RT inverted, as long as no
frame judged in the span of that report had path 2 good. A's merge reads that
word 0 from the first good path of B's direction and hands A's resize
control the report RDEF = 0x04.

The decision
~~~~~~~~~~~~

The decision is made when ``auto_en`` is set and at least one data member
is in force. It keeps a count for every path of the membership in force,
the data members and the parity path. Counts of other paths are zero. A
received report is taken when its flag is high, RV is set and RT differs
from the RT of the last report taken. The first report with RV set after a
reset, after ``auto_en`` is set, or once a data member is in force again,
is always taken. While ``auto_en`` is
clear or no data member is in force, no report is taken and nothing is set
aside. A
report taken with every data member in force set in RDEF is set aside,
because that is a failed link or a far end that realigns, not a failed
path. It changes no count, and ``AUTO_STATUS.SET_ASIDE`` and the
``AUTO_ALL_FAILED`` sticky bit say so. Every other report taken is judged:
a path whose bit is set counts one more, up to 255, and a path whose bit is
clear counts from zero. Frames without a report taken leave the counts
alone. While ``auto_en`` is clear every count is zero.

A path is failed when its count reaches ``auto_holdoff`` (1 to 255, and 0
acts as 1). When a data member is failed, the decision forms a target:

* members: the data members in force less every failed data member
* parity: the parity field in force, unchanged
* slots: min(S_in, floor(``slots_per_path`` × N_rem / 16)), where S_in is
  the whole part of the slots in force and N_rem the number of remaining
  data members
* slope: ``auto_slope``, halved (rounded down) as often as the slope check
  of `GMP control`_ refuses it

When no data member is failed but the parity path is, the target is a
parity removal: the parity field becomes zero and slots and members stay.
When both are failed the data members go first, and the parity removal
follows as the next request while its count still stands at the hold-off.

A target that removes data members but would leave none, or whose slots
are below one, is not sent. A parity removal keeps the slots and members
and is always sent. ``AUTO_STATUS.OUTCOME`` shows IMPOSSIBLE, ``AUTO_IMPOSSIBLE``
counts once, and every count starts over. The last data member can
therefore never be removed: a report that sets it sets every data member
in force and is set aside, and a target without data members is never
sent.

The automatic request is checked by the commit checks of `Resize and
membership`_ with ``auto_slope`` in place of ``slope``. A check that
refuses only the slope (zero, above 256, or the slope check of `GMP
control`_) is repeated with half the slope, down to a slope of 1, so a
slope above 256 is halved like one that is too steep. Any other refusal, a
refused slope of 1 or a slope of zero ends the request as REFUSED.
Once the check passes, the request runs as an ordinary shrink: REQ, ACK,
SWITCH(S), the ramp from S and the removal at E, or PREQ and S for a parity
removal. An automatic request that is due during the hold-off after a
transmit reset waits for its end, and one whose next transaction number is
held waits in its check until the number is free (see `Transaction
numbers`_).

An automatic request that is refused, NACKed or times out is counted in
``AUTO_REFUSED``, ``AUTO_NACKED`` or ``AUTO_TIMEOUT`` and ends there, and
every count starts over. The decision therefore tries again only after a
fresh hold-off while the failure lasts, and software commits are accepted
in between. When an automatic request completes, its slots, members and
parity field are written into both the shadow and the active copies of
``TX_CONT.slots``, ``TX_PATHS.tx_members``, ``PAR_EN`` and ``PAR_IDX``, so a
later commit of other fields does not bring a removed path back. The update
lands one cycle after the request ends, and ``BUSY`` stays high until then,
so a commit that reaches the requester before the update is refused. The
interface document gives the outcome of an APB write in each cycle around
the update ("Concurrent requests").

Preemption
~~~~~~~~~~

A newly failed path is one that becomes failed while it is not part of the
open automatic request. It preempts an open reconfiguration, software's or
an automatic one, because a ramp at a slow slope has no useful bound. A
parity path that fails while an automatic request removes data members
does not preempt it, because the data members go first anyway and the
parity removal follows as the next request.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Open reconfiguration
     - What happens
   * - In the commit check
     - Aborted when the check ends, at most 22 cycles later, nothing
       changed. Nothing was sent and no transaction number was used, so the
       channel keeps the last outcome. ``AUTO_STATUS.PREEMPT`` shows
       ABORTED.
   * - REQ or PREQ sent and no answer taken
     - Ended at once, nothing changed, and no ABORT is sent. The request
       channel repeats the preempted REQ or PREQ while the automatic request
       is checked, and that request then asks under the same transaction
       number. The far end judges a request of the open number with another
       argument anew, and answers to the old argument are never taken. The
       automatic request keeps the preempted request's REQ timeout, which
       is not started again. If the automatic request is refused at its
       check or not sent, or that timeout runs out during the check, the
       channel sends ABORT of the number instead, and in the last case the
       automatic request ends as a timeout. A number given up in this way
       is held (see `Transaction numbers`_). ``AUTO_STATUS.PREEMPT`` shows
       ABORTED.
   * - ACK taken, S armed or named, the ramp running
     - An armed frame always completes, so the members change at S as
       planned. The ramp then ends on the slots that the JCs have already
       planned: the step shown at the first frame start after the
       preemption is its last one (before S that is its first step, taken
       at S), and a removal frame E that it had not armed yet is dropped.
       No message is needed, because the far end follows the JC.
       ``AUTO_STATUS.PREEMPT`` shows STOPPED. A change without a ramp
       completes at S and ends DONE, and ``AUTO_STATUS.PREEMPT`` shows
       WAITED.
   * - Removal frame E armed
     - E completes first, within ``switch_lead`` + 1 frames, and the
       reconfiguration ends DONE. ``AUTO_STATUS.PREEMPT`` shows WAITED.

A preempted reconfiguration that did not complete ends with ``RESULT``
PREEMPTED, counted in ``RSZ_PREEMPTED``. The automatic request then starts
at once from the configuration in force and removes together every data
member that is failed and every one that the preempted automatic request
was removing. Every count then starts over. After a stopped ramp the slots
in force can hold a fraction of a slot, and the target takes its whole
part. A software commit whose slots equal that whole part, with the members
and parity in force, is not a request, so the fraction stays until the next
reconfiguration ramps from it.

From the moment the decision has a request to send until that request
ends, ``AUTO_STATUS.DUE`` is set and a software commit that changes the
target is refused with ``BUSY`` high, as while any reconfiguration is open,
and so is one in the cycle after the request ends DONE.
Clearing ``auto_en`` starts no new request and lets an open one finish.
Like every configuration field, ``auto_en`` takes effect at the commit
even when the commit's target is refused because an automatic request is
open, so software that clears it then sees ``RSZ_REFUSED`` unless its
shadow already holds the open target. An automatic request counts in
``RESULT`` and in the ``RSZ_`` counters and sticky bits like any
reconfiguration, and in the ``AUTO_`` counters as well.

A transmit reset clears the decision, the counts and the requester. A
receive reset clears the decision and the counts, and an automatic request
that is already open runs on like any other.

Reaction time
~~~~~~~~~~~~~

We count from t0, the cycle in which the far end's R reads the first
invalid row 0 of the failed path, to t_E, this end's frame start of E, at
which the path leaves. Let T_a and T_b be the transmit frame periods of
this end and of the far end in cycles, and D_ab and D_ba the latency from a
transmit frame start of one end to the merge of the other end reading row 0
of that frame (the transmit FIFO, the line and the receiving deskew). H is
``auto_holdoff``, L ``switch_lead``, and R_f the ramp of the automatic
request in frames, ceil(256 × Δslots / slope). Then

.. code-block:: text

   t_E − t0 ≤ H × max(T_a, T_b) + T_b + D_ba            hold-off reports
             + P                                       preemption
             + W                                       held number
             + K + T_a + D_ab + T_b + D_ba               check, REQ and ACK
             + (L + 1) × T_a                           up to S
             + (R_f + L) × T_a   if R_f > 0            ramp and E

P is 0 when nothing is open or an open request is preempted in REQ or
PREQ, 22 cycles for one aborted in its check, (L + 1) × T_a for an
armed S or E that completes, and (L + 2) × T_a for a stopped ramp. K is the
decision and the commit check. The decision shows its target 6 cycles after
the report that completes the hold-off arrives, and the check starts in the
cycle after the target is taken and answers 22 cycles later, so K is 6
cycles plus 23 for each slope tried, at most 213 cycles. W is the wait for
a held next transaction number, and the automatic check runs once more
after it. W is zero unless 16 reconfigurations have ended within the last 2
× ``resize_timeout`` + 16 frames, and it is never more than the rest of
that hold, (2 × ``resize_timeout`` + 16) × T_a plus 23 cycles. With the
reset ``resize_timeout`` of 256 and T_a = 512 that is at most 270,359
cycles, about 600 µs. The hold-off
term allows one report more than H, because the first report after the
failure can span a frame in which the path was still good. A change with no ramp
removes its paths at S, so its last term is zero. When a second failure
joins a running automatic request, the bound counts from the report of the
last failure that joined it. Counted from the failure on the line, add D_ab
+ T_a for the far end to reach the next row 0 of the failed path.

For example, with eight paths at r = 1 (T_a = T_b = 512), 8 µs of skew, so
that D_ab and D_ba are about 3,900 cycles, H = 8, L = 4, and a shrink of
seven slots at one slot per frame (R_f = 7) with nothing open, the bound is
8 × 512 + 512 + 3,900 + 29 + 512 + 3,900 + 512 + 3,900 + 5 × 512
+ 11 × 512 = 25,553 cycles, about 50 frames or 57 µs, when the next number
is free (W = 0).

Registers
~~~~~~~~~

The configuration register ``TX_AUTO`` holds ``auto_en``, ``auto_holdoff``
and ``auto_slope``. ``AUTO_REPORT`` shows the report that this end sends and
the last one received, ``AUTO_STATUS`` the last automatic action, and
``RSZ_STATUS`` marks an automatic reconfiguration, the PREEMPTED result and
a held next transaction number.
Counters and sticky bits count automatic shrinks completed, refused, NACKed,
timed out and impossible, reports set aside and preemptions. The interface
document gives the layouts.

Time-of-day transfer
--------------------

Two transponders that carry one service often have to share time as well.
The block does the part that needs the frames. It stamps the departure and
the arrival of marked frames in both directions against the local time of
day, sends what it measured to the far end in the overhead, and gives out,
once per exchange, the far end's time offset from the local time and the
mean one-way delay of the line. The servo, the steering of the clock and
any 1PPS output belong to the line card's time unit, which takes these
samples. We assume that path p runs both directions over one route, so
that its two directions differ only by a small asymmetry that software
knows and programs.

In this section "this end" is A and "the far end" is B. The forward
direction is A to B and the reverse direction B to A. The same rules hold
at B with the names swapped.

Local time
~~~~~~~~~~

The local time comes in on ``i_tod``, 96 bits in the ``i_clk`` domain: 48
bits of seconds, 32 bits of nanoseconds (0 to 999,999,999) and 16 bits of
fractional nanoseconds. The block samples it in every cycle and never keeps
a time of its own. Its unit, 2^−16 ns, is called an LSB below. One clock
cycle is 2.222 ns, or 145,636 LSB.

``i_tod_step`` is high for one cycle when the time unit sets its time to a
new value instead of steering it. The cycle with the pulse is the first one
that shows the new time, so a stamp taken in that cycle belongs to the time
after the step.

Time frames and stamps
~~~~~~~~~~~~~~~~~~~~~~

Every frame whose sequence number has bits 6:0 zero is a time frame. There
is one every 128 frames, 145.6 µs at r = 1, and a wrap of the sequence
number holds exactly 512 of them. The 128 frames from a time frame s up to
s + 127 are the multiframe of s.

The transmitter sends the time frame with TM set on one path, the time
path k of that multiframe (chosen as described below), and with TM clear on
every other path. Its departure stamp t1(s) is ``i_tod`` in the cycle in
which the line takes word 0 of the time frame on path k, that is the cycle
with ``o_tx_valid[k]`` and ``i_tx_ready[k]`` both high for that word. If
path k stops sending before the word has left, there is no departure stamp
for s.

A receive path takes an arrival stamp when it is locked and takes a word 0
at its frame position that passes the checks of lock (good FAS and ID CRC,
the previous sequence number plus one, its own member index) with TM set
and SEQ bits 6:0 zero. The stamp is ``i_tod`` in the cycle in which the
word had ``i_rx_valid`` high at the receive port, and it is kept with the
frame's sequence number and the path. Should two paths take such a word in
one cycle, only the lowest-indexed one is stamped. The receiver keeps the
stamps of the last two time frames (a third one replaces the older) and
drops

* the stamps of path p when path p unlocks or a word 0 of path p disagrees
  in lock (a sequence jump or a wrong member index)
* every stamp when the receiver realigns or ``RX_STATUS.ALIGNED`` falls.

Both stamps are taken at the ports. The block delays ``i_tod`` internally
by exactly the pipeline between each port and the point where its stamp
is taken, so neither the transmit FIFO, the alignment pipeline, the deskew
latency nor the latency mode enters a stamp. What lies outside the block
(serializer, optics and fiber) enters through ``tod_asym`` below.

Choice of the time path
~~~~~~~~~~~~~~~~~~~~~~~

Both ends must time the same path in both directions, or the skew between
two paths (up to 8 µs) would enter the offset. A path p is good at this end
when

* this end's transmitter sends the time frame on p (as member, parity or
  standby),
* p is valid at this end's own read pointer, that is RV is set and bit p of
  RDEF is clear in this end's own report as the time frame carries it, and
* p is clear in the last valid report from the far end, the last report
  that the merge handed over with a path that passed and RV set.

Before the first valid report from the far end, and after a receive reset,
every path counts as marked in it. The transmitter takes as k the path
``tod_path`` when it is good, and otherwise the lowest-indexed good path.
When no path is good there is no k, TM is sent on no path and the
multiframe has no departure stamp.

k is chosen at the edge that fixes the time frame's sequence number, the
edge at which the failure report is sampled (see `The failure report`_),
and it holds for the whole multiframe. It therefore changes only at a time
frame. Both ends judge the same two facts about every path, so they choose
the same k except for a few frames after a change, and a pair of
measurements whose two paths differ gives no sample (see `The sample`_).

The message
~~~~~~~~~~~

TD carries one time message per multiframe, two bits in each frame whose
sequence number has bits 6:0 from 2 to 117, 232 bits in all, most
significant bit first. Frame j of the multiframe (j = SEQ bits 6:0) carries
message bit 235 − 2j in word 0 bit 76 and bit 234 − 2j in bit 75, so frame
2 carries bits 231:230 and frame 117 bits 1:0. TD is zero in the frames
with j of 0, 1 and 118 to 127. Like RDEF, TD is the same on every sending
path and lies under the ID CRC.

.. list-table:: Time message (232 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Bits
     - Field
     - Contents
   * - 231
     - V
     - Message valid. Zero means that there is no message.
   * - 230
     - TV
     - The departure part is valid: the sender had a time path and took
       t1(s)
   * - 229:227
     - K
     - Time path k of the multiframe, zero when TV is zero
   * - 226:131
     - T1
     - Departure stamp t1(s): seconds in 226:179, nanoseconds in 178:147,
       fractional nanoseconds in 146:131. Zero when TV is zero.
   * - 130
     - MV
     - The measurement part is valid
   * - 129
     - MO
     - The measurement saturated (out of range)
   * - 128
     - MS
     - The sender's time stepped after the arrival stamp of the measurement
   * - 127:125
     - MK
     - Path of the measurement
   * - 124:109
     - MSEQ
     - Sequence number of the time frame that the measurement belongs to,
       counted by the receiver of this message
   * - 108:46
     - M
     - One-way measurement m, 63-bit two's complement in LSB
   * - 45:16
     - reserved
     - Zero, covered by the CRC and not checked
   * - 15:0
     - CRC
     - CRC over bits 231:16

The measurement part (bits 130:46) is this end's last one-way measurement
of its receive direction. When MV is zero, bits 129:46 are zero.

The CRC is the CRC-16-CCITT used everywhere in the design (see `Member
frame`_). The whole message of the multiframe of s is loaded at the edge
that fixes the sequence number of frame s + 2. By then word 0 of s has left
the transmit FIFO whenever FRAME_WORDS is 32 or more, because the FIFO
holds 32 words, so TV is set whenever k exists and path k kept sending. In
a build of 16-word frames a line that holds word 0 of s through frame s + 1
leaves TV clear. The measurement part is what this end holds at that edge.
A multiframe whose time frame this transmitter did not start itself, as
after a transmit reset or a sequence preset into its middle, carries TD
zero.
Any sequence preset, one that keeps the numbering included, ends the
message being sent in its multiframe. The rest of the message is sent as TD
zero, and the far end drops it (``TOD_MSG_DROP``).

The merge takes TD, like RDEF, from the lowest-indexed path whose
identifier check passed, and hands it over once per frame with the frame's
sequence number and a flag that is low when no path passed. The receiver
builds the message from these frames:

* A frame with j = 2, the flag high and V set starts a message.
* Each following frame must come with the flag high and the previous
  sequence number plus one. A frame that breaks this drops the message.
* At j = 117 the message is complete if its CRC matches, and is dropped
  otherwise.
* A realignment drops a message that has started.
* A frame with j = 2 and the flag low, or the flag high and V clear, starts
  nothing. The first also counts as a dropped message when the last frame
  with j = 2 that came with the flag high had V set, because the far end was
  then sending messages.

Every dropped message counts once in ``TOD_MSG_DROP``. A message with V
clear is not a message: its CRC is not checked, and it is neither counted
nor used.

One-way measurement
~~~~~~~~~~~~~~~~~~~

When a message from B completes with V set, A tries to form the one-way
measurement of its receive direction from the time frame s of the message.
It needs TV set in the message and an arrival stamp of s, matched by the
full 16-bit sequence number, taken on path K of the message. Then

   m = t_arrival − t1(s)

is formed from the two times as follows. With Δs, Δns and Δf the
differences of the seconds, nanoseconds and fractional nanoseconds (each
later minus earlier, as signed numbers):

* if −65,536 ≤ Δs ≤ 65,536, m = (Δs × 10^9 + Δns) × 2^16 + Δf, exactly
* if Δs > 65,536, m = 2^62 − 1 and the out-of-range flag is set
* if Δs < −65,536, m = −(2^62 − 1) and the flag is set.

In range, the magnitude of m is at most (65,536 × 10^9 + 999,999,999) × 2^16 + 65,535,
which is below 2^62, so m is a 63-bit two's complement number and the two
saturated values lie outside the range of any measurement in range.

A stores m with its path K, the sequence number s, the out-of-range flag and
a step flag, and this replaces its previous measurement. The step flag is
set when ``i_tod_step`` came after the cycle of the arrival stamp, at any
time up to the edge at which a message is loaded, and travels as MS. A's
next message carries this measurement with MV set as long as it is no older
than two received multiframes. Age is counted in B's time frames that leave
A's deskew (frames with SEQ bits 6:0 zero handed over by the merge, whether
or not a path passed). The measurement is formed at frame s + 117, the time
frame s + 128 makes it one old and s + 256 two old, and from s + 384 on it
is sent with MV clear. In normal running a newer one replaces it at
s + 245. The measurement is also dropped when the receiver realigns or
``RX_STATUS.ALIGNED`` falls.

For example, A's time frame leaves with t1 = 1,000 s 999,950,000 ns, and B,
whose time runs 1,500 ns ahead, stamps the arrival 100,004 ns later at
1,001 s 51,504 ns. Then Δs = 1 and Δns = −999,898,496, so m = 101,504 ns
(6,652,166,144 LSB), which is the line delay plus the offset.

The sample
~~~~~~~~~~

The completed message from B gives A the reverse measurement m_BA that A
has just formed from it and the forward measurement m_AB that the message
carries in its measurement part. A then computes, in LSB,

   offset = (m_AB − m_BA − ``tod_asym``\ [k]) / 2

   delay = (m_AB + m_BA) / 2

where k is the common path of the two measurements and ``tod_asym``\ [k] is
the delay of A to B minus the delay of B to A on path k, outside the
block. The offset is the far end's time minus the local time and the delay
is the mean one-way delay of path k. Each halving is an arithmetic shift
right by one, which rounds toward minus infinity. ``tod_asym`` is a 32-bit
two's complement number in LSB, so it covers ±32.768 µs. The intermediate
m_AB − m_BA has 64 bits, subtracting ``tod_asym`` gives 65 bits, the offset
64 bits and the delay 63 bits, so no step can wrap. The sample carries the
out-of-range flag when either measurement has it, and its offset and delay
are then the formulas applied to the saturated values. A saturated forward
and reverse measurement of opposite sign thus give an offset near ±2^62
with the right sign, never a wrapped one.

The sample refers to the local time t4, the arrival stamp of B's time frame
that gave m_BA. It carries t4, k, B's sequence number of that time frame
and two flags: out of range, and reused when the forward measurement (the
same MSEQ) has already been used in the previous sample. It appears on the
sample port at most 256 cycles after the merge hands over frame j = 117 of
the message and is latched in the sample registers.

For example, with θ = 1,500 ns as above, d_AB = 100,004 ns, d_BA = 100,000
ns and ``tod_asym``\ [k] = 4 ns (262,144 LSB), m_AB = 101,504 ns and m_BA =
98,500 ns, so offset = (101,504 − 98,500 − 4) / 2 = 1,500 ns (98,304,000
LSB) and delay = 100,002 ns (6,553,731,072 LSB).

A completed message with V set gives either a sample or no sample for one
reason, the first of this list that applies, counted in its counter:

.. list-table::
   :header-rows: 1
   :widths: 8 60 32

   * - Order
     - Reason
     - Counter
   * - 1
     - TV clear, or no arrival stamp of s is held
     - ``TOD_NO_STAMP``
   * - 2
     - The arrival stamp of s is from a path other than K
     - ``TOD_STAMP_PATH``
   * - 3
     - MV clear
     - ``TOD_FWD_INVALID``
   * - 4
     - The forward time frame is stale: this end's latest time frame less
       MSEQ, modulo 2^16, is 16,384 (128 time frames) or more
     - ``TOD_FWD_STALE``
   * - 5
     - The forward part does not match: MSEQ bits 6:0 are not zero, or this
       end took no departure stamp of MSEQ, or took it on a path other than
       MK
     - ``TOD_FWD_MISMATCH``
   * - 6
     - MK differs from K
     - ``TOD_PATH_DIFF``
   * - 7
     - A step inside the exchange (see `Steps`_)
     - ``TOD_STEP``

When reasons 1 and 2 do not apply, the reverse measurement is formed and
stored whatever happens to the sample. A sample counts in ``TOD_SAMPLES``.
To judge reasons 4, 5 and 7 the transmitter keeps a record of its last 128
time frames: the path it marked, whether it took the departure stamp, and
whether it has stepped since. A transmit reset and a sequence preset clear
the record. Until the transmitter has started a time frame after its reset,
reason 4 does not apply and every forward part fails reason 5.
The 128 time frames bound the round trip that the exchange supports to
about 17 ms at r = 1 (longer at lower rates), which covers a one-way line
delay of 8 ms.

Steps
~~~~~

A sample at A rests on four stamps: t1 of A's time frame s_A, B's arrival
stamp t2 of s_A, B's departure stamp t3 of its time frame s_B and A's
arrival stamp t4 of s_B. It is discarded and counted in ``TOD_STEP`` at A
when

* A's ``i_tod_step`` came in any cycle after the cycle of t1 and before the
  cycle in which the sample would appear on the port, or
* the message has MS set, that is B's ``i_tod_step`` came in any cycle
  after the cycle of t2 and up to the edge at which B loaded the message.

B's load edge is not seen at the pins. It lies after B's line has taken
word FRAME_WORDS − 33 of frame s_B + 1 and before it takes word 0 of frame
s_B + 2, because the transmit FIFO holds 32 words, so a step in that
stretch may fall on either side.

The windows also cover a step of A after t4 and a step of B after t3 up to
B's load edge, because such a sample would reach the time unit after its
step and describe the time before it. A cannot see a step of B after B's
load edge until B's next message, which carries MS. When the line B to A is
longer than about two frames, such a step can fall before t4, and the
sample is then given and describes B's time before the step. A step does
not touch the stamps or the one-way measurements themselves, since each of
those has one stamp in each clock.

Accuracy
~~~~~~~~

Let θ be the far end's time minus the local time, and take the local clock
as the reference. Then m_AB = d_AB + θ(t_x) and m_BA = d_BA − θ(t_y), where
t_x is the arrival of s_A at B's port and t_y the departure of s_B from B's
port. With ``tod_asym``\ [k] equal to d_AB − d_BA the offset is the mean of
θ(t_x) and θ(t_y), and the delay is the mean of d_AB and d_BA less half of
θ(t_y) − θ(t_x).

With equal rates θ is constant, and offset and delay are exact apart from
the stamps' quantization. A stamp is the local time of the clock cycle in
which the word passes the port, so it is up to one cycle off the instant at
which the word really crossed. Each one-way measurement is then off by less
than one cycle either way, and so are the offset and the delay, which are
half the difference and half the sum of two of them. The halving takes up to
one more LSB off. Offset and delay are therefore less than one cycle
(145,636 LSB, 2.222 ns) above the true values and less than one cycle plus
one LSB below them. When the line delays
are whole cycles and ``i_tod`` advances by the same amount at both ends in
every cycle, as in the testbench, the stamps are exact and the offset is
exact, while the delay is exact or half an LSB low.

With the far clock at a frequency offset ν the offset is θ at the midpoint
of t_x and t_y, and the delay is off by ν × Δ / 2, where Δ = t_y − t_x is
the distance between the two measurements. Both instants lie at B's ports,
so Δ does not grow with the line. Let T_A and T_B be the frame periods of
the two transmitters and L_B B's receive latency from its port to its read
pointer (at most DESKEW_WORDS words). B loads the message at frame s_B + 2,
after t_y, holding an m_AB that was formed at the read of frame s_A + 117
and is at most two received multiframes old, so the read of s_A + 384 has
not yet happened. Hence

   117 × T_A − 2 × T_B − L_B  <  Δ  <  384 × T_A + L_B

and at r = 1 in both directions with the default sizes Δ stays between 107 and
392 frames, or below 446 µs. Relative to θ at the sample's local time t4 = t_y + d_BA the offset
is off by ν × (Δ / 2 + d_BA). For ν within ±100 ppm and d_BA up to 1 ms this is at
most 100 ppm × (223 µs + 1 ms) = 122.3 ns, to which the quantization above
adds, and the delay error is at most 22.3 ns. The time unit can remove the
d_BA part itself, since it knows the delay.

Enable, resets, failures and mode changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tod_en`` (reset clear) switches the transfer on. The transmitter looks at
it at each time frame start: while it is clear, it chooses no k and sends
TM and TD zero, and a multiframe that started with it set is sent to its
end. The receiver acts on it at once: while it is clear, it takes no
stamps, builds no message, counts nothing and gives no sample, and clearing
it drops its stamps, its measurement, the message being received and a
sample in progress. The last sample stays in its registers. When ``tod_en`` is set again, the
transmitter starts at the next time frame and the receiver takes the next
stamp and the next message that starts after the commit. The first sample
then needs about two multiframes and the line's round trip, because the
far end's message has to carry a measurement of a time frame that this
end sent after the set.

A transmit reset clears the departure stamp, the message being sent, the
record of time frames and the choice of k. A receive reset clears the
arrival stamps, the one-way measurement, the message being received, the
copy of the far end's report, the arithmetic in progress and the last
sample. Because the receive reset clears the measurement, the next message
of this end is sent with MV clear.

A failure of path k in either direction costs the exchanges in flight: the
receiver drops the stamps of an unlocked path, and both ends move k at the
next time frame once the failure shows in their own report or in the far
end's. A resize, a path add or removal, a parity change and the automatic
shrink change nothing else here, because time frames follow the sequence
numbers and every sending path, standby and parity included, carries word
0. Stamps, the record and the forward part are matched by full sequence
number, and the drops above clear them on every event that reuses a
sequence number (a transmit reset of the far end shows as a sequence jump
and a realignment), so an old stamp never pairs with a new frame of the
same number.

Time-of-day registers
~~~~~~~~~~~~~~~~~~~~~

The configuration register ``TOD_CTRL`` holds ``tod_en`` and ``tod_path``,
and ``TOD_ASYM0`` to ``TOD_ASYM7`` hold ``tod_asym`` per path, through
shadow and commit like the rest. The status shows the last sample, read
coherently across its eight words, and the time path in use in each
direction. Counters count samples, dropped messages and each reason above,
and two sticky bits flag a new sample and a dropped message. The interface
document gives the layouts.

Errors
------

Every error has a fixed action and a counter or sticky bit, named as in the
interface document.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Error
     - Action
     - Counted in
   * - Ingress packet of bad size or with a tkeep gap
     - Dropped whole
     - ``PKT_DROP``
   * - FAS or ID CRC fails in lock
     - Frame bad, four in a row return the path to hunt
     - ``ALIGN_ERR``, ``LOCK_LOST``
   * - Loss of signal
     - Path unlocks
     - ``LOS``
   * - Sequence number or member index disagrees
     - Path disabled for the frame, four in a row return it to hunt
     - ``ID_MISMATCH``
   * - Margin outside the deskew window
     - Alarm, path disabled, its words invalid
     - ``OUT_OF_RANGE``
   * - JC copy with a bad CRC
     - Copy ignored in the vote
     - ``JC_CRC_ERR``
   * - No good JC copy, or good copies disagree
     - Frame demapped with the previous JC, all entities errored
     - ``JC_LOST``
   * - Member word invalid at R
     - Its entities errored, packets marked, unless rebuilt from parity
     - ``PKT_ERR``, ``REBUILT``, ``PAR_UNREC``
   * - Row with parity in force whose XOR is not zero
     - Passed unchanged
     - ``PAR_MISMATCH``
   * - Header check failure in lock
     - Return to hunt, units up to the next lock lost
     - ``HEC_ERR``
   * - GMP buffer overflow or underflow
     - Counted and alarmed. It never happens in normal operation, and the
       far end can deliver the packet in flight with wrong bytes.
     - ``GMP_OVF``, ``GMP_UNF``
   * - Demap FIFO overflow
     - The next entity written is marked errored, so the packet that lost
       bytes leaves marked
     - ``DEMAP_OVF``, ``PKT_ERR``
   * - Demap FIFO read while empty
     - No beat that cycle, nothing lost
     - ``DEMAP_UNF``
   * - Egress queue overflow
     - Beats of the packet lost. A packet that keeps at least one beat ends
       marked errored, and one that keeps none is lost whole and counted
       only in ``EGR_OVF``.
     - ``EGR_OVF``, ``PKT_ERR``
   * - Transmit FIFO underrun
     - Path stops sending
     - ``TX_UNDERRUN``
   * - Line stops pulling a path
     - Path dropped from sending
     - ``TX_STUCK``
   * - No member valid at R for two frames
     - Realignment
     - ``REALIGN``
   * - Resize request refused, NACKed or timed out
     - Old configuration kept or restored
     - ``RSZ_REFUSED``, ``RSZ_NACKED``, ``RSZ_TIMEOUT``
   * - Reconfiguration preempted by a newly failed path
     - Aborted before S, ramp stopped after S
     - ``RSZ_PREEMPTED``
   * - Automatic request refused, NACKed, timed out or impossible
     - Nothing changed, every count starts over
     - ``AUTO_REFUSED``, ``AUTO_NACKED``, ``AUTO_TIMEOUT``,
       ``AUTO_IMPOSSIBLE``
   * - Report with every data member in force set
     - Set aside, no count moves
     - ``AUTO_ALL_FAILED``
   * - Time message cut by a gap or a sequence jump, or with a bad CRC
     - Message dropped
     - ``TOD_MSG_DROP``
   * - Completed time message that gives no sample
     - No sample, the reason counted
     - ``TOD_NO_STAMP`` to ``TOD_STEP``

Resets
------

There is one clock and one reset pin, ``i_rst_n``, synchronous and active
low, which resets the whole block. Two soft reset bits restart one direction
without touching the registers, the counters or the other direction. The
transmit reset clears the ingress buffer, the pacing, the GMP control, the
mapper, the striping and the requesting half of the resize control, so the
container comes back at zero slots and waits for a commit. The receive reset
clears alignment, deskew, merge, demapper, rate recovery, delineation and the
answering half of the resize control, so every path hunts again and the
deskew aligns anew. Both resets clear the decision of the automatic shrink
and its counts, and each clears its own half of the time-of-day transfer
(see `Enable, resets, failures and mode changes`_). No port accepts a transfer while the logic behind it is
in reset. The timing of each reset at the pins is given in the interface
document.

Parameters and builds
---------------------

.. list-table::
   :header-rows: 1
   :widths: 22 30 16 16 16

   * - Parameter
     - Range
     - Default build
     - Formal build
     - Layout build
   * - NUM_PATHS
     - 1, 2, 4 or 8
     - 8
     - 2
     - 2
   * - MAX_SLOTS
     - 1 to 80
     - 80
     - default
     - default
   * - FRAME_WORDS
     - power of two, at least 16
     - 512
     - 16
     - 512
   * - DESKEW_WORDS
     - power of two, at least FRAME_WORDS
     - 4,096
     - 32
     - 512

The default build is the product. The formal build is the smallest size at
which the proofs still see paths collide, and the layout build keeps the
layout run short while still holding a deskew buffer of a single frame. No
unit assumes the default sizes.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Target
   * - Eight paths, 80 slots, packets of 64 to 9,216 bytes, skew up to 8 µs,
       two million cycles
     - Nothing lost, duplicated or reordered, and Cm averaged over 1,000
       frames within one entity of the ideal
   * - Resize 80 to 8 to 80 slots at the fastest slope, one path removed and
       one added under traffic
     - Nothing lost, duplicated or reordered, no FIFO overflow or underflow
   * - Relock after a line outage or far-end restart
     - Alignment within four frames of the last path's lock
   * - Fixed latency over 20 relocks
     - Latency identical to one word
   * - Rate recovery
     - Within the loop's quantization bound of the NumPy model every frame,
       steady-state demap FIFO wander within ±32 entities
