Resize protocol
===============

Each end of a link runs two halves of ``bl_resize``. The requester changes
this end's own transmit container (its slots, its member paths and its parity
path) and asks the far end first. It takes its targets from software's
commits and from the automatic shrink, which removes a member that the far
end reports failed. The responder answers the far end's requests from the
state of this end's receive side. The two directions are independent, and
each has at most one reconfiguration open at a time.

The halves talk through two message channels in word 1 of every member
frame. The request channel carries this end's REQ, PREQ, SWITCH and ABORT,
and the response channel carries this end's answers. ``bl_stripe`` puts the
messages into every frame with a CRC, and ``bl_reasm`` hands back the far
end's messages once per received frame, with a flag that is low when no
copy passed its CRC. There is no retry timer: every message is repeated in
every frame until its phase ends, so a lost or corrupted frame is simply
retried by the next one.

Messages
--------

A message is ``msg_t`` of ``bl_pkg``: a 4-bit type, a 4-bit transaction
number and a 16-bit argument.

.. list-table::
   :header-rows: 1
   :widths: 16 8 12 64

   * - Type
     - Code
     - Channel
     - Argument and meaning
   * - NONE
     - 0
     - both
     - 0. No transaction since the transmit reset (request channel), or no
       open answer (response channel).
   * - REQ
     - 1
     - request
     - Target slots in bits 15:8 and target member mask in bits 7:0
       (``req_arg_t``). Asks the far end whether it can follow.
   * - PREQ
     - 6
     - request
     - Target parity field in bits 15:8 and the member mask in force in bits
       7:0 (``preq_arg_t``). Asks the same for a change of the parity alone.
   * - SWITCH
     - 2
     - request
     - The switch frame S, a transmit sequence number. The far end said
       yes, and the change starts at frame S.
   * - ABORT
     - 3
     - request
     - 0. The transaction ended without a change (NACK, timeout, or a
       number held after a preemption that no request took over).
   * - ACK, PACK
     - 8, 12
     - response
     - The REQ or PREQ argument, echoed. The far end can follow this target.
   * - NACK, PNACK
     - 9, 13
     - response
     - The argument, echoed. Bad request.
   * - NACK_LOCK, PNACK_LOCK
     - 10, 14
     - response
     - The argument, echoed. An added path is not hunted or not locked.
   * - NACK_WINDOW, PNACK_WINDOW
     - 11, 15
     - response
     - The argument, echoed. An added path is locked but outside the deskew
       window.

An answer has bit 3 of its type set, bit 2 set when it answers a PREQ, and
its answer code (``answer_e``) in bits 1:0: 0 accepted, 1 bad request, 2 not
locked, 3 outside the window. Codes 4, 5 and 7 are not sent. For example,
the far end refuses REQ(7, 0x301F) for path 4 out of lock with
NACK_LOCK(7, 0x301F), and accepts PREQ(8, 0x8203) with PACK(8, 0x8203).

Transaction numbers
~~~~~~~~~~~~~~~~~~~

The transaction number counts this end's requests, starting from 1 after
the transmit reset and wrapping from 15 to 0. It advances only when a REQ or
PREQ is first sent, so a commit that is refused or preempted in its check
uses none, and every message of one reconfiguration carries the same
number. The requester takes an answer, ACK or NACK alike, only when its
request type bit, its number and its echoed argument all match the request
on the channel.

A request that a newly failed path preempts in REQ before an answer was
taken, software's or an automatic one, REQ or PREQ, hands its number on. No
ABORT is sent. The request channel keeps
repeating the preempted REQ or PREQ while the automatic request that follows
is checked, and when the check passes it changes to the automatic request's
REQ or PREQ under the same number. The far end judges a request of the open
number with another type or argument anew, so it answers the new target,
and the answers to the old target, which keep arriving for a round trip, no
longer match the echo and are never taken. When no automatic request takes
the number over, because its check refuses it, its target is not sent, or
the decision drops it first (``auto_en`` cleared, or a receive reset, while
the number is held and no automatic request has started its check for it),
the channel sends ABORT of the number, as after a timeout, and the number is
used up. An automatic request already in its check is open and runs on.

The held number keeps the preempted request's REQ timeout. It runs on
through the automatic check and the REQ phase that follows, and is not
started again, so one number spends at most ``resize_timeout`` frames in
REQ however often it is taken over. When the timeout runs out during the
check, the check ends, the channel sends ABORT of the number and the
automatic request ends as a timeout, counted and with every count started
over. A timeout started again at the takeover would let the requester take
a late ACK and name S after the far end had given up its record, so the far
end would not know S (model case 10).

So the requester moves past a number only after an answer to it was taken,
after its timeout, or after a held number was given up. In normal use a
number that was given up is followed by a fresh hold-off before the next
one can be, because each give-up starts every count over. A
misconfiguration with a hold-off of one report can give numbers up much
faster, though: software commits a change without a ramp, the next failure
preempts it in REQ, the automatic check refuses its target and ABORT gives
the number up, and this repeats every few frames. An answered number is
no safer. Its closing SWITCH copies can all be lost while the numbers after
it are given up at once, and it then comes round while the far end still
holds its record (model case 11, see `Model check`_). We therefore hold
every number when its transaction ends, answered or not (DONE, NACK,
timeout, a ramp stopped by a preemption, or the ABORT of a held number),
for 2 × ``resize_timeout`` + 16 transmit frame starts. That is the
responder's give-up time (it drops its record on the ``resize_timeout`` +
16-th received frame after the last REQ or PREQ copy it took) plus a round
trip for the answers it sent before, the same bound as the hold-off after a
transmit reset. A number is then never opened again within the far end's
give-up time of its last message.

The cost is a rate limit. Since a number comes round after 15 others, at
most 16 reconfigurations can end within 2 × ``resize_timeout`` + 16 frame
starts, which is 528 frames at the reset ``resize_timeout`` of 256. A
software commit beyond that is refused with ``TXN_HELD``, and an automatic
request waits in its check, which adds the rest of the hold to its reaction
time (see `Timing and bounds`_). A transmit reset clears the holds. That
loses nothing, because the hold-off after the reset refuses every request
for the same 2 × ``resize_timeout`` + 16 frame starts, counted from a
later cycle than any hold it cleared.

Each number has its own down counter of frame starts, loaded at the end
of its transaction and cleared by the transmit reset. The requester only ever opens
the next number, so it reads one counter (``RSZ_STATUS.TXN_HELD``). A
software commit that meets a held number is refused at once, and an
automatic request runs its check again until the number is free, with
BUSY set. A takeover uses the held number of the preempted request and
does not look at the next one.

Normal operation
----------------

We take an example. The container runs at 40 slots on paths 0 to 3, path 4
sends standby frames and the far end has locked it and holds it inside its
deskew window. Software commits 48 slots on paths 0 to 4 with a slope of 256
(one slot per frame) and ``switch_lead`` = 4.

1. ``bl_resize`` checks the commit (see `Commit checks`_). The checks pass,
   so it opens transaction 7 and sends REQ(7, 48 slots, mask 0x1F) in every
   frame.
2. The far end's responder takes the first good copy. Every path of the
   target mask is locked and in its window, so it answers ACK(7, 48, 0x1F)
   in every frame of its own.
3. Our requester takes the ACK in some cycle after frame 1000 started. It
   names S = 1000 + 4 + 1 = 1005, arms the membership schedule of
   ``bl_gmp_ctl`` (``o_mask_new`` = 0x1F, ``o_switch_seq`` = 1005) and sends
   SWITCH(7, 1005) from frame 1001 on.
4. At the frame start of 1005 the mask in force becomes 0x1F and the slots
   take their first step, 40 to 41. JC(1005), planned two frames earlier,
   already carries the new mask, so the far end's receiver switches on the
   same frame without looking at the handshake.
5. The ramp steps once per frame start and reaches 48 at frame 1012. The
   result is DONE and the requester goes idle.
6. The request channel keeps repeating SWITCH(7, 1005) until the next
   request, so the far end learns the outcome even if every earlier copy was
   lost.

The far end's responder closes transaction 7 when it sees SWITCH(7) (or
ABORT(7)), and then sends NONE.

Parity changes
~~~~~~~~~~~~~~

