Register block
==============

``bl_csr_pm`` is the only unit that software sees. It is an APB4 slave with
the register map of the interface document, and it drives the active
configuration (``o_cfg``), the one-cycle commands (``o_cmd``) and the two
datapath resets. In the other direction it takes the event pulses and status
levels of every unit and turns them into counters, sticky bits and the level
interrupt. Everything runs on ``i_clk`` and is reset by ``i_rst_n`` alone, so
the soft resets never touch a register.

The unit is five files. ``bl_csr_pm.sv`` is the top of the unit and holds
the commands, the datapath resets, the sticky bits and enables and the
counters. It instantiates the other four.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``bl_csr_pm_apb.sv``
     - APB front end: address decode, read mux of every register and status
       view, read data and error flops, ``RX_JC_SEQ`` and time-of-day sample
       copies
   * - ``bl_csr_pm_cfg.sv``
     - Shadow and active sets of the eleven configuration registers 0 to 10,
       with the shadow write, the commit and the automatic shrink update
   * - ``bl_csr_pm_tod.sv``
     - Shadow and active sets of the time-of-day registers 11 to 19
   * - ``bl_csr_pm_counter.sv``
     - One saturating counter, instantiated 33 times for the block counters
       and ten times per path

The cut between the front end and the rest follows the direction of the
data. The front end only reads the register file, as packed ports (the
counters, the sticky and enable words, and the shadow and active views of
the addressed configuration register), and hands back a write strobe with
one select line per writable register, the byte mask and the configuration
index. Every flop written by software therefore sits in ``bl_csr_pm.sv`` or
one of its two configuration submodules, and every flop that only serves a
read sits in the front end.

Both configuration submodules see the same shadow writes, index, byte mask
and commit, and each returns the shadow and active view of the addressed
register. A submodule returns zero for an index it does not
hold, so ``bl_csr_pm.sv`` simply ORs the two views before they go to the
front end.

APB access
----------

The front end decodes the address in the setup phase and registers both the
read data and the error flag, so ``o_prdata`` and ``o_pslverr`` come straight
from flops in the access phase and no input reaches an APB output in the same
cycle. A read therefore returns the register as it was in the setup cycle.
Writes are decoded again from the held address in the access phase and take
effect at the edge that ends it. Outside an access phase both flops are zero.

``o_pready`` is a flop that is low in the first cycle after every cycle with
``i_rst_n`` low and high otherwise. The only wait state of the block is an
access phase that falls in that cycle, typically because the reset hit the
setup phase. We decode such an access phase a second time, so the read data
is in place when ``o_pready`` rises one cycle later.

The error cases are the two of the register map: an address that is not in
the map (including the path blocks at and above NUM_PATHS) and a write to a
read-only register. The whole path block counts as read-only, so a write to
one of its reserved words also gets the error, while a read of a reserved
word returns zero without one.

Configuration and commands
--------------------------

The shadow and active sets are both stored as ``cfg_t``, and two small
functions convert between that struct and the eleven 32-bit register views.
A shadow write merges the strobed bytes into the current register view, so
reserved bits and the bits of absent paths drop out when the view is turned
back into fields. The parity field of ``TX_PATHS`` is kept as ``tx_parity``
with its reserved bits at zero. ``PAR_IDX`` is stored as written, even for a
path that is not built, because the resize control must see such a commit
to refuse it. ``CMD.COMMIT`` copies the whole shadow struct into the
active one at the edge that ends the write, and ``o_cmd.commit`` is a flop set
at the same edge. In the cycle of the pulse the active set therefore already
holds the new values, and a ``SEQ_LOAD`` or ``REALIGN`` written together with
the commit pulses in that same cycle.

Automatic shrink
----------------

Two inputs bring in the automatic shrink. ``i_auto_status`` comes from the
resize control and carries the levels behind ``AUTO_STATUS``, the last
report received with its flag high and seven one-cycle events.
``i_tx_report`` is this end's own report from the merge, which the
striping puts into the next transmit frame. The front end shows both as
``AUTO_STATUS`` and ``AUTO_REPORT`` and ``rsz_status.auto_req`` as bit 6 of
``RSZ_STATUS``, with the bits of absent paths masked. ``TX_AUTO`` is the
eleventh configuration register and goes through shadow and commit like
the others.

