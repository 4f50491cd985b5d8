.. ============================================================================
.. tx_interface.rst : ports, records and registers of the transmitter
.. ============================================================================

================================
Transmitter Ports and Registers
================================

The transmitter is one synchronous block with a single clock (``clk``) and a
synchronous active-low reset (``rst_n``). Symbol records enter on a 128-bit
AXI4-Stream slave in answer to block requests, which leave on a 32-bit
AXI4-Stream master. Complex baseband at 51.2 Msample/s leaves on a 32-bit
AXI4-Stream master that the DAC transport pulls. Firmware controls the block
through an APB4 completer with one level interrupt. Field widths that software
sees are the same in every build, and a reduced or formal build only narrows
the ranges of channel and sub-band numbers that are accepted.

1 Ports
=======

The top level ``gdc_tx_top`` has the ports below. ``s_axis_tready``,
``m_req_tvalid``, ``m_axis_tvalid`` and ``pready`` are low in every clock in
which ``rst_n`` is low, as in the receiver, so these paths from ``rst_n`` stay
combinational and the constraints give them their own budget.

==================  =========  =====  =============================================
Port                Direction  Width  Function
==================  =========  =====  =============================================
``clk``             in         1      Core clock, 384 MHz
``rst_n``           in         1      Synchronous reset, active low
``s_axis_tvalid``   in         1      Symbol record valid
``s_axis_tready``   out        1      Symbol record ready
``s_axis_tdata``    in         128    Symbol record (section 2)
``m_req_tvalid``    out        1      Block request valid
``m_req_tready``    in         1      Block request ready
``m_req_tdata``     out        32     Block request (section 3)
``m_axis_tvalid``   out        1      Output sample valid
``m_axis_tready``   in         1      DAC transport ready
``m_axis_tdata``    out        32     Sample, Q in bits 31:16, I in bits 15:0
``m_axis_tuser``    out        1      Sample clipped
``psel``            in         1      APB select
``penable``         in         1      APB enable
``pwrite``          in         1      APB write
``paddr``           in         16     APB byte address
``pwdata``          in         32     APB write data
``pstrb``           in         4      APB write strobes
``pprot``           in         3      APB protection, ignored
``prdata``          out        32     APB read data
``pready``          out        1      APB ready
``pslverr``         out        1      APB error
``irq``             out        1      Interrupt, level, active high
==================  =========  =====  =============================================

2 Symbol Records
================

2.1 Format
----------

One record carries one block of 16 symbols of one channel. Reserved bits are
ignored. Symbol ``i`` of the block is in bits ``3i + 2 : 3i`` and is sent
before symbol ``i + 1``. BPSK reads bit 0 of a symbol and QPSK, pi/4-QPSK and
DQPSK bits 1:0.

=========  ============  ======================================================
Bits       Field         Meaning
=========  ============  ======================================================
47:0       SYMBOLS       16 symbols of 3 bits, symbol 0 in bits 2:0
48         EOB           Symbol 15 is the last symbol of the burst
79:64      SEQUENCE      Block sequence number, as in the request
83:80      GENERATION    Channel generation, as in the request
106:96     CHANNEL       Channel number
others     reserved      Ignored
=========  ============  ======================================================

2.2 Acceptance
--------------

A record is transferred in a clock in which ``s_axis_tvalid`` and
``s_axis_tready`` are both high. It is high from the first clock after reset.
Outside reset ``s_axis_tready`` is low only while the queue memory serves a job
(4 clocks per job) or, when records arrive in every clock, a job end that has
waited 256 clocks for a free one. It is never low for more than 8 clocks in a
row or more than 16 clocks in any 128, and never because of a channel's state.

A transferred record is checked in the order below, and the first check that
fails drops it with that reason. A record that passes every check is written
into the channel's queue.

======  ==============  ===========================================================
Reason  Name            Check
======  ==============  ===========================================================
0       disabled        ``CHANNEL`` is below ``CHANNELS`` and enabled in the active plan
1       generation      ``GENERATION`` is the channel's current generation
2       window          ``SEQUENCE - base`` modulo 2^16 is below 8, with ``base`` the
                        channel's window base
3       duplicate       The block is not already in the queue
======  ==============  ===========================================================

A dropped record is counted in ``RECORD_DROP_COUNT`` and, for a channel below
``CHANNELS``, in the channel's ``DROP_COUNT``, and posts one record-drop event.

