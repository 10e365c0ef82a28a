Receive alignment
=================

``bl_rx_align`` finds the member frame on one receive path and tags every
word with its place in the frame stream, ``{seq, word}``, so that the deskew
can write it at the right address. There is one instance per path. It
follows the content-identifier method of "Modeling of Synchronous Data
Streams Processing in the RPC Muon Trigger System" (sections III and VI):
every frame carries its own identifier, the receiver checks it against what
it expects, and a path whose identifiers disagree is switched off and counted
for as long as they disagree.

Pipeline
--------

A word goes through three registers. The first takes the line word. The
second classifies it: the FAS matches (bits 127:96), the ID CRC over bits
95:64 matches bits 63:48, and the index bits 74:72 of the MEMBER byte equal
the path index. A word with a good FAS and a good CRC is a *candidate*.

The CRC is taken over the 32 bits as they arrive, so it covers the far end's
failure report (RV, RT and RDEF) and the reserved bits 77:75 as well. Only
the index bits are compared with the path. The report changes from frame to
frame, and the reserved bits are not checked, so neither can disturb the
hunt or the lock. For example, path 3 accepts a word 0 with MEMBER 0xCB (RV,
RT and reserved bit 75 set, index 3) and refuses one with MEMBER 0x1C
(index 4), although the reserved bits of that one hold 3. The third stage runs the
state machine and drives the write stream, so ``o_wr_*``, ``o_locked`` and
``o_id_ok`` always belong to the same word, three cycles after it arrived.
The pause flag is taken beside the first register, so it travels with its
word.

States
------

Hunt
   Every word is looked at. The first candidate whose member index is ours
   becomes word 0 of a provisional frame, and we go to presync. Its words are
   written from that word on.

Presync
   We count words. At every frame start the word must be a candidate with our
   index and the sequence number of the last one plus one. The third such
   word in a row locks the path. Any miss sends us back to hunt from the next
   word, and writing stops.

Lock
   Every frame's word 0 is checked and the frame gets one verdict.

   .. list-table::
      :header-rows: 1
      :widths: 22 78

      * - Word 0
        - Action
      * - Good and in order
        - Written at the received sequence number, ``o_id_ok`` high.
      * - Bad (FAS or CRC)
        - ``o_evt_align_err``. The flywheel keeps the expected sequence
          number and the frame is written there. ``o_id_ok`` keeps its last
          value, because nothing could be read. The fourth bad frame in a row
          returns to hunt.
      * - Disagrees (good CRC, wrong sequence number or member index)
        - ``o_evt_id_mismatch``, ``o_id_ok`` low for the frame. The frame is
          written at the flywheel position and the next frame is checked
          against the received number plus one. The fourth in a row returns
          to hunt.

A return to hunt happens at a frame start, and the hunt starts with the word
after it, so a false lock on a payload copy of word 0 is not found again at
once: the real word 0 comes before the copy's next appearance.

Loss of signal is declared when ``i_los_cycles`` cycles in a row pass without
``i_rx_valid`` (0 turns the watchdog off). It pulses ``o_evt_los``, raises
``o_los`` until the next valid word and unlocks the path. A path with
``i_enable`` low is held in hunt and writes nothing.

Why disagreeing frames are written at the flywheel position
-----------------------------------------------------------

The deskew judges a path by its write position. If a disagreeing frame were
skipped, the position would stand still for a frame and the path would look
late. So the frame is written where the flywheel puts it, with ``o_id_ok``
low, and the deskew ends the path's valid run there: none of those words, and
none written before them, is passed on as valid. After a far-end restart the
first frame with the new numbers disagrees, the second is accepted, and the
write position jumps, which the deskew sees as a new run.

Words lost without a pause (a slip inside a frame) are not detected until
the next word 0. The line never drops words that way, and the merge checks
every frame's word 0 again at read time.

Pauses
------

A line that loses words without losing the signal goes quiet for a while
first. So in lock we flag the first word written after eight or more cycles
without ``i_rx_valid`` (``o_wr_gap``), and every word 0 that arrives at its
counted position with a good FAS and ID CRC, the expected sequence number and
our member index (``o_wr_confirm``, the "good and in order" row above). The
aligner itself carries on as before. It is the deskew that ends the path's
run at the pause and holds the words after it as provisional until the next
word 0 confirms them.

