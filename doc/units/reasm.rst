Merge (bl_reasm)
================

The merge takes the aligned rows that the deskew reads at its pointer R, one row per cycle
at most, with every path's word and a valid flag per path. From rows 0 and 1 of each frame
it reads the overhead of every path, checks each path's identifiers against R and votes the
frame's JC. It then merges the payload rows so that lane k holds the member of rank k of
the voted mask, flags the lanes whose word cannot be trusted, and hands the frame's JC to
the demapper with the first payload row. When the JC names a parity member, one more stage
rebuilds a single missing lane of each payload row from the parity word. It also passes the
far end's resize messages and failure report on once per frame, judges every path for this
end's own failure report, and asks the deskew to realign when the members have gone.

Identifier check
----------------

At row 0 a path passes when its word is valid, the FAS matches, the ID CRC over bits 95:64
is good, the sequence number equals the sequence number of R and the index bits 74:72 of
MEMBER equal the path index. The CRC covers the far end's report and the reserved bits of
MEMBER, but only the index bits are compared. The result holds for the whole frame. A path that fails is invalid for the
frame: its copies do not vote, its messages are not used and its lanes are flagged. A valid
word that fails pulses ``o_evt_id_bad`` for that path, while an invalid word is already
counted by the alignment or the deskew and pulses nothing here.

JC vote
-------

Frame n carries JC(n + 1) as its new copy in word 0 and JC(n) as its repeat copy in word 1.
The vote of JC(n) takes every good copy among the paths that passed the identifier check,
members, the parity path and standby paths alike:

* the new copies read at row 0 of frame n − 1, kept for one frame and used only if the
  next row 0 is frame n,
* the repeat copies read at row 1 of frame n, from paths whose row-1 word is valid.

A copy is good when its CRC matches. Good copies that disagree make the frame JC lost, and
so does the absence of any good copy. We
vote bitwise: the OR of all good copies and the OR of their complements may not share a
set bit, and the OR is the vote. A voted JC that names a path this end has not built, or
whose Cm exceeds the P of its mask, cannot be demapped and is treated as lost as well. We
also treat a JC as lost when PV is set and PIDX is a data member of its own mask or the mask
is empty. No far end sends such a JC, and the rebuild could not use it. A lost frame keeps
the previous frame's JC, mask and parity field and is reported with ``o_pay_jc_lost``.
Every copy that fails its CRC on a path that passed its identifiers pulses
``o_evt_jc_crc_err``, so a path can count two per frame.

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
   * - t − 1 or earlier
     - row 0 of frame n in the input register: identifier checks, new copy CRCs, this end's
       RDEF and RT, each path's report fields
   * - t
     - row 1 of frame n in the input register: repeat copy and message CRCs
   * - t + 1
     - bitwise vote of the new and repeat copies, check of its parity field, choice of the
       far-end messages and of the far end's report
   * - t + 2
     - usability of the voted JC, lane order table, realignment watch, ``o_members``,
       ``o_parity``, ``o_far_*`` with ``o_far_frame``
   * - t + 3
     - row 2 of frame n merged at the earliest, with its parity word and erased lanes
   * - t + 4
     - XOR tree and lane select of the rebuild
   * - t + 5
     - row 2 of frame n on ``o_pay_*`` with ``o_pay_first``, the frame's JC and the parity
       events

The payload rows wait two registers so that the lane order is ready when row 2 reaches the
merge, and the rebuild adds one more, which makes the payload latency five cycles from
``i_row_valid`` to ``o_pay_valid``. The stage is there with or without parity in force.
Rows leave in the order and with the gaps they came in. A frame is followed from its row 0
for as long as the pointer advances without a gap. Rows of a frame entered
part-way, as after a realignment that does not land on row 0, are dropped, because the
demapper counts its rows from the first payload row.

Merge
-----

Lane k below the member count Na takes the word of the path of rank k in the frame's mask
and is flagged when that word is invalid or its path failed the identifier check. Lanes at
and above Na carry the stuff entity, unflagged. ``o_pay_jc``
changes only with ``o_pay_first`` and holds for the whole frame. ``o_pay_jc_seq`` changes
with it and names the frame whose vote gave that JC, which is an earlier frame after a
loss. The register block reads its Cm, mask and sequence number from these outputs, so a
read never mixes two frames.

