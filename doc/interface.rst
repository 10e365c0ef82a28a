Interface
=========

Bolan-IMUX is seen from outside through four groups of pins on one clock
(``i_clk``): an AXI4-Stream ingress and egress client of 1,024 bits, up to
eight 128-bit line transmit ports pulled by ready, as many 128-bit line
receive ports marked by valid, and an APB4 slave with one level interrupt. This page fixes
everything visible at those pins and in the registers, so that a testbench
can be written from it without the RTL. Frame formats and the behaviour
behind the registers are described in the specification.

Register map
------------

APB access
~~~~~~~~~~

The slave is APB4 with 32-bit data and a 12-bit byte address. Every register
is 32 bits wide at a word address, and ``i_paddr[1:0]`` is ignored. An access
takes no wait state, so ``o_pready`` is high in every access phase outside
reset (the one exception is given under `Resets`_). ``i_pprot`` is ignored.
Writes honour ``i_pstrb`` byte by byte on read-write and write-1-to-clear
registers, and a command bit is only issued when the strobe of its byte is
set.

The read data and the error response are decoded in the setup phase and
registered, so ``o_prdata`` and ``o_pslverr`` come straight from flops in the
access phase. A read therefore returns the value the register held in the
setup cycle. A write takes effect at the clock edge that ends its access
phase, and the new value or the command is seen from the next cycle on.
``o_prdata`` is zero outside the access phase of a read, and ``o_pslverr``
is low outside an access phase.

``o_pslverr`` is raised, and the access otherwise has no effect, in two
cases:

* any access to an address that is not in the map below, including the
  per-path blocks of paths at or above NUM_PATHS (a read returns zero)
* a write to a read-only register (identification, status, the active
  configuration, counters and skew). The register keeps its value.

Reserved bits read as zero and ignore writes without an error. Field bits of
paths at or above NUM_PATHS read as zero and ignore writes.

Address map
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 22 10 52

   * - Address
     - Name
     - Access
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - Block identifier, reads 0x424C_494D
   * - 0x004
     - ``VERSION``
     - RO
     - ``[15:8]`` major 1, ``[7:0]`` minor 3
   * - 0x008
     - ``BUILD``
     - RO
     - ``[3:0]`` NUM_PATHS, ``[14:8]`` MAX_SLOTS
   * - 0x010
     - ``CTRL``
     - RW
     - Soft resets
   * - 0x014
     - ``CMD``
     - W, reads 0
     - One-cycle commands
   * - 0x020
     - ``RX_STATUS``
     - RO
     - Receive status levels
   * - 0x024
     - ``RX_JC``
     - RO
     - Voted Cm, member mask and parity field of the receive direction
   * - 0x028
     - ``RSZ_STATUS``
     - RO
     - Resize state and last result
   * - 0x02C
     - ``RSZ_SLOTS``
     - RO
     - Transmit slot count in force
   * - 0x030
     - ``IRQ_STATUS``
     - W1C
     - Block sticky events
   * - 0x034
     - ``IRQ_ENABLE``
     - RW
     - Interrupt enables for ``IRQ_STATUS``
   * - 0x038
     - ``PATH_IRQ_STATUS0``
     - W1C
     - Per-path sticky events, first group
   * - 0x03C
     - ``PATH_IRQ_ENABLE0``
     - RW
     - Interrupt enables for ``PATH_IRQ_STATUS0``
   * - 0x040
     - ``PATH_IRQ_STATUS1``
     - W1C
     - Per-path sticky events, second group
   * - 0x044
     - ``PATH_IRQ_ENABLE1``
     - RW
     - Interrupt enables for ``PATH_IRQ_STATUS1``
   * - 0x048
     - ``RX_JC_SEQ``
     - RO
     - Frame of the JC returned by the last ``RX_JC`` read
   * - 0x04C
     - ``EGR_FILL_MAX``
     - RO
     - Highest fill of the egress queue
   * - 0x050
     - ``PATH_IRQ_STATUS2``
     - W1C
     - Per-path sticky events, third group
   * - 0x054
     - ``PATH_IRQ_ENABLE2``
     - RW
     - Interrupt enables for ``PATH_IRQ_STATUS2``
   * - 0x058
     - ``AUTO_STATUS``
     - RO
     - Last action of the automatic shrink
   * - 0x05C
     - ``AUTO_REPORT``
     - RO
     - Failure report sent and last received
   * - 0x060
     - ``TOD_SAMPLE``
     - RO
     - Path, flags and sequence number of the last time-of-day sample.
       Reading it latches the seven words below.
   * - 0x064 to 0x07C
     - ``TOD_OFFSET_LO`` to ``TOD_TIME_NS``
     - RO
     - Offset, delay and local time of the sample latched by the last
       ``TOD_SAMPLE`` read
   * - 0x080
     - ``TOD_STATUS``
     - RO
     - Time paths in use and the measurement held
   * - 0x100 to 0x14C
     - shadow configuration
     - RW
     - Twenty registers, written by software
   * - 0x180 to 0x1CC
     - active configuration
     - RO
     - The same twenty registers as used by the datapath
   * - 0x200 to 0x280
     - block counters
     - RO
     - Thirty-three 32-bit counters
   * - 0x400 + 0x40 × p
     - path p block
     - RO
     - Skew and ten 32-bit counters of path p

Everything else up to 0xFFF is unmapped and left free for later registers.

``VERSION`` tells software which overhead the two ends send. Release 1.2
changed word 0 of the member frame (RDEF, RV and RT under the ID CRC) and the
message type codes of the resize handshake, whose answers now carry the
request type and the answer in the type and echo the request's argument (see
the specification's frame format). An end of release 1.1 and one of release
1.2 therefore do not interwork.

Release 1.3 adds the time-of-day transfer, which uses word 0 bits 77:75 (TM
and TD). Release 1.2 sends these bits as zero and does not check them, and
the ID CRC covers them in both releases, so an end of release 1.2 and one
of release 1.3 interwork. The 1.3 end then receives no time message and
gives no sample.

Control and commands
~~~~~~~~~~~~~~~~~~~~

.. list-table:: ``CTRL`` (0x010), read-write, not shadowed
   :header-rows: 1
   :widths: 10 16 10 64

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 0
     - ``TX_SRST``
     - 0
     - Holds the transmit datapath in reset while 1
   * - 1
     - ``RX_SRST``
     - 0
     - Holds the receive datapath in reset while 1

The soft resets act directly: the datapath enters reset in the cycle after
the write that sets the bit and leaves it in the cycle after the write that
clears it. What each one resets is given under `Resets`_.

.. list-table:: ``CMD`` (0x014), write only, reads as zero
   :header-rows: 1
   :widths: 10 18 72

   * - Bit
     - Field
     - Action when written with 1
   * - 0
     - ``COMMIT``
     - Copies the whole shadow configuration to the active set in one cycle
       and pulses ``cmd.commit`` in the cycle after the write, in which the
       active set already holds the new values
   * - 1
     - ``SEQ_LOAD``
     - Pulses ``cmd.seq_preset_load``: the next transmit frame that starts
       carries the active ``SEQ_PRESET`` as its sequence number, and later
       frames count on from it
   * - 2
     - ``REALIGN``
     - Pulses ``cmd.realign``: the deskew recomputes the read pointer as at
       first alignment
   * - 3
     - ``CNT_CLEAR``
     - Clears every block and per-path counter to zero, and restarts
       ``EGR_FILL_MAX``

