Microarchitecture
=================

This page fixes what passes between the units of Bolan-IMUX, cycle by cycle.
The port names are those of ``rtl/bl_imux_top.sv``, and the types, widths and
field layouts are those of ``rtl/bl_pkg.sv``. Every unit runs on ``i_clk``.
The transmit units are reset by the transmit reset and the receive units by
the receive reset, both made by ``bl_csr_pm`` from ``i_rst_n`` and the soft
reset bits. ``bl_resize`` takes both. All resets are synchronous and active
low.

Conventions
-----------

Path buses are packed arrays ``[NUM_PATHS-1:0][ENTITY_W-1:0]``, index 0 in
the low bits. Lanes of a row are in rank order: lane ``k`` belongs to the
member with the k-th lowest index among the set bits of the frame's member
mask. Lanes at and above the member count carry the stuff entity and are
ignored. A container beat holds entities 0 to 7 of the container in bits
``[128e+127:128e]``, and byte ``b`` of an entity or beat is bits
``[8b+7:8b]``. The container byte stream is the beats in order, bytes in
ascending order within a beat.

Event outputs (``o_evt_*``) are one-cycle pulses, one per event. Status
outputs are levels.

Transmit side
-------------

Container (``bl_encap_pace`` to ``bl_gmp_map`` and ``bl_gmp_ctl``)
   ``o_cont_valid`` is high for one cycle per container beat, at most once
   per cycle, when the NCO wraps. It is never stalled. ``o_cont_data`` is
   the beat. ``o_nco_phase`` is the NCO accumulator after this cycle's add,
   in units of 1/2^SLOT_FRAC_W of the step, so the container position in
   entities is ``8 x beats + 8 x phase / (2304 x 2^SLOT_FRAC_W)``.

Ramp (``bl_resize`` to ``bl_encap_pace`` and ``bl_gmp_ctl``)
   ``o_slots_q`` is the slot count with SLOT_FRAC_W fraction bits that the
   NCO uses in the next cycle. It changes only in the cycle after a transmit
   frame start. ``o_slot_step_q`` is the signed next step of the ramp. It
   shows the first step from the arming of the switch frame S, which is
   applied at the frame start of S, and then each following step until the
   last, zero otherwise. ``o_slots_target`` is the accepted slot target of
   the reconfiguration from the arming of S on, and the slots in force
   otherwise. While a ramp stopped by a preemption takes its last step, it
   is where that step lands, rounded to a whole slot in the ramp's
   direction, and ``o_slots_q`` can then stay on a fraction. After the
   transmit reset the ramp starts from zero slots and runs at the committed
   slope up to the committed slot count.

Membership schedule (``bl_resize`` to ``bl_gmp_ctl``)
   ``o_mask_old`` is the member mask in force. When ``o_switch_armed`` is
   high, frames with sequence number at or after ``o_switch_seq`` (modulo
   2^16) use ``o_mask_new``. ``bl_resize`` arms the switch at least
   ``switch_lead`` frames before ``o_switch_seq`` and moves ``mask_new`` into
   ``mask_old`` after that frame has started. ``o_par_old`` and ``o_par_new``
   carry the parity field in the same way, and a reconfiguration changes
   either the mask or the parity field, never both.

JC schedule (``bl_gmp_ctl`` to ``bl_stripe`` to ``bl_gmp_map``)
   ``bl_stripe`` samples ``o_jc_next`` in the cycle it asserts
   ``o_frame_start`` for frame ``s``, and takes it as JC(s+1). ``bl_gmp_ctl``
   updates ``o_jc_next`` to JC(s+2) after that cycle and before the next frame
   start, within FRAME_WORDS / 2 cycles. Out of reset ``o_jc_next`` holds Cm 0
   and the committed member mask, and ``bl_stripe`` takes that value as the
   JC of its first frame as well. ``bl_stripe`` hands every frame's JC to
   ``bl_gmp_map`` once, in frame order, with ``o_map_jc_load``: the first
   frame's JC in the first cycle after reset and JC(s+1) at the frame start
   of ``s``. ``bl_gmp_map`` keeps a queue of two and takes the next entry at
   the first payload row of each frame. The parity field of JC(s) tells
   ``bl_stripe`` which path carries the XOR of each payload row of frame s.

Rows (``bl_gmp_map`` to ``bl_stripe``)
   A valid and ready handshake. A row moves when ``o_row_valid`` and
   ``i_row_ready`` are both high. Every frame has exactly FRAME_WORDS − 2
   payload rows, and ``o_row_first`` marks the first. The lanes are in rank
   order with stuff already in the stuff positions. A row is never held back
   for lack of data: if the GMP buffer runs dry, the row goes out with the
   entities it has and ``o_evt_underflow`` is pulsed.

Frame start (``bl_stripe`` to ``bl_gmp_ctl`` and ``bl_resize``)
   ``o_frame_start`` is high in the cycle in which word 0 of frame
   ``o_frame_seq`` is written into the transmit FIFOs. The spacing of these
   pulses is the transmit frame period that ``bl_gmp_ctl`` measures.

Messages (``bl_resize`` to ``bl_stripe``)
   ``o_req_msg`` and ``o_rsp_msg`` are levels. ``bl_stripe`` samples both
   when it builds word 1 of a frame and adds the CRC.