When ``evt_done`` is high, the completed target is in force, and we write
it into both sets at the end of that cycle: ``i_auto_status.slots`` into
``slots``, ``i_rsz_status.tx_members`` (masked to the built paths) into
``tx_members`` and ``i_rsz_status.tx_parity`` (reserved bits cleared) into
``tx_parity``. The update is applied after the shadow write and the commit
of the same edge, so it wins for those fields, while the written
register keeps its other fields and a commit copies the other fields of the
shadow. For example, with ``TX_CONT`` at slope 256 and 80 slots, a write of
slope 128 and 32 slots that meets a shrink to 68 slots leaves the shadow at
slope 128 and 68 slots and the active copy at slope 256 and 68 slots.

The active set then changes without a ``cmd.commit`` pulse. This is safe
because the only unit that reads these fields, the resize control, reads
them at a commit. A commit at the same edge as the update pulses in the
next cycle with the updated fields, which equal the target in force, so the
resize control does not take it as a request. A commit one edge earlier
pulses in the cycle of ``evt_done`` with the old fields, and the resize
control refuses it while the automatic request is open, as for any commit
while ``AUTO_STATUS.DUE`` is set.

The assertions at the end of ``bl_csr_pm_cfg.sv`` hold the update to this.
Outside the four fields the active set changes only at a commit and the
shadow only at a write. A commit copies the whole shadow unless an update
met it, and after ``evt_done`` both sets hold the target of that cycle.

.. list-table:: Events of the automatic shrink
   :header-rows: 1
   :widths: 30 30 40

   * - Event
     - Sticky bit
     - Counter
   * - ``evt_done``
     - ``AUTO_DONE`` (19)
     - ``AUTO_DONE`` (0x248)
   * - ``evt_refused``
     - ``AUTO_FAIL`` (20)
     - ``AUTO_REFUSED`` (0x24C)
   * - ``evt_nacked``
     - ``AUTO_FAIL`` (20)
     - ``AUTO_NACKED`` (0x250)
   * - ``evt_timeout``
     - ``AUTO_FAIL`` (20)
     - ``AUTO_TIMEOUT`` (0x254)
   * - ``evt_impossible``
     - ``AUTO_FAIL`` (20)
     - ``AUTO_IMPOSSIBLE`` (0x258)
   * - ``evt_set_aside``
     - ``AUTO_ALL_FAILED`` (21)
     - none
   * - ``evt_preempted``
     - ``RSZ_PREEMPTED`` (22)
     - ``RSZ_PREEMPTED`` (0x25C)

``RSZ_PREEMPTED`` is counted from ``evt_preempted`` only. A result pulse with
``RESULT`` 6 counts nowhere, so a preemption is never counted twice. Every
other result pulse counts in ``RSZ_DONE`` to ``RSZ_TIMEOUT`` whichever
requester gave it, so an automatic request that ends with a result pulse
counts there and in its ``AUTO_`` counter.

Resets
------

Both datapath resets are flops. Each one is loaded with ``i_rst_n`` and the
next value of its ``CTRL`` bit, so the write that sets the bit and the reset
pin act on the same edge. The table gives the cycles as the units see them.
A unit with synchronous reset takes its reset values at the end of its first
reset cycle, so a port that must stay idle during that first cycle has to
gate its handshake with its reset input.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Cause
     - Datapath reset low
     - Datapath reset high again
   * - ``i_rst_n`` low in cycles c to c + n − 1
     - Cycles c + 1 to c + n
     - Cycle c + n + 1
   * - Write setting ``TX_SRST`` or ``RX_SRST``, access phase in cycle a
     - From cycle a + 1
     - Until the clearing write
   * - Write clearing the bit, access phase in cycle b
     - Up to and including cycle b
     - Cycle b + 1

So a reset reaches the units one cycle after its cause, and it lasts exactly
as long as the reset pin was low or the bit was set. The register block keeps
serving APB accesses with no wait state during a soft reset, and commands are
still pulsed on ``o_cmd``, where a datapath in reset ignores them.

