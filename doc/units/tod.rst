Time-of-day transfer (bl_tod)
=============================

``bl_tod`` stamps the time frames against ``i_tod``, chooses the time path,
builds the time message that the striper sends in TD and takes the far
end's message apart again, and turns each completed message into a
time-of-day sample. The rules it follows are those of the specification,
section "Time-of-day transfer". This note says how we build them.

The unit has three submodules on the two datapath resets:

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - Module
     - Reset
     - Contents
   * - ``bl_tod_tx``
     - transmit
     - Choice of k, departure stamp, record of the last 128 time frames,
       message register, serial CRC and the TD bits of each frame
   * - ``bl_tod_rx``
     - receive
     - Arrival stamps, copy of the far end's report, message collection and
       CRC check, the one-way measurement with its age, the checks that pick
       a sample or a reason, and the sample registers
   * - ``bl_tod_arith``
     - receive
     - Serial conversion of two times into m, and the offset and delay

``bl_tod`` itself holds only the delay line of ``i_tod`` and
``i_tod_step`` and the wiring. ``tod_en`` gates each half as the
specification describes, so ``bl_tod_tx`` looks at it at each time frame
turn and ``bl_tod_rx`` clears its state while it is low.

Where the stamps are taken
--------------------------

We never stamp at the ports themselves, because the port cycle is not where
the unit learns that a time frame went by. Each strobe reaches the unit a
fixed number of cycles after its port cycle, and ``bl_tod`` delays
``i_tod`` and ``i_tod_step`` by the same number of cycles, so the time it
captures is the value the pins had in the port cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 22 18 40

   * - Stamp
     - Strobe
     - Delay (cycles)
     - Port cycle
   * - Departure t1
     - ``bl_stripe.o_tod_depart``
     - ``TOD_TX_STAMP_DELAY`` = 1
     - ``o_tx_valid[k]`` and ``i_tx_ready[k]`` high with word 0 of a time
       frame that carries TM
   * - Arrival
     - ``bl_rx_align.o_tod_arrival``
     - ``TOD_RX_STAMP_DELAY`` = 3
     - ``i_rx_valid[p]`` high with that word 0

Every path has the same three-register alignment pipeline, so one tap of
the delay line serves all paths and no path needs a 96-bit register of its
own. The delay line is three registers of 96 bits. The step is delayed
beside it twice, one flop for the transmit half on the transmit reset and
three for the receive half on the receive reset, so that a soft reset of one
direction cannot lose a step that the other half has yet to see. Should a
unit's pipeline change, the constant in ``bl_pkg`` changes with it, and the
top-level assertion ``a_tod_depart_delay`` checks the transmit tap against a
port handshake.

The step pulse is delayed with the time, so a step and a stamp of the same
port cycle meet in the same cycle here, and the stamp counts as after the
step. The arithmetic and the end of the step window look at the undelayed
pulse, which ends the window at the cycle before ``o_tod_valid`` as the
specification asks.

Transmit side
-------------

The striper pulses ``o_report_sample`` in the turn cycle, whose edge fixes
the sequence number of the next frame (``o_turn_seq``). At the turn of a
time frame ``bl_tod_tx`` samples ``tod_en`` and chooses k from three masks:
``o_tod_sending`` of the striper (the paths that write the next frame), the
own report that the striper samples at the same edge, and the far end's
last valid report held by ``bl_tod_rx``. The good mask is one AND per path,
and the pick is ``tod_path`` when its bit is set, else a priority encoder
over eight bits, all within the turn cycle. The striper registers
``o_tm_valid`` and ``o_tm_path`` at that edge and sets TM in word 0 of that
path only.

The ID CRC covers TM and TD, and the striper registers its CRC at the turn.
TD is common to all paths and enters that register like the report. TM
differs per path, and since the CRC is linear the striper adds it as one
more constant, XORed into the word 0 of path k, beside the constant of the
path index. So TD must be ready at the turn, and we keep it in a register
that already holds the bits of the next frame.