The parity field (``par_t``: PV, four reserved zero bits, PIDX) is part of
the target, next to the slots and the members. A commit that changes only the
parity field is a parity reconfiguration. It runs through the same three
phases with PREQ in place of REQ, has no ramp and completes at S. Every other
reconfiguration keeps the parity in force, so a slot resize or a path change
shows the same field on ``o_par_old`` and ``o_par_new`` throughout. A
committed field without PV is taken as all zero, the form the JC carries.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Port
     - Meaning
   * - ``o_par_old``
     - Parity field in force, changing at the frame start of S
   * - ``o_par_new``
     - Target parity field while S is armed, else the field in force, like
       ``o_mask_new``
   * - ``o_status.tx_parity``
     - Parity field in force (``RSZ_STATUS.TX_PARITY``)
   * - ``i_rx_parity``
     - Receive parity in force, from the merge, used by the responder

For example, with paths 0 and 1 as members and path 2 enabled as a standby,
software sets ``PAR_EN`` and ``PAR_IDX`` = 2 and commits with the slots and
members unchanged. The requester opens transaction 8 and sends PREQ(8,
0x8203). The far end judges path 2 alone, answers PACK(8, 0x8203), and the
requester names S as for any request. ``o_par_new`` shows 0x82 from the
arming, and from the frame start of S ``o_par_old`` and ``RSZ_STATUS`` show
0x82 too, JC(S) carries it, and the result is DONE. A later commit that
clears ``PAR_EN`` removes the parity in the same way with PREQ(9, 0x0003),
and one with ``PAR_IDX`` = 3 moves it with PREQ(9, 0x8303). A NACK, a timeout
or a refusal leaves the field in force as it was.

Ordering of a change
~~~~~~~~~~~~~~~~~~~~

A growth adds paths at S and ramps up from S. A shrink ramps down from S and
removes its paths only after the ramp has ended, at a second switch frame E
that the requester arms at the frame start of the last ramp step, again
``switch_lead`` + 1 frames ahead. The JC announces E like any other member
change, so the far end needs no message for it. While the ramp runs, the
mask in force is the union of the old and new masks. A change with no ramp
(members only) switches all of them at S. This keeps the slots in force
within the capacity of the members in force at every frame.

Ramp
~~~~

``o_slots_q`` has SLOT_FRAC_W = 8 fraction bits, and the slope is in 1/256
slot per frame, so one ramp step adds or takes the slope from ``o_slots_q``.
The last step is shorter and lands on the target. Because the slope is at
most one slot and targets are whole slots, the first step is always the
full slope, and a change of one slot at slope 256 is a single step that is
both the first and the last. ``o_slots_q`` changes only in the cycle after a
transmit frame start. ``o_slot_step_q`` is the signed change that the next
step of the ramp will apply. It shows the first step from the cycle the
schedule is armed, two cycles or more before the frame start of S − 2, and
then each following step until the frame start of the last step. It is 0
when no ramp is scheduled or running. ``o_slots_target`` is the slot target
of the reconfiguration in SWITCH, RAMP or REMOVE, and the slots in force
otherwise, so a refused or aborted target never shows there. ``bl_gmp_ctl``
reads all three in the cycle after each frame start.

For example, from 40 slots to 41 slots at slope 256, the single step is
256 and ``o_slots_q`` goes from 10,240 to 10,496 at S. From 40 to 42 slots
at slope 96 the steps are 96, 96, 96, 96, 96 and 32.

A preemption stops a running ramp (see `Automatic requests`_). In the cycle
after each frame start ``bl_gmp_ctl`` plans the slots of two frames ahead
from the step shown, so at any time the JCs already count on the step due at
the next frame start and, after the planning cycle, on the one after it. We
therefore fix the stop at the first frame start after the preemption: the
step taken there is taken as planned, and the step shown from then on is the
last one. Before S the last step is the first one, taken at S. While the
ramp stops, ``o_slots_target`` shows where the last step lands, rounded to a
whole slot in the ramp's direction, so ``bl_gmp_ctl`` sees an ordinary ramp
whose last step is the one shown. The plan is exact when the ramp stops on a
whole slot. When it stops on a fraction, the JC planned in the frame of the
last step misses the inflow by up to that step, 11 entities at a quarter
slot per frame and r = 1, and the fill correction takes it out. A stopped
ramp leaves ``o_slots_q`` on a fraction, and the next request ramps from
there to a whole target, with a first step shorter than the slope where the
distance is less than one step.

For example, a shrink from 42 to 14 slots at slope 64 is preempted in frame
f, after the planning cycle of f, with ``o_slots_q`` at 9,984 (39 slots). The
step at the frame start of f + 1 brings it to 9,920, and from there the step
shown, 64, is the last: at f + 2 the slots land on 9,856 (38.5 slots) and
the ramp ends PREEMPTED. ``o_slots_target`` shows 38 from f + 1 on.

Requester
---------

The requester is ``bl_resize_req``. It holds the commit check
(``bl_resize_check``), the ramp (``bl_resize_ramp``) and the holds of the
transaction numbers (``bl_resize_hold``), and ``bl_resize_frame`` next to it
measures the transmit frames and counts the hold-off after a transmit reset.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - State
     - Request channel
     - Leaves on
   * - IDLE
     - last outcome
     - A commit whose target differs from the one in force, outside the
       hold-off and with no automatic request due, or the automatic target
       once it is valid: to CHECK
   * - CHECK
     - last outcome, or the held request
     - The check result, 22 cycles after the start, or later until two frame
       starts have been seen: to REQ (under the held number after a
       preemption in REQ, else the next one), to SWITCH for the bring-up,
       back to IDLE (REFUSED, or PREEMPTED after a preemption during the
       check), or a new check at half the slope for an automatic request
       refused for its slope alone. An automatic request whose next number
       is held runs its check again until the number is free. When the
       timeout of a held number runs out, the check is abandoned at once
       and its result never taken: back to IDLE with TIMEOUT, so the next
       frame already carries ABORT.
   * - REQ
     - REQ or PREQ
     - ACK matching in type bit, number and echo: to SWITCH. A preemption:
       IDLE (PREEMPTED), with the number held. A NACK matching the same way:
       IDLE (NACKED). The ``resize_timeout``-th frame start: IDLE (TIMEOUT).
       An ACK wins over the others in the same cycle, and a preemption over
       a NACK or the timeout.
   * - SWITCH
     - SWITCH(S)
     - Frame start of S: to RAMP, to REMOVE, to IDLE (DONE), or to IDLE
       (PREEMPTED) for a ramp stopped at S
   * - RAMP
     - SWITCH(S)
     - Frame start of the last step: to REMOVE or IDLE (DONE), or IDLE
       (PREEMPTED) when a stop made it the last or drops E
   * - REMOVE
     - SWITCH(S)
     - Frame start of E: to IDLE (DONE)

After a NACK or a timeout the request channel repeats ABORT, and after a
switch SWITCH(S), a stopped ramp included. After a preemption in REQ it
repeats the preempted request until the automatic request takes its number
over, or ABORT when the number is given up (see `Transaction numbers`_). Out
of transmit reset it sends NONE. ``RSZ_STATUS.BUSY`` stays high while a
number is held, and for one cycle after an automatic request ends DONE,
because the register block writes that request's target into the shadow
and active sets only at the end of that cycle. A commit that reached the
requester then would copy the old shadow and bring the removed path back.

Bring-up
~~~~~~~~

After the transmit reset the container is at zero slots with an empty member
mask and no parity. The first commit with slots above zero is checked as
usual, and then applied without a handshake: the requester arms S at once
with the committed mask and parity field and ramps from zero at S. The
request channel stays at NONE, so the far end sees no transaction. Commits
with zero slots before it do nothing. The bring-up ends with ``RESULT`` at
DONE but raises no event, so it is not counted in ``RSZ_DONE``, since it
starts the container rather than reconfiguring it. A bring-up that fails its
checks shows REFUSED with its event, like any refusal.

Hold-off after a transmit reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A transmit reset starts the transaction numbers again. The far end may still
be repeating an answer to a request from before the reset, and a new request
with the same number, type and target would take it. So for 2 × ``resize_timeout``
\+ 16 transmit frames after the reset, a commit that would open a request is
refused (REFUSED, with BUSY low). The bring-up is not held off. The bound
covers a round trip plus the far end's give-up time, as long as
``resize_timeout`` is longer than the round trip. The hold-off follows the
active ``resize_timeout``, so a change during it takes effect at once.

Automatic requests
------------------

The specification's "Automatic shrink on path failure" gives the rules. Here
we describe how the requester carries them out.

Decision
~~~~~~~~

