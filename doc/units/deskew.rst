Deskew
======

The deskew removes the differential delay between the receive paths. Each
path writes its aligned words into its own buffer of DESKEW_WORDS words at
address ``{seq, word}`` modulo DESKEW_WORDS, and one read pointer R reads the
same address from every path, so a row that leaves holds the words that were
sent together. The buffers sit on ``bl_ram_2slot``: rows of two words with
alternate write and read slots, 2,048 rows of 256 bits (eight
fakeram7_256x256) per path at the default size. A word is passed on as valid
only while its path's write position is inside a window around R, and that
holds at any buffer size, down to the one-frame buffer of the layout build
and the 32-word formal build.

The unit is split in four. ``bl_deskew_path`` (one per path) pairs the
words, writes the buffer, keeps its runs and compares its write position
with R. ``bl_deskew_place`` places R, and ``bl_deskew_ctl``, which holds
the placement as a submodule, paces R, holds and slews it and realigns.
``bl_deskew_skew`` measures the paths against each other.

The parity path in force (``i_parity``) counts as a member everywhere in the
deskew: in the placement, the holds, the member skew check, the active set
and the alarms. Its one-hot mask is registered beside ``i_members``, so a
change of ``i_parity`` takes effect one cycle later than a change of the
mask.

Positions and the window
------------------------

A position is ``{seq, word}``, 16 + log2(FRAME_WORDS) bits (25 at the
default), and all arithmetic on it is modulo that size. A path's write
position Wp is the position of its latest word.

R itself moves by pairs, in the buffer's read slots, so its distance to any
one path changes by a word with the word phase of that path against the
slots. We therefore judge the window against R plus its word phase,
Rw = R + φ. The phase φ is how far the most advanced pacing estimate is past
R + D, where D is the latency in words (target less R), and it is limited to
−4 to +11 words. Every path's word position is compared with Rw taken in
the same cycle, and the path is inside when

   ``guard`` ≤ Wp − Rw ≤ DESKEW_WORDS − ``guard``.

At r = 1 φ is about five words, because the estimates are compared three
cycles after R and D are taken. Since φ comes from every pacing path, a
reference that pauses or goes dark while it is still locked does not hold
the window back. The window moves on with R, and the paused path falls late
as it should. Without any pacing path φ is zero and the window sits on R.

The late edge is taken a little differently. Offsets are measured against
one path, the measuring path. That is the home path while it writes, and
otherwise the lowest-indexed writing path with an offset. The home path is
the reference in fixed latency, and in minimum latency the anchor of the
last placement, which is the latest path (``home_r``). The other
estimates carry the cadence jitter of the cycle in which their offsets were
taken, so one of them can run a word or two ahead of the measuring path's
own. Against that lead the measuring path would look late by another line's
jitter, and in minimum latency R would then hold for it, which at the full
accepted skew finds no room and puts it out of range. For the late edge we
therefore
count every estimate but the measuring path's two words lower (``guard`` − 2
lower when the guard is below 4), and call the result φlo. For example, with
the measuring path's estimate 3 words past R + D and another estimate 5
past, φ is 5 and φlo is 3. With the other estimate 6 past, φlo is 4.

While the measuring path writes it is therefore judged against its own
arrivals, and the guard absorbs the jitter (see `Cadence jitter`_). In
fixed latency the reference keeps a margin of exactly L, and in minimum
latency the latest path keeps the guard it was placed at. A measuring path
that pauses falls late at most two words after it would against φ, and
after eight quiet cycles another path measures. The early edge keeps
φ, since R itself follows the most advanced estimate.

The same two flags drive the alarm, ``o_in_window`` and the word valid flag,
so a path is never valid and alarmed, or invalid and quiet, for the window.
In fixed latency Rw is the reference's position less L, so the reference has
margin L exactly and a path later than it by s words has margin L − s. For
example, with L = 4,080 and a guard of 16, a path 4,064 words later is
inside, one 4,065 words later is out and alarmed, and L = 4,081 puts the
reference itself out.

R reads a pair as soon as Rw, taken from the same word positions as the
window check, has reached it, so at the read R is Rw or one word below it
while the paths write on the same cycles. Under cadence jitter R can run
ahead of Rw, as described under `Cadence jitter`_.
Besides the window, the pair at R must really be in the RAM when it is read.
The buffer write trails the run state by three or four cycles, so the hard
limits use the run state of the cycle before the check, which is exactly
what the RAM holds at the read: the pair written (write position at least
R + 2, ``i_ptr_lo``), not yet overwritten (at most R + DESKEW_WORDS,
``i_ptr_hi``), and R at or after the start of that run, confirmed by a lock.
While R keeps pace these limits hold wherever the window does, at any guard
of 2 or more (J + 2 or more under a cadence jitter of J words), so they only
gate validity. An overwritten pair also alarms.
Guards below 2 act as 2.

For example, with 512-word frames, word 37 of frame 1000 is position
1000 × 512 + 37 = 512,037 and sits at address 512,037 mod 4,096 = 37, the
high word of row 18. If path 2 has written up to 513,000 when Rw is 512,036,
its margin is 964, inside the window of 16 to 4,080 for a guard of 16.

A run is the stretch of pairs written one after another. A pair that does not
follow the previous one starts a new run at itself, and a pair of a frame
whose identifiers disagree (``i_locked`` high, ``i_id_ok`` low) ends the run
after itself, so none of its words and none before them is valid again. A
half pair (a relock between the two words) is never written. Provisional
writes from the aligner's presync count in the run, but the run is only
confirmed by a write made in lock, so a chain that never locks leaves nothing
valid.

Pauses
~~~~~~

A line can lose words in a pause that is shorter than the loss-of-signal
time, and the aligner then counts the words after the pause at the wrong
positions until its next word 0 check. In lock the aligner flags the first
word after a pause of eight cycles or more (``i_wr_gap``) and every word 0
that arrives at its counted position and agrees (``i_wr_confirm``). A pause
ends the run at the last word before it. The words after it start a
provisional run, which is never valid at R, and the path's next word 0 pair
decides:

* If word 0 is confirmed, the provisional run becomes a confirmed run that
  starts at the pause, and its words are valid like any others.
* If not, the words before that pair stay out for good, and the run stays
  provisional from the pair on, waiting for the next word 0.

A break or a new run ends a provisional run as it ends any other, so after a
loss (an early word 0 that breaks the run, bad frames, then hunt) the path
is invalid until it has locked again. A provisional word that R reads before
the confirmation stays invalid, because validity is decided at the read.

In minimum-latency mode without parity in force R does not read such a word.
The path flags the pair at R when it lies in a provisional run
(``o_provisional``), and R holds for a member with that flag exactly as for
a late member: only while the members' skew fits and the room check passes,
two words of D per held slot. The hold ends when the run is confirmed or
broken, or when the room runs out. The flag stays up for one cycle after the
confirmation, because the valid flag also waits for ``confirmed_d_r``, and
the read would otherwise leave one pair invalid. With parity in force, and
in fixed latency, nothing holds for a provisional run.