The one-cycle lag matters after a short pulse of the reset pin. In the cycle
after a cycle with ``i_rst_n`` low the register block is already out of
reset, while the datapaths still run on the state they had before the pulse
and take their own reset only at the end of that cycle. An event they raise
there would reach a counter's event flop at the next edge and count. We
therefore keep a flop (``datapath_stale_r``) that is set in that cycle and,
while it is set, force to zero every event of ``tx_evt``, ``rx_evt`` and
``tod_evt``, the result pulse of ``rsz_status``, the events of
``auto_status``, the ``locked``, ``aligned`` and ``decap_locked`` levels and
``i_egr_fill``. No counter, sticky bit, ``EGR_FILL_MAX`` or automatic update
of the configuration sees them. The front end still reads the live status
views, which belong to the datapaths.

Counters
--------

Every event input first goes through a flop in its counter, because the
pulses come from all over the block. The increment stage is then a 32-bit
incrementer with a saturation test and the clear, which is one add per stage.
A read must still return every event up to the cycle before its setup cycle,
so the read mux takes the counter's next value rather than its register.
For the clear this gives the behaviour of the register map without extra
logic. ``CMD.CNT_CLEAR`` zeroes the counter at the end of its access phase and
drops the registered event, which belongs to the cycle before, while the event
of the access phase itself arrives one cycle later and leaves the counter at 1.

.. list-table:: Event inputs of the counters
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Counts cycles with
   * - ``PKT_IN``, ``PKT_DROP``
     - ``tx_evt.pkt_in``, ``tx_evt.pkt_drop``
   * - ``GMP_OVF``, ``GMP_UNF``
     - ``tx_evt.gmp_overflow``, ``tx_evt.gmp_underflow``
   * - ``PKT_OUT``, ``PKT_ERR``, ``HEC_ERR``
     - ``rx_evt.pkt_out``, ``rx_evt.pkt_err``, ``rx_evt.hec_err``
   * - ``JC_LOST``, ``REALIGN``
     - ``rx_evt.jc_lost``, ``rx_evt.realign``
   * - ``DEMAP_OVF``, ``DEMAP_UNF``, ``EGR_OVF``
     - ``rx_evt.demap_overflow``, ``rx_evt.demap_underflow``,
       ``rx_evt.egress_overflow``
   * - ``RSZ_DONE``, ``RSZ_REFUSED``, ``RSZ_NACKED``, ``RSZ_TIMEOUT``
     - ``rsz_status.result_pulse`` with ``rsz_status.result`` at the matching
       value (2, 3, 4 or 5)
   * - ``PAR_MISMATCH``, ``PAR_UNREC``
     - ``rx_evt.par_mismatch``, ``rx_evt.par_unrec``
   * - ``AUTO_DONE`` to ``RSZ_PREEMPTED``
     - The events of ``auto_status``, as in the table of the automatic shrink
   * - Path p ``FRAMES_RX``, ``ALIGN_ERR``, ``ID_MISMATCH``, ``JC_CRC_ERR``,
       ``LOS``, ``OUT_OF_RANGE``
     - Bit p of ``rx_evt.frame_rx``, ``align_err``, ``id_mismatch``,
       ``jc_crc_err``, ``los``, ``out_of_range``
   * - Path p ``FRAMES_TX``, ``TX_UNDERRUN``, ``TX_STUCK``
     - Bit p of ``tx_evt.frame_tx``, ``tx_underrun``, ``tx_stuck``
   * - Path p ``REBUILT``
     - Bit p of ``rx_evt.rebuilt``

Note that ``rx_evt.id_mismatch`` is the OR of the receive-side and read-side
disagreements in the top level, so a frame that disagrees at both in the same
cycle counts once.

Sticky bits and the interrupt
-----------------------------

Sticky bits take the raw event, not the registered one, so ``o_irq`` rises in
the cycle after the event. The four bits that follow a level (``ALIGN_LOST``,
``ALIGN_DONE``, ``DECAP_LOST`` and the per-path ``LOCK_LOST``) compare the
level with a flop of its value in the cycle before. These flops reset to zero,
so a hardware reset sets none of those bits, while a receive soft reset that
drops a lock or the alignment sets them, as the register map asks. The resize
bits use the same decode of ``result_pulse`` as the counters, so an idle or
busy result sets nothing.