``bl_resize_auto`` takes the far end's report from ``i_rx_report`` when
``i_rx_frame`` and ``i_rx_report_ok`` are high. It registers the report in
the next cycle, judges it against the data members in force and updates the
counts one cycle after that, so a report that arrives in cycle d moves the
failed paths and ``AUTO_STATUS.DUE`` in cycle d + 2. The target is worked out
in four registered stages (remaining members, their count, the product with
``slots_per_path`` by shift and add, then the minimum with the slots in force
and the impossible test), and ``o_valid`` is high once the failed paths, the
configuration in force and ``slots_per_path`` have been steady for four
cycles. The requester never takes a target that is not valid, so a change of
the members at S or E delays the next request by four cycles.

.. list-table:: Decision to requester
   :header-rows: 1
   :widths: 24 76

   * - Signal
     - Meaning
   * - ``o_due``
     - A data member or the parity path is failed, or a preempted automatic
       request left paths to remove
   * - ``o_new_failed``
     - A failed path that the open automatic request does not hold. That
       request holds its removed data members and the parity path, so a
       failed parity waits for the data members.
   * - ``o_valid``, ``o_mask``, ``o_parity``, ``o_slots``
     - The target and its valid flag
   * - ``o_par_only``, ``o_impossible``
     - The target is a parity removal, or removes data members but is not
       to be sent
   * - ``i_take``, ``i_restart``, ``i_preempted``
     - The requester takes the target (or counts it impossible), every count
       starts over, and an open automatic request is being preempted, whose
       removed members join the next target

Starting a request
~~~~~~~~~~~~~~~~~~

The requester takes the target in IDLE once the bring-up is done, the
hold-off after a transmit reset is over and the target is valid. A software
commit in the same cycle is refused and the automatic target waits one
cycle. An impossible target raises ``evt_impossible`` and starts every count
over without leaving IDLE, and a held number is given up with ABORT. Any
other target goes to CHECK with ``auto_slope``. The check returns its slope verdict apart from the others
(``o_slope_ok``), and a check that fails on the slope alone is started again
at half the slope, 22 cycles a try, down to a slope of 1. From there the
request runs as any other and shows ``RSZ_STATUS.AUTO``. While a request is
due or open, ``RSZ_STATUS.BUSY`` is high and software commits that change
the target are refused.

A refusal, a NACK or a timeout of an automatic request ends it and starts
every count over, so the next attempt needs a fresh hold-off. A request that
completes leaves the counts alone: its removed paths leave the membership,
and a parity path still at the hold-off is removed by the next request at
once.

Preemption
~~~~~~~~~~

A newly failed path preempts the open reconfiguration. What the requester
does depends on its state:

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - State
     - Action
     - Ends with
   * - CHECK
     - Waits for the check to end, sends nothing, uses no number, and goes
       to IDLE
     - PREEMPTED, ABORTED
   * - REQ, no answer taken
     - Goes to IDLE and holds its number: the channel repeats the request
       until the automatic request takes the number over, with no ABORT
     - PREEMPTED, ABORTED
   * - REQ with the ACK taken, SWITCH, RAMP
     - The armed S completes and the ramp stops as described under
       `Ramp`_. An unarmed E is dropped, so the mask in force keeps the paths
       that the shrink was removing.
     - PREEMPTED, STOPPED
   * - SWITCH without a ramp, REMOVE
     - The armed frame completes the reconfiguration
     - DONE, WAITED

A stopped ramp that lands on its target with no removal left has completed,
and ends DONE with WAITED. The automatic request then starts from the
configuration in force: the slots the ramp reached (their whole part for the
target) and the mask in force. When the preempted request was an automatic
one, the decision keeps the members it was removing and adds them to the
new target, and ``AUTO_STATUS.OUTCOME`` shows RESTARTED. Every count starts
over when that new request starts. ``AUTO_STATUS.PREEMPT`` and
``PREEMPT_SW`` are written when the automatic request starts, and describe
the reconfiguration that it preempted.

Status
~~~~~~

``o_auto_status`` carries ``AUTO_STATUS`` and the report of ``AUTO_REPORT``
received from the far end, from ``bl_resize_status``. ``REMOVED``,
``PAR_REMOVED`` and ``SLOTS`` are written at every attempt, an impossible
one included. The events are one-cycle pulses in the cycle after the one
that decides them, the same cycle as ``RSZ_STATUS`` shows the result. With
``evt_done`` high, ``o_status.tx_members`` and ``tx_parity`` and ``SLOTS``
hold the completed target. ``evt_preempted`` pulses with every PREEMPTED
result, software's reconfiguration or an automatic one, and never with a
WAITED one, which ends DONE.

Responder
---------

The responder keeps one record: the far end's open transaction number, its
request type (REQ or PREQ) and argument, the answer, and after the close the
outcome and S.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Received
     - Action
   * - REQ or PREQ, same number, type and argument as the open record
     - Repeat the answer and restart the give-up count
   * - REQ or PREQ, otherwise
     - Judge it (see `Judging a request`_) and open a new record (an
       open one is dropped). A request of the open number with another type
       or argument, as after a takeover, is judged anew like any other.
   * - SWITCH of the open number
     - Close with outcome SWITCH and keep S
   * - ABORT of the open number
     - Close with outcome ABORT
   * - ABORT of another number
     - Drop the open record: a later request whose copies were all lost
   * - NONE while open
     - Drop the open record: the far end's transmitter restarted
   * - Anything else
     - Ignored (see `Unexpected messages`_)

The answer to one request is decided once, when its first copy arrives,
and is repeated unchanged. It carries the request's number and argument,
and its type gives the request type and the answer (see `Messages`_). If no message of the open transaction arrives for
``resize_timeout`` + 16 received frames, the responder gives up and drops
the record. The extra 16 frames cover the far end's switch lead (at most 15),
so the record outlives both the REQ phase and every SWITCH copy sent before
S. ``RSZ_STATUS.FAR_BUSY`` is high while a record is open.

Judging a request
~~~~~~~~~~~~~~~~~

A REQ or PREQ is judged in the cycle it is taken, on the paths it adds. We
call ``i_rx_members`` the receive member mask of this end (the mask of the JC
in force at the merge), ``i_rx_parity`` the receive parity in force (the
parity field that ``RX_JC`` shows), ``i_cfg.rx_path_enable`` the paths this
end hunts (``RX_PATHS``), and the added paths of a REQ

.. code-block:: text

   added = target mask and not i_rx_members

The answer is the first that applies:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Condition
     - Answer
   * - Slots above MAX_SLOTS, a mask bit at or above NUM_PATHS, slots
       above zero with an empty mask, or a mask that holds the path of
       ``i_rx_parity``
     - NACK
   * - An added path that is not in ``rx_path_enable`` or not locked
       (``i_rx_locked``)
     - NACK_LOCK
   * - An added path that is locked but not inside the read window
       (``i_rx_in_window``)
     - NACK_WINDOW
   * - Otherwise
     - ACK

Paths that stay members (in the target and in ``i_rx_members``) are not
judged. They carry the container already, and if one has lost lock the
merge treats it as a lost member whatever the resize does, so refusing the
request would only block a repair. Paths being removed (in
``i_rx_members`` but not in the target) are not judged either, so a failed
path can always be removed. A pure slot change therefore needs nothing
from the receive side, and a receive side that has no members yet (after
its own reset) judges every path of the target.

For example, with receive members 0x0F and ``rx_path_enable`` = 0x1F, a
REQ for mask 0x1E adds path 4 only. It is answered ACK if path 4 is locked
and in its window, even while path 0, which it removes, is unlocked.

A PREQ adds at most one path, its parity path, and only when PV is set and
that path differs from the one of ``i_rx_parity`` (or ``i_rx_parity`` has no
PV). The added parity path is judged exactly like an added data path. The
mask of a PREQ is the requester's member mask in force and is not judged.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Condition
     - Answer
   * - Reserved bits of the parity field set, a mask bit at or above
       NUM_PATHS, or PV set with PIDX at or above NUM_PATHS, PIDX in the
       mask, or an empty mask
     - PNACK
   * - An added parity path that is not in ``rx_path_enable`` or not locked
     - PNACK_LOCK
   * - An added parity path that is locked but not inside the read window
     - PNACK_WINDOW
   * - Otherwise, a parity removal and a PREQ for the parity in force
       included
     - PACK

For example, with receive parity 0x82 (path 2), a PREQ for 0x83 moves the
parity to path 3 and is judged on path 3 alone. A PREQ for 0x00 removes it
and is answered PACK even while path 2 is unlocked, so a failed parity path
can always be taken out.