We keep the range of the run that a pause ended, and its words stay valid
at R. The range can end between the two words of a pair, so the path gives
the control one valid flag for each word of the pair at R. The range is
dropped when a confirmed run breaks (as the run itself is) and when a new run
starts behind its end. A confirmed run that followed on from the range, as
after a confirmed pause, extends it at the next pause, unless the run has
filled the buffer by then.

For example, take a path that is 140 words ahead of R and pauses for twelve
cycles between words 256 and 257 of frame s, losing nothing. Words up to 256
stay valid. In fixed latency, or with parity in force, R reads words 257 to
about 370 of frame s before word 0 of frame s + 1 arrives, so they leave
invalid, and the rest of the frame is read after the confirmation and leaves
valid. In minimum latency without parity R waits at word 257 for about 130
words until the confirmation, and every word leaves valid. Had five words
been lost, word 0 of frame s + 1 would arrive five words early and break the
run, the hold would end there, and the path would be invalid from word 257
of frame s until its relock, some five frames later.

The hold costs latency. Take the latest member at r = 1, at its guard, that
pauses for 1,000 cycles after word 200. R holds for 1,000 cycles as for a
late member, reads on to word 200 while the member writes its first 16
words, and then holds at word 201 until word 1 of the next frame is written,
another 297 words. The latency grows by 1,297 words, and in general by up to
the pause plus the rest of the frame. The slew down gives it back below
r = 1, but at r = 1 it finds no free slot, so the latency stays until the
next alignment. In fixed latency a pause loses nothing when the member's
margin after it is at least the distance to its next word 0 plus the guard.

Alignment
---------

Alignment starts when every enabled path is locked, or ``align_timeout`` ×
FRAME_WORDS cycles after the first lock, with the late paths left out. The
control takes one snapshot of every path's word position and run start and
then works one step per cycle:

#. It finds the latest locked path, counting only members when the member
   mask from the merge is known.
#. In minimum-latency mode the target is that path's position less the
   guard, and the latency D is the distance from the anchor (the latest
   path) to it. The anchor becomes the home path. In fixed-latency
   mode the anchor is the reference, or the lowest-indexed locked path with
   a stored offset, and the target is the anchor's position plus its offset
   less L = ``lat_frames`` × FRAME_WORDS + ``lat_words``. With neither,
   alignment waits.
#. R is placed at the next frame start at or after the target plus a lead
   of 2 × NUM_PATHS + 22 words, at most 32 (26 words at two paths, 32 at
   eight). The target is 2 × NUM_PATHS + 12 cycles old by then, and a
   pointer behind its target never catches up at one word per cycle, so R
   is placed ahead and waits. The ten words to spare let the late-member
   hold see the new R before its first row. The latency is set by D, not by
   where R starts.
#. Minimum latency also starts no earlier than the first frame that every
   path holds, among the paths whose skew to the latest fits the window.
   Fixed latency waits until the anchor holds the frame at R.
#. R never moves back over rows already delivered: a new start less than
   twice the buffer behind the old R is moved up to the old R's next frame.
#. A path whose word position moves off its count between the snapshot
   and the placement voids the snapshot if the placement considers it or
   it is the anchor. Its ``bl_deskew_path`` flags the word position
   (``o_relocated``) and, when the pair is complete, which can be cycles
   later below r = 1, the run start (``o_run_moved``), and either flag
   counts. The placement is dropped in that cycle and a new
   snapshot is taken in the next. A forward jump of the far end's sequence
   numbers reaches the longest line last, and that line's old position
   would otherwise be taken as the latest path and put R behind every path.
#. In fixed latency, a pair that is due while R still waits out the seven
   cycles after its placement means that R starts late, and at r = 1 it
   would never make up the slots. R and its target then move one frame on
   before any row leaves, and R waits for the anchor there.

Alignment is complete when the first row (word 0 of the frame at R) leaves,
and ``o_aligned`` then rises. After a line outage the first frame after
recovery is the same on every path, and in our tests this took at most two
frames after the last lock at the default size. In the formal build at
r = 1 it takes at most 63 cycles of the 64 in four frames, after far-end
restarts and after receive resets alike (``deskew_align_time_32``). Of
these, 15 are the settling of the last lock, about 16 the placement, and
the rest the lead, the rounding up to a frame start and the guard that R
waits out, less the words the latest path wrote meanwhile. With the lead
of 32 words of the default build the formal build took up to 69 cycles
after a receive reset, when the rounding added most of a frame.

Until the merge has given a member mask, every path counts as a member for
the holds and the member checks (``mask_empty_r`` in ``bl_deskew``). In the
first aligned frame R can therefore hold for the latest path when another
line runs ahead of it, as one does that catches up after its delay fell
while the receive side was in reset. The words in flight keep their old
delay, so such a line delivers one word per cycle until it has caught up,
two words in 25 cycles faster than the others at r = 23/25. An offset
taken while it runs ahead drifts by as much, and R, which follows the most
advanced estimate, leaves the latest path behind the guard.

Read cadence
------------

Every path with a stored offset gives an estimate of the anchor's word
position (its own word position plus its offset), and the most advanced
estimate of the paths that pace is used. A path that leads the others stops
pacing, as described under `Leading paths`_. R reads a pair whenever that
estimate has reached R + D. Each pacing path compares its own estimate with
R + D, and the pair is due when any of them is there, so the decision sees the word positions of three cycles
before the read request, the same ones as the window check. Reads happen in the buffer's read slots, one pair every other
cycle at most, so the rows leave at up to one per cycle. Because any locked
path with an offset keeps the estimate moving, losing, regaining, adding or
removing a path neither stalls nor jumps R, even while a dead line's loss of
signal is still being timed. Word positions are used here rather than pair
positions, because pairs give offsets that are a word off on odd skews.

The skews accepted are the same in both modes at any line rate:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Mode
     - Paths inside the window
   * - Minimum latency
     - Rw is placed at the latest path less the guard, so every path whose
       skew to the latest is at most DESKEW_WORDS − 2 × ``guard`` is inside
       (4,064 at 4,096 words and a guard of 16, 480 at 512 words)
   * - Fixed latency
     - Paths later than the reference by at most L − ``guard`` and earlier
       by at most DESKEW_WORDS − ``guard`` − L

This holds down to the 32-word buffer, where a guard of 4 accepts 24 words
of skew. At r = 1, 8 µs is 3,600 words. The table assumes that every path
writes on the same cycles. `Cadence jitter`_ gives what changes when they
do not.

Leading paths
~~~~~~~~~~~~~

A line whose delay falls while it keeps lock, behind an elastic buffer for
example, delivers faster than the others until it has caught up. Its word
position runs ahead while its offset stays, so its estimate runs ahead of
the others, and R would follow it and read words that the other paths have
not written yet. Such a path must stop pacing.

A path is writing when it has written a word in the last eight cycles
(``QUIET_CYCLES``). A pacing path p leads when it is writing and, for every
other writing pacing path q,

   Ep − Eq > ``guard_words``,

where E is the estimate and the difference is taken modulo the position
size as a signed number, and when either at least two other pacing paths are
writing or p has jumped and its one witness q has not (see `Two paths`_
below). In the next cycle a leading path loses its offset,
so it stops pacing. While it stays locked and inside the window it is not
measured again (``stopped_r``), so it cannot take R with it a second time.
Its words stay valid meanwhile, because they are written at their own
positions. Once it has been out of range or unlocked it is measured again
like any path without an offset, and a realignment clears the flags. The
reference loses its zero offset the same way and keeps a measured one until
it relocks or R is placed anew, so it comes back at its true distance to the
others.

