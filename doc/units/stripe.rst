Striper (bl_stripe)
===================

``bl_stripe`` builds the member frames. It counts the words of each frame,
writes the two overhead words of every path, and then writes each payload
row from ``bl_gmp_map`` into the transmit FIFOs of all sending paths in the
same cycle, lane k to the member of rank k. Each line pulls its own FIFO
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
     - FAS, sequence number, member index p (the physical path), reserved 0,
       ID CRC of sequence and member, JC(s+1) with its CRC
   * - 1
     - JC(s) with its CRC, request message and response message with their
       CRCs, sampled when word 1 is written
   * - 2 to FRAME_WORDS − 1
     - lane of rank k for the member of rank k in the mask of JC(s), stuff on
       a standby path

JC(s+1) is ``i_jc_next`` in the cycle of the frame start of s. The same value
goes to ``bl_gmp_map`` with ``o_map_jc_load`` in that cycle, and the first
frame's JC goes there in the first cycle after reset. Word 1 repeats the JC
that word 0 carried one frame earlier, so membership changes exactly where
JC(s) changes its mask. The lane map is taken from JC(s) one cycle after the
frame start, which is in time because two overhead words come first.

The sequence number counts up from 0 after reset and wraps at 2^16. A
``seq_preset_load`` command loads ``cfg.seq_preset`` into the next frame
start. A command in the cycle of a frame start therefore leaves that frame
alone and numbers the one after it.

A path whose bit is set in the JC mask but whose ``tx_path_enable`` bit is
clear is still given its lane, and its words are dropped. The far end sees
that member as lost. A path that is enabled but not in the mask is a standby
path and sends frames with stuff payload.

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
     - RUN at the fill of the fullest running path, OFF when disabled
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
     - OFF when disabled

The FIFO of a path is held in reset in OFF and DROP, so a dropped path loses
the rest of its frame at once. A joining path is released once its FIFO holds
as much as the fullest running path, or when full if none runs, so it starts
with word 0 of a frame and with the same margin as the others. A path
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
pulses, and it stays out until its enable is cleared and set again. The line
cadences may therefore drift apart by up to 28 words before a path counts as
stuck, and the four words cover the two cycles that the drop takes. In a
200-frame run of the unit testbench at r = 0.871 with 8 % line holds, the
largest spread between running FIFOs was 12 words.

A running path whose FIFO is empty while its line is ready has underrun. It
is dropped at once and ``o_evt_underrun`` pulses. The assertion
``a_no_underrun`` makes this a failure in simulation. The underrun test
builds with ``BL_STRIPE_UNDERRUN_TEST`` to check the drop instead.

``o_evt_frame_tx[p]`` pulses when the line takes word 0 of a frame, so a
frame that is cut later still counts as started.

Verification
------------

The testbench ``dv/unit/bl_stripe/tb_stripe.sv`` plays ``bl_gmp_map`` (a row
every cycle, each entity named by frame, row and lane, poison above the
member count), ``bl_gmp_ctl`` (JC(s+2) at a random cycle in the first half
of frame s) and ``bl_resize`` (new messages at each frame start), and runs
each line at one long-term rate with a random phase and random held cycles.
Every word taken by a line is compared with the reference model's
``build_member_frame``, and a path must start every stream with word 0 of a
known frame. It also checks the mapper hand-off of each JC, the sequence
numbers, and the frame, underrun and stuck events.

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
       FIFO: valid rises when the joiner's fill reaches the running paths'
       fill (within 4 words), and its frames then stay aligned with theirs
   * - stripe_rand_init
     - random initial state

All 28 pass with ``make test TESTS='stripe*'``.