Commit checks
-------------

A commit whose ``slots``, ``tx_members`` or ``tx_parity`` differ from the
target in force (the open target while busy) is a request. It is refused at
once, with result REFUSED and no message, when:

* a reconfiguration is open, or an automatic request is due (BUSY stays
  high and the open one runs on), or an automatic request ended DONE in the
  cycle before (BUSY still high)
* the next transaction number is held (BUSY low, ``TXN_HELD`` high)
* the hold-off after a transmit reset runs
* ``slots`` exceeds MAX_SLOTS, or is above zero with an empty mask
* the mask holds a path that is not built or not in ``tx_path_enable``
* 16 × ``slots`` exceeds the member count × ``slots_per_path``
* a ramp is needed and the slope is zero, above 256, or fails the slope
  check below
* PV is set and PIDX is not built, not in ``tx_path_enable``, or set in
  ``tx_members``, or ``tx_members`` is empty
* the parity field differs from the one in force while ``slots`` or
  ``tx_members`` differ from the target in force as well (not for the
  bring-up, which takes all three together)

A commit refused in the cycle in which the open reconfiguration ends shows
REFUSED one cycle after that reconfiguration's own result, so that both are
seen and counted, and an automatic request that is due waits for that
cycle.

The member count of the capacity check counts data members only, so the
parity path costs one path of capacity. A build with one path refuses every
parity field with PV set. The parity rules hold for a commit that keeps the
parity in force too, so a slot resize is refused while the parity path has
its ``tx_path_enable`` bit clear, and a path add is refused when its mask
holds the parity path.

The slope check refuses 25 × slope × T_f > (``cm_step_max`` − 8) × 288 × 256,
which is the Cm change per frame, slope/256 × 25/288 × T_f, against
``cm_step_max`` less 8 entities for the fill correction. T_f is the length of
the last transmit frame in cycles, counted between frame starts (65,535 when
frames are slower). A check that needs T_f waits for the second frame start
after the reset. The products are formed by shift and add, one bit per
cycle.

.. list-table:: Slope check at ``cm_step_max`` = 64 and one slot per frame
   :header-rows: 1

   * - r
     - T_f (cycles)
     - Cm change per frame
     - Result
   * - 1.0
     - 512
     - 44.4
     - accepted
   * - 0.8715
     - 588
     - 51.0
     - accepted
   * - 0.80
     - 640
     - 55.6
     - accepted
   * - 0.6
     - 853
     - 74.0
     - refused

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - ``RESULT``
     - Meaning
   * - IDLE
     - Nothing since the transmit reset
   * - BUSY
     - A request is being checked or is open
   * - DONE
     - The target is in force (slots, members and parity)
   * - REFUSED
     - Refused at commit, nothing changed. With BUSY high, the open
       reconfiguration runs on
   * - NACKED
     - The far end refused, nothing changed
   * - TIMEOUT
     - No answer within ``resize_timeout`` frames, nothing changed
   * - PREEMPTED
     - A newly failed path ended it: before the ACK nothing changed, after
       it the ramp stopped where the last planned step landed and an unarmed
       E was dropped

``result_pulse`` is high for one cycle with every DONE, REFUSED, NACKED,
TIMEOUT and PREEMPTED, except the DONE of the bring-up. Automatic requests
show their results in the same way, with ``o_status.auto_req`` high. A
refused request leaves its values in the active registers, so a later commit
of any field asks for them again.

Timing and bounds
-----------------

S is named ``switch_lead`` + 1 frames after the last frame started, with
``switch_lead`` below 2 taken as 2. The arming waits, one or two cycles,
until no frame has started in the last two cycles, because the sum is
registered ahead from the last frame's number. So the schedule is armed before the frame
start of S − ``switch_lead``, in time for ``bl_gmp_ctl`` to plan JC(S) at the
frame start of S − 2.

A reconfiguration ends at the latest on the (T + 2L + R + C + 1)-th transmit
frame start after its commit. T is ``resize_timeout``, L the lead, R the
ramp length in frames, ceil(256 × D / slope) for a change of D slots, and C
the number of frame starts that fall within the commit check. The check
answers 22 cycles after the commit, so C is 1 when frames are 22 cycles or
longer, which holds for every build with FRAME_WORDS of 32 or more, and 2
with the 16-word frames of the formal build. The check of an automatic
request starts in the cycle after the decision's target is taken, so it
answers 23 cycles after that and its C is 1 from frames of 23 cycles on,
which every product build still meets. The bound is therefore
T + 2L + R + 2 frame starts in the product and T + 2L + R + 3 in the formal
build.

The longest case is a shrink that removes a path, whose ACK arrives on the
frame start that would otherwise time it out. Its frame starts after the
commit add up as follows.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Phase
     - Frame starts
   * - Commit check
     - C
   * - REQ, with the ACK taken on the T-th frame start or in the cycle
       before it, since the arming then waits for that frame start
     - T
   * - Up to S, named from the T-th frame start
     - L + 1
   * - Ramp, from S to the last step
     - R − 1
   * - Up to the removal frame E, named from the last step
     - L + 1

For example, with T = 4, L = 2 and a shrink from 3 slots to 0 at a slope of
64 (R = 12), a request of the formal build ends at the latest on the 23rd
frame start after its commit. A NACK or a timeout ends within C + T frame
starts, a change that removes no path ends at its last ramp step, and a
change with no ramp ends at S.

An automatic request keeps this bound, counted from the cycle it leaves
IDLE, with C counting the frame starts within all its checks, 22 cycles for
each slope tried. While its next number is held it runs its check again,
so the rest of the hold, at most 2T + 16 frame starts, and one more check
come on top. The next number is held only when 16 reconfigurations have
ended within the last 2T + 16 frame starts. One that takes over a held number has the rest of the
preempted request's T, counted from that request's first REQ or PREQ, so it
ends sooner. A preemption shortens the preempted
request: it ends in IDLE at once in REQ, when the check ends in CHECK, at
its armed frame within L + 1 frame starts, and by the second frame start
after the preemption in a ramp (at S, or the frame start after S, before the
ramp has begun). The automatic request starts four cycles later, once its
target is valid. The
specification's "Reaction time" adds the hold-off and the report's way
from the far end.

Two settings must hold for the handshake to work as stated:

* ``resize_timeout`` must be longer than twice the round trip in frames, so
  that a lossless ACK arrives in time, also for an automatic request that
  takes over a number late in its REQ phase and keeps its timeout, and late
  answers are gone before a number comes round again (see `Transaction
  numbers`_).
* Both ends should use the same ``resize_timeout``, since the responder's
  give-up time is taken from its own register.

A sequence preset (``SEQ_LOAD``) while a switch is armed moves the frame
where both ``bl_resize`` and ``bl_gmp_ctl`` switch, since both compare
sequence numbers modulo 2^16. Software loads the preset only while idle.

Unexpected messages
-------------------

The model treats every message that a state does not expect as an error,
except the following, which the protocol ignores and which the model shows
can occur:

* a NONE, or an answer with another number, type bit or argument, in the
  REQ phase (the far end has not seen the request yet, answers an earlier
  one, or answers the target of a request whose number was taken over)
* an answer of the open number after S was named, even a NACK: it comes
  from a far end that lost its record in a receive reset and judged a late
  REQ copy again (model case 1)
* any answer while idle or in the check of a request that takes over a
  number (late or repeated)
* SWITCH or ABORT while no answer is open, even one that disagrees with the
  outcome on record: it belongs to a newer transaction whose requests were
  all lost while the numbers wrapped (model case 5), or to one from before a
  receive reset

The model finds none of the remaining cases, which are: an answer of another
number after S was named, a SWITCH of another number while an answer is
open, a SWITCH of a transaction that was NACKed (without a receive reset),
and a message type on the wrong channel. The RTL ignores these as well, and
so it does the type codes 4, 5 and 7, which no end sends.

Resets
------

The transmit reset clears the requester, the ramp, the schedule and the
frame period. An open reconfiguration is dropped, ``RESULT`` returns to
IDLE, and the far end sees NONE on the request channel and drops its record.
A commit in the first cycle after the reset is seen. The receive reset
clears the responder: its answer stops, and the far end's request times
out unless a later REQ copy is answered anew. Both resets clear the
automatic decision and its counts. An automatic request that is already
open when the receive reset comes runs on, and a preemption under way
completes, but no automatic request follows it unless a fresh hold-off
fails a path again.