For example, take three paths with equal delays at r = 3/4, fixed latency
L = 1,800 and a guard of 16. One line's delay falls by 3,334 cycles, so it
makes up a quarter of a word a cycle. Some 70 cycles later it is 17 words
ahead of the others and stops pacing. R has then run 17 words ahead of Rw,
and it waits until the others have caught up with it. The path's margin
grows until it passes DESKEW_WORDS − ``guard_words`` after about 9,100
cycles, and it goes out of range.

Before the path stops, R and, when the path is the pacing path, the window
run ahead of the others by up to ``guard_words`` + 6 words (the lead, the
three-cycle compare and a pair). A path whose margin is below
2 × ``guard_words`` + 6 words can therefore lose words without an alarm, or
be put out of range in fixed latency. In minimum-latency mode the latest
member sits at the guard, so it loses up to that many words once, and with
parity in force they are rebuilt.

In fixed latency a path that has paused in lock is no witness either, from
the first word after the pause (``i_wr_gap``) until its offset is taken anew
after an unlock, an alarm or a placement (``moved_r``). A pause can be a
rise of the line delay, and the path's estimate then lags by the pause for
good. Take eight paths at r = 1 whose delays all rise by 13 to 111 cycles
but the reference's. Each pauses once, and at the moment when the path with
the shortest pause is in its pause, every other writing path lags the
reference by 25 words or more. Counted as witnesses they would make the
reference lead, and R would then follow the others 13 words late. We do not
measure such a path again at once, because below r = 1 a line that only
stalled catches up after its pause, and an offset taken before that would
run ahead of the others. Its stale estimate can only lag, so it never takes
R with it.

No path leads in the three cycles after a placement. The compare stage
still holds estimates of the old offsets then, and against them the anchor
of the new placement, the reference in particular, would look far ahead.

A path that is not writing is no witness. A dark line stays locked until its
watchdog fires, and meanwhile its estimate falls behind by r words a cycle.
The flag of a path drops nine cycles after its last word, and the estimates
are three cycles old when they are compared, so a live path in step with it
can lead it by a guard of 5 or more only after that. Paths that go dark
together therefore never stop the one left, as long as the guard is at least
J + 5 under a cadence jitter of J words. With a smaller guard the path left
can be stopped, R then waits for the watchdog of the dark paths, and the
link realigns.

Two paths
~~~~~~~~~

With a single witness the two estimates alone do not tell which path moved,
so each path also checks its own cadence. At every word 0 pair that it
writes in lock, the path takes the period of its last frame in step and
predicts when its next word 0 pair is due, and where it will then be (one
frame further). When that time comes it compares its word position with the
prediction. A path more than ``guard_words`` past it has jumped, and the
flag (``o_jumped``) holds until the next check. A frame in step is one whose
check found the path within ``guard_words`` of the prediction, and only such
a frame updates the period, so a line that keeps delivering faster shows as
jumped at every check until it has caught up. A word 0 pair that arrives
before its check is still pending arms the next check from itself once the
pending one has run. A pause (``i_wr_gap``) drops the pending check and
clears the flag, and its frame does not update the period. After a lock the
period is first taken at the second word 0 pair and checked from the third.

For example, at r = 0.92 with a guard of 16 a frame takes about 556.5
cycles. A line that suddenly delivers one word a cycle writes 556 words in
that time, so its check finds it about 44 words past the prediction. If the
change comes late in a frame, the first check sees only part of that, and
the next check, one frame later, sees the whole frame's gain. Meanwhile the
other path is checked in step, so the first path leads as soon as it is
flagged and more than the guard ahead, and it stops pacing. R then waits
for the other path, and the latency comes back to the word.

The cases where the rule could be wrong are these.

* A dark path that is still locked writes nothing. It is no witness after
  ``QUIET_CYCLES``, and its own check comes due with the path behind its
  prediction, so it is never flagged. The live path keeps pacing.
* A paused or slow path is behind its prediction too, so it is never
  flagged, and the path ahead of it is only stopped if it has jumped itself.
  R therefore follows the path ahead, as it should.
* Both paths moving at once are both flagged, neither leads, and R follows
  the more advanced estimate as before.
* A path that relocks gets a new offset and starts its history afresh, so it
  is not flagged for three word 0 pairs. A path that locks while its line is
  already delivering faster takes the faster period as its own and is never
  flagged, so it can still take R with it.
* Slews and holds move R, not the paths, so they do not touch the check.
* Cadence jitter of J words can put a check up to about 4 × J words off,
  because the prediction comes from two earlier word 0 pairs. A path in step
  never leads its witness by more than J, so a false flag does harm only
  while the witness is more than the guard behind and writing, after a pause
  for example. R then follows the witness. The rule is sound while
  ``guard_words`` is more than 4 × J.
* A line that makes up no more than ``guard_words`` words in a frame period
  is never flagged, so at r = 1 nothing changes (a line cannot deliver
  faster) and a catch-up of less than the guard per frame still takes R
  with it in a link of two paths.
* In minimum-latency mode the rule is the same. Before the first check sees
  the jump, R runs ahead of the witness, which is usually the latest member
  at the guard, so R holds for it as a late member and the latency rises by
  the run-ahead instead. The slew down gives that back below r = 1.
* The parity path in force paces like a member and can be the mover or the
  witness. In a link of one data member and its parity path the data
  member's lanes are rebuilt from the parity path while either is out of
  range, so the cut is hitless.

Before the mover is flagged, R runs ahead of its witness by what the line
makes up until the check, at most two frame periods of it, plus the guard
and the six words above. At r = 0.92 that is about 89 + 22 words, and at
r = 3/4 about 341 + 22 words. A witness with less margin than that loses
words, or is put out of range in fixed latency.

Cadence jitter
--------------

Each line has its own valid cadence, so the distance between two paths'
write positions moves by a few words while they run, even at a constant
delay. We call the most it moves the jitter J, and the skew of a path is its
largest distance to the latest path. In the formal harness's tests the
writers keep path 1 between s − 2 and s words behind path 0, so J = 2.

Jitter costs room in two places.

#. Reads follow the most advanced estimate of the anchor, and every offset
   is taken from the word positions of one cycle, so it can be off by up to
   J from the distance a moment later. R can then run up to J words past
   the measuring path's own estimate. When the latest path measures, it
   sits at the guard against its own estimate, so its pair at R is only
   sure to be in the RAM when the guard is at least J + 2. With a smaller
   guard its word is invalid on some rows without an alarm.
#. In minimum-latency mode the latest path of the placement is the home
   path, so while it writes its margin does not move against the late edge.
   A latest path that is not the measuring path, because it has not written
   for eight cycles or because it locked after the placement, has its margin
   move by up to J against the late edge. It then dips below the guard now
   and then, and R holds for it as a late member. Every held slot adds
   two words to D, and the late flag reaches the decision five cycles after
   the hold, so the two read slots after the last hold that was needed hold
   as well. D ends up to 1 + 4 = 5 words above what the latest path needs,
   and every other path's margin moves up with it, to at most ``guard`` + s
   + 5. The latency is not given back while the latest path stays less than
   eight words past the guard, since the slew down waits for every path to
   be that far in.