Writing 0 to a bit does nothing. Bits 31:4 are reserved.

Status
~~~~~~

Status registers show levels from the datapath as they are in the setup cycle
of the read. Fields of paths at or above NUM_PATHS read zero.

.. list-table:: ``RX_STATUS`` (0x020)
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``LOCKED``
     - Path p has frame lock
   * - 15:8
     - ``IN_WINDOW``
     - Path p's margin to the read pointer is inside the deskew window
   * - 23:16
     - ``PATH_VALID``
     - Path p's word at the read pointer was valid in the last aligned row
   * - 24
     - ``ALIGNED``
     - The read pointer is placed and aligned rows leave the deskew
   * - 25
     - ``DECAP_LOCKED``
     - Packet delineation is in lock

.. list-table:: ``RX_JC`` (0x024)
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``RX_CM``
     - Cm of the frame being demapped
   * - 23:16
     - ``RX_MEMBERS``
     - Member mask of the frame being demapped
   * - 31:24
     - ``RX_PARITY``
     - Parity field of the frame being demapped, bit for bit as in JC bits
       7:0 (PV in bit 31, PIDX in bits 26:24). It reads zero while no parity
       is in force.

.. list-table:: ``RX_JC_SEQ`` (0x048)
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``RX_JC_SEQ``
     - Sequence number of the frame that carried the JC returned by the
       last read of ``RX_JC``

The demapper takes the voted JC of a frame when that frame's first payload row
reaches it, and ``RX_CM``, ``RX_MEMBERS``, ``RX_PARITY`` and the sequence
number all change in that one cycle. The sequence number is that of the frame
whose JC is shown, so it is the frame being demapped unless that frame was JC
lost. A lost frame is demapped with the previous frame's JC and leaves all
four values as they were. After a reset or a receive reset all four read zero
until the first frame is demapped.

A read of ``RX_JC`` returns the Cm, mask and parity field held in its setup
cycle and keeps the sequence number of that same cycle for ``RX_JC_SEQ``.
Software reads ``RX_JC`` first and ``RX_JC_SEQ`` after it. A new JC that
arrives in the setup cycle of the ``RX_JC`` read or later shows in the next
``RX_JC`` read, and ``RX_JC_SEQ`` keeps naming the frame of the read before
until then. For example, a read of ``RX_JC`` that returns Cm 3,865 and mask
0xFF, followed by a read of ``RX_JC_SEQ`` that returns 0x1234, means that
frame 0x1234 carried JC Cm 3,865 with all eight members, even when frame
0x1235 has been demapped between the two reads. ``RX_JC_SEQ`` reads zero until
the first ``RX_JC`` read after ``i_rst_n``, and the soft resets do not clear
it.

The last time-of-day sample is held in eight words. ``TOD_SAMPLE`` is read
live, and a read of it also copies the other seven words of the same cycle
into a read latch, which the reads of 0x064 to 0x07C return. Software reads
``TOD_SAMPLE`` first and then the words it needs. A sample that lands in the
setup cycle of the ``TOD_SAMPLE`` read or later shows from the next
``TOD_SAMPLE`` read on, so the eight words of one read always belong to one
sample. For example, a read of ``TOD_SAMPLE`` that returns 0x1280_0102
(sequence number 0x1280, valid, path 2) followed by reads of
``TOD_OFFSET_LO`` and ``TOD_OFFSET_HI`` that return 0x05DC_0000 and 0 means
an offset of 98,304,000 LSB (1,500 ns) on path 2, even when another sample
lands between the reads.

.. list-table:: ``TOD_SAMPLE`` (0x060)
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``PATH``
     - Time path k of the sample
   * - 8
     - ``VALID``
     - A sample has been given since the last receive reset
   * - 9
     - ``OVR``
     - A measurement of the sample saturated
   * - 10
     - ``REUSED``
     - The forward measurement was used in the sample before
   * - 31:16
     - ``SEQ``
     - The far end's sequence number of the time frame that gave the
       reverse measurement

.. list-table:: Sample words latched by the ``TOD_SAMPLE`` read
   :header-rows: 1
   :widths: 12 22 66

   * - Address
     - Name
     - Contents
   * - 0x064
     - ``TOD_OFFSET_LO``
     - Offset bits 31:0
   * - 0x068
     - ``TOD_OFFSET_HI``
     - Offset bits 63:32. The offset is the far end's time minus the local
       time, 64-bit two's complement in 2^−16 ns.
   * - 0x06C
     - ``TOD_DELAY_LO``
     - Delay bits 31:0
   * - 0x070
     - ``TOD_DELAY_HI``
     - Delay bits 63:32. The delay is the mean one-way delay on path k,
       64-bit two's complement in 2^−16 ns.
   * - 0x074
     - ``TOD_TIME_HI``
     - Local time of the sample: seconds 47:32 in ``[15:0]``, fractional
       nanoseconds in ``[31:16]``
   * - 0x078
     - ``TOD_TIME_SEC``
     - Local time of the sample: seconds 31:0
   * - 0x07C
     - ``TOD_TIME_NS``
     - Local time of the sample: nanoseconds

The receive reset sets the live sample to zero, so ``TOD_SAMPLE`` reads
zero until the next sample. The latch is reset by ``i_rst_n`` only, like
``RX_JC_SEQ``, and reads zero until the first ``TOD_SAMPLE`` read.

.. list-table:: ``TOD_STATUS`` (0x080)
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``TX_PATH``
     - Time path k of the multiframe being sent
   * - 3
     - ``TX_PATH_VALID``
     - That multiframe has a time path
   * - 6:4
     - ``RX_PATH``
     - The far end's time path k, from the last message completed with TV
       set
   * - 7
     - ``RX_PATH_VALID``
     - Such a message has been completed since the receive reset
   * - 8
     - ``MEAS_VALID``
     - A one-way measurement is held that a message loaded now would send
       with MV set
   * - 9
     - ``FAR_ON``
     - The last frame 2 of a multiframe taken from the far end had V set

``TX_PATH`` and ``TX_PATH_VALID`` change at the start of each time frame and
return to zero with the transmit reset. The other fields return to zero
with the receive reset, and ``FAR_ON`` also while ``TOD_EN`` is clear,
because the receiver takes no frame 2 then.

.. list-table:: ``EGR_FILL_MAX`` (0x04C)
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 8:0
     - ``EGR_FILL_MAX``
     - Highest number of beats held in the egress queue since ``i_rst_n``
       or the last ``CMD.CNT_CLEAR``

The queue holds 264 beats, and the specification gives 231 beats as the
highest fill in normal operation. The mark is cleared like the counters: the
fill of the clearing cycle is kept, and the soft resets do not touch it. The
fill it sees trails the queue by one cycle.