Model check
-----------

``model/resize.m`` is a Murphi model of two ends, each a requester and a
responder, exchanging frames that carry one request-channel and one
response-channel message. A frame in flight can lose either message (a
corrupted copy fails its CRC and counts as lost). Every frame also carries
the members and parity of the next frame, as its JC does, and the far end
takes each frame with the members and parity that the frame before
announced. The ends run at their own pace, one end at most one frame ahead
of the other, with one frame in flight each way. Five configurations at two
slots per path and one slot per frame give growth with an add, a shrink with
a removal after a two-frame ramp, pure member swaps, a parity add and
removal through PREQ, and a slot resize with the parity in force:

.. list-table:: Model configurations with two paths
   :header-rows: 1

   * - Configuration
     - Slots
     - Members
     - Parity
   * - 0
     - 1
     - path 0
     - none
   * - 1
     - 3
     - paths 0 and 1
     - none
   * - 2
     - 2
     - path 1
     - none
   * - 3
     - 1
     - path 0
     - path 1
   * - 4
     - 2
     - path 0
     - path 1

Both ends start at configuration 0, and a transmit reset returns to it.
Software commits any configuration of the table that the commit checks
would pass, so a change between 3 or 4 and 1 or 2, which changes the parity
and the members together, is never committed. A stopped ramp and the
automatic shrink also reach configurations outside the table, such as 2
slots on paths 0 and 1, or 2 slots on path 0 alone, and software commits
from those too. The responder judges only the paths that a request adds to
the members and parity it receives. Whether an added path is locked and in
its window is a free choice at each new REQ or PREQ, and a request that adds
nothing (a shrink, a slot change, a parity removal) is answered ACK. The run
script is ``model/run_models.sh`` (``make model``), where ``MODEL_RUNS``
picks runs by name, ``MODEL_THREADS`` sets the checker's threads and
``MODEL_FAULTS`` checks the planted faults of `Runs`_ instead.

The messages carry what the RTL's carry. The argument of a REQ is its slots
and mask, that of a PREQ its parity (1 or 0 for PV) and the mask in force,
and ACK and NACK both echo the argument with a bit for the request type. A
REQ for one slot and a PREQ that adds the parity then have the same
argument for the same mask, as a REQ for zero slots and a PREQ that removes
the parity do in the RTL, and only the type bit tells their answers apart.
The requester
takes an answer only when the type bit, the number and the echo all match
its open request, and the responder judges a REQ or PREQ of its open number
anew when the type or the argument differs.

The model counts sequence and transaction numbers from the requester's own,
since they are only ever compared with each other within one direction. The
open transaction is always number 0, and a request under a new number moves
every transaction number of that direction down by one. While S or E is
named, the frame last started is sequence number 0 and each frame start
moves the sequence numbers of that direction down by one. In the other
phases no sequence number is compared with the current frame (an earlier S
is only compared with copies of itself), so the model turns them to put the
first one defined at 0. This merges states that differ only by a rotation
of the numbers and loses no behaviour. We added it because the states of a
direction otherwise repeat once for every value of the frame counter. A
transmit reset starts the transaction numbers of end 0 again, and the model
lets those still in flight or on record at end 1 take any place relative to
the new ones, as the real counters can.

.. list-table:: Model sizes
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - SEQ_MOD
     - 4
     - Sequence numbers, more than LEAD + 1
   * - TXN_MOD
     - 4
     - Transaction numbers, in every run (see model case 8)
   * - LEAD
     - 2
     - ``switch_lead``
   * - TIMEOUT
     - 4
     - ``resize_timeout``, above the model's round trip of 3 frames
   * - RSP_TIMEOUT
     - TIMEOUT + LEAD + 1
     - The responder's give-up (``resize_timeout`` + 16 in the RTL)
   * - HOLD
     - TIMEOUT + RSP_TIMEOUT
     - The hold-off after a transmit reset (2 × ``resize_timeout`` + 16)
   * - BOUND
     - TIMEOUT + 2 × LEAD + RAMP_MAX
     - Frames a software request may stay open, RAMP_MAX being 2
   * - AUTO_BOUND
     - BOUND + 1
     - The same for an automatic request, whose commit check may hold one
       frame start
   * - AUTO_HOLDOFF
     - 1
     - Reports received after the counts start over before a path can fail
   * - FAIL_BOUND
     - LEAD + 1 + AUTO_BOUND
     - Frames from the last failure that joined until the failed path has
       left or its request has ended

The invariants, watched on direction 0 (requester of end 0, responder of end
1):

* When frame S reaches the far end, its responder knows S, unless LEAD + 1
  request copies in a row were lost after the ACK or it had a receive reset.
  It never believes a switch of another transaction, so never one that was
  aborted.
* Every frame is sent with the members and parity that the frame before
  announced, and its slots fit the members that the far end receives.
* The requester takes an answer, ACK or NACK, only of its own transaction,
  and never one that the far end judged for another target, the target
  that a takeover replaced included.
* A takeover never changes the transaction number.
* An abort (NACK or timeout) and a takeover before S leave the configuration
  in force.
* One transaction per direction: the number of the open one stays put and
  its target changes only in a takeover, and the responder holds one record.
  The requester has one phase, an automatic request opens only from IDLE or
  by a takeover, and a preempted request waits for its named S or armed E in
  its own phase, so two reconfigurations never overlap.
* Every transaction ends within BOUND frames of its commit (AUTO_BOUND for
  an automatic one), counted by a frame counter in the model. The checker's
  own deadlock check is on as well.
* The members in force always carry the slots in force, and a removal is
  armed only for a shrink.
* The parity path is never a data member, an abort leaves the parity in
  force, and a PREQ moves neither the slots nor the members.

Automatic trigger
~~~~~~~~~~~~~~~~~

In the runs with failures the paths of end 0 can fail, and end 0 then
shrinks its own transmit direction with no software step. A failure is a
free event that can come at any time for a path in force, once a report has
been received since the counts last started over, and it stands for a path
whose count reaches the hold-off. A report in which every data member in
force is set is not taken, so a data member can fail only while another data
member in force has not. The decision works as follows.

* The target takes every failed data member out, cuts the slots to what the
  remaining data members carry and keeps the parity. When no data member has
  failed and the parity path has, the target removes the parity through
  PREQ. A target without a data member is not sent, and the counts start
  over.
* The automatic request passes a commit check, with at most one frame start
  inside it, and then the same three phases as a software request. It opens
  as soon as the requester is free, and a software commit is refused from the
  first failure until the automatic request ends.
* A newly failed path preempts the open reconfiguration, software's or an
  automatic one. In REQ the automatic request takes over the number, with
  no ABORT between. While its check runs the request channel repeats the
  preempted REQ or PREQ, and then it carries the new target under the same
  number. The preempted request's timeout runs on through the check and the
  new REQ phase, and if it runs out during the check the automatic request
  ends with ABORT of the number, as a timeout in REQ would end it. Once S
  is named, S still comes with its added paths and parity, since JC(S) may
  already be out, but the ramp does not start. In RAMP the ramp stops at
  the slots in force. A removal that was not armed yet is dropped, and an
  armed removal frame E completes first. A failure during the automatic commit check just
  joins its target. A failed parity path does not preempt an automatic
  request that removes data members, since it could not join that target,
  and its removal is the next request.
* A NACK or a timeout of an automatic request starts every count over, and
  the path can fail again after a fresh hold-off. A transmit reset of end 0
  clears the decision and every count.

After a takeover the far end keeps answering the preempted target until the
new REQ or PREQ reaches it, which takes a round trip and, with losses,
longer. The requester ignores these answers, a stale NACK included, since
their echo or type bit differs. A target can change more than once under
one number, and even come back: in the three-path run a software REQ for one
slot on path 0 with the parity was replaced by a parity removal and then by
a removal of path 1, whose target is that same REQ again. The far end then
answers the first copy it judged, which is right, since its argument is the
open one. The check of the judged target compares whole targets for this
reason.

The three-path run has one slot per path and the parity on path 2, so that
two data members can fail together or a data member beside the parity:

.. list-table:: Model configurations with three paths
   :header-rows: 1

   * - Configuration
     - Slots
     - Members
     - Parity
   * - 0
     - 2
     - paths 0 and 1
     - path 2
   * - 1
     - 2
     - paths 0 and 1
     - none
   * - 2
     - 1
     - paths 0 and 1
     - path 2
   * - 3
     - 1
     - path 0
     - path 2
   * - 4
     - 3
     - paths 0, 1 and 2
     - none