A job of a channel takes the channel's window when it starts and fetches
blocks ``base`` to ``base + 3`` as they stand then. A record that is written
after that and before the job's end is applied is late for the job, which
sends its block as absent. If the job's end moves the base past the block, the
block is discarded at the job end and counted as a dropped record with reason
2 (window). The channel's ``DROP_COUNT`` in the status of that job end holds
it, and its event and ``RECORD_DROP_COUNT`` follow in the first clock that no
other dropped record needs (symbol input, section 5.4). Otherwise the block
stays in the queue and the channel's next job fetches it. For a record that
arrives between the fetch and the job's end, which STATUS holds its drop is
free. Every written block therefore leaves the queue in exactly one of three
ways: at the end of a job that fetched it present, at a restart, or as a late
drop. A block that has left is never fetched again.

2.3 Windows, Generations and Restart
------------------------------------

Each channel has a window of 8 blocks from its base ``base``, a generation of
4 bits and a next-request sequence number. After reset every channel's base,
generation and next-request number are 0. The modulator's jobs move the base
(section 2.6 of the transmitter datapath arithmetic), and blocks that leave the
window are freed.

A restart job of a channel (the first job after a commit enables the channel
or changes its ``MOD`` or ``RATE_STEP``, and the first job after ``CTRL.RUN``
goes to 1) empties the queue without counting the discarded blocks, advances
the generation by one modulo 16, sets the base to the next-request number, so
that the window lies past every sequence number already requested, and makes
all 8 blocks of the new window due for request. A restart ends a running burst
without a burst-end event. A record of the old generation that arrives after
the restart is dropped (reason 1), so no symbol from before a restart is ever
sent.
Such a record is counted and posts an event like any other drop, so a host that
keeps its bound still adds drops after a restart, about two per 25 kbaud
channel after a rise of ``CTRL.RUN`` with the host at its bound. Firmware tells
these drops apart by their reason, and a rise of ``CTRL.RUN`` with many
channels can fill the event queue with them.
A record transferred while the restart job is taken may be checked against the
old or the new state. The order is free, and an old-generation record is then
either dropped and counted, or written and discarded by the restart.

3 Block Requests
================

3.1 Format
----------

A request asks the host for one block. The record that answers it carries the
same channel, generation and sequence number.

=========  ============  ======================================================
Bits       Field         Meaning
=========  ============  ======================================================
10:0       CHANNEL       Channel number
11         reserved      0
15:12      GENERATION    Channel generation
31:16      SEQUENCE      Block sequence number
=========  ============  ======================================================

3.2 Posting
-----------

Requests are posted into a request FIFO of 512 entries at the end of each
channel job. The job posts, in sequence order, one request for every block from
the next-request number up to ``base + 7``, as long as the FIFO has room, and
the next-request number moves past each posted one. A request that finds the
FIFO full waits for the channel's next job, so no request is lost and none is
posted twice. The next-request number never falls behind the base. Where a job
moves the base past it (after a full FIFO, or after a record that arrived
before its request), it moves with the base, because a block behind the base
could only be dropped. The FIFO presents its oldest request on ``m_req_tdata`` and
honours ``m_req_tready``.

3.3 Host Delay
--------------

A host that takes every request as it is offered and answers it within one
frame (491,520 clocks) of its transfer never causes an underrun, at any symbol
rate of the range. The queue of 8 blocks is the reason: the block that a job's
request asks for is first read by the channel's third job after it at 25
kbaud, and later at lower rates. Each job issues ``TX_LEAD`` slots (32 PFB
frames, 80 us at the nominal rate) before its samples start to leave the bank,
so a request is posted about three frames and 80 us before the first symbol of
its block leaves on ``m_axis`` at 25 kbaud. A channel that a commit moves to an
earlier slot has its next job less than a frame after the previous one, which
the bound allows for.

4 Output Stream
===============

4.1 Samples
-----------

Samples leave in order, one per transfer, from an output FIFO of 512 samples
(4 PFB frames). ``m_axis_tdata`` holds I in bits 15:0 and Q in bits 31:16 as
two's complement, and ``m_axis_tuser[0]`` is 1 for a clipped sample. The bank
makes a PFB frame of 128 samples whenever ``CTRL.RUN`` is 1 and the FIFO has
room for it, so the consumer's pulls pace the whole transmitter. The nominal
rate is one sample per 7.5 clocks. The load check assumes that the consumer
takes at most ``T / 7.485 + 8`` samples in any ``T`` clocks (the nominal rate
0.2% fast, with bursts of 8), and every admitted plan meets its deadlines while
it does. A consumer that pulls faster makes the bank run ahead of the
deadlines, and a block that is then late is dropped and counted as a sub-band
overrun (section 12).