In minimum-latency mode such a path is therefore inside under jitter when

   s ≤ DESKEW_WORDS − 2 × ``guard`` − 5 and ``guard`` ≥ J + 2.

The overshoot never pushes the earliest member out, because every held slot
first checks its room (see `Range, alarms and slews`_). When the earliest
member is not the pacing path, the check sees its lead on the pacing path up
to J words high, so the first bound is J words lower.

When the latest path is itself the measuring path, as it is after every
placement in minimum latency, and J is at most two words, nothing holds and
the full DESKEW_WORDS − 2 × ``guard`` is accepted, but the guard must still
be at least J + 2. Jitter beyond two words makes
the latest path late by the excess, which then costs room as in the second
case. In fixed-latency mode with the reference measuring, the limits of the
table stay as they are, under the same conditions.

For example, at the default size with a guard of 16, a path is inside up to
4,096 − 32 − 5 = 4,059 words of skew, still far above the 3,600 words of
8 µs, and the guard covers up to 14 words of jitter. In the formal build
(32 words) with a guard of 4 and J = 2, either path is inside at up to
24 words behind the other when both were in the placement, since the
latest path then measures. A latest path that locked after the placement
is inside at up to 32 − 8 − 5 = 19 words. The harness tests run path 1 up
to 19 words behind path 0 and path 0 up to 24 words behind path 1. In the
second, path 0 locks after the placement on some seeds and then needs the
hold at a skew above 19 words, which fails (see the README's known
issues).
With the guard of 2 of the other harness tests, path 1 at 28 words behind
is past both limits, and path 0 can be alarmed out of range for most of
the run.

Offsets
-------

A path's offset is the anchor's word position less its own, measured from
two word positions taken in the same cycle. Offsets are measured for every
locked path at each alignment, and also for any path that locks inside the
window while R runs. Both the measured path and the measuring path must be
writing, because a word position taken in a pause is stale by the pause.
An offset is dropped when its path unlocks, leaves the window or leads the
others, or when the check of the reference finds it early (see `Relocked
reference`_), and a path that led is measured again only after it has been
out of range or unlocked. In fixed-latency mode the reference's offset is
zero by definition until it leads, and measured from then on until it
relocks or the next realignment.

A jump of the far end's sequence numbers is the only thing that moves a
locked path's word position off its count. The path flags it
(``o_relocated``) in the cycle that the new position shows, and that path
leaves ``pace_set`` in the same cycle, so its new position never reaches
``lead_r``, ``phase_r`` or the measurement. From the next cycle it has no
offset and counts as stopped, like a path that led, and a relocated
reference loses its zero offset. Otherwise a jumped path would pace for the
four or five cycles that the lead check takes, and its estimate would push
the window's phase to its clamp. The latest path would then fall late and
be alarmed while it still held the old numbers, and the realignment would
come before the jump had reached it and place R from its old position.

The flag does not look at the lock, so a path that comes back after an
outage raises it too, with a first word that is written off its count, and
loses any offset it kept. Only a line that holds its words past the
watchdog and goes on at a word 0 comes back at its count, and then it is the
unlock alone that drops the offset (``deskew_relock_offset_held``).

Relocked reference
------------------

In fixed latency R must trail the reference by L, to a word, whenever the
reference is locked and writes steadily. A reference that relocks is at its
true position, whatever the other paths say, so it comes back with its zero
offset even when it had led before, and it does not count as a leader while
it is checked. A path that rides out a gap shorter than its watchdog does
not know that it lost words. It counts its words on from where it stopped
until its aligner finds the slip at a later word 0, and while the others
are down it paces R late by exactly the words it lost. At r = 1 R reads at
most one word per cycle, so it never makes them up. R can also be early, as
when the reference comes back on a longer line while the others paced R
at its old position.

The control therefore checks R against the reference after every placement
and every relock of the reference (``fresh_r``). Once R is aligned and the
reference has written steadily (locked for 16 cycles and written in the last
eight) for 16 more cycles, the check is done and the mark is cleared. Over
the last 12 of those cycles it compares, in every cycle:

* the reference's word position with R + D. With R on time and the
  reference pacing it is 1 or 2 words past at r = 1 and −1 to 2 words past
  at r = 15/16, so R is late when it is 3 or more words past in every cycle.
* every other pacing estimate with the reference's own. R follows the most
  advanced estimate, so it is early when some estimate is 2 or more words
  past the reference's in every cycle.

A late R is placed anew from the reference at L, as at any alignment. The
rows between the old and the new R are skipped, the frames from the
realignment on are marked as after any realignment, and ``o_evt_realign``
pulses once. An early R is corrected without a realignment. The offsets of
the paths that ran ahead are dropped and measured again against the
reference, so no pair is due until the reference has reached R + D. R then
waits by the words it was early, and nothing is marked.

Because the check asks for the lag in every cycle, the phase that the read
slots add never moves an R on time. Cadence jitter cannot make R look late
either, since the reference paces R itself while it writes. An offset taken
under jitter can run up to J words ahead of the reference (see `Cadence
jitter`_), and such a path can be taken as early. Its offset is then only
measured again, which costs nothing. A realignment places R exactly, so the
check after it finds R on time and no realignment follows another.

For example, take eight paths with reference path 2, L = 716 and a
watchdog of 256 cycles at r = 1. Every line is dark for 356 cycles and
comes back with shorter delays, so paths 0 and 7 see gaps of 245 and 254
cycles and keep lock, while the others relock. R had stopped with the
lines, and paths 0 and 7 then paced it 356 words late, the words they lost.
The reference's first steady cycles find it so, the link realigns once,
and the latency is back at L to the word. Path 0 is invalid at R until its
aligner has found the slip and it has relocked, some seven frames after the
gap, like any path that lost words. If the reference alone comes back on a
line 20 cycles longer, the other paths' estimates are 20 words past its own.
Their offsets are taken again, R waits for 20 words, and the latency grows
by 20 words to L behind the reference, without a realignment.

A reference that keeps lock while its line delay drops is not checked, so
it leads, loses its zero offset and goes out of range alone as described
under `Leading paths`_, and the latency stays.

Range, alarms and slews
-----------------------

Every locked, enabled path is judged at each read slot once it has been
locked for 16 cycles.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Action
   * - Earlier than the window
     - Out of range: alarm, words invalid, offset dropped
   * - Later, fixed latency
     - Out of range
   * - Later member, minimum latency, members' skew fits, room for the hold
     - R holds at once, each held slot adding two words to D, until the
       member's margin reaches the guard. Its lanes are invalid meanwhile.
       With parity in force it holds by at most ``guard_words`` words each
       time the member falls late
   * - Later member, no room for the hold
     - R runs on. Out of range once the hold has been refused in three read
       slots running
   * - Later member, parity in force, allowance used up, word 0 confirmed
     - Out of range until its margin is back at the guard
   * - Later member, skew does not fit
     - Out of range
   * - Later standby, minimum latency, every active member stays inside at
       the final R
     - R holds for one row at most once in every ``slew_rows`` rows
   * - Later standby, check fails
     - Out of range, so ``o_in_window`` stays low and the far end's add is
       refused. R is left alone.

