Merge (bl_reasm)
================

The merge takes the aligned rows that the deskew reads at its pointer R, one row per cycle
at most, with every path's word and a valid flag per path. From rows 0 and 1 of each frame
it reads the overhead of every path, checks each path's identifiers against R and votes the
frame's JC. It then merges the payload rows so that lane k holds the member of rank k of
the voted mask, flags the lanes whose word cannot be trusted, and hands the frame's JC to
the demapper with the first payload row. It also passes the far end's resize messages on
once per frame and asks the deskew to realign when the members have gone.

Identifier check
----------------

At row 0 a path passes when its word is valid, the FAS matches, the ID CRC over bits 95:64
is good, the sequence number equals the sequence number of R and the member index equals
the path index. The result holds for the whole frame. A path that fails is invalid for the
frame: its copies do not vote, its messages are not used and its lanes are flagged. A valid
word that fails pulses ``o_evt_id_bad`` for that path, while an invalid word is already
counted by the alignment or the deskew and pulses nothing here.

JC vote
-------

Frame n carries JC(n + 1) as its new copy in word 0 and JC(n) as its repeat copy in word 1.
The vote of JC(n) takes every good copy among the paths that passed the identifier check,
members and standby paths alike:

* the new copies read at row 0 of frame n − 1, kept for one frame and used only if the
  next row 0 is frame n,
* the repeat copies read at row 1 of frame n, from paths whose row-1 word is valid.

A copy is good when its CRC matches. Good copies that disagree make the frame JC lost, and
so does the absence of any good copy. We
vote bitwise: the OR of all good copies and the OR of their complements may not share a
set bit, and the OR is the vote. A voted JC that names a path this end has not built, or
whose Cm exceeds the P of its mask, cannot be demapped and is treated as lost as well. A
lost frame keeps the previous frame's JC and mask and is reported with
``o_pay_jc_lost``. Every copy that fails its CRC on a path that passed its identifiers
pulses ``o_evt_jc_crc_err``, so a path can count two per frame.

For example, if every repeat copy of frame n is hit but the new copies of frame n − 1 were
good, JC(n) is voted from those alone. If in addition all new copies of frame n − 1 were
hit, frame n is JC lost.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Work
   * - t
     - row 1 of frame n in the input register: repeat copy and message CRCs
   * - t + 1
     - bitwise vote of the new and repeat copies, choice of the far-end messages
   * - t + 2
     - usability of the voted JC, lane order table, realignment watch, ``o_members``
   * - t + 3
     - row 2 of frame n merged at the earliest
   * - t + 4
     - row 2 of frame n on ``o_pay_*`` with ``o_pay_first`` and the frame's JC

The payload rows wait two registers so that the lane order is ready when row 2 reaches the
merge, which makes the payload latency four cycles from ``i_row_valid`` to
``o_pay_valid``. Rows leave in the order and with the gaps they came in. A frame is followed
from its row 0 for as long as the pointer advances without a gap. Rows of a frame entered
part-way, as after a realignment that does not land on row 0, are dropped, because the
demapper counts its rows from the first payload row.

Merge
-----

Lane k below the member count Na takes the word of the path of rank k in the frame's mask
and is flagged when that word is invalid or its path failed the identifier check. Lanes at
and above Na carry the stuff entity, unflagged. ``o_pay_jc`` changes only with
``o_pay_first`` and holds for the whole frame. ``o_pay_jc_seq`` changes with it and
names the frame whose vote gave that JC, which is an earlier frame after a loss. The
register block reads its Cm, mask and sequence number from these outputs, so a read
never mixes two frames.

Far-end messages and realignment
--------------------------------

``o_far_frame`` pulses once per frame, two cycles after row 1 enters. With it the request and
response channels each carry the message of the lowest-indexed path that passed the
identifier check, has a valid row-1 word and whose copy of that channel passed its CRC.
The ok flag is low when no path qualifies.

A frame is dead when no path of its mask passed the identifier check. Two dead frames in a
row pulse ``o_realign_req`` for one cycle, and the count starts again. While the mask is
empty, as before the far end commits a container, any path counts, so healthy standby
frames do not set off a realignment every other frame.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``i_row_valid``, ``i_row_seq``, ``i_row_word``
     - in
     - An aligned row at R = {seq, word}
   * - ``i_row_data``, ``i_row_path_valid``
     - in
     - Every path's word at R and whether it is valid
   * - ``o_pay_valid``, ``o_pay_first``, ``o_pay_seq``
     - out
     - A payload row, the frame's row 2, and the frame's sequence number
   * - ``o_pay_data``, ``o_pay_err``
     - out
     - Lanes in rank order and their error flags
   * - ``o_pay_jc``, ``o_pay_jc_lost``, ``o_pay_jc_seq``
     - out
     - JC in force for the frame, whether the vote lost it, and the frame that
       carried it
   * - ``o_members``
     - out
     - Mask of the JC in force, from the cycle after the vote
   * - ``o_realign_req``
     - out
     - One-cycle pulse after two dead frames
   * - ``o_far_frame``, ``o_far_req_msg``, ``o_far_req_ok``, ``o_far_rsp_msg``,
       ``o_far_rsp_ok``
     - out
     - Far-end messages of the frame
   * - ``o_evt_id_bad``, ``o_evt_jc_crc_err``, ``o_evt_jc_lost``
     - out
     - Identifier failure of a valid word, JC copy CRC error, lost frame

Assertions
----------

The unit checks that the vote of a frame is in force when its first payload row is merged,
that the frame's JC holds between first rows, that a JC in force always fits its own P, and
that no frame yields more payload rows than FRAME_WORDS − 2.

Tests
-----

The testbench builds aligned member frames of every path with the reference model
(``build_member_frame`` of ``bl_tlm_pkg``) and predicts the outputs on its own from the
model's ``parse_overhead`` and ``vote_jc``. It drives the rows with random gaps and random
faults per path: invalid words at row 0, row 1 and in the payload, a bad FAS, a bad ID CRC,
a wrong sequence number or member index under a good CRC, a bad new or repeat copy, a good
repeat copy that disagrees, and a different good message on one path. Directed frames then
lose the repeat copies, the new copies and both, bring disagreeing copies, invalidate a
member's words, kill all members for two, three and four frames, run an empty mask with
healthy and with failing paths, and cut frames after row 1 and inside the payload with a
jump of the pointer behind. Every payload row, lane and flag, every frame's JC, lost flag
and ``o_members``, and every far-end message are compared, and the event counts per path
and the realignment requests are compared at the end. Each test also resets the unit in
mid-frame and runs again from its first cycle out of reset.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - Case
     - Rows checked
   * - reasm_8p
     - 8 paths, 512-word frames
     - 35,154
   * - reasm_8p_f64
     - 8 paths, 64-word frames
     - 7,988
   * - reasm_4p
     - 4 paths, 32-word frames
     - 3,860
   * - reasm_2p_f16
     - 2 paths, 16-word frames (the formal size)
     - 3,480
   * - reasm_1p
     - 1 path, 16-word frames
     - 2,080
   * - reasm_heavy_faults
     - 8 paths, faults at 25 %, gaps at 30 %
     - 5,060
   * - reasm_rand_init
     - random initial state of the unit
     - 2,663