4.2 Underflow and Clipping
--------------------------

A clock in which ``m_axis_tready`` is high, the FIFO is empty, ``CTRL.RUN`` is 1
and the first PFB frame since ``CTRL.RUN`` went to 1 has entered the FIFO is an
underflow. It counts in ``UNDERFLOW_COUNT`` and sets the sticky underflow flag.
The FIFO holds a sample from the clock after the bank writes it, 5 clocks
before ``m_axis_tvalid`` can offer it, so those clocks are not underflows.
A clipped sample counts in ``CLIP_COUNT`` when it enters the FIFO and sets the
sticky clip flag. Each flag posts one event when it rises, so the next event of
its kind follows only after firmware clears the flag.

5 Register Access
=================

The APB4 completer follows the receiver's Ports and Registers, section 4
(transfers, strobes, errors and the reset of the port), with the registers of
this section. A transfer to ``EVENT_DATA``, ``EVENT_STATUS``, ``CHAN_DATA0..2``,
``STATUS_DATA0``, ``PROFILE_DATA``, ``PFB_COEF_DATA`` or ``PULSE_DATA`` reaches
into a unit and has the wait states that section gives. Every transfer
completes within 4,096 clocks. The error cases are those of the receiver, with
``PULSE_INDEX`` of 512 or more refused like the other index registers.

6 Register Map
==============

The registers are listed below. Access types are those of the receiver.

=========  =========================  ======  ============  ==============================
Offset     Register                   Access  Reset         Function
=========  =========================  ======  ============  ==============================
0x0000     ``ID``                     RO      0x4754_0100   Block identifier and version
0x0004     ``CTRL``                   RW      0x0000_0000   Run control
0x0008     ``COMMIT``                 RW      0x0000_0000   Commit start and result
0x000C     ``COMMIT_STATUS``          RO      0x0000_0000   Reason of a rejection
0x0010     ``IRQ_STATUS``             W1C     0x0000_0000   Interrupt status
0x0014     ``IRQ_ENABLE``             RW      0x0000_0000   Interrupt enables
0x0020     ``RECORD_DROP_COUNT``      WC      0x0000_0000   Dropped records
0x0024     ``UNDERRUN_COUNT``         WC      0x0000_0000   Symbols sent as silence
0x0028     ``SUBBAND_OVERRUN_COUNT``  WC      0x0000_0000   Dropped sub-band blocks
0x002C     ``CLIP_COUNT``             WC      0x0000_0000   Clipped samples
0x0030     ``UNDERFLOW_COUNT``        WC      0x0000_0000   Underflow clocks
0x0040     ``OUT_SCALE``              RW      0x0000_1000   Output scale
0x0050     ``EVENT_DATA``             RC      0x0000_0000   Oldest event
0x0054     ``EVENT_STATUS``           RO/W1C  0x0000_0000   Event count and lost flag
0x0060     ``CHAN_INDEX``             RW      0x0000_0000   Channel of CHAN_DATA
0x0064     ``CHAN_DATA0``             RW      see 8.1       Channel entry, word 0
0x0068     ``CHAN_DATA1``             RW      see 8.1       Channel entry, word 1
0x006C     ``CHAN_DATA2``             RW      see 8.1       Channel entry, word 2
0x0070     ``STATUS_INDEX``           RW      0x0000_0000   Channel of STATUS_DATA
0x0074     ``STATUS_DATA0``           RO      0x0000_0000   Channel status, word 0
0x0078     ``STATUS_DATA1``           RO      0x0000_0000   Channel status, word 1
0x0080     ``PROFILE_INDEX``          RW      0x0000_0000   Profile bin, p * 128 + b
0x0084     ``PROFILE_DATA``           RW      0x0000_0000   Profile coefficient
0x0088     ``PFB_COEF_INDEX``         RW      0x0000_0000   Prototype tap
0x008C     ``PFB_COEF_DATA``          RW      0x0000_0000   Prototype coefficient
0x0090     ``PULSE_INDEX``            RW      0x0000_0000   Pulse table entry
0x0094     ``PULSE_DATA``             RW      0x0000_0000   Pulse table value
=========  =========================  ======  ============  ==============================