For example, with 512-word frames, a pause of twelve cycles after word 200
of frame 40 flags word 201. If nothing was lost, word 0 of frame 41 arrives
at its counted position and is confirmed. If five words were lost, the real
word 0 of frame 41 arrives as counted word 507. That is a candidate off the
frame position after a pause, so ``o_evt_align_err`` pulses and ``o_id_ok``
falls, and no word 0 is confirmed until the path has gone through hunt and
locked again. Seven quiet cycles flag nothing.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Dir
     - Meaning
   * - ``i_enable``
     - in
     - ``rx_path_enable[p]``
   * - ``i_los_cycles``
     - in
     - Loss-of-signal time in cycles, 0 off
   * - ``i_path_index``
     - in
     - Physical index p, compared with the index bits of MEMBER
   * - ``i_rx_valid``, ``i_rx_data``
     - in
     - Line word
   * - ``o_wr_valid``, ``o_wr_data``, ``o_wr_seq``, ``o_wr_word``
     - out
     - Word and its position, from the first candidate on
   * - ``o_wr_gap``
     - out
     - In lock, the word is the first after a pause of eight cycles or more
   * - ``o_wr_confirm``
     - out
     - The word is a word 0 in lock that agrees and is in order
   * - ``o_locked``
     - out
     - Path in lock
   * - ``o_id_ok``
     - out
     - Locked and the current frame's identifiers agree
   * - ``o_los``
     - out
     - Loss of signal declared, until the next valid word
   * - ``o_evt_frame``
     - out
     - Frame in lock with a good FAS and CRC
   * - ``o_evt_align_err``, ``o_evt_id_mismatch``, ``o_evt_los``
     - out
     - One pulse per bad frame, disagreeing frame, loss of signal

Tests
-----

``dv/unit/bl_rx_align/tb_rx_align.sv`` drives one path with frames built from
the specification's overhead layout and checks every word written in lock
against what was sent at that ``{seq, word}``. In every test the pause flag
of each write is compared with the idle cycles that the testbench put on the
line before that word, and a confirmed word must be this path's overhead
word, by its pattern, its ID CRC, its index bits and its sequence number.
The testbench computes every ID CRC with its own CRC function, not the
design's. Each test was run in the simulator and in Verilator (``--binary
--timing --assert``), and all pass.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - ``rx_align_lock``
     - Start in mid-frame with 30 % idle cycles, sequence wrap: two
       provisional frames written, lock at the third word 0, nothing missing,
       seven frame events for seven frames (also at 16 and 512 words)
   * - ``rx_align_unlock``
     - Three bad frames ridden through and counted, the fourth unlocks,
       relock after three good frames
   * - ``rx_align_r2_3_payload_fas``
     - Payload copies of word 0 at a fixed row: with a bad CRC, with a
       frozen sequence number, and with counting numbers that then freeze.
       The last case false-locks as expected and ends locked on the real
       frame start with every locked word correct
   * - ``rx_align_seq_jump``
     - A far-end restart: exactly one disagreeing frame, then the new
       numbers are accepted without an unlock
   * - ``rx_align_member``
     - Frames of another path never lock. A changed member index disables
       and counts each frame and the fourth unlocks
   * - ``rx_align_los``
     - A gap one cycle short of ``los_cycles`` does nothing, the full gap
       unlocks in the cycle it ends, a disabled path writes nothing
   * - ``rx_align_gap``
     - Seven quiet cycles are no pause. Twelve without loss flag one word,
       and every word 0 is confirmed. Twelve with five words lost flag one
       word, disable the path at the early word 0, and nothing is confirmed
       until the relock
   * - ``rx_align_report``
     - Every word 0 carries a random report and random reserved bits. Frames
       of another index never lock, also when the reserved bits hold our
       index. Our own frames lock at the third word 0, stay locked for 24
       frames with every word 0 confirmed and no error counted, and a wrong
       index in lock disables its frame and is counted (also at 16 words)
   * - ``rx_align_gap_report``, ``rx_align_seq_jump_report``
     - ``rx_align_gap`` and ``rx_align_seq_jump`` with a random report in
       every word 0
   * - ``rx_align_tod``, ``rx_align_tod_16``
     - TM in every word 0 with 20 % idle cycles, through the wrap. Exactly
       the time frames 256, 768, 1152 and 0 raise ``o_tod_arrival``, and not
       the frame that completes the lock, one with TM clear, a wrong index, a
       bad pattern or a sequence jump. Every strobe (in every test) comes
       with the time of its port cycle once the testbench delays its time by
       ``TOD_RX_STAMP_DELAY``

Time-of-day transfer
--------------------

Release 1.3 reads bits 77:75 as TM and TD, which the CRC already covers.
The aligner gains one output, ``o_tod_arrival``, high with ``o_wr_confirm``
when the confirmed word 0 has TM set and SEQ bits 6:0 zero. It comes with
the word's ``o_wr_seq``, three cycles after the word was at the port, which
is the delay ``bl_tod`` applies to ``i_tod`` for the arrival stamp. Every
instance must keep that depth.