The merge never looks at the content of a payload word. A client may send any bytes,
including exact copies of a member's word 0 with its FAS, ID CRC, sequence number and
index, and such a word passes like any other. A path that slips inside a frame, as when the
far end restarts after a pause too short for the aligner to see, therefore delivers the
rest of that frame as received. The frames after it fail the identifier check, and the
realignment they lead to marks the packet that was cut (see `Marks after a pointer jump`_).

Marks after a pointer jump
--------------------------

The merge keeps the read pointer it expects next. When a row comes at any other position,
the deskew has realigned and the container after the jump does not continue the one before
it, so the packet open at the jump must leave marked. We therefore raise a pending mark at
the jump and flag every data lane of every frame from then on, whatever the words and the
parity say. The mark is dropped once the first payload row of a marked frame has been
merged with a JC in force that has members and a Cm above zero, because that frame's data
entities reach the delineation flagged.

A frame without data must not end the mark. For example, a far end that restarts after a
transmit reset sends three frames at zero slots with an empty mask and then its old
container. All three frames are marked but have no lane to flag, and the fourth frame is
marked as well, so its first data entity ends the packet that was cut. A frame with members
and Cm 0 is handled in the same way. A frame cut before its first payload row never ends
the mark either.

Parity rebuild
--------------

The parity field in force comes from the same JC as the mask, so ``o_parity`` changes with
``o_members``. While PV is set, path PIDX carries the XOR of every data lane of the row, stuff
lanes included. A data lane is erased when its word would carry an error flag without parity,
that is when the word is invalid at R or its path failed the identifier check of the frame. The
parity word is usable under the same two conditions on path PIDX. Each payload row then ends in
exactly one of the following cases.

.. list-table::
   :header-rows: 1
   :widths: 16 18 66

   * - Parity word
     - Erased lanes
     - Result
   * - usable
     - none
     - Lanes pass unchanged. A non-zero XOR over the data lanes and the parity word pulses
       ``o_evt_par_mismatch``.
   * - usable
     - one
     - The lane takes the XOR of the parity word and the other data lanes and leaves
       without an error flag. ``o_evt_rebuilt`` pulses for the path of that lane.
   * - usable
     - two or more
     - The erased lanes keep their flags and ``o_evt_par_unrec`` pulses.
   * - not usable
     - one or more
     - The erased lanes keep their flags and ``o_evt_par_unrec`` pulses.

Rows with PV clear, rows with neither an erased lane nor a usable parity word, and the
overhead rows pulse nothing. The events come with the row on ``o_pay_valid``, so every event
belongs to one payload row and a row has at most one of them. A frame marked after a
pointer jump keeps its flags on every data lane, rebuilt or not (see `Marks after a
pointer jump`_).

For example, take data members 0, 2 and 3 with the parity on path 1. If path 2 loses a word
at R, lane 1 of that row is the XOR of the words of paths 0, 3 and 1, its flag is clear, and
``o_evt_rebuilt[2]`` pulses. If path 1 loses the same word as well, lane 1 keeps its flag
and the row pulses ``o_evt_par_unrec``.

The rebuild works on registered rows, after the merge. The merge stage picks the parity
word by the path index and forms the erased set twice, in lane order for the select and by
physical path for the events. The number of erased paths is judged from the physical set
with an OR scan rather than a count, so no carry chain sits in front of the register. The
rebuild stage is then one XOR tree over nine words, in which erased lanes count as zero,
and a two-way select per lane. With exactly one lane erased the tree gives that lane's word,
and with none it gives the row's syndrome for the mismatch check.

Failure reports
---------------

Every row 0 that reaches the input register while ``i_aligned`` is high is a judged frame.
Bit p of this end's RDEF is then set when path p failed the identifier check above, for
whatever reason (word invalid at R, FAS, CRC, sequence number or index), and RT inverts.
Bits at and above NUM_PATHS stay zero. The new RDEF and RT show on ``o_own_report`` from
the cycle after that row 0. RV rises with them at the first judged frame after ``i_aligned``
rises, and falls one cycle after ``i_aligned``. Without judged frames RDEF and RT hold, so
while the deskew is not aligned the report keeps the last frame judged with RV clear.