A member is active while it is locked, judged and not out of range. The
standby check compares the standby with the earliest active member, so a
member that is down or out of range never holds a standby back.

A held slot moves every other path up by two words, so the member hold must
not push the earliest active member out at the top. The skew check alone
cannot ensure this, because the skew grows while a late member pauses or is
dark, and the check sees it some six cycles late. Before each held slot we
therefore check that the earliest active member would still be inside after
it:

   x + D + 2 ≤ DESKEW_WORDS − ``guard``,

where x is that member's word position less R + D + φ, so that x + D is its
margin against Rw. x comes from the word positions of the
skew trees and is some seven cycles old, but D is read from the registers of
the cycle after the last decision, so it is exact. When the check fails R
runs on, and a member that is still late three read slots later is out of
range. We wait the three slots because the late flag sees a hold five
cycles after it, and the hold overshoot would otherwise alarm a member that
has just caught up.

The member we hold for may itself be the one that ends up too high. A member
that is late or has not written for eight cycles resumes at the position its
offset gives, E − offset, and not at its last word, whether it only paused
or lost signal and relocks at the same delay. Its margin against Rw there is
D − offset, so for every such member with an offset we also require

   D + 2 − offset ≤ DESKEW_WORDS − ``guard``.

The bound (``own_room_r``) is loaded while the member has an offset and kept
when an alarm drops the offset, until the member unlocks. So once a dark
member has been refused its hold, a hold for another member cannot push it
out either. A member without an offset, such as one that has just locked
late, is not checked this way.

For example, in the formal build with a guard of 7, path 1 is the earliest
member, 6 words ahead of path 0 at the guard, so path 1's margin is 13 and
its offset is −6. Path 1's line goes dark. It stays locked for 256 cycles
and soon falls late, and R holds for it. The earliest active member is now
path 0, which alone would let D grow to 25 words. Path 1's own bound stops
the hold at D = 19, where it comes back at a margin of 25, the top of the
window. It is then alarmed while dark, relocks inside the window and is
valid again. With parity in force the capped hold ends the
same way when the member sits within the guard of the top.

For example, take eight members at r = 1 with a guard of 16, and path 7
3,964 words behind path 0 at the guard, so D is 16 and path 0's margin is
3,980. Path 7 pauses for 101 cycles without losing a word. R holds for it
until D reaches 116, where path 0's margin is 4,080, the top of the window.
Path 7 is then alarmed, and when it resumes its margin is 15 words, so it
stays out of range, while path 0 keeps every word. A relock of path 7 at
the same position ends the same way. Before the check the hold ran on until
the skew check failed, and path 0 left the window instead of path 7.

Lateness only counts once rows leave, because R waits ahead of every path
after it is placed. An out-of-range path is judged again at every slot and
comes back when its margin does. ``o_evt_oor[p]`` pulses once for every frame
read while path p is locked and out of range.

With parity in force a late member can hold R only by ``guard_words`` words
each time it falls late, because parity rebuilds its lanes and a dead line
should not stall the link until its loss of signal. Every member keeps an
allowance, which is set to the guard while the member is not late. Each held
slot takes two words from every late member, and a member with fewer than
two words left no longer holds R. R then runs on and the member's words are
invalid at R. The member comes back when its margin reaches the guard again,
which also refills its allowance, or it goes out of range when the members'
skew no longer fits, or it unlocks when its watchdog fires. A dead member
therefore costs at most ``guard_words`` words of latency, and the jitter of
a live one is still absorbed, since its margin returns to the guard after a
hold or two. Without parity the hold is not limited.

The allowance is also refilled while the member is unlocked, so a member
that locks or relocks while R runs can hold R by up to ``guard_words`` words
to reach the guard. A member that has used up its allowance and is still
late when the aligner confirms one of its word 0s (``i_wr_confirm``) is
marked overdue and goes out of range, so it is alarmed and software sees
it. We wait for the confirmation because a dead line writes nothing and a
line that lost words in a short gap writes at the wrong positions until it
relocks, and neither should be alarmed. The overdue mark is cleared when the
member is no longer late or unlocks.

For example, take a member at the guard that loses 34 words in a short gap.
Its words are counted 34 positions low, so it falls late and holds R by 16
words (a guard of 16), then breaks at its next word 0, hunts and relocks at
its true position, 16 words past the guard. Had R slewed down by 44 rows
while it hunted, it would relock 28 words late, use up its new allowance
and stay outside the window.

In minimum-latency mode the latency is also slewed down. In a read slot with
no pair due, D drops by one, at most once in every
``slew_rows`` rows, while every judged path keeps at least guard + 8 words of
margin, every enabled member is locked and judged, and no member is overdue.
A member that is down would otherwise relock late at its old position. It
has to leave the mask before its latency is given back. Because the extra row needs a free slot as well, the slew runs at
about one row in thirty at r = 15/16 with ``slew_rows`` = 16, below its
bound. At r = 1 there is no free slot and the latency stays.

Realignment
-----------

R is placed anew on ``cmd.realign``, on ``i_realign_req`` from the merge (no
member valid at R for two frames), when no path is left that can pace R
(every enabled path unlocked, out of range or without an offset), which
covers the loss of every path and a jump of the far end's sequence numbers
once it has reached every pacing path, and when no pair has been due for
2 × FRAME_WORDS cycles in a row while R is aligned and some pacing path is
writing, and when the check of the reference finds R late in fixed latency
(see `Relocked reference`_). The no-pair count (``starve_r``) clears in every
cycle in which no pacing path has written for eight cycles, because a
pause of every line at once leaves no pair due for as long as it lasts and
is no reason to realign. The no-pair rule is for every estimate lying
behind R + D, when R reads no row and the merge's rule never fires, and it
acts within about two frames. Rows still in the read pipeline are dropped,
so the next row out is word 0. ``o_evt_realign`` pulses once.

Restart of the receive side alone
---------------------------------

After a receive reset the paths start writing at the same moment but at
different points of the frame stream. The latest path must first reach the
first frame that the earliest path holds. In our test with 3,600 words of
skew at r = 1 this took 5.05 frames after the latest path's lock, which
exceeds the four-frame alignment target. No design can avoid it, and it is a
known limit.

Skew readout
------------

``o_skew[p]`` is path p's word position behind the earliest locked path,
taken when path p writes words 0 and 1 of a frame, and 0xFFFF while path p is
not locked. ``bl_deskew_skew`` finds the earliest path in a three-level tree
of registered picks, and the lock flags that gate the readout are delayed
with the tree, so a value always comes from the lock set that built it. A
path that has just locked reads 0xFFFF until its next frame. The interface
document gives the readout as a verifier checks it.

Timing
------

The read decision in ``bl_deskew_ctl`` depends on the lock flags of the
aligners and on the path enables in the same cycle, and used to be followed
by the 25-bit add of the target (R + D) in that cycle. We now keep the target
plus two and the target less one in registers beside it, so the decision
only selects one of three registers. The two neighbours are loaded from the
target in every cycle, which is enough because a decision never follows
another decision, a placement or a realignment in the next cycle.