.. list-table:: ``RSZ_STATUS`` (0x028)
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``RESULT``
     - Last result of this end's reconfiguration, software's or automatic:
       0 idle (none since reset), 1 busy, 2 done, 3 refused, 4 refused by
       the far end (NACK), 5 timed out, 6 preempted by a newly failed path
   * - 4
     - ``BUSY``
     - A reconfiguration of this end's transmit direction is open, or an
       automatic request is due. It also stays high for one cycle after an
       automatic request ends DONE (see `Concurrent requests`_).
   * - 5
     - ``FAR_BUSY``
     - A request of the far end is open at this end's responder
   * - 6
     - ``AUTO``
     - The reconfiguration that is open, or that gave ``RESULT``, is an
       automatic one
   * - 7
     - ``TXN_HELD``
     - The next transaction number is held, because its last transaction
       ended less than 2 × ``resize_timeout`` + 16 transmit frame starts ago.
       A commit that would open a request is refused, and an automatic
       request waits in its check.
   * - 15:8
     - ``TX_MEMBERS``
     - Transmit member mask in force
   * - 23:16
     - ``TX_PARITY``
     - Transmit parity field in force, PV in bit 23 and PIDX in bits 18:16.
       It changes at the switch frame S of a parity reconfiguration, as
       ``TX_MEMBERS`` does at the S of a member change.

.. list-table:: ``RSZ_SLOTS`` (0x02C)
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 14:0
     - ``SLOTS_NOW``
     - Transmit slot count in force, with 8 fraction bits (0x5000 is 80
       slots). It moves by the slope at each frame start while a ramp runs.
       After a ramp stopped by a preemption it can hold a fraction.

.. list-table:: ``AUTO_STATUS`` (0x058)
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``REMOVED``
     - Data members that the last automatic request removes or removed
   * - 8
     - ``PAR_REMOVED``
     - The last automatic request is a parity removal
   * - 11:9
     - ``OUTCOME``
     - Last automatic attempt: 0 none since reset, 1 done, 2 refused,
       3 NACKed, 4 timed out, 5 impossible, 6 preempted by a newer failure
       and restarted with it
   * - 13:12
     - ``PREEMPT``
     - What the last automatic request did to the reconfiguration open when
       it became due: 0 none open, 1 aborted it before S, 2 stopped its ramp,
       3 waited for the armed frame that completed it (E, or S of a change
       without a ramp)
   * - 14
     - ``PREEMPT_SW``
     - That reconfiguration was software's
   * - 15
     - ``SET_ASIDE``
     - The last report taken had every data member in force set and was
       set aside
   * - 22:16
     - ``SLOTS``
     - Target slots of the last automatic request
   * - 24
     - ``DUE``
     - An automatic request is due or open, so software commits are
       refused
   * - 25
     - ``OPEN``
     - The automatic request is open at the requester

Every field but ``DUE`` and ``OPEN`` returns to zero with the transmit
reset, and ``DUE`` and ``OPEN`` follow the decision.

.. list-table:: ``AUTO_REPORT`` (0x05C)
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``RX_RDEF``
     - RDEF of the last report received from the far end (flag high), about
       this end's transmit paths
   * - 8
     - ``RX_RV``
     - Its RV
   * - 9
     - ``RX_RT``
     - Its RT
   * - 23:16
     - ``TX_RDEF``
     - RDEF of this end's own report, about the paths it receives, as the
       next transmit frame will carry it
   * - 24
     - ``TX_RV``
     - Its RV
   * - 25
     - ``TX_RT``
     - Its RT

The received report returns to zero with the transmit reset, the own
report with the receive reset.

Configuration
~~~~~~~~~~~~~

Software writes the shadow registers at 0x100 to 0x14C and then writes
``CMD.COMMIT``. The commit copies all twenty registers to the active set at
0x180 to 0x1CC (shadow address + 0x80) at one clock edge, and the datapath
only ever sees the active set. Reads of a shadow register return what
software wrote, or what a completed automatic shrink wrote there (see
below), and reads of the active copy return what is in force. Both
sets have the same reset values, so nothing needs to be committed before the
first real configuration.

.. list-table:: Shadow configuration (active copy at address + 0x80)
   :header-rows: 1
   :widths: 9 14 7 19 9 42

   * - Address
     - Register
     - Bits
     - Field (``cfg_t``)
     - Reset
     - Meaning and unit
   * - 0x100
     - ``TX_CONT``
     - 6:0
     - ``slots``
     - 0
     - Container size in 5 Gb/s slots, 0 to MAX_SLOTS
   * -
     -
     - 24:16
     - ``slope``
     - 256
     - Ramp slope in 1/256 slot per transmit frame (256 is one slot per
       frame, the fastest accepted)
   * - 0x104
     - ``TX_PATHS``
     - 7:0
     - ``tx_path_enable``
     - 0
     - Path p sends frames (as member or standby)
   * -
     -
     - 15:8
     - ``tx_members``
     - 0
     - Target transmit data member mask
   * -
     -
     - 18:16
     - ``tx_parity.idx``
     - 0
     - ``PAR_IDX``, target parity path. It is stored as written, also for a
       path that is not built, and bits 22:19 are reserved.
   * -
     -
     - 23
     - ``tx_parity.valid``
     - 0
     - ``PAR_EN``, a parity member is in the target
   * - 0x108
     - ``TX_CAPACITY``
     - 7:0
     - ``slots_per_path``
     - 168
     - Slots one member can carry, in 1/16 slot (168 is 10.5 slots, right
       for a line rate of r = 0.92)
   * -
     -
     - 27:16
     - ``cm_step_max``
     - 64
     - Largest change of Cm from one frame to the next, in entities
   * - 0x10C
     - ``TX_RESIZE``
     - 15:0
     - ``resize_timeout``
     - 256
     - Transmit frames to wait for the far end's answer before aborting
   * -
     -
     - 19:16
     - ``switch_lead``
     - 4
     - Least number of frames between the first SWITCH message and the
       switch frame S. Values below 2 act as 2.
   * - 0x110
     - ``TX_SEQ``
     - 15:0
     - ``seq_preset``
     - 0
     - Sequence number loaded by ``CMD.SEQ_LOAD``
   * - 0x114
     - ``RX_PATHS``
     - 7:0
     - ``rx_path_enable``
     - 0
     - Path p is hunted, locked and written to the deskew buffer
   * -
     -
     - 8
     - ``deskew_fixed``
     - 0
     - 0 minimum latency, 1 fixed latency
   * -
     -
     - 18:16
     - ``ref_member``
     - 0
     - Reference path of the fixed latency. Stored as written, and a path
       that is not built selects path 0.
   * - 0x118
     - ``RX_LATENCY``
     - 11:0
     - ``lat_words``
     - 0
     - Fixed latency, word part. A new latency takes effect at the next
       alignment, and a ``REALIGN`` command applies it.
   * -
     -
     - 23:16
     - ``lat_frames``
     - 0
     - Fixed latency, frame part
   * - 0x11C
     - ``RX_DESKEW``
     - 7:0
     - ``guard_words``
     - 16
     - Deskew guard in words, below DESKEW_WORDS / 2, and at least the
       paths' cadence jitter plus 2 (deskew unit document, "Cadence jitter")
   * -
     -
     - 15:8
     - ``slew_rows``
     - 16
     - Latency slews by at most one row in every ``slew_rows`` rows
   * -
     -
     - 23:16
     - ``align_timeout``
     - 16
     - Time from the first lock after which alignment starts without the
       paths still unlocked, in units of FRAME_WORDS cycles
   * - 0x120
     - ``RX_LOS``
     - 9:0
     - ``los_cycles``
     - 256
     - Cycles without ``i_rx_valid`` that declare loss of signal
   * - 0x124
     - ``RR_LOOP``
     - 3:0
     - ``rr_kp_shift``
     - 4
     - Proportional gain of the rate recovery loop as a right shift
   * -
     -
     - 11:8
     - ``rr_ki_shift``
     - 8
     - Integral gain of the rate recovery loop as a right shift
   * - 0x128
     - ``TX_AUTO``
     - 0
     - ``auto_en``
     - 0
     - The automatic shrink on path failure acts
   * -
     -
     - 15:8
     - ``auto_holdoff``
     - 8
     - Judged reports in a row with a path's bit set after which the path
       is failed, 1 to 255 (0 acts as 1)
   * -
     -
     - 24:16
     - ``auto_slope``
     - 256
     - First slope tried by an automatic shrink, in 1/256 slot per
       transmit frame, halved while the slope check refuses it
   * - 0x12C
     - ``TOD_CTRL``
     - 0
     - ``tod_en``
     - 0
     - The time-of-day transfer runs
   * -
     -
     - 10:8
     - ``tod_path``
     - 0
     - Preferred time path, taken while it is good in both directions
   * - 0x130 + 4 × p
     - ``TOD_ASYMp``
     - 31:0
     - ``tod_asym[p]``
     - 0
     - Delay of this end's transmit direction minus that of its receive
       direction on path p, outside the block, two's complement in
       2^−16 ns (±32.768 µs)

