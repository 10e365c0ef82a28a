Striper (bl_stripe)
===================

``bl_stripe`` builds the member frames. It counts the words of each frame,
writes the two overhead words of every path, and then writes each payload
row from ``bl_gmp_map`` into the transmit FIFOs of all sending paths in the
same cycle, lane k to the member of rank k and the XOR of the data lanes to
the parity path, when the frame has one. Each line pulls its own FIFO
with its ready. A word is written only when every path that takes writes has
room, so the fullest FIFO paces the frames and all paths carry the same frame
at the same word.

Frames
------

A frame is word 0, word 1 and FRAME_WORDS − 2 payload rows. Word 0 is
written in the cycle of ``o_frame_start``, with ``o_frame_seq`` its sequence
number.

.. list-table::
   :header-rows: 1

   * - Word
     - Contents (layout of ``oh0_t`` and ``oh1_t``)
   * - 0
     - FAS, sequence number, MEMBER (RV and RT of the failure report, three
       zero bits, the physical path index p), RDEF of the report, ID CRC over
       bits 95:64, JC(s+1) with its CRC
   * - 1
     - JC(s) with its CRC, request message and response message with their
       CRCs, sampled when word 1 is written
   * - 2 to FRAME_WORDS − 1
     - lane of rank k for the member of rank k in the mask of JC(s), the
       parity word on the parity path of JC(s), stuff on a standby path

JC(s+1) is ``i_jc_next`` in the cycle of the frame start of s. The same value
goes to ``bl_gmp_map`` with ``o_map_jc_load`` in that cycle, and the first
frame's JC goes there in the first cycle after reset. Word 1 repeats the JC
that word 0 carried one frame earlier, so membership changes exactly where
JC(s) changes its mask. The lane map is taken from JC(s) one cycle after the
frame start, which is in time because two overhead words come first. The
parity field is taken from JC(s) in the same cycle.

The sequence number counts up from 0 after reset and wraps at 2^16. A
``seq_preset_load`` command loads ``cfg.seq_preset`` into the next frame
start. A command in the cycle of a frame start therefore leaves that frame
alone and numbers the one after it.

Failure report
--------------

``i_report`` is this end's own report from the merge (RV, RT and RDEF). It
is sampled once per frame, at the clock edge that fixes the frame's
sequence number: the edge that writes the last word of the frame before,
or the first edge out of reset for the first frame. Every sending path then
carries that one value in word 0, whatever ``i_report`` does until the
word is written. Word 0 can wait for room in the FIFOs after that edge, and
the report does not change while it waits. For example, a report that
changes in the cycle after the last word of frame s is written reaches the
line in frame s + 2, not in frame s + 1.

The ID CRC of every path covers the sequence number, the report and the
path's own index. We register the CRC of the next sequence number and the
report, with the index bits at zero, at the same edge. The CRC is linear,
so each path's CRC in the word-0 cycle is that register XOR a constant of
its index, and no XOR tree is left in front of the FIFO writes. The
sequence number's increment is kept in a register of its own, so the CRC
register's input is a choice between that register and the two preset
sources, followed by a CRC over 26 variable bits. An adder in front of the
CRC made this the unit's longest path in synthesis. The assertion ``a_word0_report`` recomputes the full ID CRC of every word 0
written, with ``bl_pkg::oh0_id_crc``, and checks its report fields, and
``a_report_at_turn`` checks that the sampled report changes only at the
sampling edge.

A member in force sends whatever its ``tx_path_enable`` bit. A member that
was not sending when its JC was taken joins at the next frame start like an
added path, so the far end misses its first frames. A path that is enabled
but neither a member nor the parity path is a standby path and sends frames
with stuff payload.

Path states
-----------

.. list-table::
   :header-rows: 1

   * - State
     - Writes
     - Valid
     - Leaves for
   * - OFF
     - no
     - low
     - WAIT when enabled
   * - WAIT
     - from the next word 0
     - low
     - FILL at a frame start, OFF when disabled
   * - FILL
     - yes
     - low
     - RUN with the fill of the fullest running path, OFF when disabled
   * - RUN
     - yes
     - high when not empty
     - STOP when disabled, DRAIN when disabled as the last word of a frame is
       written, DROP on underrun or stuck
   * - STOP
     - until the frame ends
     - high when not empty
     - RUN when enabled again, DRAIN when still disabled as the last word of
       the frame is written, DROP on underrun or stuck
   * - DRAIN
     - no
     - high when not empty
     - OFF when empty
   * - DROP
     - no
     - low
     - PARK when its ``tx_path_enable`` bit is clear
   * - PARK
     - no
     - low
     - WAIT when its ``tx_path_enable`` bit is set