The message is one 232-bit register. At the turn of frame j = 2 it loads
V, TV, k, t1 and the measurement part from ``bl_tod_rx`` (MV from the age,
MS from the step flag), with zeros below. TD of frame 2 is V and TV, which
are flops already, so the load and the first two bits leave in the same
turn. Each later turn shifts the register by two. The CRC is computed
serially, two bits per frame, as bits 231:16 shift out, and frames 110 to
117 send the CRC register in place of the message bits, so no 216-bit XOR
tree is needed.

The departure stamp is a 96-bit register with a valid flag, cleared at
each time frame turn and written by the delayed strobe. TV is its flag at
the turn of frame 2. The record of time frames is 128 entries of five bits
(departure taken, path, stepped), indexed by SEQ bits 13:7, in flops. An
entry is written at its time frame's turn, its taken bit is set by the
departure strobe, and every entry's stepped bit is set by a step. The
record, the latest time frame and a flag that one has started are cleared
by the transmit reset and by ``cmd.seq_preset_load``.

Receive side
------------

Arrival stamps are two slots of {valid, sequence number, path, time,
stepped} with an age bit that names the older one. A strobe from several
paths in one cycle goes through a priority encoder, so the lowest path
wins. A slot is cleared when its path's ``o_locked`` falls or its
``o_evt_id_mismatch`` pulses, and both are cleared on ``o_evt_realign`` of
the deskew, on the fall of ``o_aligned`` and while ``tod_en`` is low.

The merge hands over every frame with ``o_far_frame``, the frame's sequence
number on ``o_far_seq``, TD on ``o_far_td`` and ``o_far_report_ok`` as the
flag. The collector keeps the expected sequence number, a 216-bit shift
register and a CRC register, and it applies the rules of the specification
frame by frame. A frame that has the flag high and RV set in
``o_far_report`` also updates the copy of the far end's report that the
transmit side uses for k.

A far end whose sequence jumps to a frame 2 that no path passed loses two
messages in one merged frame: the one being collected and the one that frame
2 would have started. ``bl_csr_pm`` counts one event per cycle, so we pulse
``evt.msg_drop`` in that cycle and again in the next one, when no merged
frame can arrive.

At j = 117 a good CRC starts the checks. They take four cycles and read
registered values only:

#. Compare both stamp slots with s and K, and read the record entry of MSEQ
   from ``bl_tod_tx`` into a register (a 128-to-1 multiplexer of five bits).
#. Form the stale test, the latest time frame less MSEQ with its bits 15:14,
   and the path and step tests.
#. Pick the first reason or none.
#. Pulse the event of reason 1 or 2, or else start the conversion in
   ``bl_tod_arith``.

When reasons 1 and 2 pass, the arithmetic first converts the stamp and t1
into m_BA, which ``bl_tod_rx`` stores with its path, sequence number, flags
and an age of zero. A reason from 3 to 7 then pulses its event and ends the
job, and otherwise the arithmetic goes on to the sample. The age counts the
merge frames with SEQ bits 6:0 zero and saturates at 3. MV of the message
is the stored valid bit with an age of 2 or less.

Serial arithmetic
-----------------

``bl_tod_arith`` has one 32-bit adder with a carry flop, a 96-bit
accumulator and a 96-bit operand register, and a small sequencer. Both
registers rotate right by one 32-bit digit per cycle while an add runs, so
every add or subtract takes three cycles over the full 96 bits and its
longest path is one 32-bit add with its multiplexers. Three digits hold every
intermediate exactly, so nothing wraps and the range test reads the
seconds' difference directly. There is no multiplier and no divider.

.. list-table::
   :header-rows: 1
   :widths: 56 22 22

   * - Step
     - Operation
     - Cycles
   * - Δs from the seconds, then the range test
     - load, subtract, test
     - 5
   * - Δs × 10^9: for each of the 30 bits of 10^9 the operand shifts left
       once, and the 13 set bits also add it
     - 13 adds
     - 82
   * - Add then subtract the nanoseconds, shift by 16 while the fraction
       loads, add then subtract the fraction
     - 4 adds
     - 16
   * - End of the measurement, or the saturated value straight after the
       range test
     - load
     - 1
   * - Sample: m_AB − m_BA, less ``tod_asym[k]``, offset halved into its
       register, then m_AB + m_BA
     - 3 adds
     - 13