``tod_path`` is stored as written, and a path that is not built is never
good. ``TOD_ASYMp`` of a path at or above NUM_PATHS reads zero and ignores
writes, without an error.

The fixed latency is L = ``lat_frames`` × FRAME_WORDS + ``lat_words``
words, measured from the reference path's write position to the read
pointer. It must lie between ``guard_words`` and DESKEW_WORDS −
``guard_words``. A path later than the reference by more than L −
``guard_words``, or earlier by more than DESKEW_WORDS − ``guard_words`` − L,
raises the out-of-range alarm.

Apart from the first commit after a transmit reset, which starts the
container without a handshake, a commit changes the transmit container only
through the resize handshake. The target in force is the slots, member mask
and parity field of the last accepted request (or of the bring-up). When the
committed ``slots``, ``tx_members`` or parity field (``PAR_EN`` and
``PAR_IDX``) differ from that target, the commit is a reconfiguration
request and is checked and answered as described in the specification and
in the resize protocol note. A change of the parity field alone is a parity
reconfiguration, which the far end is asked for with a PREQ and which
completes at the switch frame without a ramp. A commit that changes the
parity field together with ``slots`` or ``tx_members`` is refused, because
each reconfiguration changes one of the two. The parity field with
``PAR_EN`` set is also refused when ``PAR_IDX`` is not a built path, is not
enabled in ``tx_path_enable``, is set in ``tx_members``, or when
``tx_members`` is empty. The bring-up takes slots, members and parity
together with the same checks. For example, with members 0x0F in force and
no parity, software first commits ``TX_PATHS`` = 0x0084_0F1F (path 4
enabled and named parity, members unchanged), and once that has completed it
can resize the slots in a later commit.

The result appears in ``RSZ_STATUS.RESULT``, in the sticky bits and in the
counters. A refusal of the parity member shows exactly like any other
(``RESULT`` 3, ``RSZ_REFUSED``). A refused request leaves the old
configuration running, while the active registers keep the refused values
until the next commit. Every other field takes effect in the cycle of
``cmd.commit``.

For twice ``resize_timeout`` plus 16 frames after a transmit reset, every
commit that changes slots, members or the parity field is refused, apart from
the bring-up, so that an answer from before the reset cannot complete a new
request. Both ends should use the same ``resize_timeout``, and it must exceed
twice the round trip of a message in frames, because an automatic request
that takes over a preempted request's number keeps that request's timeout. The resize protocol note gives the
reasons.

Every transaction number is held for 2 × ``resize_timeout`` + 16 transmit
frame starts from the end of its transaction, answered or not (DONE,
NACKED, TIMEOUT, a ramp stopped by a preemption, or the ABORT of a number
held after a preemption that no automatic request took over). At most 16
reconfigurations can therefore end within that time, which is 528 frames at
the reset ``resize_timeout`` of 256. While the next number is held,
``RSZ_STATUS.TXN_HELD`` reads 1 and a commit that would open a request is
refused (``RESULT`` 3 with ``BUSY`` 0, counted in ``RSZ_REFUSED``).
Software can poll ``TXN_HELD`` and commit again once it clears. An
automatic request that meets a held number waits with ``BUSY`` set. The
specification's "Transaction numbers" gives the outcome of each setting
that can give numbers up quickly.

When an automatic shrink completes, the register block writes its slots,
member mask and parity field into ``TX_CONT.slots``, ``TX_PATHS.tx_members``,
``PAR_EN`` and ``PAR_IDX`` of both the shadow and the active set, at the edge
that ends the cycle in which the resize control reports the completion. The
other fields keep their values. A commit of other fields after it therefore
keeps the removed path out. The parity field is written as it is in force,
so after a parity removal ``PAR_EN`` and ``PAR_IDX`` both read zero, and
the member bits of paths at or above NUM_PATHS stay zero. The active set
changes there without a ``cmd.commit`` pulse. The datapath reads these
fields only at a commit, and they now equal the target in force.

A path whose bit is set in the member mask in force, or that is the parity
path in force, keeps sending, whatever its ``tx_path_enable`` bit, until a
reconfiguration removes it. Software removes a member or the parity before it
disables the path.

Sticky events and the interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each sticky bit is set by its event and cleared by writing 1 to it. When the
event and the clearing write fall in the same cycle, the bit stays set, so no
event is lost. Every sticky bit has an enable bit at the same position in
the matching enable register (reset 0). ``o_irq`` is high while any sticky bit
is set together with its enable. It is formed from the sticky and enable
flops by gates alone, so it rises in the cycle after the event and falls in
the cycle after the write that clears the last enabled pending bit or its
enable.