7 Register Fields
=================

7.1 Control and Commit
----------------------

``CTRL.RUN`` (bit 0) starts the transmitter. A rise takes effect once the work
of the previous run has drained (transmit scheduler, section 6.6), at once when
the transmitter has been stopped for more than about 16,000 clocks, and until
then the transmitter stays stopped. When it takes effect the bank clears its
history valid bits, the sub-band buffer its tail-valid bits and
ready flags, the PFB frame count starts at 0, and every channel that is enabled
in the active plan restarts at its next job. When it goes from 1 to 0 the bank
finishes the PFB frame it has started and makes no more, the scheduler issues
no new job, jobs already issued complete, and the FIFO drains to the consumer.

``COMMIT`` and ``COMMIT_STATUS`` work as in the receiver (Ports and Registers,
section 6.1), with the reasons below. Field ranges are checked for enabled
channels only, and the first failing check of the lowest-numbered failing
channel gives the reason.

=======  ============================================================
Reason   Meaning
=======  ============================================================
1        ``SUBBAND`` is ``SUBBANDS`` or more
2        ``PROFILE`` is 8 or more (not reachable with the 3-bit field)
4        ``MOD`` is 5 to 7
5        Load check failed (first channel of the first failing sub-band)
6        ``RATE_STEP`` is below 0x10000 or above 0x40000 (0.125 to 0.5)
=======  ============================================================

7.2 Interrupts
--------------

``irq`` is high while any bit of ``IRQ_STATUS`` and the same bit of
``IRQ_ENABLE`` are both 1, one clock after them. A status bit is set when a
unit posts an event of its kind, whether or not the queue has room, and a write
of 1 clears it. ``CLIP`` and ``UNDERFLOW`` show the sticky flags, and a write of
1 clears the flag. ``EVENT_PENDING`` follows the queue and ignores writes.
Writes to bits 31:10 are ignored, and they read 0.

=====  ===================  ===================================================
Bit    Field                Set by
=====  ===================  ===================================================
0      COMMIT_APPLIED       Commit-applied event
1      COMMIT_REJECTED      Commit-rejected event
2      UNDERRUN             Underrun event
3      RECORD_DROP          Record-drop event
4      SUBBAND_OVERRUN      Sub-band overrun event
5      CLIP                 Sticky clip flag (level)
6      UNDERFLOW            Sticky underflow flag (level)
7      EVENT_PENDING        Event queue not empty (level)
8      EVENT_LOST           An event was dropped at a full queue
9      BURST                Burst-start or burst-end event
=====  ===================  ===================================================

7.3 Counters and Scale
----------------------

The counters are 32 bits, saturate, and are cleared by a write of any value.
A count that rises in the clock of the clearing write reads 1 afterwards.
``OUT_SCALE`` (bits 15:0) is the unsigned output scale, 0x1000 being unity
(section 10 of the transmitter datapath arithmetic). A change takes effect at
the next PFB frame that the bank starts.

7.4 Event Queue
---------------

The event queue holds 64 events and works as in the receiver (Ports and
Registers, section 6.5).

8 Indirect Access
=================

8.1 Channel Entries
-------------------

``CHAN_INDEX`` (bits 10:0) selects a channel of the shadow table, whose entry
is seen as three words, read and written as in the receiver. After reset every
entry reads 0 (disabled).

=========  =======  ===========  ===============================================
Word       Bits     Field        Meaning
=========  =======  ===========  ===============================================
DATA0      0        ENABLE       Channel enabled
DATA0      6:4      MOD          0 BPSK, 1 QPSK, 2 8PSK, 3 pi/4-QPSK, 4 DQPSK
DATA0      15:8     SUBBAND      Sub-band number
DATA0      25:16    BIN_OFFSET   Signed bin offset of the channel centre
DATA0      30:28    PROFILE      Interpolation profile
DATA1      15:0     FINE_FREQ    Fine frequency of the channel NCO, signed
DATA1      31:16    GAIN         Channel gain, unsigned, 0x4000 unity
DATA2      19:0     RATE_STEP    Symbols per sample at 50 ksample/s, 19
                                 fraction bits
=========  =======  ===========  ===============================================

8.2 Channel Status
------------------