A measurement takes 104 cycles from its start (6 when it saturates) and a
sample 13, so a complete job with the four check cycles ends well within
the 256 cycles of the specification. A sample comes at most once per
far-end multiframe, and at least 116 far-end frames apart after a jump of
the far end's sequence number (1,856 cycles even with 16-word frames), so
the unit never holds two jobs and needs no queue. The
widths, the nanosecond modulus, the seconds range and the digit are
parameters, so the arithmetic proof runs at small widths on the same RTL.
The inputs of a job must hold still while the unit is busy.

``tod_asym[k]`` is taken from the active configuration in the cycle in
which its subtraction starts. A step pulse at any time while the job runs
turns the result into a ``TOD_STEP`` event.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``i_tx_rst_n``, ``i_rx_rst_n``
     - in
     - Transmit and receive resets of the two halves
   * - ``i_tod``, ``i_tod_step``
     - in
     - Local time and step, from the pins
   * - ``i_cfg``
     - in
     - ``tod_cfg_t``: ``tod_en``, ``tod_path``, ``tod_asym``
   * - ``i_seq_preset_load``
     - in
     - ``cmd.seq_preset_load``, clears the record
   * - ``i_turn``, ``i_turn_seq``, ``i_sending``
     - in
     - From ``bl_stripe``: turn cycle, the sequence number it fixes, paths
       that write the next frame
   * - ``i_own_report``
     - in
     - This end's report, as the striper samples it
   * - ``o_tm_valid``, ``o_tm_path``, ``o_td``
     - out
     - To ``bl_stripe``, sampled at the turn
   * - ``i_depart``
     - in
     - ``bl_stripe.o_tod_depart``
   * - ``i_arrival``, ``i_arrival_seq``
     - in
     - Per path, from ``bl_rx_align``: a time frame's word 0 in lock with
       TM set, and its sequence number (``o_wr_seq``)
   * - ``i_locked``, ``i_id_mismatch``
     - in
     - Per path, ``o_locked`` and ``o_evt_id_mismatch`` of ``bl_rx_align``
   * - ``i_aligned``, ``i_realign``
     - in
     - ``o_aligned`` and ``o_evt_realign`` of ``bl_deskew``
   * - ``i_far_frame``, ``i_far_seq``, ``i_far_td``, ``i_far_report``,
       ``i_far_report_ok``
     - in
     - From ``bl_reasm``, once per frame
   * - ``o_sample_valid``, ``o_sample``
     - out
     - ``tod_sample_t`` to the pins and to ``bl_csr_pm``
   * - ``o_status``, ``o_evt``
     - out
     - ``tod_status_t`` and ``tod_evt_t`` to ``bl_csr_pm``

The top level connects ``o_sample`` to ``o_tod_offset``, ``o_tod_delay``,
``o_tod_time``, ``o_tod_path`` and ``o_tod_flags``, and ``o_sample_valid``
to ``o_tod_valid``.

Assertions
----------

The unit will check that at most one path carries TM in a frame, that TD is
zero outside frames 2 to 117, that the CRC sent equals ``tod_msg_crc`` of
the loaded message, that every completed message gives exactly one of a
sample and the seven reasons, that a measurement is formed only from a
stamp whose sequence number equals the message's time frame, that the
arithmetic is idle when a job starts and that ``o_sample_valid`` pulses at
most once per 128 merge frames.

Drops during a job
------------------

A realignment, a fall of ``o_aligned`` or a clear of ``tod_en`` during the
four check cycles or the arithmetic ends the job with no event and no
stored measurement, as a receive reset does. The assertion that every
completed message ends in exactly one sample or reason therefore leaves out
jobs ended this way.

