Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it and saw only the requirements and the plan. They worked concrete cases
through it and reported the faults they could show. The first review gave
DR-1 to DR-10. A second review of the fixed plan gave R2-1 to R2-6, whose
fixes are written into the specification. Every finding is covered by the
test or run named in its row. The result column gives the outcome of the last run of that test or
target on the current design.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 16 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - DR-1
     - At 80 slots the packet RAM, the GMP buffer and the demap FIFO each
       need a write and a read per beat, 1.74 accesses per cycle (2.0 at the
       ingress), but a one-port RAM gives one. The demap FIFO overflows
       within about 45 cycles and the mapper starves.
     - high
     - All four large buffers use rows of two beats with fixed alternate
       write and read slots and pair registers, which gives one beat per
       cycle each way. The mapper's realignment buffer takes a returned pair
       plus a row.
     - ``encap_dr1_80slots``: 80 slots with 64-byte and 9,216-byte packets
       back to back, no overflow or underflow
     - passed (also ``top_long_8p_80s``: no buffer overflow or underflow in two million cycles)
   * - DR-2
     - Idle fill that only ran to the end of a transmit beat cannot be
       followed by a receiver whose beat phase differs (it changes at every
       lost-Cm frame), and a shifted 128-byte window could hold three
       headers. Every packet after an idle gap was cut.
     - high
     - Idle is a self-describing unit, a header with the idle flag and a
       fill length of at least 64 bytes. Headers are at least 68 bytes apart,
       so a window holds at most two.
     - ``encap_dr2_idle`` (sparse traffic with idle gaps) and
       ``decap_dr2_phase`` (delineation started at every entity phase and
       after a lost-Cm frame)
     - passed
   * - DR-3
     - With per-frame sequence tags in the deskew, a one-frame buffer (the
       layout build) flags the end of every frame or nearly all of it, the
       full size with 8 µs of skew flags 16 words plus the guard per frame,
       and tags updated at frame start let stale words through as valid.
     - high
     - A word at R is valid only while the path's margin Wp − R lies in the
       window set by the guard, and the identifiers are checked on each
       path's row 0 against R.
     - ``deskew_dr3_window_4096``, ``deskew_dr3_window_512``,
       ``deskew_dr3_window_32`` (skew swept to the limit) and the formal
       deskew property at the small size
     - passed in simulation; the formal deskew proof does not yet reach an aligned row
   * - DR-4
     - Range judged from the earliest path. In minimum-latency mode a standby
       path 1,000 words behind the members is acknowledged but sits behind R,
       so its lane is invalid in every frame after the add. In fixed mode
       adding an earlier path pushes a good member's skew past the latency
       and disables it.
     - high
     - Range, alarm, disable and the far end's acknowledge all use the margin
       to R. In minimum-latency mode a later standby path makes the deskew
       slew the latency up before the acknowledge.
     - ``deskew_dr4_late_standby`` (add a path later than every member under
       traffic) and ``deskew_dr4_early_fixed`` (add an earlier path in fixed
       mode)
     - passed
   * - DR-5
     - A newly enabled transmit path starts with an empty FIFO while the
       running FIFOs are nearly full, so it underruns about half the time,
       and a stuck line lets the other FIFOs drain and underrun. Every
       underrun shifts the rest of the frame by a word, and the far end
       merges the shifted words as valid.
     - high
     - A joining path holds valid low until its FIFO reaches the running
       fill. A path whose FIFO stays full while another reaches low water is
       dropped at once. An underrun stops the path's frames and fails an
       assertion in simulation.
     - ``stripe_dr5_join`` (add with random ready phase) and
       ``stripe_dr5_stuck`` (one line stops pulling under traffic)
     - passed
   * - DR-6
     - The far end's transmitter is reset, or its sequence preset, in
       service. Its sequence numbers restart while its paths relock one by
       one, so every path is never lost at once, no realignment happens and
       every lane stays invalid for good.
     - high
     - Realign when no member is valid at R for two consecutive frames.
     - ``deskew_dr6_far_restart``: far-end transmit reset and sequence
       preset in mid-traffic, traffic resumes
     - passed (also ``top_tx_soft_reset``)
   * - DR-7
     - Fixed latency anchored to whichever path is earliest at alignment. If
       the earliest path locks after the alignment timeout in one relock, the
       latency grows by the skew (400 words in the case worked), which breaks
       the one-word repeatability over 20 relocks.
     - high
     - Latency is measured from a programmed reference path, and each path's
       offset to it is stored and used when the reference is not locked.
     - ``deskew_dr7_relock20``: 20 relocks with the reference late or
       missing in some of them
     - passed (also ``top_relock20``: latency 2,059 to 2,060 words over 20 relocks)
   * - DR-8
     - The fastest slope at a slow line. One slot per frame moves Cm by
       44.4 / r entities, 74 at r = 0.6, against a step limit of 64, so the
       GMP buffer drains by about 400 entities over a ramp from 48 to 8
       slots and underflows.
     - medium
     - A slope whose Cm step at the measured frame period exceeds the step
       limit less the fill margin is refused at commit. One slot per frame
       is accepted for r ≥ 0.80.
     - ``resize_dr8_slope``: fastest ramp refused at r = 0.6 and clean at
       r = 0.8715
     - passed
   * - DR-9
     - The delineation loop in lock (select the length at the first header,
       add, compare, select at the second header, add again) takes about
       2.6 ns against 2.22 ns, and the paced read cannot stall.
     - medium
     - A feed-forward stage computes the next header position for all 32
       positions of a beat. The next stage works out where the chain ends
       for every first header and forms the walk's next state for every
       word from registers, so the loop is one select by ``word_r``.
     - ``make synth``: the delineation loop path reported with positive
       slack
     - ``make synth`` shows the loop at +758 ps in its plain report (−136 ps
       before the change) and meets the clock by 28 ps in its layout
       estimate; ``make pnr-bl_decap`` routed it with +1,223 ps at WC
   * - DR-10
     - After a receive-only restart with 8 µs of skew at r = 1, the latest
       path must travel 7.03 frames to reach the first frame the earliest
       path holds, about five frames after its own lock, whatever the
       design. The four-frame alignment target cannot be met in this case.
     - note
     - Paths write from their first alignment pattern, and alignment is
       complete when R is placed and the first aligned frame leaves. The
       target is measured after line outages and far-end restarts, and the
       receive-only bound is stated in the specification and listed as a
       known limit.
     - ``deskew_dr7_relock20`` measures alignment time after outages, and
       ``deskew_dr10_restart_bound`` reports the receive-only figure
     - known limit: 5.05 frames after the last lock at 3,600 words of skew
   * - R2-1
     - The far end's clock runs slightly faster than ours and its client
       sends short packets at the full container rate. Its packet RAM is
       read at one stored beat per cycle of its clock, each stored beat
       becomes one egress beat here, and our egress, which cannot stall,
       would need slightly more than one beat per cycle of our clock. The
       egress queue overflows steadily.
     - high
     - The packet RAM read is held below one stored beat per cycle by more
       than the clock tolerance between the ends, so the egress never needs
       more than one beat per cycle over time.
     - ``encap_r2_1_readlimit``: packet RAM read limit under a faster far
       end
     - passed (also ``top_r2_1_clock_offset``)
   * - R2-2
     - In minimum-latency mode a standby path arrives so late that slewing R
       back to give it its guard would push the earliest member past the far
       edge of the window. The slew knocks a working member out of range to
       make room for a path that carries no traffic.
     - high
     - Before slewing, the deskew checks that every active member stays in
       the window at the final R. If one would not, R is left alone, the
       standby path is alarmed and kept out of the window, and the far end's
       add is refused.
     - ``deskew_r2_2_late_standby_refused``
     - passed
   * - R2-3
     - Client payload that repeats the FAS at frame spacing (for example a
       captured frame stream carried as packets) lets a hunting path lock on
       the payload. The plan unlocks only on a bad FAS, so the path stays
       on the false position, disabled by its sequence check for good.
     - medium
     - A candidate needs a good ID CRC as well as the FAS, lock needs three
       candidates with consecutive sequence numbers and the path's own
       index, and four disagreeing frames return to hunt one word past the
       old frame position.
     - ``rx_align_r2_3_payload_fas``
     - passed
   * - R2-4
     - In minimum-latency mode a member comes back from an outage over a
       longer route and is now later than R. R never moves back and only
       slews for standby paths, so the member's lanes are invalid in every
       frame from then on.
     - high
     - When the skew of all locked members fits the window, the deskew holds
       R at once until the late member's margin reaches the guard. Its lanes
       are errored meanwhile, and R never jumps backwards.
     - ``deskew_r2_4_late_member``
     - passed
   * - R2-5
     - In fixed-latency mode a path is added after alignment, the reference
       then fails and a realignment runs. Only the added path is locked and
       it has no stored offset, so R cannot be placed at the programmed
       latency.
     - high
     - A path's offset to the reference is also stored whenever it locks
       inside the window while R runs, and discarded when it unlocks.
     - ``deskew_r2_5_offset_on_lock``
     - passed
   * - R2-6
     - In minimum-latency mode the latency was slewed up for a late path that
       is later removed. The latency is never given back, so a path that
       arrives much earlier than the members is beyond the far edge of the
       window and its add is refused until a realignment hits traffic.
     - medium
     - In minimum-latency mode the latency is also slewed down, one extra
       row at most once every ``slew_rows`` rows, while the latest active
       member keeps its guard.
     - ``deskew_r2_6_slew_down``
     - passed below r = 1; at r = 1 no cycle lacks an arrival, so the
       latency is not given back (known limit)