DROP and PARK read the ``tx_path_enable`` bit itself, not the enable that a
member or the parity path in force holds high, so a dropped member or parity
path also comes back only when software clears and sets its bit. It then
joins at a frame start like any other path.

The FIFO of a path is held in reset in OFF, DROP and PARK, so a dropped path loses
the rest of its frame at once. A joining path starts with word 0 of a frame
and raises valid holding exactly as many words as the fullest running FIFO,
or a full FIFO if none runs (see "Joining" below). A path
disabled while running finishes the frame being written, empties its FIFO
and then stops. The enable is looked at in every cycle up to the one that
writes the last word of the frame, and only its value there decides. For
example, a standby path whose enable is cleared at word 100 and set again
at word 300 of the same frame stays in RUN and never leaves a gap on its
line, while one whose enable is still clear at word FRAME_WORDS − 1 stops
after that frame and, once enabled again, joins at a later frame start with
a fresh fill.

Each FIFO is ``bl_fifo_flop`` of 32 words of 128 bits, the largest array
that stays in flops. A running path whose FIFO is full while another running
path has four words or fewer is stuck. It is dropped, ``o_evt_stuck``
pulses, and it stays out until its enable is cleared and set again.
Because every running FIFO takes the same writes and the mapper offers a row
in every cycle, a path k words behind the others holds k words more than
they do and is the first to fill, whatever the steady fill, so it is dropped
once k reaches 32 − 4 = 28 and may fall behind by at most 27 words. The
four words cover the two cycles that the drop takes. In a
200-frame run of the unit testbench at r = 0.871 with 8 % line holds, the
largest spread between running FIFOs was 12 words.

A running path whose FIFO is empty while its line is ready has underrun. It
is dropped at once and ``o_evt_underrun`` pulses. The assertion
``a_no_underrun`` makes this a failure in simulation. The underrun test
builds with ``BL_STRIPE_UNDERRUN_TEST`` to check the drop instead.

``o_evt_frame_tx[p]`` pulses when the line takes word 0 of a frame, so a
frame that is cut later still counts as started.

Joining
-------

A joining FIFO gets every write that the running FIFOs get from its word 0
on, but it pops nothing while it fills, and its valid only rises in the cycle
after we release it. We therefore release it in the cycle in which its fill
equals the fullest running fill less that path's pop in the same cycle. Both
then take the same write at the edge, and from the first cycle of valid the
joiner holds exactly the words of the fullest running FIFO. The pop only
chooses between two thresholds. The joiner needs the full fill when some
fullest path keeps its word in the cycle, and one word less when every
fullest path pops.

For example, take path 0 running at a steady fill of 20 words, with its
line pulling and a row written in every cycle. In the cycle in which the
joiner holds 19 words, path 0 pops, so the joiner is released. Both are
written at the edge and hold 20 words, and from then on they pop the same
row. Released at 20 words instead, the joiner would hold 21 after the edge,
one more than path 0, and the next joiner would match that.

The rule holds for any cadence. Where the lines share one cadence, every
sending path offers the same word of the same frame in every cycle, however
often paths rejoin. Where they do not, the joiner starts with the fill of the
fullest running path, so it is never fuller than the running paths and has
as much margin against underrun as the best of them. The joiner's fill gains
on the fullest fill by at most one word per cycle, so the release always
finds the equal fill. The exception is a fullest path that stops running
while another path fills, after which the joiner can start fuller than the
paths that are left.

The fullest fill is taken over pairs of paths and then as a tree, because a
chain of eight compares missed the clock in synthesis. It is taken in the
cycle itself and not registered, because a fill one cycle old would release
the joiner one word too full.

Parity path
-----------

When JC(s) has PV set, path PIDX is the parity path of frame s. In every
payload row it carries the XOR of the row's Na data lanes, where Na is the
number of members in the mask of JC(s). Stuff entities are included, because
they are ordinary lanes to the XOR, and the mapper's lanes Na and above are
left out. For example, with the mask 0x0B (paths 0, 1 and 3, so Na = 3) and
PIDX 2, a row puts lane 0 on path 0, lane 1 on path 1, lane 2 on path 3 and
the XOR of lanes 0, 1 and 2 on path 2. The overhead words of the parity path
are those of any path, with its own MEMBER index.