For example, with four paths and path 2 dark, every judged frame gives RDEF 0x04, RT
alternates from frame to frame, and ``bl_stripe`` sends the value it finds at each
transmit frame's sampling edge. A realignment drops RV, and the first row 0 after the
deskew has aligned again sets it with a fresh RDEF and RT.

The far end's report is the RV, RT and RDEF fields of row 0. Each path's fields are stored
with the identifier check at row 0, and with ``o_far_frame`` ``o_far_report`` carries
those of the lowest-indexed path that passed, with ``o_far_report_ok`` high. The flag is
low when no path passed, and the report is then zero, so a reader that misses the flag
still sees RV clear. Row 1 plays no part, so a path whose row-1 word is invalid still
gives its report. A report hit on the line fails the ID CRC of its path, which is then
skipped like any other failed path. The lowest-index select works on registers written at
row 0 and ends in the output register, so it adds no logic to the identifier check.

Both reports are kept in the submodule ``bl_reasm_report``.

Far-end messages and realignment
--------------------------------

``o_far_frame`` pulses once per frame, two cycles after row 1 enters. With it the request and
response channels each carry the message of the lowest-indexed path that passed the
identifier check, has a valid row-1 word and whose copy of that channel passed its CRC.
The ok flag is low when no path qualifies.

A frame is dead when no path of its mask passed the identifier check, the parity path
counting as one of the mask because it can stand in for any single member. Two dead frames
in a row pulse ``o_realign_req`` for one cycle, and the count starts again. While the mask is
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
   * - ``o_members``, ``o_parity``
     - out
     - Mask and parity field of the JC in force, from the cycle after the vote
   * - ``o_realign_req``
     - out
     - One-cycle pulse after two dead frames
   * - ``i_aligned``
     - in
     - The deskew is aligned (``o_aligned`` of ``bl_deskew``), so row 0 is judged
   * - ``o_far_frame``, ``o_far_req_msg``, ``o_far_req_ok``, ``o_far_rsp_msg``,
       ``o_far_rsp_ok``
     - out
     - Far-end messages of the frame
   * - ``o_far_report``, ``o_far_report_ok``
     - out
     - Far end's failure report of the frame, valid with ``o_far_frame``, and whether any
       path passed the identifier check
   * - ``o_own_report``
     - out
     - This end's failure report: RV, RT and RDEF of the last judged frame
   * - ``o_evt_id_bad``, ``o_evt_jc_crc_err``, ``o_evt_jc_lost``
     - out
     - Identifier failure of a valid word, JC copy CRC error, lost frame
   * - ``o_evt_rebuilt``, ``o_evt_par_mismatch``, ``o_evt_par_unrec``
     - out
     - Word of path p rebuilt, mismatch row, unrecoverable row, with the payload row

Assertions
----------

The unit checks that the vote of a frame is in force when its first payload row is merged,
that the frame's JC holds between first rows, that a JC in force always fits its own P, and
that no frame yields more payload rows than FRAME_WORDS − 2. The rebuild stage checks that a
rebuilt row leaves with its lanes and parity word XORing to zero, that a rebuilt lane leaves
unflagged unless its frame is marked, that no event comes without a payload row, that at
most one path is rebuilt per row and that a row has at most one kind of event. The report
module checks that RT inverts exactly at each judged frame, that RDEF holds between judged
frames and has no bit of an unbuilt path, that RV is set only after a cycle with
``i_aligned`` high, and that the far report's flag is high exactly when some path passed.

Tests
-----

The testbench builds aligned member frames of every path with the reference model
(``build_member_frame`` of ``bl_tlm_pkg``) and predicts the outputs on its own from the model's
``parse_overhead`` and ``vote_jc``. It drives the rows with random gaps and random faults per
path: invalid words at row 0, row 1 and in the payload, a bad FAS, a bad ID CRC, a wrong
sequence number or member index under a good CRC, a bad new or repeat copy, a good repeat copy
that disagrees, and a different good message on one path. Directed frames then lose the repeat
copies, the new copies and both, bring disagreeing copies, invalidate a member's words, kill
all members for two, three and four frames, run an empty mask with healthy and with failing
paths, cut frames after row 1 and inside the payload with a jump of the pointer behind, slip
one path and then every path with a word 0 of their own in the payload, fill payload rows of
one path and then of every path with exact copies of the member's own word 0 of the frame, and
restart the far end behind a jump, once into three frames at zero slots with an empty mask and
once into two frames with Cm 0 under the mask, before frames with data. The model keeps its own
pending mark and expects the slipped words and the copies of a word 0 to pass as received. Each
test fails unless two frames with data were marked after such a stretch, a payload row had a
slipped lane and a payload row carried a copy of a word 0. The ``reasm_word0_copies`` tests
also put such copies on random paths of the random frames. Every payload row, lane and flag,
every frame's JC, lost flag and ``o_members``, and every far-end message are compared, and the
event counts per path and the realignment requests are compared at the end. Each test also
resets the unit in mid-frame and runs again from its first cycle out of reset.