.. list-table:: ``IRQ_STATUS`` (0x030) and ``IRQ_ENABLE`` (0x034)
   :header-rows: 1
   :widths: 8 18 74

   * - Bit
     - Field
     - Set when
   * - 0
     - ``PKT_DROP``
     - An ingress packet was dropped
   * - 1
     - ``GMP_OVF``
     - The GMP buffer overflowed
   * - 2
     - ``GMP_UNF``
     - The GMP buffer ran dry under a row
   * - 3
     - ``DEMAP_OVF``
     - The demap FIFO overflowed
   * - 4
     - ``DEMAP_UNF``
     - The demap FIFO was read empty
   * - 5
     - ``EGR_OVF``
     - The egress queue overflowed
   * - 6
     - ``PKT_ERR``
     - A packet left with ``o_egr_tuser`` set
   * - 7
     - ``HEC_ERR``
     - A header check failed in lock
   * - 8
     - ``JC_LOST``
     - A frame was demapped as JC lost
   * - 9
     - ``REALIGN``
     - The deskew realigned
   * - 10
     - ``ALIGN_LOST``
     - ``RX_STATUS.ALIGNED`` fell
   * - 11
     - ``ALIGN_DONE``
     - ``RX_STATUS.ALIGNED`` rose
   * - 12
     - ``DECAP_LOST``
     - ``RX_STATUS.DECAP_LOCKED`` fell
   * - 13
     - ``RSZ_DONE``
     - A reconfiguration completed
   * - 14
     - ``RSZ_REFUSED``
     - A reconfiguration request was refused at commit
   * - 15
     - ``RSZ_NACKED``
     - The far end refused a request
   * - 16
     - ``RSZ_TIMEOUT``
     - A request timed out and was aborted
   * - 17
     - ``PAR_MISMATCH``
     - A row with parity in force and no erased data lane failed its parity
       check
   * - 18
     - ``PAR_UNREC``
     - A row with parity in force had an erased data lane that could not be
       rebuilt
   * - 19
     - ``AUTO_DONE``
     - An automatic shrink completed
   * - 20
     - ``AUTO_FAIL``
     - An automatic request was refused, NACKed, timed out or impossible
   * - 21
     - ``AUTO_ALL_FAILED``
     - A report taken with every data member in force set was set aside
   * - 22
     - ``RSZ_PREEMPTED``
     - An open reconfiguration was preempted by a newly failed path
   * - 23
     - ``TOD_SAMPLE``
     - A time-of-day sample was given out
   * - 24
     - ``TOD_DROP``
     - A time message was dropped

Per-path sticky bits are grouped by cause, eight bits per cause, bit p of the
group for path p.

.. list-table:: ``PATH_IRQ_STATUS0`` (0x038), ``PATH_IRQ_ENABLE0`` (0x03C)
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Set when, for path p
   * - 7:0
     - ``LOCK_LOST``
     - ``RX_STATUS.LOCKED[p]`` fell
   * - 15:8
     - ``ID_MISMATCH``
     - A frame's sequence number or member index disagreed
   * - 23:16
     - ``LOS``
     - Loss of signal was declared
   * - 31:24
     - ``OUT_OF_RANGE``
     - The path was locked but outside the deskew window

.. list-table:: ``PATH_IRQ_STATUS1`` (0x040), ``PATH_IRQ_ENABLE1`` (0x044)
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Set when, for path p
   * - 7:0
     - ``JC_CRC``
     - A JC copy failed its CRC
   * - 15:8
     - ``TX_UNDERRUN``
     - The transmit FIFO underran and the path stopped
   * - 23:16
     - ``TX_STUCK``
     - The path was dropped from sending because its line stopped pulling
   * - 31:24
     - ``ALIGN_ERR``
     - A frame in lock failed the alignment pattern or the identifier CRC

.. list-table:: ``PATH_IRQ_STATUS2`` (0x050), ``PATH_IRQ_ENABLE2`` (0x054)
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Set when, for path p
   * - 7:0
     - ``REBUILT``
     - A payload word of path p was rebuilt from parity

Bits 31:8 of both registers are reserved.

Counters
~~~~~~~~

Every counter is 32 bits, read-only and counts one event per cycle at most.
Counters saturate at 0xFFFF_FFFF and stay there until cleared. ``CMD.CNT_CLEAR``
clears all of them at the edge that ends its access phase. An event in that
same cycle is counted after the clear, so the counter then reads 1. A read
returns the count as it stood in the setup cycle of the read, and an event in
the setup cycle or later shows in the next read, so nothing is lost or counted
twice between reads. The soft resets do not touch the counters.

.. list-table:: Block counters
   :header-rows: 1
   :widths: 12 20 68

   * - Address
     - Name
     - Counts
   * - 0x200
     - ``PKT_IN``
     - Ingress packets taken whole into the packet RAM, counted once their
       last beat is taken
   * - 0x204
     - ``PKT_OUT``
     - Egress packets, errored or not
   * - 0x208
     - ``PKT_DROP``
     - Ingress packets dropped for size or tkeep
   * - 0x20C
     - ``PKT_ERR``
     - Egress packets with ``o_egr_tuser`` set
   * - 0x210
     - ``HEC_ERR``
     - Header check failures in lock
   * - 0x214
     - ``JC_LOST``
     - Frames demapped as JC lost (no good copy, or good copies that
       disagree)
   * - 0x218
     - ``GMP_OVF``
     - GMP buffer overflows
   * - 0x21C
     - ``GMP_UNF``
     - Rows sent short because the GMP buffer ran dry
   * - 0x220
     - ``DEMAP_OVF``
     - Demap FIFO overflows
   * - 0x224
     - ``DEMAP_UNF``
     - Reads of an empty demap FIFO
   * - 0x228
     - ``EGR_OVF``
     - Egress queue overflows
   * - 0x22C
     - ``REALIGN``
     - Realignments of the deskew, for any cause
   * - 0x230
     - ``RSZ_DONE``
     - Completed reconfigurations, software's and automatic
   * - 0x234
     - ``RSZ_REFUSED``
     - Requests refused at commit
   * - 0x238
     - ``RSZ_NACKED``
     - Requests refused by the far end
   * - 0x23C
     - ``RSZ_TIMEOUT``
     - Requests aborted on timeout
   * - 0x240
     - ``PAR_MISMATCH``
     - Payload rows with parity in force and no erased data lane whose XOR
       over the data lanes and the parity word is not zero
   * - 0x244
     - ``PAR_UNREC``
     - Payload rows with parity in force that kept an erased data lane, with
       two or more data lanes erased or the parity word invalid
   * - 0x248
     - ``AUTO_DONE``
     - Automatic shrinks completed
   * - 0x24C
     - ``AUTO_REFUSED``
     - Automatic requests refused by the commit checks
   * - 0x250
     - ``AUTO_NACKED``
     - Automatic requests refused by the far end
   * - 0x254
     - ``AUTO_TIMEOUT``
     - Automatic requests aborted on timeout
   * - 0x258
     - ``AUTO_IMPOSSIBLE``
     - Automatic targets not sent, with no data member or under one slot
   * - 0x25C
     - ``RSZ_PREEMPTED``
     - Reconfigurations preempted by a newly failed path, software's or
       automatic
   * - 0x260
     - ``TOD_SAMPLES``
     - Time-of-day samples given out
   * - 0x264
     - ``TOD_MSG_DROP``
     - Time messages dropped for a gap, a sequence jump, a bad CRC or a
       realignment
   * - 0x268
     - ``TOD_NO_STAMP``
     - Completed messages without a departure stamp or without an arrival
       stamp of their time frame
   * - 0x26C
     - ``TOD_STAMP_PATH``
     - Completed messages whose arrival stamp came from another path
   * - 0x270
     - ``TOD_FWD_INVALID``
     - Completed messages whose forward measurement had MV clear
   * - 0x274
     - ``TOD_FWD_STALE``
     - Completed messages whose forward measurement was 128 time frames old
       or more
   * - 0x278
     - ``TOD_FWD_MISMATCH``
     - Completed messages whose forward measurement names no time frame
       that this end sent on that path
   * - 0x27C
     - ``TOD_PATH_DIFF``
     - Completed messages whose two measurements are on different paths
   * - 0x280
     - ``TOD_STEP``
     - Completed messages discarded for a step of either end's time