The parity word is formed in the row stage from the mapper's registered row,
with one XOR tree of three levels for eight lanes, and is written to the
parity FIFO in the same write as the members' words. It sits beside the lane
multiplexer of the members, so the stage stays at a few gate levels, and the
path from the FIFOs to ``o_tx_data`` is the same as without parity.

The parity path follows the rules of any sending path, with these points
to note:

* The parity path in force sends whatever its ``tx_path_enable`` bit, like
  a member in force. When it is dropped for underrun or as stuck, it comes
  back like any dropped path once software clears and sets its bit.
* Before the frame S that adds it, the future parity path is a standby and
  sends stuff. A commit is refused when that path is not enabled, so in
  normal use it is already running when S comes.
* From the frame S that removes or moves the parity, the old parity path is
  a standby and sends stuff until software disables it. If its enable is
  already clear, it sends frame S and stops after it.

Two assertions cover the parity. ``a_parity_apart`` fails when the parity
path of the current JC is not a built path or is one of its data members.
``a_parity_word`` compares every payload word written to the parity FIFO
with an XOR of the row that it forms from the JC, not from the lane map.

Verification
------------

The testbench ``dv/unit/bl_stripe/tb_stripe.sv`` plays ``bl_gmp_map`` (a row
every cycle, each entity named by frame, row and lane, poison above the
member count), ``bl_gmp_ctl`` (JC(s+2) at a random cycle in the first half
of frame s) and ``bl_resize`` (new messages at each frame start), and runs
each line at one long-term rate with a random phase and random held cycles.
With ``+shared_cadence`` every line takes the ready of line 0 instead.
Every word taken by a line is compared with the reference model's
``build_member_frame``, except the payload words of a parity path, which the
testbench compares with its own XOR of the lanes it drove for that row.
In word 0 the testbench puts the report it drove at the sampling edge of
the frame into bits 79, 78 and 71:64 and computes the ID CRC with its own
CRC function. The report tests move ``i_report`` in 30 % of the cycles and
fail unless some word 0 carried a non-zero report and some frame's report
moved between the sampling edge and its word 0, so the sampling point is
really tested. The other tests keep the report at zero.
A path must start every stream with word 0 of a known frame. The testbench
also checks the mapper hand-off of each JC, the sequence numbers, and the
frame, underrun and stuck events.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - stripe_frames_8p, 4p, 2p, 1p
     - 20 frames at r = 0.92 with 4 % holds
   * - stripe_frames_2p_16, 8p_16
     - 150 frames of 16 words
   * - stripe_full_rate, stripe_slow_line
     - r = 1 without holds, r = 0.6 with 20 % holds
   * - stripe_switch
     - sequence 6 adds standby paths 4 and 5 as members
   * - stripe_switch_shrink
     - sequence 5 drops four members, path 7 is a member but not enabled
   * - stripe_switch_16
     - sequence 40 moves the members from paths 0 to 3 to paths 4 to 7
   * - stripe_seq_preset
     - preset to 65,533 and through the wrap
   * - stripe_dr5_join, stripe_dr5_join_2p_16
     - a path added under traffic never underruns and sends whole frames
   * - stripe_dr5_stuck, stripe_dr5_stuck_4p_16
     - a line stops pulling, is dropped once and alarmed, the others never
       underrun, and the path rejoins after it is disabled and enabled again
   * - stripe_disable
     - a path disabled under traffic stops after a whole frame
   * - stripe_disable_withdrawn, stripe_disable_withdrawn_2p16
     - a standby path's disable withdrawn within its frame: the path joins
       once and sends every frame
   * - stripe_disable_late
     - the disable is withdrawn only in the next frame: the path stops after
       a whole frame and joins a second time
   * - stripe_underrun
     - rows withheld, every path underruns and stops
   * - stripe_reset
     - reset in mid-traffic, then a full restart
   * - stripe_join_drain, stripe_join_drain_steady, stripe_join_drain_4p_16
     - a path joins while a draining path that is not running holds a fuller
       FIFO: valid rises in the cycle in which the slowest running line has
       taken every word before the joining frame, and its frames then stay
       aligned with the others
   * - stripe_rejoin, stripe_rejoin_shared, stripe_rejoin_slow,
       stripe_rejoin_2p_16
     - standby paths are disabled and enabled again in turn next to a member
       on path 0 (3 frames off and 4 on, 6 and 8 at 16 words), under one
       cadence at r = 1, r = 0.92 with 4 % holds and r = 0.6 with 20 % holds.
       Every rejoining FIFO holds exactly what the fullest running FIFO holds
       when valid rises, and every line sends the same word as path 0 in
       every cycle. stripe_rejoin makes 37 rejoins
   * - stripe_rejoin_apart
     - the same with a cadence of its own on every line, at r = 0.871 with
       8 % holds
   * - stripe_rand_init
     - random initial state
   * - stripe_parity_8p
     - seven members and the parity on path 7
   * - stripe_parity_sweep_8p, 4p, 2p_16, 8p_16
     - every path takes the parity for two frames in turn, over random
       members
   * - stripe_parity_on_off, stripe_parity_on_off_2p_16
     - the parity is added at one frame and removed at a later one, and the
       path sends stuff before and after
   * - stripe_parity_removed
     - the parity path is disabled while in force and stops after the frame
       that removes the parity
   * - stripe_parity_disable
     - the parity path is disabled and keeps sending
   * - stripe_parity_ready, stripe_parity_ready_4p_16
     - the parity line holds its ready in 25 % of its cycles, the others in
       4 %, at r = 0.7
   * - stripe_parity_stuck, stripe_parity_stuck_4p_16
     - the parity line stops pulling, is dropped once and alarmed, stays
       out, and the others never underrun
   * - stripe_parity_join, stripe_parity_join_2p_16
     - a path joins under traffic and takes the parity a few frames later
   * - stripe_report_8p, 2p_16, 1p_16
     - every word 0 of every sending path carries the report sampled for its
       frame, under a correct ID CRC
   * - stripe_report_slow
     - the same at r = 0.6 with 20 % holds, so word 0 often waits after the
       sampling edge
   * - stripe_report_preset, stripe_report_preset_turn
     - a sequence preset at a frame start and at the sampling edge itself,
       through the wrap, with the report in the CRC
   * - stripe_report_reset, stripe_report_join, stripe_report_parity_8p_16
     - reset in mid-traffic, a joining path and the parity sweep with a
       moving report
   * - stripe_tod_8p_16, 2p_16, 1p_16, stripe_tod_preset
     - TD, TM and the time path change in most cycles. Every word 0 carries
       the TD of its turn under the ID CRC and TM only on the time path of a
       time frame, ``o_tod_depart`` follows each handshake of a word 0 with
       TM by one cycle, ``o_turn_seq`` is the frame's sequence number, and
       the paths of ``o_tod_sending`` are exactly those that send the word 0
   * - stripe_tod_join_4p_16, stripe_tod_disable_16, stripe_tod_stuck_4p_16,
       stripe_tod_parity_16
     - the same with a path that joins, one disabled and one dropped as
       stuck next to a time frame, and with a parity path. A stuck path may
       be named and then send nothing

All 65 pass with ``make test TESTS='stripe*'``.

Time-of-day transfer
--------------------

Release 1.3 adds the ports of ``bl_tod`` (time-of-day unit note). At the
turn the striper also gives ``o_turn_seq``, the sequence number that the
turn fixes, and ``o_tod_sending``, the paths that will write that frame,
and it samples ``i_td``, ``i_tm_valid`` and ``i_tm_path`` beside the
report. TD goes into word 0 bits 76:75 of every sending path and into the
registered ID CRC like the report. TM goes into bit 77 of path ``i_tm_path``
only, and its share of the CRC is one more constant XORed into that path's
word 0. ``o_tod_depart`` pulses one cycle after the line takes a word 0
with TM set, in the same way as ``o_evt_frame_tx``.

The striper sets TM only when the turn fixes a time frame (SEQ bits 6:0
zero), so ``i_tm_valid`` may stay high for a whole multiframe. A path counts
in ``o_tod_sending`` when the state it takes at the turn's edge writes the
next word 0: an enabled path that is off, waiting, filling or running
without an underrun or a stuck line, and a parked path whose own enable bit
is set. A path that is dropped after the turn but before its word 0 is
written is still named, and its multiframe then has no departure stamp.