The parity tests put the parity member on every path index in turn, with every other path or a
random subset as data members, and fill its payload words with the XOR of the sent rows. The
model rebuilds from the received words on its own and predicts ``o_parity`` and every row's
events. Directed frames lose one member's payload words or its identifiers (rebuilt in every
row), two members (unrecoverable), the parity path and one member (unrecoverable), the parity
path alone (no event), and a data member that slips in mid-frame (a mismatch in every row from
there on). Others flip a bit in every word of a data lane or of the parity path (a mismatch in
every row) and kill all data members for two frames, which must not set off a realignment.
Further frames switch the parity off and on at a frame boundary and make a frame JC lost, once
under the same parity and once when its own JC drops the parity, so that the previous parity
field has to be used. Where the model knows the sent word, each rebuilt word is also compared
with it. Random frames add bit flips and parity changes to the faults above.

Every path's word 0 carries its own random report and random reserved bits under a good
ID CRC, so the far report shows which path it came from. Random faults add a report bit
flipped under the old CRC, and in one frame of ten the ``i_aligned`` input turns at a
random word. The testbench keeps its own copy of the input register, judges each row 0
there with its own prediction of the identifier checks and compares ``o_own_report`` with
that model in every cycle. With every ``o_far_frame`` it expects the report of the first
path that it predicts to pass, or the flag low with a zero report, and with it that path's TD
(zero with the flag low) and the frame's sequence number on ``o_far_seq``. Directed frames corrupt the report of path
0 alone and of every path, and drop the alignment for three frames with dead paths, so that
nothing may be judged, then raise it again in the middle of a frame. Each test fails unless
it judged a frame with RDEF set, saw RV fall, skipped a corrupted report, saw a frame
with no report and one with TD set, and, with more than one path, took a report from a
path above 0.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - Case
     - Rows checked
   * - reasm_8p
     - 8 paths, 512-word frames
     - 47,315
   * - reasm_8p_f64
     - 8 paths, 64-word frames
     - 9,464
   * - reasm_4p
     - 4 paths, 32-word frames
     - 4,578
   * - reasm_2p_f16
     - 2 paths, 16-word frames (the formal size)
     - 3,812
   * - reasm_1p
     - 1 path, 16-word frames
     - 2,412
   * - reasm_heavy_faults
     - 8 paths, faults at 25 %, gaps at 30 %
     - 5,775
   * - reasm_rand_init
     - random initial state of the unit
     - 3,378
   * - reasm_par_2p
     - 2 paths (1 + 1 parity), 16-word frames
     - 3,812
   * - reasm_par_4p
     - 4 paths (up to 3 + 1 parity), 32-word frames
     - 8,238
   * - reasm_par_8p
     - 8 paths (up to 7 + 1 parity), 64-word frames
     - 18,888
   * - reasm_word0_copies
     - 2 paths, 16-word frames, copies of a word 0 in random frames
     - 2,132
   * - reasm_word0_copies_par
     - 8 paths (up to 7 + 1 parity), 64-word frames, copies of a word 0 in random frames
     - 18,763

The row counts are those of the simulator.

Time-of-day transfer
--------------------

Release 1.3 hands the far end's TD to ``bl_tod``. With every
``o_far_frame`` the merge gives ``o_far_seq``, the sequence number of the
frame at R, and ``o_far_td``, bits 76:75 of row 0 of the lowest-indexed
path that passed the identifier check, stored beside that path's report
fields. ``o_far_report_ok`` is the flag of both, and TD is zero when it is
low. ``o_own_report`` and ``o_far_report`` also go to ``bl_tod`` for the
choice of the time path.