Two samples are at least 116 merged frames apart, the length of one
message. A far end whose sequence number jumps can start its next message
right after one completes, so the 128 frames of a multiframe hold only while
the far sequence runs on.

Verification
------------

The unit testbench ``dv/unit/bl_tod`` puts two units back to back over a
model of the lines, with per-path delays of whole cycles, the merge's
latency and ``i_tod`` of each end from one counter at an offset. It records
every departure and arrival it schedules, decodes each end's message from
its TD bits and checks the CRC, T1, K and M of every message and the
offset, delay, time, path and flags of every sample against that record,
using the specification's formulas on wide integers. With ``tod_asym`` set
to the true asymmetry the offset must equal the true offset exactly and the
delay the true mean delay rounded down.
At every time frame it also checks k against the rule of the
specification, from the sending mask, the own report and a copy of the far
end's report that it keeps itself. A scenario that drops a stamp or a job
names the time frames that must give no sample, and the test fails if one
does. The testbench also records every step it plants, and a sample of an
end whose own time stepped after the sample's t1 and before the sample
appeared is an error. MS of every message must be set exactly when the
testbench planted a step after the arrival stamp of the measurement and up to
the cycle of the load. Until a scenario plants its fault, and to the end of
the scenarios that cut no message, neither end may count a dropped message.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Case
   * - ``tod_arith``, ``tod_arith_small``
     - The arithmetic alone at the product's and the proof's widths: the
       worked examples, seconds at ±65,535 to ±65,538 with both borrows,
       the ends of the seconds field and random jobs
   * - ``tod_clean_8p``, ``_2p``, ``_1p_f16``, ``tod_rand_init``
     - Steady running at eight, two and one paths, 16-word frames, a start
       from random values
   * - ``tod_saturation``, ``_neg``, ``tod_range_edge``
     - Offsets of ±70,000 s, where both measurements saturate, and of
       exactly 65,536 s
   * - ``tod_no_stamp``, ``tod_stamp_path``, ``tod_path_diff``,
       ``tod_step``, ``tod_stale``, ``tod_mismatch``
     - Each reason for no sample, planted by a lost arrival, an arrival on
       another path, a far end on another time path, a step, a sequence
       jump of 128 time frames and a transmit reset, then recovery
   * - ``tod_msg_drop``, ``tod_disable``
     - A bad CRC, a gap in the merged frames and a jump of the far sequence
       from frame 40 to a frame 2 that no path passed (exactly two drops),
       and ``tod_en`` cleared at both ends for two multiframes
   * - ``tod_path_change``
     - k off a path that end 0 finds bad, back when it is good, off a path
       that end 0 stops sending, back when it is added, after a change of
       ``tod_path``, and no k while end 0's report is invalid
   * - ``tod_rx_drops``
     - A stamp dropped by an unlock and by a disagreeing word 0, a
       realignment and a fall of ``ALIGNED`` in a message and in a job,
       ``tod_en`` cleared in a job, and a receive reset
   * - ``tod_aged``, ``tod_forged``
     - A measurement that grows too old to send, a far end switched off
       alone, and forward parts on the wrong path or off a time frame
   * - ``tod_step_job``, ``tod_preset``
     - A step during the conversion and during the sample arithmetic, and a
       sequence preset that clears the record
   * - ``tod_step_reset``
     - A step in the cycle of a receive reset, which the record must still
       see, and a step just before a transmit reset while a stamp is held,
       which its measurement must still carry as MS

Synthesis of the unit alone at eight paths (``make synth-unit-bl_tod``)
gives 9,128 cells, 2,511 of them registers, and meets the clock by 32 ps in
synthesis's estimate of the layout. The latest path is the arithmetic's 32-bit add from the subtract
flag to the carry flop.

The proofs are described in the formal document ("Time-of-day
arithmetic", "Time-of-day stamp pairing"). The top-level tests named in the
design review run two instances of the block back to back and are listed
with the other time-of-day tests of the top level.