``STATUS_INDEX`` (bits 10:0) selects a channel. A read of ``STATUS_DATA0``
takes a snapshot of both words as stored at the end of one job of the channel
and returns word 0, and ``STATUS_DATA1`` returns word 1 of the latest snapshot,
as in the receiver (Ports and Registers, section 7.2). The snapshot is 0 after
reset. A channel that is disabled in the active plan reads 0 in both words,
and a channel reads 0 after a commit restarts it (section 10) until its first
job under the new plan has ended. A commit that changes a channel without a
restart leaves its STATUS as it was.

=========  =======  ==============  ============================================
Word       Bits     Field           Meaning
=========  =======  ==============  ============================================
DATA0      0        RUNNING         Burst running
DATA0      11:8     LEVEL           Blocks in the queue, 0 to 8
DATA0      31:16    UNDERRUN_COUNT  Symbols sent as silence since the restart,
                                    saturating
DATA1      15:0     DROP_COUNT      Dropped records since the restart,
                                    saturating
DATA1      23:16    START_FRAME     Frame of the job that started the burst
DATA1      27:24    GENERATION      Current generation
=========  =======  ==============  ============================================

8.3 Profiles, Prototype and Pulse
---------------------------------

``PROFILE_INDEX`` (bits 9:0) selects bin ``b`` of profile ``p`` as
``p * 128 + b``, and ``PROFILE_DATA`` (bits 15:0) is the signed coefficient,
0x4000 being unity. ``PFB_COEF_INDEX`` (bits 11:0) selects tap 0 to 3,071 of
the prototype, and ``PFB_COEF_DATA`` (bits 13:0) is its signed coefficient.
``PULSE_INDEX`` (bits 8:0) selects entry 0 to 511 of the pulse table, and
``PULSE_DATA`` (bits 15:0) is its signed value. Reads return the value
sign-extended to 32 bits. Every read or write of a data register that completes
without error advances its index by one, wrapping to 0 after the last entry.
Prototype accesses are refused while ``CTRL.RUN`` is 1, and after RUN is
cleared they wait until the bank has stopped. Profile and pulse accesses are
served at any time, in a clock that no job needs, and a job that reads the
table during a write can see old and new values.

9 Events
========

An event is one 32-bit word with the kind in bits 31:28 and the information in
bits 27:0. Bits of the information that are not listed are 0.

====  ==================  =====================================================
Kind  Event               Information
====  ==================  =====================================================
1     Burst start         10:0 channel, 23:16 frame of the job
2     Commit applied      7:0 first frame of the plan, 8 applied at once
                          (``CTRL.RUN`` 0, frame field 0)
3     Commit rejected     3:0 reason, 14:4 channel
4     Underrun            10:0 channel
5     Burst end           10:0 channel, 23:16 frame of the job
6     Record drop         10:0 channel, 13:12 reason
7     Sub-band overrun    7:0 sub-band, 15:8 frame
8     Clip                none
9     Underflow           none
====  ==================  =====================================================

Events from different units that arrive in the same clock are all queued, in
the order input, modulator, scheduler, sub-band buffer, bank. When many
channels start or end a burst together, for example after ``CTRL.RUN`` is set,
their events can fill the queue and set ``EVENT_STATUS.LOST``, and the counts
and STATUS stay the reference.

10 Plans, Commit and Restart
============================