Other paths of the control were cut in the same way:

* The fixed-latency reference is kept as one flag per path, loaded with the
  configuration, in front of the offset adds.
* The placement scan loads the margin and the member flag of the next path
  one cycle ahead, so its compare with the latest margin starts at a
  register.
* The offset measurement registers the pacing path's estimate of the
  anchor's position (its word position plus its offset, the sum that the read
  pacing uses) and the measured path's word position. Their difference is
  stored as the offset in the next cycle, as before.
* The placement loads the anchor's margin while it looks for the first
  common frame, and works out the fixed- and minimum-latency targets side by
  side before it picks one and adds the lead.

None of this moves an event by a cycle.

The window edges and the read position given to the skew unit take two
register stages. The first holds, per path, the word position less the
target and its offset of the cycle before (one 25-bit subtraction from
registers, the target less the offset being a register as well). The second
takes the highest of the clamped phases over the pacing paths, a 4-bit
thermometer per path, and adds it to R plus the guard, to R plus
DESKEW_WORDS − guard and to the target, each already in a register. For the
late edge the thermometer of every path but the measuring path is shifted
by its 2-bit slack, which is loaded beside the phase in the first stage
from a one-hot of the measuring path, so the second stage only gains a
3-way select per threshold. The read decision does not see any of it.
The valid flag of a phase (``phase_ok_r``) is the pacing flag of both
cycles before, so a path whose offset has just been stored joins the phase
only once its gap was taken with that offset. The gap of its old offset,
zero after a reset, would give a phase clamped at 11 words for a cycle and
put the late edge above the latest path.

The check of the reference takes three stages beside the pacing. The
reference's estimate is picked from the registered estimates, less 3 and
plus 2 words, into two registers. The first is subtracted from the target,
and every other estimate of the compare stage (``lead_d_r``) from the
second, one 25-bit subtraction per path between registers. The signs are
registered and collected over the window, and only the registered results
reach the realignment and the offset flags. The room of a
member at its own position is one 25-bit add per path while the offset is
kept, and one subtraction of D per path into a register, the same as the
room check of the earliest member. The decision gains one AND-OR over the
paths of registered flags, which runs beside the late member's OR.

In synthesis of the deskew alone at the default size, with the RAM macros,
the clock of 2,222 ps is met by the layout estimate (``make
synth-unit-bl_deskew``). The figures of the final RTL are in the
implementation document.

The parity work adds little to the decision. The parity mask is a register
that is ORed into the member mask. The capped hold adds one AND per path,
with a registered flag (the allowance is not used up), and the 8-bit
allowance count and the parity flag stay in the cycle before. The kept range
of a path adds three compares with R in parallel to the existing ones, ahead
of the same valid register. The flag that a member is down or overdue is a
register, so the slew down gains one AND input and a slew step can follow
an unlock by one cycle. The overdue flags add one OR term to the range
check in front of ``oor_r``.

The room check of the member hold adds the read position plus D to the skew
unit, delayed to meet the tree of the earliest active member, and one 25-bit
subtraction on each side of the tree output. In the control the room bound
less D (a three-input sum of registers) goes into ``room_r``, so the read
decision gains one AND input with a register and the refusal count of two
bits sits beside it.

The lead check of `Leading paths`_ adds one register stage beside the read
pacing. ``lead_guard_r`` holds each estimate plus the guard and one, loaded
from ``lead_r`` beside ``lead_d_r``, and ``beyond_r`` holds the sign of
every difference ``lead_d_r[p] − lead_guard_r[q]``. That is one 25-bit
subtraction between registers, like ``owed`` in front of ``ahead_r``, and
there are 56 of them at eight paths. The lead of a path is then an AND over
the other paths' flags, and it only clears the offset flag and sets
``stopped_r``, so the read decision itself gains no logic and still sees
``ahead_r`` alone. The reference's offset select gains one AND with
``ref_lost_r`` in front of the estimate add. The idle count of each path is
4 bits.

Synthesis of the unit alone at the default size gives these figures. In the
release the latest path starts at the write-stream ports, which the unit run
gives a port budget that the aligner's output registers do not need. With
parity it is the increment of R by two, from ``ptr_r`` back to itself, and
the write-stream paths into ``prev_valid_r`` follow at +22 ps. With the lead
check it is a write-stream path again, into ``prev_start_r``, and the
increment of R follows at +54 ps. The figures move by some 20 ps between
runs on small changes.

The hold at a provisional run adds one AND per path and one OR term beside
the late-member term in front of ``fast_hold``, all from registers. The
cadence check adds to each path three 16-bit counters, a 25-bit predicted
position and two 25-bit subtractions between registers, and its flag only
enters the lead term, so the read decision itself is unchanged. These two
changes have not been through synthesis yet.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Figure
     - Release 1.0
     - With parity
     - With the lead check
   * - Cells
     - 48,845
     - 53,002
     - 57,697
   * - Registers
     - 13,719
     - 14,457
     - 14,770
   * - Setup slack by the layout estimate (ps)
     - +9
     - +7
     - +9
   * - Latest path ends in
     - ``start_r`` of a path
     - ``ptr_r`` of the control
     - ``prev_start_r`` of a path

The lead check costs 4,695 cells, most of them the 56 subtractions, and its
latest path runs from ``ref_lost_r`` through the offset select, the estimate
add and the pacing path's select into ``meas_lead_r``, at +61 ps.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Meaning
   * - ``i_cfg``, ``i_cmd``
     - in
     - ``rx_path_enable``, ``deskew_fixed``, ``ref_member``, ``lat_frames``,
       ``lat_words``, ``guard_words``, ``slew_rows``, ``align_timeout``;
       ``realign``. They act at the next alignment, except the enables.
   * - ``i_wr_*``, ``i_locked``, ``i_id_ok``
     - in
     - Write streams and states from the aligners
   * - ``i_wr_gap``, ``i_wr_confirm``
     - in
     - Per path: first word after a pause, and a word 0 that confirms
   * - ``i_members``
     - in
     - Data member mask from the merge
   * - ``i_parity``
     - in
     - Receive parity field in force, from the merge
   * - ``i_realign_req``
     - in
     - Merge request to realign
   * - ``o_row_valid``, ``o_row_seq``, ``o_row_word``
     - out
     - One aligned row at R, in pointer order without gaps while aligned
   * - ``o_row_data``, ``o_row_path_valid``
     - out
     - Each path's word at R and whether it is valid
   * - ``o_aligned``
     - out
     - Alignment complete
   * - ``o_skew``, ``o_in_window``
     - out
     - Skew readout; locked, identifiers agree and margin inside the window
   * - ``o_evt_oor``, ``o_evt_realign``
     - out
     - Out of range, once per frame read; realignment

Tests
-----