.. list-table:: Path p block at 0x400 + 0x40 × p
   :header-rows: 1
   :widths: 12 20 68

   * - Offset
     - Name
     - Contents
   * - 0x00
     - ``SKEW``
     - ``[15:0]`` how far path p is behind the earliest locked path, in
       16-byte words, as described below the table
   * - 0x04
     - ``FRAMES_RX``
     - Frames received in lock with a good alignment pattern and identifier
       CRC
   * - 0x08
     - ``FRAMES_TX``
     - Frames started on the line, as member or standby
   * - 0x0C
     - ``ALIGN_ERR``
     - Frames in lock whose word 0 failed the alignment pattern or the
       identifier CRC
   * - 0x10
     - ``ID_MISMATCH``
     - Frames whose sequence number or member index disagreed, at the
       receive side or at the read pointer (one frame can count at both)
   * - 0x14
     - ``JC_CRC_ERR``
     - JC copies with a bad CRC, read from the path while it was valid (up to
       two per frame)
   * - 0x18
     - ``LOS``
     - Declarations of loss of signal
   * - 0x1C
     - ``OUT_OF_RANGE``
     - Frames read while the path was locked and enabled but outside the
       deskew window
   * - 0x20
     - ``TX_UNDERRUN``
     - Transmit FIFO underruns, each of which stopped the path
   * - 0x24
     - ``TX_STUCK``
     - Times the path was dropped from sending as stuck
   * - 0x28
     - ``REBUILT``
     - Payload words of path p rebuilt from parity, one per row

Offsets 0x2C to 0x3C of each path block are reserved and read as zero
without an error.

``SKEW`` compares write positions, the ``{seq, word}`` position of the
latest word that each path has received after alignment, counted modulo
2^(16 + log2 FRAME_WORDS). The earliest locked path is the locked path whose
position is furthest ahead. Path p reads the earliest position less its own,
taken from the positions of one cycle at the time path p receives words 0
and 1 of a frame, and it holds that value until its next frame. The
earliest path reads 0, and a value above 0xFFFE reads 0xFFFE. Path p reads
0xFFFF while it is not locked and also from its lock until the first value
is taken, which is at word 0 of the frame after the one in which it locked.
Unlocked paths are never the earliest, so a path that unlocks changes the
other paths' values from their next frame on.

Every path goes through the same pipeline from its pins to its write
position, so the value is the differential delay in words. When the paths
have the same valid cadence and path p receives each word d cycles after
the earliest path, ``SKEW`` reads the number of words that the earliest path
received in those d cycles, within one word. At r = 1, 8 µs of skew reads
3,600 (0x0E10). In a build of fewer than eight paths the readout is the same,
and the blocks of absent paths are unmapped.

Ports
-----

Every port is synchronous to the rising edge of ``i_clk``. Inputs are
sampled at that edge, and no input reaches an output without passing a flop.
P stands for NUM_PATHS. Path buses are packed with path 0 in the low bits,
and byte b of a beat or word is bits ``[8b+7:8b]``. The reset value holds in
every cycle in which the logic behind the port is in reset, as described
under `Resets`_.

.. list-table::
   :header-rows: 1
   :widths: 20 6 10 44 20

   * - Port
     - Dir
     - Width
     - Use
     - Reset value
   * - ``i_clk``
     - in
     - 1
     - Clock, 450 MHz
     -
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset of the whole block, active low
     -
   * - ``i_ing_tvalid``
     - in
     - 1
     - Ingress beat valid
     -
   * - ``o_ing_tready``
     - out
     - 1
     - Ingress ready, paced by the container
     - 0
   * - ``i_ing_tdata``
     - in
     - 1024
     - Ingress beat
     -
   * - ``i_ing_tkeep``
     - in
     - 128
     - Ingress byte enables
     -
   * - ``i_ing_tlast``
     - in
     - 1
     - Last beat of an ingress packet
     -
   * - ``o_egr_tvalid``
     - out
     - 1
     - Egress beat valid, no backpressure
     - 0
   * - ``o_egr_tdata``
     - out
     - 1024
     - Egress beat
     - none, meaningful with valid
   * - ``o_egr_tkeep``
     - out
     - 128
     - Egress byte enables
     - none, meaningful with valid
   * - ``o_egr_tlast``
     - out
     - 1
     - Last beat of an egress packet
     - 0
   * - ``o_egr_tuser``
     - out
     - 1
     - Errored packet, on the last beat only
     - 0
   * - ``o_tx_valid``
     - out
     - P
     - Line transmit word valid, per path
     - 0
   * - ``i_tx_ready``
     - in
     - P
     - Line transmit ready, per path
     -
   * - ``o_tx_data``
     - out
     - P × 128
     - Line transmit word, per path
     - none, meaningful with valid
   * - ``i_rx_valid``
     - in
     - P
     - Line receive word valid, per path
     -
   * - ``i_rx_data``
     - in
     - P × 128
     - Line receive word, per path
     -
   * - ``i_psel``
     - in
     - 1
     - APB select
     -
   * - ``i_penable``
     - in
     - 1
     - APB access phase
     -
   * - ``i_pwrite``
     - in
     - 1
     - APB write
     -
   * - ``i_paddr``
     - in
     - 12
     - APB byte address
     -
   * - ``i_pwdata``
     - in
     - 32
     - APB write data
     -
   * - ``i_pstrb``
     - in
     - 4
     - APB write byte strobes
     -
   * - ``i_pprot``
     - in
     - 3
     - APB protection, ignored
     -
   * - ``o_prdata``
     - out
     - 32
     - APB read data
     - 0
   * - ``o_pready``
     - out
     - 1
     - APB ready
     - 0
   * - ``o_pslverr``
     - out
     - 1
     - APB error response
     - 0
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, active high
     - 0
   * - ``i_tod``
     - in
     - 96
     - Local time of day: seconds in ``[95:48]``, nanoseconds in
       ``[47:16]``, fractional nanoseconds in ``[15:0]``
     -
   * - ``i_tod_step``
     - in
     - 1
     - The local time was set, high in the first cycle of the new time
     -
   * - ``o_tod_valid``
     - out
     - 1
     - One-cycle pulse: a new time-of-day sample
     - 0
   * - ``o_tod_offset``
     - out
     - 64
     - Far end's time minus the local time, two's complement in 2^−16 ns
     - 0
   * - ``o_tod_delay``
     - out
     - 64
     - Mean one-way delay on the time path, two's complement in 2^−16 ns
     - 0
   * - ``o_tod_time``
     - out
     - 96
     - Local time that the sample refers to, laid out as ``i_tod``
     - 0
   * - ``o_tod_path``
     - out
     - 3
     - Time path k of the sample
     - 0
   * - ``o_tod_flags``
     - out
     - 2
     - ``[0]`` a measurement saturated, ``[1]`` the forward measurement was
       used before
     - 0

Client ingress
~~~~~~~~~~~~~~