The shadow table, commit, plan buffers, epochs and restart-pending bits work as
in the receiver (Scheduler, sections on plans and commit), with the plan
boundary on the issue timeline (section 1 of the transmitter datapath
arithmetic). A commit whose build and check are complete before issue slot 0 of
issue frame ``n``, which starts with bank slot ``SUBBANDS - TX_LEAD`` of frame
``n - 1`` (bank slot 240 in the full build, 16 slots or about 80 us before the
bank's frame boundary), applies from issue frame ``n`` on, and otherwise from
``n + 1``. The restart-pending bits of the restarted channels are set at that
point, every job of issue frame ``n`` reads the new plan, and the
commit-applied event carries ``n``. A commit is applied or rejected within
three frames of the bank's timeline (1,536 PFB frames made) while ``CTRL.RUN``
is 1, so a consumer that stops pulling also holds a commit back. While
``CTRL.RUN`` is 0 and no job is in flight, a commit that passes admission is
applied as soon as its build completes. A built plan that still waits for its
boundary when ``CTRL.RUN`` falls becomes active once no job is in flight, as
applied at once.

The load check admits every plan that the receiver's load check admits with at
most 36 enabled channels in each sub-band, from idle and as a switch from the
active plan, including the 6.25 kHz raster (32 channels in each of 64
consecutive sub-bands). Its model, constants and examples are given in the
transmit scheduler chapter, section 4.3. Plans with more channels in a
sub-band can be rejected although the receiver admits them, for example 51
channels in each of five consecutive slots.

A commit restarts a channel when it enables it or changes its ``MOD`` or
``RATE_STEP``, and the change then takes effect with an empty queue and a new
generation (section 2.3). A commit that changes only ``GAIN``, ``FINE_FREQ``,
``BIN_OFFSET``, ``PROFILE`` or ``SUBBAND`` of an enabled channel restarts
nothing. The channel's first job of issue frame ``n`` uses the new fields, and
its queue, window, generation, burst state, symbol timing, carrier phase,
differential state and counts carry on, so every queued symbol is sent once.
A gain, fine-frequency, bin-offset or profile change is seamless at the
boundary. A sub-band change keeps the symbols in order but moves the
channel's samples in time, because a sub-band's block is read from its own
slot. A channel moved from sub-band ``a`` to sub-band ``b`` sends its block of
frame ``n`` ``2 (rev(b) - rev(a))`` PFB frames later than it would have in
``a``, so its output has a gap of that length when ``rev(b)`` is larger, and
the start of the new block overlaps the end of the old one by the same amount
when it is smaller, up to 510 PFB frames (about 1.3 ms) either way. A channel
that must retune without this shift keeps its sub-band and changes its bin
offset and fine frequency.

A channel that a commit moves between sub-bands gets exactly one job in every
issue frame, so its old sub-band's block of frame ``n - 1`` and its new
sub-band's block of frame ``n`` each carry one job of it. A sub-band that had
channel jobs in issue frame ``n - 1`` and has none in frame ``n`` gets an empty
inverse job in frame ``n``, which sends its tail.

11 Reset
========

No port takes a transfer while the logic behind it is in reset.
``s_axis_tready``, ``m_req_tvalid``, ``m_axis_tvalid`` and ``pready`` are low
in every clock in which ``rst_n`` is low. A transfer on any port may start in
the first clock after reset. The APB port behaves in and after reset as in the
receiver (Ports and Registers, section 4.4). Reset sets every register to its
reset value, empties the event queue, the request FIFO and the output FIFO,
cancels a pending commit, and clears the tail-valid bits, ready flags and
history valid bits. After reset there is no active plan, ``CHAN_DATA`` reads
every channel as disabled, ``STATUS_DATA`` reads 0, and every channel's window
base, generation and next-request number are 0. Requests transferred before a
reset are void, and the host must not answer them after the reset ends. The
first requests after reset carry the same generations and sequence numbers as
the first ones before it, so a record that answers an old request would be
taken as valid. No RAM is cleared, and nothing
read from a RAM reaches the output before it has been written.

12 Requests that Meet
=====================

Requests that meet on one register or resource are resolved as below. The
cases of the receiver's Ports and Registers, section 9, that concern the
register file and the event queue hold here too.

====================================================  =========================================
Case                                                  Outcome
====================================================  =========================================
Record arrives in the clock its channel's restart     Checked against the old or the new state.
job is taken                                          The order is free (section 2.3)
Record arrives for a block that a job is fetching     The job sees the block present or absent.
                                                      The order is free, and a block that is
                                                      absent for a due symbol is an underrun.
                                                      A block that the job saw absent and
                                                      whose end passes it is dropped with
                                                      reason 2 (section 2.2)
Two records for one block                             The first is written, the second is
                                                      dropped as a duplicate (reason 3)
``CHAN_DATA`` write during a pending commit           Refused with ``pslverr``, the shadow
                                                      table is unchanged
``STATUS_DATA0`` read during the job that updates it  The snapshot holds the status stored by
                                                      the job before it or by this job, both
                                                      words from one job
``PULSE_DATA`` or ``PROFILE_DATA`` write while jobs   The access waits for a free cycle, and a
read the table                                        job can see old and new values
``PFB_COEF_DATA`` access while ``CTRL.RUN`` is 1      Refused with ``pslverr``
Request FIFO full at the end of a job                 The job's remaining requests wait for
                                                      the channel's next job
Underflow or clip counted as a write clears it        The counter reads 1 afterwards
Inverse job late for its block                        The block is dropped (transmitter datapath
                                                      arithmetic, section 9)
Commit that changes ``GAIN`` and ``MOD`` of one       The channel restarts, because ``MOD``
channel                                               changed (section 10)
====================================================  =========================================