The runs with failures check the following as well.

* An automatic request only removes. It keeps a data member, never raises
  the slots and never adds the parity, so it never removes the last data
  member.
* A failed path is a path in force, and while one is pending a software
  request stays open only while it waits for its named S or armed E.
* A failed path leaves the configuration in force, or its automatic request
  ends, within FAIL_BOUND frames of the last failure that joined the
  request. A parity removal that follows the data members counts from the
  end of their request, and the hold-off after a transmit reset is not
  counted.
* Fourteen events must each be reached, or the run fails: a failure during
  the automatic commit check, a takeover in REQ, a failure between the
  naming of S and S, in a ramp, while a removal is armed and during an
  automatic request, an automatic request done and one timed out, an
  automatic parity removal, a target not sent, two data members removed
  together, a parity removal after the data members, an answer to a
  preempted target ignored, and a kept number timing out during the check.
  The two-path runs cannot reach two data members removed together, a
  parity removal after the data members, a failure during the automatic
  commit check or one during an automatic request, so they skip these four.

The model found three faults of the automatic shrink as first written,
model cases 7 to 9. A switch frame S that was named is now kept after a
preemption (case 7). Preempted requests used transaction numbers up without
a round trip or a timeout, and an automatic request repeats its target, so
an old ACK came round to a new request of the same target within the far
end's give-up time (case 8). The takeover of the number settles this. A
number now ends only with an answer taken, a timeout, or an automatic
request that is not sent after a takeover, so the use of numbers is bounded
by the timeout again, as before the automatic trigger, and every run passes
with four numbers. A parity failure that preempted an automatic data
removal only repeated it under a new number (case 9), so it now waits.

The rule as first given did not say whether the timeout starts again when
the automatic request takes over a number, and a restart breaks the far
end's record (model case 10). In the auto run a software PREQ that removes the parity
reached the far end once and every later copy was lost. The parity path
failed two frames later, and the automatic request asked for the same
parity removal under the same number, so the far end's old record still
matched it. The ACK came on the last frame of the new timeout, and frame S
fell eight frames after the far end's last copy, past its give-up time of
TIMEOUT + LEAD + 1, so the far end did not know S. The give-up time covers
one REQ phase per number, so the model keeps the preempted request's timeout
running, and the RTL has to do the same. ``resize_timeout`` + 16 then still
covers the REQ phase of a number and every SWITCH copy. Keeping the timeout
only when the target is unchanged would not do, since a target can come
back under the same number, as described above.

A number can also be used up by an automatic request that is refused at its
check or not sent after a takeover. ``REFUSALS`` sets how many automatic
checks may refuse their target in a run, as under the misconfigurations of
the specification's "Transaction numbers", and only runs with refusals hold
numbers. Every number is held for ``NUM_HOLD`` = TIMEOUT + RSP_TIMEOUT
frames, the model's form of 2 × ``resize_timeout`` + 16, when its
transaction ends, answered or not. A software commit and an automatic
request open only the next number when it is free, and an automatic check
that passes while it is held runs again. The other runs leave refusals and
holds out, which only adds behaviour.

With refusals and the first rule, which held only numbers given up without
an answer, the model found model case 11. A request is answered and
switched, every SWITCH copy is lost, and three more numbers are given up in
the same frame by software requests preempted in REQ whose automatic checks
are refused. The next request then has the answered number again while the
far end still holds its record, and its ABORT closes that record. The hold
now starts at every end of a transaction, and auto_refused passes in the
cut form given below.
``HOLD_ALL`` of 0 brings back the first rule as the planted fault
given_up_only.

The full auto_refused run does not finish within five minutes. With every
automatic check free to refuse (the first form of the run) it explored
13,620,000 states in 300 s at a load of 1 to 10, and with three refusals
6,860,000 states at a load of about 25, both with the queue still growing.
A hold of 8 frames instead of 11 is not a valid cut, because the model then
finds an answer taken from another transaction, and a hold of 9 did not
finish either. Search depths of 60 and 50 were stopped after about three
minutes with their queues still growing. The run therefore keeps the full
hold and is cut in two ways.

* Three refusals per run (``REFUSALS`` of 3), the fewest that case 11
  needs with four numbers. It leaves out a fourth or later refusal in a run,
  so at most three numbers are given up through a refused check.
* A search depth of 44 rules, about 9 transmit frames of end 0 counted from
  the start. Case 11 takes 40 rules, 8 frames of end 0. The cut leaves out
  every later state. A held number is therefore never seen to open a
  request again after its hold of 11 frames has run out, and the run checks
  only that no number is reused within its hold, that the other invariants
  hold while numbers are held, and that an automatic request waits for a
  held number (a cover point, reached 22,892 times).

Runs
~~~~

Every run below passed on the present model. They ran with
``MODEL_THREADS=4`` at ``nice -n 10``, while other jobs shared the eight
cores, and the load is the one-minute load average at the start of each
run. auto_refused ran in a call of its own, at the same time as the last
three of the others. The times are those of the checker alone, whose C compiles in about 17 s at a load of 3.

.. list-table:: Runs, four threads each
   :header-rows: 1

   * - Run
     - What moves
     - States
     - Time
     - CPU time
     - Load
   * - one_direction
     - End 0 requests, end 1 answers
     - 50,798
     - 5 s
     - 3 s
     - 23
   * - transmit_reset
     - As one_direction, with a transmit reset of end 0
     - 190,860
     - 23 s
     - 17 s
     - 22
   * - receive_reset
     - As one_direction, with a receive reset of end 1
     - 138,482
     - 4 s
     - 11 s
     - 20
   * - two_ends
     - Each end makes one request and answers the other's
     - 616,816
     - 12 s
     - 48 s
     - 16
   * - auto
     - End 0 requests and its paths fail, end 1 answers
     - 324,329
     - 6 s
     - 27 s
     - 12
   * - auto_transmit_reset
     - As auto, with a transmit reset of end 0
     - 880,704
     - 49 s
     - 85 s
     - 10
   * - auto_receive_reset
     - As auto, with a receive reset of end 1
     - 846,451
     - 68 s
     - 77 s
     - 12
   * - auto_three_paths
     - As auto with three paths, without the bound checks
     - 1,600,464
     - 98 s
     - 179 s
     - 22
   * - auto_refused
     - As auto, with up to three automatic checks refusing their target and
       every number held when its transaction ends, to a depth of 44
     - 3,391,597
     - 184 s
     - 263 s
     - 10

The eight runs without refusals leave the holds out and found the same
state counts as before the holds went in.

The times depend mostly on the other jobs. A second pass of all eight runs
at a load of 1 to 2 found the same states in 1 to 39 s each, with the same
CPU times, and a run took up to six times as long while the load stood at
40 to 50, when the four threads got less than one core between them. With
the cores free the checker finds 30,000 to 50,000 states per second.

Three runs are cut, and every run keeps some parts still. The cut of
auto_refused is given above, and the others leave out the following.

* two_ends lets each end make one software request (``END0_TXNS`` and
  ``END1_TXNS`` of 1) and searches every state, where it used to search to
  a depth of 24 steps, about six frames per end, with no limit on requests.
  It leaves out a second request of either end, so a request of one end
  meets at most one request of the other, but that meeting can now fall
  anywhere in either one, and the whole timeout, switch and ramp fit in.
* auto_three_paths leaves out the two bound checks (``BOUNDS`` of 0): that
  a transaction ends within BOUND or AUTO_BOUND frames, and that a failed
  path leaves or its request ends within FAIL_BOUND frames. Their frame
  counters nearly double the states. The two-path runs with failures keep
  both checks. We ran the three-path run with them once by hand, and it
  passed with 2,825,831 states in 76 s (306 s of CPU, four threads, load 5),
  but it took 345 s when the load rose from 2 to 43 during the run.
* Only two_ends lets end 1 request. The other runs keep end 1's requester
  idle, which loses nothing for the invariants, because the requester and
  responder of one direction never read the other direction's state, and
  frame losses are free per message anyway. No run lets both ends request
  while paths fail, since the decision reads nothing of the other
  direction, and no run has both resets.

The reset runs with failures no longer limit the commits of end 0. The
limit of three commits kept a count of them in every state and made the
space larger, 1,950,754 states for auto_transmit_reset against 1,079,872
without it, measured on the model before the sequence numbers were settled
outside the switch phases.