Own failure report (``bl_reasm`` to ``bl_stripe`` and ``bl_csr_pm``)
   ``o_own_report`` of ``bl_reasm`` is a registered level that ``bl_stripe``
   takes as ``i_report`` and ``bl_csr_pm`` as ``i_tx_report``. ``bl_stripe``
   samples it at the edge that writes the last word of a frame, or at the
   first edge out of the transmit reset, and sends that value in word 0 of
   every sending path of the next frame. The two units are reset by different
   resets, so after a receive reset the striper sends the cleared report (RV
   clear) from its next frame on.

GMP fill (``bl_gmp_map`` to ``bl_gmp_ctl``)
   ``o_gmp_fill`` is the number of data entities held between the container
   input and the row output, updated every cycle.

Receive side
------------

Alignment to deskew (``bl_rx_align`` to ``bl_deskew``)
   ``o_wr_valid`` marks a received word with its position: ``o_wr_seq`` is the
   frame sequence number and ``o_wr_word`` the word index within the frame.
   Words are written from the first alignment pattern found, provisionally
   until lock. ``o_locked`` is the hunt state. ``o_id_ok`` is high while the
   path is locked, enabled, and its sequence number and member index (the
   index bits 74:72 alone) agree.
   A path writes nothing while it is disabled.

Aligned rows (``bl_deskew`` to ``bl_reasm``)
   ``o_row_valid`` marks one aligned row at read pointer
   ``{o_row_seq, o_row_word}``, word ``o_row_data[p]`` of path ``p``, valid
   when ``o_row_path_valid[p]``. Rows come in pointer order with no gap in the
   pointer while aligned. A realignment may move the pointer, and then the
   next row is word 0 of some frame.

Payload rows (``bl_reasm`` to ``bl_gmp_demap``)
   ``o_pay_valid`` marks one payload row in rank order with a per-lane error
   flag. ``o_pay_first`` marks row 2 of a frame, and with it ``o_pay_jc``
   holds the voted JC of that frame and ``o_pay_jc_lost`` tells that both
   copies were lost, in which case ``o_pay_jc`` holds the previous frame's
   JC. ``o_pay_jc`` is stable for the whole frame. ``o_pay_jc_seq`` changes
   with ``o_pay_jc`` and is the sequence number of the frame whose vote gave
   it. A frame's first row may follow the last row of the frame before in the
   next cycle, with another member count. The lanes have already passed the
   parity rebuild, so a rebuilt lane carries no error flag.

Parity in force (``bl_reasm`` to ``bl_deskew`` and ``bl_resize``)
   ``o_parity`` is the parity field of the JC with which the frame now being
   merged is demapped, at the same timing as ``o_members``. The deskew counts
   the parity path as a member, and the responder judges a parity request
   against it. ``o_evt_rebuilt[p]`` pulses once per payload word of path p
   that was rebuilt, and ``o_evt_par_mismatch`` and ``o_evt_par_unrec`` once
   per payload row of their kind.

Container out (``bl_gmp_demap`` to ``bl_decap``)
   ``i_rd_en`` from ``bl_rate_rec`` pops one beat. ``o_beat_valid`` follows a
   pop by a fixed latency when the FIFO holds a whole beat, with a per-entity
   error flag in ``o_beat_err``. A pop of an empty FIFO pulses
   ``o_evt_underflow`` and gives no beat.

Frame report (``bl_gmp_demap`` to ``bl_rate_rec``)
   ``o_frame`` pulses once per demapped frame with that frame's Cm and lost
   flag. ``o_fill`` is the FIFO fill in entities.

Far-end messages (``bl_reasm`` to ``bl_resize``)
   ``o_far_frame`` pulses once per aligned frame. With it, the request and
   response channel messages of that frame are given with a flag that is high
   when the copy of at least one path that passed the identifier check
   (member or standby) passed its CRC, and the messages are those of the
   lowest-indexed such path.

Far-end failure report (``bl_reasm`` to ``bl_resize`` and ``bl_csr_pm``)
   ``o_far_report`` and ``o_far_report_ok`` are valid in the cycle of
   ``o_far_frame`` and hold until the next pulse. ``bl_resize`` takes them
   as ``i_rx_report`` and ``i_rx_report_ok`` with ``i_rx_frame``. The report
   is RV, RT and RDEF from row 0 of the lowest-indexed path that passed the
   identifier check. The flag is low when no path passed, and the report
   is then zero.

Alignment flag (``bl_deskew`` to ``bl_reasm``)
   ``o_aligned`` of ``bl_deskew`` goes to ``i_aligned`` of ``bl_reasm``
   without a register. It rises in the cycle in which the first row after a
   placement is in the merge's input register, so a placement that lands on
   row 0 has that row judged.

Realignment request (``bl_reasm`` to ``bl_deskew``)
   ``o_realign_req`` is a one-cycle pulse after the second consecutive frame
   in which no member of the frame's mask, nor the parity path in force,
   passed the identifier check at R.
   While the voted mask is empty (a far end that has not committed a
   container), any path that passes counts, so healthy standby frames do not
   set it off.

RAMs
----

Arrays over 4,096 bits sit behind ``bl_ram_sp``, and the four large buffers
(ingress packet RAM, GMP buffer, deskew buffers and demap FIFO) use
``bl_ram_2slot`` on top of it. ``bl_ram_2slot`` stores rows of two beats,
takes a write of one row at most every other cycle and a read request of one
row at most every other cycle, and serves them in fixed alternate slots, so a
user that works in beat pairs gets one beat per cycle each way.