A beat moves in a cycle in which ``i_ing_tvalid`` and ``o_ing_tready`` are
both high. The ingress stores each packet whole before it is placed in the
container, so ``o_ing_tready`` follows the room in the packet RAM, which is
at least two packets of 9,216 bytes, and over time the container rate. It is
low while the transmit datapath is in reset. The client may drop
``i_ing_tvalid`` between beats of a packet, and the block does not rely on the
client holding a beat until it is taken.

A packet is the beats up to and including the one with ``i_ing_tlast``. Its
length is 128 bytes for every beat before the last plus the number of set
``i_ing_tkeep`` bits in the last. A packet is carried when:

* every beat before the last has ``i_ing_tkeep`` all ones
* the last beat has ``i_ing_tkeep`` set from byte 0 up without a gap
  (0x...0FFF, for example), with at least one byte
* its length is 64 to 9,216 bytes.

Any other packet is taken from the client at the same pace, thrown away whole
and counted in ``PKT_DROP``. Bytes outside ``i_ing_tkeep`` are ignored. The
first beat accepted after a transmit reset starts a new packet, so a client
that was in the middle of a packet should restart with the block, or the rest
of that packet is judged as a packet of its own.

Client egress
~~~~~~~~~~~~~

The egress has no ready: the client takes a beat in every cycle in which
``o_egr_tvalid`` is high. Packets leave whole, in the order they entered, at
most one beat per cycle and over time at the recovered container rate. The
beats of one packet may have gaps between them. Every beat but the last has
``o_egr_tkeep`` all ones. The last has ``o_egr_tlast`` high and
``o_egr_tkeep`` set from byte 0 up to the packet's last byte, and bytes
outside ``o_egr_tkeep`` carry no meaning.

``o_egr_tuser`` is high on the last beat of an errored packet and low on every
other beat. A packet is errored when any of its bytes came from an entity
marked errored (an invalid member word that was not rebuilt from parity, a
JC-lost frame, a frame cut by a realignment or a demap FIFO overflow), or when
some of its beats were lost to an egress queue overflow. Such a packet still
ends with ``o_egr_tlast``, but its length can differ from the packet that was
sent. A packet that loses beats to an overflow but keeps at least one ends
marked errored, and one that keeps none is lost whole and counted only in
``EGR_OVF``. A client must not use an errored packet. Loss of delineation happens
only at a header position, so it cuts no packet: the units up to the next lock
are lost and counted in ``HEC_ERR``.

Line transmit
~~~~~~~~~~~~~

A word moves on path p in a cycle in which ``o_tx_valid[p]`` and
``i_tx_ready[p]`` are both high. Once ``o_tx_valid[p]`` is high it stays high
with the same word until the word moves, unless the path stops. A path stops
with ``o_tx_valid[p]`` falling at once, and the frame in flight is cut, when
the transmit datapath is reset, when the path is dropped as stuck and when its
FIFO underruns. A path sends consecutive frames of FRAME_WORDS words, word 0
first, in the layout given in the specification. The line may hold
``i_tx_ready[p]`` low for any time, and the paths need not share a cadence
from cycle to cycle, only over time. One path may fall behind the others by
at most 27 words, and a path further behind is dropped as stuck.

A path sends frames while its ``tx_path_enable`` bit is set or it is a member
or the parity path in force. An enabled path joins at a frame start and keeps
``o_tx_valid[p]`` low until its FIFO holds as much as the running paths, so
that it sends the same frame as the others from word 0. A path whose enable is
cleared while it is neither a member nor the parity path stops after the last
word of the frame it is sending. A path that is not sending keeps
``o_tx_valid[p]`` low.

A path whose FIFO stays full while another sending path's FIFO has fallen to
its low-water mark is dropped from sending at once, raises ``TX_STUCK`` and
sends nothing more until its enable bit is cleared and set again.

Line receive
~~~~~~~~~~~~

A word arrives on path p in a cycle in which ``i_rx_valid[p]`` is high. There
is no ready, and the block takes every word of an enabled path while the
receive datapath is out of reset. Words of a disabled path and words that
arrive while the receive datapath is in reset are dropped. ``los_cycles``
consecutive cycles without ``i_rx_valid[p]`` declare loss of signal on path
p, which unlocks it.

Time of day
~~~~~~~~~~~

``i_tod`` is sampled at every edge and must always hold a valid time, with
nanoseconds from 0 to 999,999,999. The block does not check the field. It
may advance by any amount per cycle, which the time unit chooses, and only
``i_tod_step`` tells the block that the time was set rather than steered.
A stamp is the value of ``i_tod`` in the cycle in which its word moves at
the line port, as the specification defines for each stamp.

``o_tod_valid`` is high for one cycle with each sample, and the other
sample outputs change in that cycle and hold until the next sample, so the
time unit may take them in the pulse cycle or later. Samples are normally
one far-end multiframe apart (128 far-end frames). After a jump of the far
end's sequence number the next message can complete 116 far-end frames after
the last, which is the least distance between two samples. The outputs belong to
the receive side, so the receive reset sets them to zero and holds
``o_tod_valid`` low.

Resets
------

The block has one clock and one reset pin. ``i_rst_n`` is synchronous and
active low, and one rising edge of ``i_clk`` with it low resets every flop
with control state in the block, registers included. RAM contents are not
reset, and nothing depends on them after a reset.

The register block makes two internal resets from ``i_rst_n`` and the
``CTRL`` bits. The transmit reset is low in the cycle after every cycle in
which ``i_rst_n`` is low, and from the cycle after the write that sets
``TX_SRST`` up to the cycle of the write that clears it. The receive reset
follows ``RX_SRST`` in the same way. The register block itself, with all
configuration, sticky bits and counters, is reset by ``i_rst_n`` only.

Since the datapaths enter reset one cycle after the register block, the
register block ignores every datapath event, the levels behind the sticky
bits and the egress queue fill in the cycle after each cycle in which
``i_rst_n`` is low. A reset of any length, a single cycle included, therefore
leaves every counter at zero, every sticky bit clear and the configuration at
its reset values.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Reset
     - Resets
     - Ports during the reset and just after
   * - ``i_rst_n``
     - Everything: registers to the values in the tables above, both
       datapaths and both halves of the resize control
     - ``o_pready`` is low in every cycle after a cycle with ``i_rst_n``
       low, so an access whose access phase falls in the first cycle after
       the reset gets one wait state, and one whose setup phase falls there
       gets none. Every other port as for the two soft resets.
   * - Transmit
     - Ingress buffer and pacing, GMP control, mapper, striping, the
       requester half of the resize control and the transmit half of the
       time transfer. An open reconfiguration of
       this end is dropped and ``RSZ_STATUS.RESULT`` returns to 0.
     - ``o_ing_tready`` and ``o_tx_valid`` low. After the reset the
       container is at zero slots with an empty member mask, sequence
       numbers start at 0 and every enabled path sends standby frames. The
       first commit with ``slots`` above zero applies the committed member
       mask and starts the ramp from zero at the committed slope without a
       handshake. A commit issued during the reset is not seen. The time
       transfer loses its departure stamp, the message being sent and its
       record of time frames, and starts again at the first time frame.
   * - Receive
     - Alignment, deskew, merge, demapper, rate recovery, delineation, the
       responder half of the resize control, and the receive half and the
       arithmetic of the time transfer
     - Receive words dropped, ``o_egr_tvalid`` low. A packet that was
       leaving is cut without its last beat, so software that resets the
       receive side also flushes the egress client. The status levels
       return to their reset values, which sets ``LOCK_LOST`` and
       ``ALIGN_LOST`` when they were up. After the reset every path hunts
       from the start and the deskew aligns anew. The time transfer loses
       its arrival stamps, its measurement, the message being received and
       a sample in progress, and the sample outputs and ``TOD_SAMPLE`` read
       zero.