The runs got smaller and faster for three reasons besides the cuts. The
relative numbering merges states: one_direction has 50,798 states, where it
had 913,868 before this and the new message fields. The checker's C was
4.7 MB and took over 20 minutes to compile under load. Most of it was the
routine that prints a state, whose size grows steeply with the nesting of
records and arrays, so a frame in flight is now one record per direction
with the message arguments as plain fields, and the C is 1.6 MB. And the
commit limits of the reset runs are gone.

.. list-table:: Planted faults (``MODEL_FAULTS=all``)
   :header-rows: 1

   * - Fault
     - Constant
     - Run
     - Error found
     - States
   * - give_up
     - ``RSP_TIMEOUT`` = TIMEOUT
     - one_direction
     - responder does not know the switch frame (case 2)
     - 4,418
   * - hold_off
     - ``HOLD`` = TIMEOUT
     - transmit_reset
     - answer taken from another transaction (case 3)
     - 2,189
   * - two_numbers
     - ``TXN_MOD`` = 2
     - one_direction
     - answer taken from another transaction (case 4)
     - 5,125
   * - old_numbers
     - ``TAKEOVER`` = 0
     - auto_three_paths, auto
     - answer taken from another transaction (case 8)
     - 34,674 and 101,263
   * - no_echo
     - ``ECHO_CHECK`` = 0
     - auto
     - answer taken that was judged for another target
     - 10,793
   * - timer_restart
     - ``KEEP_TIMER`` = 0
     - auto
     - responder does not know the switch frame
     - 114,789
   * - given_up_only
     - ``HOLD_ALL`` = 0
     - auto_refused
     - ABORT taken for another transaction (case 11)
     - 660,703

Each fault sets one constant of a copy of the model, and the run script
passes it only if every run listed stops on the error given. The last pass
ran with ``MODEL_THREADS=2`` at a load of 9 to 24, and each fault was found
within 4 s, given_up_only within 24 s. The state counts depend on the order
in which the threads meet the states. For given_up_only the script only
asks for an answer or ABORT taken for another transaction, because a run
with four threads stopped on an ACK of the answered number taken by its new
request, the same case reached from the answer side. ``TAKEOVER`` of 0 brings back the rule before the takeover, an
ABORT on a preemption in REQ and a new number for the automatic request.
With four numbers it finds case 8 in the two-path run too, where a
preempted software request and two timeouts bring the numbers round to the
ACK of a software shrink while the far end still holds it.
``ECHO_CHECK`` of 0 takes answers on their type and number alone, and
``KEEP_TIMER`` of 0 starts the timeout again at a takeover (the trace
above). These constants exist in the model only.

The model leaves out the ramp arithmetic and the commit checks (a fixed
five-entry table stands in), the sequence preset and rates more than one
frame apart. Of the automatic shrink it leaves out the report's transit and
its RV and RT bits, hold-offs longer than one report, the halving of
AUTO_SLOPE, a refused automatic check outside auto_refused, AUTO_EN, the
write-back into the shadow configuration, the receive reset of end 0 and
failures of end 1's paths. In the model a ramp stops at the slots in force at the failure, and
the RTL has to stop at the last step that ``bl_gmp_ctl`` has already read.
The JC of the model announces one frame ahead, while the RTL plans JC(S) at
S − 2, so the window of case 7 is two frames wide there. Each counterexample
the model found is written down in
``dv/tests/cases/resize_model_cases.txt``, and cases 1 to 6 are replayed by
directed tests.

We wrote no second model of a pipeline. The requester and responder read and
write their state in the same cycle. The only work spread over cycles is the
commit check, during which the requester sits in CHECK and refuses other
requests, and the ramp step, which is worked out ahead in three registered
stages between frame starts that are at least 16 cycles apart. Both are
covered by assertions and the unit tests.

What we decided
---------------

* The request channel repeats the last outcome (SWITCH or ABORT) until the
  next request, rather than going quiet, so a far end that missed it learns
  it later and NONE keeps its one meaning (transmitter restarted).
* The first answer of a transaction decides, and the responder judges a
  transaction once.
* Every answer echoes the request's argument, and its type carries the
  request type, the answer and the reason, so a NACK is matched as strictly
  as an ACK. It costs nothing, since the argument field is free, and stops
  a stale answer of the same number for another target or type.
* A request preempted in REQ before its answer hands its number to the
  automatic request that follows instead of sending ABORT. Preemptions then
  use no numbers, and a number moves on only after an answer, a timeout or
  a refused or unsent automatic request (model case 8).
* The responder waits ``resize_timeout`` + 16 frames before it gives up, and
  the requester holds off 2 × ``resize_timeout`` + 16 frames after a
  transmit reset (model cases 2 and 3).
* There is no NACK for a busy far end or for capacity. One open request per
  direction is kept by the requester, so the responder has nothing to be
  busy with, and capacity is checked at the commit.
* A shrink removes its paths at a second armed frame after the ramp, and a
  change of members only switches all of them at S.
* A parity change has a request of its own and never travels with a change
  of slots or members. It needs no ramp and no removal frame, and the far
  end judges one path at most. PREQ carries the members in force, so the far
  end can refuse a parity path that is also a data member.
* A stopped ramp takes the steps that the JCs already plan on, so a stop on
  a whole slot costs the GMP buffer nothing. Stopping at the next step shown
  would leave one JC a step too far in every stop.
* A preemption in the commit check waits for the check to end, at most 22
  cycles, so the requester is never idle with a check running and the check
  keeps its single caller.
* A failed parity path does not preempt an automatic request that removes
  data members. Restarting that request would only repeat it, and the
  parity removal follows it anyway.
* Counts start over when an automatic request fails or follows a
  preemption, not when one completes, so a parity path that failed beside a
  data member is removed right after it.

Tests
-----

The unit testbench (``dv/unit/bl_resize``) runs two ``bl_resize`` back to
back. Each end has its own frame ticker, and the channel takes the messages
one cycle after each frame start, adds the CRC, can lose the frame or flip a
bit of either message, and delivers after a latency. Its checks hold in
every test: the slots move only by the step that ``o_slot_step_q`` showed
in the cycle after the previous frame start (the first step only when that
frame start is S), a step is the slope or the last step onto the target, the
target shown is the one committed, the mask and the parity change only at
the armed frame with the lead, a parity change alone is asked with PREQ and
every other with REQ, added paths are in before the ramp moves and removed
ones stay until it ends, each result
matches the target or leaves the configuration alone, each reconfiguration
ends within its bound, the far end knows S when frame S arrives (unless more
than the lead of copies in a row were lost), and never believes a switch that
was aborted. A request preempted before its answer stays on the channel
unchanged, never followed by ABORT, until a request of the same number takes
it over or an ABORT of that number gives it up. The slots of every frame are those that ``bl_gmp_ctl``'s
prediction of two frames before gives, from ``o_slots_q``, ``o_slot_step_q``,
``o_slots_target`` and the schedule, with one miss of at most a step allowed
for a ramp stopped on a fraction.