Found during integration
------------------------

Running the units together, and the later work on each unit against the
specification, turned up more cases. Each was fixed as stated and is covered by
the tests named.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 16 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - I-1
     - The far end's transmitter is reset in mid-frame for fewer cycles than
       the loss-of-signal limit. The receiving path stays locked, writes the
       first words of the restarted stream at the old frame's positions and
       passes them as valid, so a packet leaves corrupted and unmarked.
     - high
     - A frame start that turns up off the flywheel after a pause in the
       valid cadence disables the path until a frame agrees again, and every
       entity from a read pointer jump up to the first frame that carries
       data is marked errored.
     - ``rx_align_slip``, ``top_tx_soft_reset``
     - passed
   * - I-2
     - Back-to-back 64-byte packets at the packet RAM read limit leave the
       egress only 0.2 % of spare capacity, and the demap FIFO and rate
       recovery deliver container beats with a jitter of several beats, each
       of which may end two packets. The four-beat egress queue overflowed.
     - high
     - The egress queue holds 256 beats in two RAM banks behind flop head and
       tail stages.
     - ``decap_burst``, ``decap_r2_1_rate``, ``top_r2_1_clock_offset``
     - passed
   * - I-3
     - The read pointer lagged the exact read position by the pacing
       pipeline, so the window was one word short at the far edge and, at the
       32-word build, several words short of the specification.
     - medium
     - The read is paced from the same word positions as the window check,
       and the buffer's hard limits are judged on the run state the RAM
       holds at the read.
     - ``deskew_window_edge_4096``, ``deskew_window_edge_512``,
       ``deskew_window_edge_32``, ``top_skew_past_limit``,
       ``formal_sva_deskew_skew_max``
     - passed
   * - I-4
     - After a transmit reset the transaction numbers restart, and a stale
       acknowledge from before the reset could complete a new request (found
       by the protocol model).
     - high
     - Requests are refused for twice the resize timeout plus 16 frames after
       a transmit reset, apart from the bring-up.
     - ``resize_tx_reset_stale``, ``make model``
     - passed
   * - I-5
     - The first step of a ramp showed on ``o_slot_step_q`` only from frame
       S − 1, so JC(S), planned in frame S − 2, left it out. Cm(S) came out
       one step short (51 entities at one slot a frame and r = 0.8715) and
       the fill correction had to absorb it.
     - medium
     - ``bl_resize`` shows the first step from the arming of S, and
       ``bl_gmp_ctl`` counts zero, one or two steps before frame s+2 from
       the armed switch frame.
     - ``gmp_ctl_schedule``, ``gmp_ctl_schedule_jitter`` (every prediction
       equal to the slots of its frame), ``resize_ramp_exact``
     - passed
   * - I-6
     - The prediction stopped the ramp at ``cfg.slots``, which a refused
       commit leaves at the refused value. A commit refused during a ramp
       let the prediction run up to two steps past the real target.
     - medium
     - ``bl_resize`` gives the accepted target on ``o_slots_target`` (the
       open target from SWITCH on, otherwise the slots in force), and the
       prediction stops there.
     - ``gmp_ctl_schedule`` (refusals before, during and after armed ramps),
       ``resize_ramp_exact`` (target checked every frame)
     - passed
   * - I-7
     - The responder judged every path of the requested mask, so a member
       that had lost lock made the far end refuse any change, even the
       removal of that path.
     - medium
     - Only added paths are judged (in the target, not a receive member).
       They must be enabled in ``RX_PATHS``, locked and in the read window.
     - ``resize_judge_added``, ``resize_nack_lock``, ``resize_nack_window``
     - passed
   * - I-8
     - A standby path whose enable was cleared and set again within one
       frame still stopped after that frame, drained and joined again later,
       so the far end lost it for several frames.
     - low
     - Only the enable seen as the frame's last word is written decides.
       A path in STOP goes back to RUN when it is enabled again.
     - ``stripe_disable_withdrawn``, ``stripe_disable_withdrawn_2p16``,
       ``stripe_disable_late``
     - passed
   * - I-9
     - The GMP control note gave the law in real numbers, without the
       sampling cycles, widths, truncations or the reset of the period
       average, so no bit-exact model of the unit could be written from it.
     - low
     - The note gives the law exactly, in terms of the unit's ports.
     - a model of the note in ``tb_gmp_ctl`` compares every JC of every
       ``gmp_ctl_*`` test
     - passed
   * - I-10
     - A path that loses or gains words with no pause in its valid cadence
       is not seen until the next word 0 check, and the specification did
       not say what happens to the words in between.
     - medium
     - The specification (Alignment) states the outcome step by step: the
       rest of the frame delivered as received, four alignment errors, the
       path invalid at R for the three frames it still writes, and relock.
       The design is unchanged.
     - ``top_slip_drop_1``, ``top_slip_drop_3``, ``top_slip_repeat_1``,
       ``top_slip_lone_path``
     - passed
   * - I-11
     - The skew readout paired a path's lock flag with the earliest-path
       tree of the cycle before, so the first value after a change of the
       lock set could come from the wrong set, and no test checked ``SKEW``
       path by path.
     - low
     - The lock flags are delayed in step with the skews, and the interface
       document states the readout exactly.
     - ``deskew_skew_readout``, ``deskew_skew_readout_8paths``
     - passed
   * - I-12
     - No test showed which members count as active for a late standby, or
       where the latency slew down stops, so a deskew that counted an
       out-of-range member or slewed below the guard plus eight words
       passed.
     - low
     - Tests added, and the read pointer's target step written with one
       branch per outcome (no change of behaviour).
     - ``deskew_active_members``, ``deskew_active_members_8paths``,
       ``deskew_r2_6_slew_down``
     - passed
   * - I-13
     - The demapper's row bound assertion fired on frames that follow one
       another without a gap and lose members, because it compared the
       last row of a frame with the next frame's member count. The data was
       right.
     - low
     - Each row carries its own frame's member count and Cm into the
       assertions.
     - ``gmp_demap_gapless_8p``, ``gmp_demap_gapless_4p``
     - passed
   * - I-14
     - ``RX_JC`` named no frame, and its mask changed at the vote while its
       Cm changed at the first payload row, so a read between the two mixed
       two frames.
     - medium
     - Cm, mask and the sequence number of the frame that carried them come
       from one set of merge registers, and a read of ``RX_JC`` keeps the
       sequence number for ``RX_JC_SEQ``.
     - ``csr_pm_rx_jc``, ``csr_pm_random``, ``reasm_8p``, the RX_JC watch
       of every top-level test
     - passed
   * - I-15
     - The egress queue was sized after one overflow, with no bound derived
       for its fill and no way to see the fill.
     - medium
     - The specification derives a worst-case fill of 231 beats, most of it
       from the two entity buffers whose delay shrinks as the container
       grows, and gives the reason for 264. ``EGR_FILL_MAX`` holds the highest fill, and the clock
       offset test checks it against the bound.
     - ``top_r2_1_clock_offset``, ``csr_pm_egr_fill``,
       ``decap_queue_random``
     - passed (highest fill 169 and 172 beats)
   * - I-16
     - The synthesized netlist of the layout build, started from unknown
       values, lost its egress valid to an unknown about 1,900 cycles after
       reset. Registers without a reset in the deskew (pacing positions,
       window edges, stored offsets, the placement pipeline's flags) fed the
       per-path range alarms, and from there the offset measurement and the
       rows out. Simulation from random values could not show it.
     - high
     - Every control register of every unit now has a reset. Payload words
       and the contents of RAMs, FIFOs and queues stay without one, because
       a reset valid bit qualifies every use of them.
     - ``make pnr-gl`` (``top_paths_2`` on the netlist from unknown values)
     - see the gate-level results in the implementation document
   * - I-17
     - The step bound assertion of ``bl_gmp_ctl`` compared each plan with
       the ``cm_step_max`` of its own cycle, while the plan reads it two
       cycles earlier. A change of the bound between the two fired the
       assertion on a correct plan.
     - low
     - The assertion reads the bound of the cycle that the plan used.
     - ``gmp_ctl_law_random_step_max``
     - passed

Parity member
-------------

The parity member was reviewed the same way before its design work, by one
reviewer who saw the requirements and the whole plan. The findings P-1 to
P-5 were fixed in the plan, and the cases PI-1 and PI-2 were found by the
top-level parity tests during integration.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 16 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - P-1
     - Fixed latency, seven data members and parity, L = 3,664: a data member
       goes dark at word 300 of frame n and relocks at n + 5. When R reaches
       frame n the member's row 0 passed and it is inside the window, so rows
       300 to 511, which still hold frame n − 8, would pass as valid.
     - high
     - A word is valid only when R is at or after the start of the path's
       current run, which the released deskew already did. The specification
       lists it among the reasons a lane is erased.
     - ``top_par_dark_fixed``, ``top_par_dark_fixed_noparity`` (largest skew,
       fixed latency, with and without parity)
     - passed
   * - P-2
     - The reference or pacing path goes dark: R stalls for the loss-of-signal
       watchdog and then jumps, and a hold for a late parity path would hold R
       without end.
     - high
     - R is paced by the most advanced estimate over every locked path with
       an offset, so no single loss stalls it, and the hold of a late member
       is capped while parity is in force (P-4).
     - ``top_par_loss_8p_fixed``, ``top_par_loss_8p_min`` and the 4- and
       2-path versions (the reference, the pacing path and the parity path
       lost in turn)
     - passed
   * - P-3
     - r = 0.92, a member loses 10 words at word 300 in a gap shorter than the
       watchdog. The aligner counts valids, so the later words are written ten
       places early and pass as valid until the next word 0 check.
     - high
     - A pause of eight cycles or more in lock ends the path's run. The words
       after it form a provisional run that is valid only once the next
       word 0 confirms it, and are erased until then.
     - ``rx_align_gap``, ``deskew_gap_confirm``, ``deskew_gap_lost``,
       ``top_par_gap``, ``top_par_gap_noparity``, ``top_par_pause``, the
       ``gaps`` proof of the deskew
     - passed
   * - P-4
     - Minimum latency, three data members and parity, r = 0.9: with erase
       and rebuild at once, ordinary cadence jitter puts the latest member at
       guard − 1 again and again, and it is alarmed and disabled on a healthy
       link.
     - medium
     - With parity in force a late member may hold R by at most
       ``guard_words`` rows each time it falls late, then its lanes are
       erased and R runs on.
     - ``deskew_parity_capped_hold``, ``deskew_released_hold``,
       ``top_par_jitter_long`` (no rebuilt word and no alarm over the run)
     - passed
   * - P-5
     - A rebuild proof at two paths is one data lane and a copy, so it cannot
       catch an XOR tree that drops a lane, a wrong lane select or rank, a
       parity index between data indices, or two erased lanes.
     - medium
     - The rebuild is proved at four paths with three data members and the
       parity at any index.
     - ``rebuild`` proof tasks ``equal``, ``cadence`` and ``cover`` at four paths; ``formal_sva_rebuild``, ``formal_sva_rebuild_held``, ``reasm_par_4p``
     - passed (bounded, depth 32 with a row in every cycle and 13 at a free cadence)
   * - PI-1
     - A member dropped as stuck at the transmitter never sent again after
       software cleared and set its enable bit, because a member's enable is
       held high, so the far end rebuilt its lanes for good.
     - medium
     - A dropped path waits in a parked state that reads the enable bit
       itself, and joins again once it is cleared and set.
     - ``top_par_tx_stuck``, ``stripe_dr5_stuck``, ``stripe_parity_stuck``
     - passed
   * - PI-2
     - Minimum latency with parity: the latest member lost words in a short
       gap and hunted, R slewed its latency down meanwhile, and the member
       relocked below the guard with its hold capped, so it stayed outside
       the window for good without an alarm, and a later gap on another path
       lost packets.
     - high
     - The minimum-latency slew down waits while any member in force is
       unlocked or overdue. A member that locks while R runs starts with a
       whole hold allowance. A member still late after its allowance when a
       word 0 confirms its place is alarmed out of range and disabled.
     - ``top_par_gap``, ``deskew_member_down_no_slew``, ``deskew_member_down_no_slew_noparity``, ``deskew_parity_relock_hold``, ``deskew_parity_relock_oor``
     - passed

Review of release 1.1
---------------------

The review of release 1.1 found one case that no test covered (V-1). The
wrong packet that release 1.1 let out in that case led to a second (V-2).

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 16 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - V-1
     - Fixed latency, seven data members and parity: one path's line delay
       falls by 2,500 cycles at once and the line delivers faster while it
       catches up. R follows the most advanced estimate, so it runs ahead of
       the other paths and reads words they have not written, and when the
       path is the reference the window moves with it and puts the others
       out of range. Packets are lost and marked although one path is at
       fault, and a standby path does the same to the members.
     - high
     - A pacing path whose estimate is more than ``guard_words`` ahead of
       every other writing pacing path, with two of them at least, loses its
       offset and is not measured again until it has been out of range or
       unlocked. With two paths the more advanced still paces, because the
       one behind is most often a dark line that is still locked.
     - ``deskew_pace_jump``, ``deskew_pace_jump_ref``, ``deskew_pace_two``,
       ``deskew_pace_alone``, ``top_pace_jump_fixed``,
       ``top_pace_jump_fixed_noparity``, ``top_pace_jump_standby``
       (r = 0.92, since a line at r = 1 cannot deliver faster), the
       assertion ``a_leader_stops``
     - passed in the simulator and in Verilator; the release 1.1 RTL fails
       the two jump tests and the three top-level tests
   * - V-2
     - In the V-1 case release 1.1 let one wrong packet out unmarked with
       parity and one on a standby. When the leading path left the window, R
       waited some 2,350 cycles in frame 125 for the other paths. The rate
       recovery read frame 126 with the period of frame 125, 2,896 cycles
       instead of 556, so at a fifth of its rate, and the demap FIFO dropped
       33 pairs of beats. It marked nothing, although the specification asks
       for the next entity written to be marked, so the packet across the
       first gap (7,222 bytes, wrong from byte 4,716 on) left unmarked and
       the next header check failed. Every word at the deskew and the merge
       was right or flagged. Any hold of R near a frame long does the same
       without the pacing fault: a data member that pauses for 1,000 cycles
       in minimum latency without parity, under a watchdog of 1,023 cycles,
       makes 24 drops and one wrong packet, and the relock after an outage
       of every path drops pairs at the end of the first frame after
       alignment.
     - high
     - The demap FIFO flags the first entity of the next pair written after
       a dropped pair. The rate recovery caps the growth of its measured
       period at an eighth per frame and clears its integrator on a capped
       period, so a long hold no longer overflows the FIFO (rate recovery
       unit note, "Stretched frames").
     - ``top_pace_pause_hold``, ``gmp_demap_overflow_mark``,
       ``gmp_demap_overflow_mark_2p``, ``top_pace_jump_fixed``,
       ``top_pace_jump_standby``, ``top_relock20``, ``rate_rec_hold*``,
       ``rate_rec_gap*``
     - passed in the simulator. On the release 1.1 RTL with the flag alone
       the two packets leave marked and none is wrong. The RTL before the
       flag fails ``top_pace_pause_hold`` (3,973 bytes, wrong from byte
       2,480 on) and both overflow tests

Automatic shrink on path failure
--------------------------------

The automatic shrink was reviewed the same way before its design work, by
one reviewer who saw the requirements and the whole plan. The findings A-1
to A-6 were fixed in the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 16 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - A-1
     - The forward line goes dark for 1 ms. The far end reports every bit
       set for some 880 frames and every count passes the hold-off, so when
       light returns and one path locks after the alignment timeout, the
       first aligned report removes it with no hold-off. The same follows a
       far-end receive reset while one path relocks after a word slip, and
       counts that survive this end's transmit reset.
     - high
     - The report carries RV, and a report with RV clear or with every data
       member set is no report. Both resets and every automatic request that
       is refused, NACKed, times out or is preempted start every count over.
     - ``top_auto_dark_late_lock``, ``top_auto_far_rx_reset``,
       ``top_shrink_all_dark``, ``resize_auto_*`` (set-aside, RV clear,
       resets)
     - passed in the simulator, as run by the tests' authors
   * - A-2
     - No parity, eight members at 80 slots: software ramps 80 to 8 at one
       slot per frame and a member dies two frames after S. The failure
       waits for the 72-frame ramp and its own request, about 90 frames of
       loss, and at a slow slope without limit. A second failure a frame
       later waits for the first's whole request.
     - high
     - A newly failed path preempts an open reconfiguration: aborted before
       S, the ramp stopped after S with an unarmed removal dropped, an armed
       E completed first. The automatic request then removes every failed
       member together, and the bound counts from the last failure that
       joined it.
     - ``top_shrink_preempt_ramp_fast``, ``top_shrink_preempt_ramp_slow``,
       ``top_shrink_preempt_request``, ``top_shrink_two_close``, the
       preemption tests of ``resize_auto_*``
     - passed in the simulator, as run by the tests' authors
   * - A-3
     - Minimum latency, no parity: a member one word past the window is
       removed automatically and keeps sending as a late standby, and the
       standby slew would hold R until the earliest member left the window.
     - checked
     - The standby slew acts only while every active member stays inside the
       window at the final R, as the review found. The test then showed the
       same fault in the hold for a late member, which held R until the
       earliest member left the window. A late member now holds R only
       while the earliest active member stays inside after the held row, and
       is alarmed out of range otherwise.
     - ``top_auto_window_min``, ``top_auto_window_relock_min``,
       ``deskew_hold_room_pause``, ``deskew_hold_room_past``,
       ``deskew_hold_room_relock``
     - passed in the simulator, as run by the tests' authors
   * - A-4
     - Parity in force, seven data members and parity at 80 slots: the
       decision removes a path and ramps to 68, but the shadow still holds
       the old members, so a software commit of another field adds the path
       back.
     - medium
     - A completed automatic request writes its slots, members and parity
       into the shadow and active configuration, and the interface document
       gives the outcome of an APB write or commit at the same edge.
     - ``top_shrink_shadow``, ``csr_pm_auto``, ``csr_pm_auto_p2``
     - passed in the simulator, as run by the tests' authors
   * - A-5
     - r = 0.7: one slot per frame moves Cm by 63.5 entities per frame, so
       the commit check refuses the reset slope, and the refusal repeats
       every frame while the dead path stays in.
     - medium
     - The decision halves the slope as often as the slope check needs.
     - ``top_auto_half_slope``, the halving tests of ``resize_auto_*``
     - passed in the simulator, as run by the tests' authors
   * - A-6
     - Forward direction at r = 0.6, reverse at r = 1: a word slip leaves
       row 0 invalid for six judged frames, over which ten reports with the
       bit set arrive, so a hold-off of eight removes a healthy path.
     - medium
     - The report carries RT, and only new judged frames count. A report
       sums up the frames judged since the previous one, so a far end that
       sends slower than it receives hides none either.
     - ``top_auto_rates_slip``, ``reasm_report_fast``,
       ``reasm_report_slow``
     - passed in the simulator, as run by the tests' authors

Faults of release 1.2
---------------------

Release 1.2 listed four faults among its known issues that a production
block cannot ship with. Each is fixed in release 1.2.1 and covered as
follows.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 16 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - F-1
     - Minimum latency without parity: a data member pauses for 200 to
       1,000 cycles and loses no word. R holds for it, and the rate
       recovery reads the next frame with the held frame's period, so the
       demap FIFO overflows. The words after the pause form a provisional
       run, and R reads some of them before the next word 0 confirms it, so
       packets leave marked although the line lost nothing. The relock
       after an outage of every path overflows the FIFO at the end of the
       first frame after alignment.
     - high
     - The rate recovery caps the growth of its measured period at an
       eighth per frame and clears its integrator on a capped period (see
       V-2). Without parity in force, minimum latency holds R at a member's
       provisional run until it is confirmed or broken, within the window.
     - ``top_pause_2p_min``, ``top_pause_2p_fixed``, ``top_pause_4p_min``,
       ``top_pause_4p_fixed``, ``top_pause_8p_min``, ``top_pause_8p_fixed``
       (pauses of 200, 500 and 1,000 cycles once and in turn, then the
       relock after an outage of every path), ``top_pace_pause_hold``,
       ``rate_rec_hold*``, ``rate_rec_gap*``, ``rate_rec_step_*``,
       ``deskew_gap_hold*``
     - passed in the simulator. The release 1.2 RTL fails
       ``top_pause_8p_min`` (DEMAP_OVF 24, 36 packets marked, 2 lost),
       ``top_pause_8p_fixed`` (DEMAP_OVF 80 at the relock) and the 2- and
       4-path minimum-latency tests (4 and 18 packets marked); the old
       period rule fails the seven new rate recovery tests
   * - F-2
     - A link of two paths in fixed latency: one path's line delay falls by
       2,500 cycles and the line delivers faster while it catches up. Two
       estimates do not tell which path moved, so R follows the one that
       runs ahead and the latency moves by 200 words.
     - medium
     - Each path checks its own cadence against its last word 0 in step. With
       a single writing witness, a leading path stops pacing only when it
       has jumped against its own history and the witness has not. The
       cases the rule misses are listed among the known issues.
     - ``deskew_pace_two``, ``deskew_pace_two_parity``,
       ``top_pace_jump_two``, ``top_pace_jump_two_noparity``, the assertion
       ``a_jumper_stops``
     - passed in the simulator; the latency is the same to the word
   * - F-3
     - A misconfiguration that lets the automatic check refuse every target
       (a member in force with its transmit enable clear, ``auto_slope`` 0,
       ``cm_step_max`` below 9, ``slots_per_path`` too low for a slot), with
       a hold-off of one report: transaction numbers are given up faster
       than the far end forgets them, so a number comes round while the far
       end still answers its old request. The handshake model also found
       that an answered number whose SWITCH or ABORT copies are all lost
       comes round the same way (model case 11).
     - high
     - Every number is held out of use for 2 × ``resize_timeout`` + 16
       frame starts once its transaction ends. A software commit that meets
       a held next number is refused with ``TXN_HELD``, and an automatic
       request waits in its check.
     - ``top_misconfig_tx_enable``, ``top_misconfig_auto_slope``,
       ``top_misconfig_cm_step``, ``top_misconfig_slots_per_path``,
       ``resize_txn_hold_*``, the model run ``auto_refused``
     - passed in the simulator. The release 1.2 RTL opens a given-up
       number again 15 frames later in all four top-level tests
   * - F-4
     - The resize proofs did not force the number takeover: a copy that
       sends ABORT of the held number right after a preemption in REQ
       passed them.
     - medium
     - The takeover task proves that, after a preemption in REQ, no ABORT
       of the held number is sent before the automatic REQ of that number
       unless the number is given up, and the resize harness carries the
       same property as a concurrent assertion.
     - the proof task ``takeover`` of ``make formal``,
       ``formal_sva_resize*``
     - proved by k-induction at depth 8; the copy that sends the ABORT
       fails the proof and both simulators' tests

Time-of-day transfer
--------------------

The time-of-day transfer was reviewed the same way before its design work,
by one reviewer who saw the requirements and the whole plan. The reviewer
confirmed the message budget, how long the arrival stamps must be held at
r = 1 and the offset under a frequency offset. The findings T-1 to T-4 were
fixed in the plan, and the specification follows the fixed plan. The
tests were written with the design, and each passes in the simulator on the
tree of release 1.3.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 16 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - T-1
     - The first plan kept the last four departure stamps (512 frames, 582
       µs) and had the far end send back its arrival stamp. A's t1 is
       needed a round trip plus up to 243 frames after its departure, so on
       an 80 km link (784 µs round trip) every exchange ends without a
       departure stamp and no sample is ever given. With the far direction
       at r = 0.5 the limit drops to 175 µs.
     - high
     - Each end forms the one-way measurement of its own receive direction
       from the far end's t1, which travels in the far end's message, and
       its own arrival stamp, and sends m to the far end. No stamp is held
       past its multiframe plus the receive latency, whatever the line's
       length.
     - ``top_tod_t1_long_line``
     - passes in the simulator; no sample pairs two paths or two time frames
   * - T-2
     - Paths 0 and 2 at 100 and 107 µs, each symmetric. After a removal A
       times path 0 while B still times path 2, so the offset comes out
       3.5 µs wrong and the delay 103.5 µs, and both are given out as valid
       for as long as it lasts. A failure in one direction, an automatic
       shrink or an add in one direction does the same.
     - high
     - Both ends choose k by one rule from the same two facts (their own
       receiver and the far end's report), a pair of measurements on two
       paths gives no sample and is counted, and ``tod_asym`` is set per
       path.
     - ``top_tod_t2_path_change``
     - passes in the simulator; no sample pairs two paths or two time frames
   * - T-3
     - With 64-bit measurements that saturate at 2^17 s, the forward less
       the reverse measurement wraps once the offset passes 70,369 s, so at
       +100,000 s the block reports −40,737 s with no flag.
     - medium
     - Measurements saturate at 2^16 s with a flag, every intermediate has
       the width of its range, and a sample from a saturated measurement
       carries the flag.
     - ``top_tod_t3_saturation``, the arithmetic proof
     - passes in the simulator; no sample pairs two paths or two time frames
   * - T-4
     - The A to B direction is cut for 1 s. B keeps naming A's last time
       frame, whose 16-bit sequence number A reuses every 74.6 ms, so some
       50 samples are wrong by multiples of 37.3 ms, with negative delays.
       A transmit reset after a short run, which restarts the sequence at
       0, does the same.
     - medium
     - An arrival stamp is dropped when its path unlocks or sees a sequence
       jump and when the receiver realigns, the measurement is dropped on a
       realignment and sent invalid once it is older than two received
       multiframes, and the sender of the time frame checks the forward part
       against its record of its own time frames.
     - ``top_tod_t4_stale`` (2 paths) and ``top_tod_t4_stale_4p`` (4 paths,
       64-word frames), the proof that a sample never pairs stamps of two
       time frames
     - both tests pass in the simulator, no sample pairs two paths or two time frames; the proof closes by k-induction