The parity events set ``PAR_MISMATCH`` and ``PAR_UNREC`` (bits 17 and 18 of
``IRQ_STATUS``) and ``rx_evt.rebuilt`` sets the ``REBUILT`` byte of
``PATH_IRQ_STATUS2``. That register is a third per-path group with one cause,
so its bits 31:8 are masked like the bits of absent paths.

A write-1-to-clear removes the strobed bits before the cycle's events are
ORed in, so an event in the cycle of its clear keeps its bit. ``o_irq`` is the
OR of every sticky bit ANDed with its enable, built from flops by gates only.

Per-path events of paths at or above NUM_PATHS are masked before the sticky
bits, and the enables of those paths are masked on write, so their bits read
zero.

Receive JC
----------

``RX_JC`` reads the Cm, mask and parity field of ``rx_status``, and
``i_rx_jc_seq`` is the sequence number of the frame that carried them. All
four come from registers of the merge that change in the same cycle. The
parity field is shown whole, as it came in JC bits 7:0, and so is the
``tx_parity`` of ``rsz_status`` in ``RSZ_STATUS``. A read of ``RX_JC`` copies
``i_rx_jc_seq`` in its setup cycle, the cycle whose Cm and mask it returns,
and ``RX_JC_SEQ`` returns that copy. The copy is reset by ``i_rst_n`` only.

Egress queue high-water mark
----------------------------

``EGR_FILL_MAX`` keeps the largest ``i_egr_fill`` seen, one compare and a
register of nine bits. ``CMD.CNT_CLEAR`` loads the fill of its own cycle, in
the same way as a counter clear keeps the event of its cycle, and only
``i_rst_n`` resets it.

Skew readout
------------

The ``SKEW`` word of path p is ``i_skew[p]`` while ``rx_status.locked[p]`` is
high and 0xFFFF otherwise. The front end forces the unlocked value so that the
register reads as specified whatever the deskew leaves on its output for an
unlocked path.

Implementation results
----------------------

The unit alone was synthesized at the default size with the ASAP7 RVT
slow-corner libraries and ``syn/bl_imux.sdc``. The netlist was not placed or
routed.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Result
   * - Cells
     - 21,264, of which 4,066 are flops, with the registers of the automatic
       shrink (20,046 and 3,824 in release 1.1, 18,154 and 3,466 before the
       parity registers)
   * - Timing at 2,222 ps
     - Met by the synthesis estimate of the layout with 33 ps to spare (1 ps
       in release 1.1). The slack by ideal clocks and fan-out wires before
       any repair is −245 ps (−290 ps in release 1.1), which sizing and
       repair close. The estimate moves by some 20 ps between runs on small
       RTL changes, so the gain says little about the new registers.
   * - Latest path
     - ``i_paddr`` through the read mux of the front end to its read data
       flop, with a quarter of the period taken by the input delay

Verification
------------