A soft reset of one direction leaves the other running. The far end sees a
transmit reset as a loss of signal on every path followed by frames whose
sequence numbers restart, and it realigns. A receive reset stops the answers
to the far end's requests for its duration, so the far end can time out, and
the answers to this end's own requests are not heard either, so an open
request of this end can time out too.

Concurrent requests
-------------------

These are the cases where two requests meet on one register, counter or
resource, with their outcome.

Commit during an open reconfiguration
   The commit always copies the whole shadow set. If ``slots``,
   ``tx_members`` or the parity field differ from the target in force, the
   request is refused (``RSZ_REFUSED``) and the open reconfiguration runs on
   unchanged, including its slope. A commit that keeps the target is not a
   request. ``RSZ_STATUS.RESULT`` shows the refusal while ``BUSY`` stays
   high.

Commit as a reconfiguration ends
   The requester sees a commit in the cycle after the write's access phase.
   If the open reconfiguration ends in that same cycle, ``RESULT`` shows the
   reconfiguration's own result first and REFUSED one cycle later, so
   neither is lost. An automatic request that is due then starts one cycle
   later.

Commit during an open parity reconfiguration
   The same rule holds while a parity add, removal or move is open. A commit
   that changes the slots, the members or the parity field again is refused
   and the open request runs on to its switch frame.

Commit changing the parity field and the slots or members
   The request is refused at once (``RSZ_REFUSED``), whether or not another
   reconfiguration is open. Software commits the two changes one after the
   other and waits for the first to complete.

This end's request while the far end's request is open
   The two directions are independent and the order is free. Each end
   carries its own request in its request channel and its answers to the
   far end in its response channel, so both run to completion. A request of
   this end while another of this end is open, such as a slot resize during
   a path add, is refused at commit.

Counter read as it increments
   The read returns the count as it stood in the setup cycle. The increment
   is kept and shows in the next read.

Counter clear as it increments
   The counter reads 1 after the clear.

Sticky bit cleared as its event recurs
   The bit stays set.

Soft reset during an APB access
   The register block is not in the soft reset, so every access completes
   normally. A ``SEQ_LOAD`` or ``REALIGN`` for a datapath in reset is lost,
   and a ``COMMIT`` updates the active set but is not seen by a transmit
   side in reset.

Shadow write or commit as an automatic shrink completes
   Here we number the cycles from the one in which the frame that completes
   the automatic request starts (S, or E after a ramp), which is cycle 0,
   and place each write by its access phase. In cycle 1 ``RESULT`` shows
   DONE and ``RSZ_STATUS`` shows the new members and slots, while ``BUSY``
   stays high. At the end of cycle 1 the update writes ``slots``,
   ``tx_members``, ``PAR_EN`` and ``PAR_IDX`` into both sets, so from
   cycle 2 on both sets hold the target in force, ``BUSY`` is low and
   ``AUTO_DONE`` is set. A ``CMD.COMMIT`` never brings the removed path
   back:

   .. list-table::
      :header-rows: 1
      :widths: 22 78

      * - ``COMMIT`` write
        - Outcome
      * - Cycle −2 or earlier
        - Refused while the request is open (``RESULT`` 3 with ``BUSY``
          high), then DONE in cycle 1. The update overwrites the four
          fields that the commit copied into the active set.
      * - Cycle −1 or 0
        - Refused. ``RESULT`` shows DONE in cycle 1 and REFUSED from
          cycle 2, with ``BUSY`` and ``AUTO`` low, and both are counted. The
          update overwrites the four fields that the commit copied.
      * - Cycle 1
        - The commit and the update fall on the same edge. The update wins
          the four fields in both sets and the commit copies the others. The
          target is the one in force, so the commit is not a request.
      * - Cycle 2 or later
        - The shadow already holds the target, and a commit of it is not a
          request.

   A shadow write sets the other fields of its register as written. The
   four fields of a shadow write in cycle 1 or earlier are overwritten by
   the update, and those of a later one are kept. Software learns of the
   update from the ``AUTO_DONE`` sticky bit and reads the shadow again
   before it commits.

   A transmit reset that is low in cycle 0 or earlier drops the request
   before it completes, and both sets keep their old values. One that is
   first low in cycle 1 or later comes after the completion, and the update
   lands as usual.

Software commit while an automatic request is due or open
   The commit is refused (``RSZ_REFUSED``, ``RESULT`` 3 with ``BUSY``
   high) and the automatic request runs on. Between attempts, while
   ``AUTO_STATUS.DUE`` is clear, commits are taken as usual.

Shadow write and commit
   They cannot fall in one cycle, because ``COMMIT`` has its own register
   and APB carries one access at a time. A shadow write in an earlier access
   is committed, and one in a later access waits for the next commit.

Several commands in one write
   All bits set in one ``CMD`` write act in the same cycle. The commit is
   applied first, so a ``SEQ_LOAD`` or ``REALIGN`` in the same write uses the
   newly committed values. ``CNT_CLEAR`` is independent of the others.

Sequence preset during an open reconfiguration
   The preset is applied at the next frame start. The switch then happens at
   the first frame at or after S modulo 2^16 whose JC is planned after the
   preset, at the earliest the second frame after it, and possibly much
   later. The far end follows either way because each
   frame's JC carries its member mask, but it realigns on the sequence jump,
   so traffic is hit.

Realign command while aligned
   The read pointer is placed anew as at first alignment, so the next
   aligned row is word 0 of a frame. Rows between the old and the new
   pointer are not delivered, and the packet that spans the jump leaves
   marked errored.

Read of the sample words as a sample lands
   ``TOD_SAMPLE`` returns the sample held in its setup cycle and latches
   that same sample's other words. A sample that lands in that cycle or
   later shows from the next ``TOD_SAMPLE`` read on. The latched words never
   mix two samples.

Commit of ``tod_path`` while a message is being sent
   The multiframe being sent keeps its time path, its TM and its message.
   The new ``tod_path`` is judged at the next time frame start.

Commit that clears ``tod_en`` in the middle of a multiframe
   The transmitter sends the rest of that multiframe's message and sends
   TM and TD zero from the next time frame on. The receiver drops its
   stamps, its measurement and the message being received at once and
   counts nothing for them. A sample in progress is not given out.

Commit of ``tod_asym`` as a message completes
   A sample uses the active ``tod_asym[k]`` of the cycle in which its
   arithmetic starts, some cycles after the message completes, and a
   commit within the 256 cycles before ``o_tod_valid`` may or may not be
   used. Software that changes the asymmetry discards the next sample.

``i_tod_step`` in the cycle of a stamp
   The stamp belongs to the new time, so the step is before it.

Receive reset as a sample is computed
   The sample is lost and nothing is counted for it.