For the automatic shrink each direction has a report source: the far end
judges every frame it receives, sums the frames judged between its own frame
starts into one report, and can mark paths dark, stop aligning (RV clear),
pause its judging (RT repeats) or corrupt reports. The testbench keeps its
own model of the decision, one cycle behind the unit, and compares every
cycle ``AUTO_STATUS.DUE``, the set-aside flag and event and the received
report, and at every automatic attempt its target, ``REMOVED``, ``SLOTS``,
``PREEMPT`` and ``PREEMPT_SW`` and the request sent. Where it sees a newly
failed path during an open reconfiguration, it expects the preemption of the
table above and, for a ramp, the slots where the stop must land.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``resize_basic`` (and 8, 2, 1 paths, MAX_SLOTS 20, random start)
     - Growth, a path add with growth, a shrink removing two paths
   * - ``resize_bringup``
     - First commit without messages, then a refusal in the hold-off
   * - ``resize_random``, ``_8p``, ``_2p``, ``_lossy``
     - Random targets from both ends, lost and corrupted messages, paths in
       and out of lock (30 % lost frames and 40 % corrupted copies in
       ``_lossy``)
   * - ``resize_timeout``
     - No answer: TIMEOUT, ABORT closes the far end, old configuration kept
   * - ``resize_nack_lock``, ``resize_nack_window``
     - NACK for an added path that is not locked or not in its window
   * - ``resize_busy``
     - A slot resize requested during a path add is refused, the add runs on
   * - ``resize_limits`` (and 2 paths)
     - Every refusal at commit, with the capacity limit met exactly and
       passed by one slot
   * - ``resize_seq_wrap``
     - A ramp across the sequence wrap
   * - ``resize_both``
     - Both directions at once over a lossy channel
   * - ``resize_ramp_exact`` (and 4 paths)
     - Slots, step and target compared frame by frame with the ramp above:
       a long ramp, one-slot ramps up and down, a commit refused at the check
       before an accepted ramp, a commit refused while S is armed, and a
       ramp with a short last step
   * - ``resize_judge_added``
     - A member out of lock and window does not stop a growth or its own
       removal. An added path that this end does not hunt is refused
       NACK_LOCK, and one out of lock or window NACK_LOCK or NACK_WINDOW,
       each answer echoing the request
   * - ``resize_dr8_slope``
     - One slot per frame refused at T_f = 853 (r = 0.6) and run at
       T_f = 588 (r = 0.8715), and the limit itself: refused at T_f = 646,
       taken at 645
   * - ``resize_reset_mid``
     - Transmit reset mid-ramp, commit in the first cycle after it, receive
       reset of the far end mid-request
   * - ``resize_rsp_reset``, ``resize_loss_run``, ``resize_tx_reset_stale``,
       ``resize_stale_answer``, ``resize_wrap_record``
     - The model's counterexamples 1 to 5
   * - ``resize_parity`` (and 8 paths)
     - A parity add, a slot resize and a path add with parity in force, a
       move, a removal and a shrink with parity, each over a channel that
       loses the first three request copies and 10 % of frames
   * - ``resize_parity_busy``
     - A slot resize committed while a parity add is open is refused, the
       add runs on
   * - ``resize_parity_limits`` (and 8, 2, 1 paths)
     - Every parity field on every path, and each parity refusal at commit,
       each result compared with the testbench's own reading of the rules
   * - ``resize_parity_bringup``
     - Bring-ups refused for their parity, then one with parity and no
       message, followed by the far end's receive parity
   * - ``resize_parity_nack`` (and 8 paths)
     - PNACK_LOCK and PNACK_WINDOW for an added parity path and PACK for a
       removal of an unlocked one, then forged PREQ and REQ copies (reserved
       bits, paths not built, parity in the mask, empty mask, REQ on the
       receive parity path) and 400 random ones, each answer compared with
       the testbench's own judgement
   * - ``resize_auto_holdoff``
     - An outage of seven judged frames at a hold-off of 8 leaves the path in,
       and a lasting one is removed on the eighth report with its bit set
   * - ``resize_auto_set_aside``
     - Reports marking every data member are set aside and move no count,
       with the parity path unmarked
   * - ``resize_auto_rv_rt``
     - Reports with RV clear, which hold the last RDEF, and reports that
       repeat their RT are not taken
   * - ``resize_auto_parity_only``, ``_data_parity``
     - A failed parity path is removed with PREQ; with a data member failed
       too, the data member goes first and the parity follows at once
   * - ``resize_auto_impossible``
     - A target under one slot is not sent, counted, and the next attempt
       comes after a fresh hold-off; with more slots per path it is sent
   * - ``resize_auto_slope``, ``_refused``
     - At T_f = 731 (r = 0.7) one slot per frame is refused and the request
       ramps at half a slot; with ``cm_step_max`` = 8 every slope down to 1
       is refused, the request ends REFUSED and the retry comes after a
       fresh hold-off
   * - ``resize_auto_bringup``
     - A failure stops the bring-up ramp, and the automatic request waits
       for the hold-off after the transmit reset
   * - ``resize_auto_pre_check``, ``_pre_req``
     - A software request preempted in its check (no message) and in REQ
       (held, no ABORT), then the automatic request, which takes over the
       held number
   * - ``resize_auto_pre_ramp256``, ``_pre_ramp64``
     - A software shrink stopped in its ramp, where the JCs planned it, then
       the automatic request from the slots reached
   * - ``resize_auto_pre_removal``
     - A software removal whose E is armed completes (WAITED) before the
       automatic request
   * - ``resize_auto_second``
     - An automatic request stopped by a second failure; the next one
       removes both paths
   * - ``resize_auto_busy``, ``_nack``
     - Commits refused busy while due; a timeout and a NACK of an automatic
       request, a software commit taken in between, and the retry after a
       fresh hold-off
   * - ``resize_auto_enable``, ``_resets``, ``_wrap``
     - ``auto_en`` cleared while due and while open; a transmit reset in an
       automatic ramp and receive resets in the count and in a request; an
       automatic ramp across the sequence wrap
   * - ``resize_auto_paths_1p``, ``_2p``, ``_4p``, ``_8p``
     - Data members failed one after the other down to the last, which stays,
       then the parity path where there is one, with 10 % of reports
       corrupted; with one path every report is set aside
   * - ``resize_auto_named_s_parity``, ``_shrink``
     - Model case 7: the parity path fails between the naming of S and S.
       A parity removal completes at S; a shrink keeps its members, stops
       after the step taken at S, and the automatic parity removal follows
   * - ``resize_takeover_wrap`` (8 paths)
     - Model case 8: with every request copy lost after the far end ACKed
       an automatic removal, 16 rounds of a software commit preempted in
       REQ, its number taken over twice and a timeout use one number each,
       and the ACKed number and target come back long after the far end gave
       up
   * - ``resize_takeover_stale``
     - Model case 8: a growth that the far end NACKed and, after a receive
       reset, ACKed is preempted before either answer arrives; the automatic
       removal asks under its number with no ABORT between, ignores both old
       answers and completes on the far end's new ACK
   * - ``resize_auto_parity_waits_req``, ``_switch``, ``_ramp``
     - Model case 9: the parity path fails while an automatic data removal
       is in REQ, SWITCH or RAMP; the removal runs on under its number and
       the parity removal follows under the next
   * - ``resize_takeover_timer``, ``_late``
     - Model case 10: the far end takes one copy of a parity removal's PREQ
       and every later request copy is lost. The parity path fails and the
       automatic request takes the number over with the same PREQ. With the
       far end's last ACK copies let through only as it gives up its record,
       the kept timeout has run out: ABORT, an automatic TIMEOUT, and the
       retry under the next number after a fresh hold-off. With the ACK let
       through two frames before the kept timeout ends (``_late``), S is
       named and the far end knows it. No REQ phase of a number lasts more
       than ``resize_timeout`` frame starts.
   * - ``resize_txn_hold_enable``, ``_slope0``, ``_step_max``, ``_spp``,
       ``_auto_en``, ``_rx_reset``
     - Hold-off of one report, answers lost. In 16 rounds a software
       commit is preempted in REQ and its held number given up with ABORT,
       under a member with its ``tx_path_enable`` bit clear, ``auto_slope``
       of 0, ``cm_step_max`` of 8, ``slots_per_path`` of 4, ``auto_en``
       cleared after the preemption, or a receive reset after it. The first
       number comes round in about 18 frames and is held: a commit is
       refused with BUSY low, and the number opens a request again 136
       frames (2 × 60 + 16) after its give-up, for a software commit
       (``_spp``, ``_auto_en``, ``_rx_reset``) or an automatic request that
       waits in its check with software refused busy (the others). In every
       test the testbench keeps its own hold of each number and compares
       ``TXN_HELD`` every cycle, and its commit rules refuse a commit while
       the next number is held.
   * - ``resize_txn_hold_answered``
     - Model case 11 under ``auto_slope`` of 0. A shrink completes, every
       later request copy is lost, and the next 15 numbers are given up in
       rounds as above. The answered number comes round held, a commit is
       refused, and it opens a request again 136 frames after its DONE.
   * - ``resize_takeover_timer_check``
     - Model case 10: a software shrink is preempted in REQ just before the
       last frame start of its timeout, and the automatic removal's check
       halves the slope three times. The kept timeout runs out in the check,
       ABORT follows the held REQ with no request of the new target, and the
       removal ends as an automatic TIMEOUT and is retried under the next
       number
   * - ``resize_takeover_timer_race``
     - Model case 10 with frames of 16 cycles, shorter than the check. In
       17 rounds the failure report that starts the automatic removal
       arrives a cycle later each time, a few cycles before the last frame
       start of the software shrink's timeout, so the kept timeout runs out
       at every point of the automatic check. In each round the automatic
       TIMEOUT and ABORT of the number come before the next frame takes its
       message, and no REQ phase exceeds ``resize_timeout`` frame starts