``dv/unit/bl_deskew/tb_deskew.sv`` runs the aligners and the deskew behind a
transmit model and per-path delay lines with outages, pauses and lost words,
and stands in for the merge's realign rule (with the parity path counted as
a member). Every valid word is compared with what was sent at its
``{seq, word}``, and rows must follow one another without a gap.
``tb_deskew_first.sv`` beside it has lines that each keep a cadence phase of
their own, resets the receive side again and again and checks only the first
two aligned frames after each reset, where the member mask is still unknown.
All tests below pass in the simulator and in Verilator (the coverage build).

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Result
   * - ``deskew_random`` (4 and 8 paths, 512 and 32 words)
     - Random skews inside the window, then fixed latency: every path valid
       on every row
   * - ``deskew_dr3_window_4096``, ``_512``, ``_32``
     - At the limit (4,064, 480, 24 words) every word valid, no alarm. One
       word past and 40 past: alarm, path invalid, no wrong word
   * - ``deskew_window_edge_4096``, ``_512``, ``_32``
     - Fixed latency, reference at L = DESKEW_WORDS − guard and the last path
       at margin guard: both valid, no alarm. L one word more: the reference
       alone alarmed and invalid. The last path one word later: it alone
       alarmed and invalid
   * - ``deskew_first_frame``, ``_32``
     - Forty receive resets at 8 paths and thirty at the formal size, each
       with new random line delays (3 to 203 cycles at the default size) at
       r = 23/25 and a cadence phase of its own per path: every path valid
       with the word sent in every row of the first two aligned frames, no
       alarm and no realignment
   * - ``deskew_first_frame_catch_up``, ``_32``
     - The same with a receive reset of 10 to 200 cycles, one hundred times
       at 8 paths with one cadence phase for all and sixty at the formal
       size. The new delays apply to new words only, so a line whose delay
       fell catches up at one word per cycle while the paths lock and
       align. Every path valid in every row of the first two frames, no
       alarm and no realignment
   * - ``deskew_common_pause_32``
     - Minimum latency at r = 1, guard 7, watchdog 1,023 cycles, delays of
       3 to 11 cycles. Every line holds its words for 50 to 990 cycles at
       once, three times: no realignment, no alarm, every word valid
   * - ``deskew_align_time_32``
     - The same lines, six outages of the watchdog plus 232 cycles with a
       far-end restart at a frame boundary and six receive resets of 5 to
       16 cycles with 12 words of skew: aligned 56 to 63 cycles after the
       last lock, within the 64 cycles of four frames
   * - ``deskew_dr4_late_standby``
     - A standby 2,031 words later is slewed in, no member word lost
   * - ``deskew_dr4_early_fixed``
     - An earlier path comes in; one past the room is alarmed alone
   * - ``deskew_dr6_far_restart``
     - Sequence jump: realigned, every path valid again
   * - ``deskew_dr7_relock20``
     - 20 outages, reference late or away in some: latency identical
       (2,348 cycles each time), aligned at most 2 frames after the last lock
   * - ``deskew_dr10_restart_bound``
     - Receive restart at 3,600 words: 5.05 frames after the last lock
   * - ``deskew_r2_2_late_standby_refused``
     - Standby alarmed, kept out, latency unchanged
   * - ``deskew_r2_4_late_member``
     - R holds for a member 1,354 words late, no other member word lost
   * - ``deskew_r2_5_offset_on_lock``
     - A path that locked while R ran paces R alone and places it on
       realign, latency within one word
   * - ``deskew_r2_6_slew_down``
     - The latest path leaves: latency falls from 1,057 to 45 cycles, never
       faster than the bound, no member word lost, and the slew stops with
       the latest member 27 to 29 words ahead of the row out (guard plus
       eight, plus the three words of the read pipeline)
   * - ``deskew_skew_readout``, ``_8paths``
     - Skews of 97-word steps with the earliest path in the middle of the
       bus, one path down and then back, then skews of 3-word steps through
       six placements, where R waits ahead of every path: every path locked
       for two frames reads its distance to the earliest within two words,
       and the path down reads 0xFFFF
   * - ``deskew_active_members``, ``_8paths``
     - A member ahead of the window is out of range, and a standby half the
       window later than the other members is still slewed in with no
       member word lost
   * - ``deskew_gap_confirm``, ``_parity``
     - Pauses of 12 cycles without loss on a path 140 words ahead of R
       (between the words of a pair) and on the earliest path (before a
       pair), in fixed latency and in minimum latency with parity.
       Provisional words read before the next word 0 are invalid, those read
       after it valid, the two frames before each pause valid, no other path
       loses a word, the latency unchanged
   * - ``deskew_gap_hold``
     - The same in minimum latency without parity: R holds at the
       provisional run and every word of every path is valid. The latency
       grows by the distance to the next word 0 pair less the path's margin
       (130 cycles) and is slewed down afterwards
   * - ``deskew_gap_hold_long``
     - The latest of four members pauses for 1,000 cycles after word 200 at
       r = 1: no word invalid, no alarm, the latency grows by 1,298 cycles
       against 1,297 from the pause and the rest of the frame
   * - ``deskew_gap_hold_broken``
     - The same pause of 100 cycles with five words lost: the hold ends at
       the early word 0 (latency up by 390 cycles against 392), the member is
       invalid until its relock and valid after it, no other word lost
   * - ``deskew_gap_hold_room``
     - Two members 380 words apart in 512 words, the latest pauses for 12
       cycles: R holds by the 100 words of room, the provisional words read
       after that are invalid, the earliest member loses nothing and no path
       is alarmed
   * - ``deskew_gap_lost``
     - The same pauses with five words lost: invalid from the pause until
       the relock, the two frames before each pause valid, every path valid
       again after the relock
   * - ``deskew_parity_member``
     - The parity path 1,490 cycles behind the data members is placed as a
       member and valid from the first frame, then paces R alone with every
       data member down, with no realignment
   * - ``deskew_parity_capped_hold``
     - A data member goes dead with parity in force (``los_cycles`` 1,000):
       the latency grows by 19 cycles for a cap of 16 words (18 cycles at
       r = 15/16), then R runs on and the member's words are invalid
   * - ``deskew_released_hold``
     - The same without parity: R holds until the watchdog, and the latency
       grows by 987 cycles
   * - ``deskew_member_down_no_slew``, ``_noparity``
     - The latest member (about 380 cycles behind the others) is down for
       six frames and more, with and without parity: the latency never falls below its
       value before, and the member relocks without a hold and is valid
   * - ``deskew_parity_relock_hold``
     - With parity, a dead member uses up its allowance before its loss of
       signal, then relocks 28 cycles later: R holds for it again (latency
       85 to 100 cycles) and it is valid, with no alarm
   * - ``deskew_parity_relock_oor``
     - The same member relocks 100 cycles later: R holds by the cap once
       more, then the member is alarmed out of range, shows outside the
       window and stays invalid, with no other word lost
   * - ``deskew_pace_jump``, ``_ref``
     - Fixed latency L = 1,800, three paths at r = 3/4, a guard of 16. One
       path, and in the second test the reference, makes up 2,500 words at a
       quarter of a word a cycle. The latency dips by 22 cycles (R 17 words
       ahead) and comes back to within a cycle, the path goes out of range
       when it leaves the window, and the other two lose no word. Before the
       change the other two lost 1,926 and 4,265 words
   * - ``deskew_pace_two``, ``_parity``
     - Two paths, as two data members and as a member with its parity path.
       The reference is dark until its watchdog fires while the other leads
       it: latency to the cycle, no word lost. Then the other path makes up
       2,500 words at r = 3/4: it stops pacing, the latency dips by at most
       199 cycles and comes back to within a cycle, the path goes out of
       range, and the reference loses no word. Before the cadence check R
       followed the path (by 265 cycles for 200 words)
   * - ``deskew_hold_room_pause``
     - Minimum latency at r = 1, the latest of two members 380 words behind
       (512 words, 100 inside the limit) pauses for 97 cycles without losing
       a word: R holds by 100 words, no alarm, every word of the earliest
       member valid, both valid after the pause. Before the room check the
       hold ran to 198 words and the earliest member was alarmed and lost
       3,979 words
   * - ``deskew_hold_room_past``, ``_past_8paths``
     - The same pause of 101 cycles, one word past the limit (also eight
       paths at 4,096 words, 3,964 words of skew): R holds by 100 words, the
       late member is alarmed, outside the window and invalid, and no other
       member loses a word or is alarmed
   * - ``deskew_hold_room_relock``, ``_relock_past``
     - The latest member goes dark (watchdog 400 cycles) and relocks 97 and
       106 words later: alarmed while dark, then valid and quiet inside the
       limit, alarmed and invalid past it, and the earliest member loses no
       word
   * - ``deskew_ref_dark_fixed``, ``_32``
     - Fixed latency at L = DESKEW_WORDS − guard − 100 (27 words in the
       32-word build), the reference of two paths goes dark for good: the
       other path stays valid and inside the window, no realignment, latency
       unchanged
   * - ``deskew_ref_pause_min``, ``_32``
     - Minimum latency without parity, the reference the latest member 200
       words (1 word) behind, pauses of 8 and 175 cycles (8 and 6) without a
       lost word: every word of every member valid, no realignment
   * - ``deskew_ref_gap_parity``, ``_32``
     - The same with parity, the reference 3,600 (6) words behind loses 700
       (24) words in a gap shorter than its watchdog: no row with two lanes
       erased, no other word lost, no realignment
   * - ``deskew_fixed_phase``
     - Eight paths, fixed latency L = 622 with reference 5, six outages
       alternating between two sets of delays: latency the same to a cycle
       after every alignment
   * - ``deskew_seq_back``, ``_32``
     - The far end's sequence number jumps back by 172 (3,000) frames with
       no gap: realigned, then every path valid
   * - ``deskew_seq_back_split_pair``
     - Four paths at r = 3/4, minimum latency. The far end's sequence number
       jumps back by 172 frames, and the longest line (60 cycles, the others
       20 to 28) holds word 1 of the first frame at its new number for 3
       cycles, so that it writes word 1 two cycles after the realignment,
       while the placement is under way: one realignment, R at word 0 of the
       frame after the first one held at the new number, the latest path 21
       words ahead of the first row, every path valid with no alarm, and the
       latency 92 cycles against 91 before
   * - ``deskew_seq_jump_fwd``, ``_2``, ``_5000``
     - Eight paths on lines of 48 to 148 cycles, minimum latency, guard 16.
       The far end's sequence number jumps forward by 1,778 (2, 5,000)
       frames with no gap, three times: exactly one realignment per jump,
       R at word 0 of a frame that every path holds at its new number, the
       latest path 16 to 32 words ahead of the first row, then every path
       valid with no alarm and the latency unchanged
   * - ``deskew_seq_jump_fwd_sweep``, ``_32``, ``_512``
     - The same with the longest line one cycle longer at each of 40 (24 at
       two paths) jumps, so that its jump falls before, inside and after the
       placement that the other lines set off, on the default, formal and
       layout sizes
   * - ``deskew_seq_jump_fwd_fixed_long``, ``_short``
     - The same in fixed latency, L = 600, with the reference on the
       longest (shortest) line: the reference L to L + 16 words ahead of the
       first row and the latency unchanged
   * - ``deskew_fixed_outage_kept``, ``_8paths``
     - Fixed latency with reference 2, L = 716, two 356-cycle gaps on
       every line, the first with falling delays so that path 0 (and path 7
       of eight) keeps lock: latency unchanged to a cycle, one realignment
       at most per gap, every path valid once path 0 has relocked
   * - ``deskew_fixed_realign_pause``
     - Eight paths, reference 2, L = 716, r = 1. Twice, a realignment while
       every line but the reference's pauses for 13 to 111 cycles without a
       lost word, then a 356-cycle outage from row 64 (128) of a frame that
       paths 0 and 7 ride out in lock: latency that of the first alignment
       to a cycle after each, one realignment per outage, every path valid
       afterwards. Before the lead and relock checks were mended the
       latency grew by 14 cycles after the realignment and by 356 after the
       outage
   * - ``deskew_fixed_ref_late``, ``_early``
     - Four paths, reference 1, L = 600, r = 1. The reference alone loses
       signal and comes back on a line 10 cycles shorter (20 longer): the
       latency moves by exactly that, with one realignment (none), and every
       path is valid afterwards. Before, the latency stayed where it was
   * - ``deskew_relock_offset_held``
     - Four paths, reference 0, L = 600, r = 1. The line of path 2 holds its
       words from a word 0 for 320 cycles, past its watchdog of 256, so the
       path unlocks and relocks without losing a word on a line 320 cycles
       longer: the latency stays at 810 cycles throughout, also once the
       other paths have gone dark and path 2 paces R alone, and no other
       path loses a word
   * - ``deskew_relock_offset_two``
     - The same on paths 0 and 1 only, path 1 dark past its watchdog and back
       on a line 100 cycles shorter, with a single witness for the lead
       check: the latency stays at 810 cycles, and path 1 is valid alone
   * - ``deskew_dark_early_32``, ``_parity_32``, ``_512``
     - Minimum latency, guard 7, the earliest member 6 words ahead dark for
       468 cycles (as the parity path 14 words ahead, and at 512 words with
       a watchdog of 1,023 and 1,500 cycles dark): valid and inside the
       window within four frames of its relock, no realignment
   * - ``deskew_pace_alone``
     - Two of three paths dark at once: the third paces alone before and
       after their loss of signal, latency to the cycle, no word lost, no
       realignment. Without the writing condition R stops and realigns

The formal harness of the deskew also runs in the simulator with two paths,
16-word frames and a 32-word buffer, and checks every valid word against
what was written at R. Two of its tests sit on the jitter limits above with
a guard of 4 and J = 2, and check that every row after alignment has both
words valid: ``formal_sva_deskew_jitter_edge_late`` (path 1 up to 19 words
behind) and ``formal_sva_deskew_jitter_edge_early`` (path 1 up to 24 words
ahead). ``formal_sva_deskew_window_late_jitter`` puts path 1 up to 28 words
behind with a guard of 2, past both limits, and checks that every word of a
row is valid exactly when ``o_in_window`` showed the path inside at its
read. In the ``gaps`` task of the deskew proof the writers also flag pauses
and confirmed word 0s freely, and the proof shows that the kept ranges and
provisional runs never pass a word that the buffer no longer holds. Its
invariants bound the start of a kept range by the pairs that the RAM holds.
The other tasks have no pauses, and their invariants state that no run is
provisional and no range is kept.