The testbench ``dv/unit/bl_csr_pm/tb_csr_pm.sv`` drives APB transfers and the
event and status inputs, and a cycle model written from the register map
checks every output of the unit in every cycle: the APB outputs, ``o_irq``,
``o_cmd``, ``o_cfg`` and both resets. The directed scenarios also compare
against literal values taken from the tables of the interface document. A
second testbench runs the counter alone at 4 and 7 bits, where saturation
is reached in a few cycles. All tests below pass in the simulator. Both
testbenches also build in Verilator, where every scenario passes at the
default size and at two paths.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it covers
   * - ``csr_pm_reset_values``, ``_p2``
     - Reset value of every register, unmapped addresses and absent path
       blocks with ``PSLVERR``, reserved path words, ignored address bits 1:0
   * - ``csr_pm_access``, ``_p1``
     - Access type of every register, strobed writes, refused writes to
       read-only registers, ``CMD`` reading zero, absent path bits
   * - ``csr_pm_commit``
     - Active set unchanged by shadow writes, whole set and pulse in the cycle
       after the commit, commands together and without their strobe
   * - ``csr_pm_counters``
     - Each counter on its own event, events before, in and after the setup
       cycle of a read, clears meeting events, soft resets
   * - ``csr_pm_sticky_irq``, ``_p4``
     - Every sticky bit and the interrupt timing, clear in the cycle of the
       event, strobed clears, enables, per-path causes and absent paths,
       ``REBUILT`` alone behind its own enable
   * - ``csr_pm_soft_reset``
     - Both soft resets with their cycle timing, accesses during them and in
       the first cycle after each one ends
   * - ``csr_pm_rx_jc``
     - ``RX_JC_SEQ`` after each ``RX_JC`` read, unchanged by a new JC until
       the next ``RX_JC`` read, refused writes
   * - ``csr_pm_egr_fill``
     - ``EGR_FILL_MAX`` over peaks, a counter clear, a refused write and the
       soft resets
   * - ``csr_pm_parity``, ``_p2``
     - ``PAR_EN`` and ``PAR_IDX`` through shadow, commit and active copy with
       the reserved bits written, the parity fields of ``RX_JC`` and
       ``RSZ_STATUS``, the counters at 0x240, 0x244 and path offset 0x28, and
       the holes at 0x084 and 0x284
   * - ``csr_pm_auto``, ``_p2``
     - ``TX_AUTO`` through shadow, strobed writes and commit, ``AUTO_STATUS``
       and ``AUTO_REPORT`` of random inputs, the ``AUTO`` bit and ``RESULT``
       6, each automatic event on its sticky bit, enable and counter, a
       counter clear meeting an event, and the update of both sets alone, as
       a parity removal, in the setup cycle of a read, beside a shadow write
       of ``TX_CONT``, of ``TX_PATHS`` and of its member byte alone, beside a
       commit, and followed by a commit of another field
   * - ``csr_pm_hw_reset``
     - Reset in an idle cycle, in the setup phase of a read and a write (one
       wait state) and in the access phase, access right after the reset
   * - ``csr_pm_reset_pulse``, ``_p2``
     - One-cycle reset pulses followed at once by each event alone, then by
       every event together with the status levels, the queue fill and a
       completed shrink still up, which count nowhere, and events one cycle
       later, which count
   * - ``csr_pm_random`` and ``_p4``, ``_p2``, ``_p1``
     - 60,000 cycles of random transfers, events, levels and hardware resets
       against the model, two of them from a random initial state. A
       completed shrink falls in one cycle of eight, and each run must see it
       meet a shadow write of ``TX_CONT`` or ``TX_PATHS`` and a commit (some
       50 times each).
   * - ``csr_pm_tod``, ``_p2``
     - The sample of the interface document's example read through
       ``TOD_SAMPLE`` while a second sample lands between the word reads, a
       negative offset, a sample that lands in the setup cycle of the read,
       the latch kept over a receive soft reset, ``TOD_STATUS`` fields, each
       time-of-day event on its counter and the two on their sticky bits, and
       ``TOD_CTRL`` and ``TOD_ASYMp`` through shadow and commit, absent paths
       reading zero
   * - ``csr_pm_counter_w4``, ``_w7``
     - Counter saturation and clear against a count of the events

Time-of-day transfer
--------------------

Release 1.3 adds the registers of the time-of-day transfer. ``TOD_CTRL``
and ``TOD_ASYM0`` to ``TOD_ASYM7`` are configuration registers 12 to 20 at
0x12C to 0x14C. They are kept as ``tod_cfg_t`` beside ``cfg_t`` and leave on
a new output ``o_tod_cfg``, through shadow and commit like the others. The
words of absent paths read zero.

``i_tod_sample`` (``tod_sample_t``), ``i_tod_status`` and ``i_tod_evt`` come
from ``bl_tod``. The front end shows ``TOD_SAMPLE`` live and, in the setup
cycle of its read, copies the other seven words into a latch that 0x064 to
0x07C return, in the same way as the ``RX_JC_SEQ`` copy. The latch is reset
by ``i_rst_n`` only. ``evt.sample`` sets sticky bit 23 and counts
``TOD_SAMPLES``, ``evt.msg_drop`` sets bit 24 and counts ``TOD_MSG_DROP``,
and the seven reasons count at 0x268 to 0x280 with no sticky bit. That
makes 33 block counters. ``VERSION`` reads 1.3 once the unit is in.
