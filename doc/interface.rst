.. ============================================================================
.. interface.rst : ports, streams and registers of the receiver
.. ============================================================================

=====================
Ports and Registers
=====================

The receiver is one synchronous block with a single clock (``clk``) and a
synchronous active-low reset (``rst_n``). Complex baseband enters on an
AXI4-Stream slave, symbol records leave on an AXI4-Stream master, and
firmware controls the block through an APB4 completer with one level
interrupt. Field widths that software sees are the same in every build. A
reduced or formal build only narrows the ranges of channel and sub-band
numbers that are accepted.

1 Ports
=======

The top level ``gdc_top`` has the ports below. Every output is driven from a
register, with three exceptions that follow ``rst_n`` in the same clock.
``s_axis_tready`` is ``rst_n`` itself, and ``m_axis_tvalid`` and ``pready``
are registers gated low while ``rst_n`` is low. A registered ready could
either take a transfer in the first clock of reset or refuse one in the first
clock after it, so these three paths from ``rst_n`` stay combinational and
the constraints give them their own budget. They are the only paths from an
input to an output.

==================  =========  =====  =============================================
Port                Direction  Width  Function
==================  =========  =====  =============================================
``clk``             in         1      Core clock, 384 MHz
``rst_n``           in         1      Synchronous reset, active low
``s_axis_tvalid``   in         1      Input sample valid
``s_axis_tready``   out        1      Input ready, low only in reset
``s_axis_tdata``    in         32     Sample, Q in bits 31:16, I in bits 15:0
``s_axis_tuser``    in         1      ADC over-range for this sample
``m_axis_tvalid``   out        1      Record valid
``m_axis_tready``   in         1      Record consumer ready
``m_axis_tdata``    out        64     Record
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

2 Input Stream
==============

A sample is transferred in every clock in which ``s_axis_tvalid`` and
``s_axis_tready`` are both high. Samples are two's complement, 16 bits each
for I and Q, and ``s_axis_tuser`` marks an ADC over-range of the sample.
``s_axis_tready`` is high whenever ``rst_n`` is high, so the source is never
stalled. The nominal rate is one sample per 7.5 clocks.

``s_axis_tvalid`` may stay low for any number of clocks between samples.
Such gaps take nothing and count for nothing, because all frame timing is
counted in samples, never in clocks, so a gap only delays the PFB frames that
follow it.

While the front end is stopped (after reset and after ``CTRL.RUN`` is
cleared), every transferred sample is discarded, and it is neither counted nor
examined for overload. While it runs, every transferred sample is accepted
into an input FIFO of 4 samples, and a sample that finds the FIFO full is
dropped. A sample is taken while running when ``CTRL.RUN`` is 1 in the clock
of its transfer, as the Polyphase Front End and Sub-Band Buffer section,
section 1.6, gives. A write that sets ``CTRL.RUN`` takes samples from its first
access-phase clock.

No sample is dropped while the source sends at most one sample in every two
clocks and every 130 consecutive samples span at least 780 clocks, which the
nominal rate meets with room to spare and with gaps anywhere. A faster source
can lose samples, and which ones depends on the fold timing. The transaction
model does not predict the records of a run after a drop.

The scheduler's load check admits a plan against slots 0.2% shorter than
nominal (Channel Scheduler and Context Manager, section 4.4.4). The input
accepts a steady source of up to one sample per 6.05 clocks (780 clocks over
129 sample periods, 24% above the nominal rate), so a source that shortens a
slot below the length of the check loses no sample but can overrun the
spectrum pool under an admitted plan. A forward job that finds every pool
buffer held is dropped. The channels of its sub-band then get no job and no
records in that frame, ``SUBBAND_OVERRUN_COUNT`` increments and a sub-band
overrun event (kind 7) is posted with the sub-band and the frame number. A
restart owed to such a channel is carried by its next job. Every other job and
record is unaffected. An admitted plan never overruns the pool while every
slot, from its first sample to the first sample of the next, spans at least
``ADMIT_SLOT_CLOCKS`` (1,916 clocks in the full build, 15,328 in the reduced
build), which a steady source at 7.485 clocks per sample meets.

Each dropped sample increments ``INPUT_OVERFLOW_COUNT`` (16 bits, saturating
at 65,535) and sets the sticky overflow flag, which ``IRQ_STATUS.INPUT_OVERFLOW``
reads. An input-overflow event (kind 4) is posted when the flag goes from 0 to
1, with the count including that sample. A write of 1 to
``IRQ_STATUS.INPUT_OVERFLOW``, or any write to ``INPUT_OVERFLOW_COUNT``,
clears the flag and the count. A drop in the clock in which the clear reaches
the front end wins, so the clear is lost, the flag stays set, the count
increments and no new event is posted. A dropped sample is not numbered, so the following
samples keep the sample and frame numbers of section 9.1 of the design
description in the order in which they are accepted. A dropped sample is not
examined for overload.

The over-range bit of an accepted sample is a hit of the overload detection
whatever its I and Q values, by the rule of the design description, section
9.1. It has no other effect, and the sample itself is processed as usual.

3 Output Stream and Records
===========================

Every symbol leaves as one 64-bit record. A record is transferred in a clock in
which ``m_axis_tvalid`` and ``m_axis_tready`` are both high. Once
``m_axis_tvalid`` is asserted it stays high, and ``m_axis_tdata`` stays
unchanged, until the transfer takes place. ``m_axis_tvalid`` is low while
``rst_n`` is low and in the first clock after reset. A record reaches the port
no earlier than 2 clocks after the symbol engine hands it over, and with
``m_axis_tready`` held high the port delivers one record per clock.

Records of one channel leave in sequence order. The order between channels is
not guaranteed. Records wait in a FIFO of 4,096 records. The consumer can
never stall the receiver, so records are dropped when the FIFO is full, by
the rule of section 3.1.

The record fields are listed below. Soft values are two's complement.

=========  ============  ======================================================
Bits       Field         Meaning
=========  ============  ======================================================
63         reserved      0
62:52      channel       Channel number
51:40      sequence      Symbol sequence number, modulo 4,096, 0 after a restart
39         timing_lock   Timing loop locked
38         carrier_lock  Carrier loop locked
37         restart       First record after the channel was (re)started
36         skip          Timing loop skipped an interpolant before this symbol
35         stuff         Timing loop stuffed an interpolant for this symbol
34         overload      Job overloaded (design description, section 9.1)
33:32      reserved      0
31:16      soft_q        Soft Q
15:0       soft_i        Soft I
=========  ============  ======================================================

3.1 Record Drops
----------------

The FIFO holds every record that it has accepted and that has not yet been
transferred on the port, including the record offered on ``m_axis_tdata``. A
record that arrives from the symbol engine in a clock in which the FIFO holds
4,096 records is dropped, even if a record leaves in the same clock. Any other
record is accepted and leaves exactly once. A record is always dropped or
kept whole, and a dropped record never reaches the port.

The records of a channel that reach the port are therefore its records in
sequence order with the dropped ones missing, and the gaps in their sequence
numbers are the drops. While ``m_axis_tready`` is held low, the FIFO keeps the
first 4,096 records that arrive and drops every later one, so each channel
keeps the earliest of its records. Which channels lose records depends on the
order of arrival between channels, which is not specified.

Each dropped record is counted twice.

* ``RECORD_DROP_COUNT`` counts every dropped record (32 bits, saturating,
  cleared by a write).
* The channel's dropped-symbol count (``STATUS_DATA1.DROP_COUNT``, 16 bits,
  saturating) counts the dropped records of the channel since its last
  restart. STATUS holds the count stored at the end of the channel's latest
  job, which includes every drop of that job's records.

One record-drop event (kind 6, with the channel) is posted for every channel
job that lost one record or more, in the clock after the job's last record
arrives, whether that record is kept or dropped. Each event sets
``IRQ_STATUS.RECORD_DROP``. A job that lost no record posts no event.

4 Register Access
=================

4.1 Transfers
-------------

The APB4 completer runs on ``clk``. Addresses are byte addresses and every
register is 32 bits wide at an address that is a multiple of 4. A transfer to
a direct register completes with no wait state, so ``pready`` is high in the
first access-phase clock. A transfer to ``EVENT_DATA``, ``EVENT_STATUS``,
``CHAN_DATA0..2``, ``PROFILE_DATA`` or ``PFB_COEF_DATA`` reaches into a unit.
It has two wait states more than the unit takes to answer, and the unit
answers when its memory has a free cycle. A read of ``STATUS_DATA0`` makes two
such fetches one clock apart (section 7.2), so it has five wait states more
than the unit takes for both, and ``STATUS_DATA1`` is a direct register. An engine that
owns the memory can hold the answer off. The longest waits are for
``PFB_COEF_DATA`` just after ``CTRL.RUN`` is cleared, which waits until the
front end has finished its last fold (up to about 800 clocks), and for
``CHAN_DATA`` just after reset, which waits for the clearing walk of the
shadow table (one clock per channel). Every transfer completes within 4,096
clocks.

``pprot`` is ignored. Read data is 0 in bits that are not defined and in a
transfer that completes with ``pslverr``. Writes to undefined bits are
ignored, except in an index register (section 4.3).

4.2 Strobes
-----------

A write must have all four strobes set. A write with any ``pstrb`` bit low
completes with ``pslverr`` and changes nothing, including the auto-increment
of an index. ``pstrb`` is ignored on reads.

4.3 Errors
----------

A transfer completes with ``pslverr`` high, and has no effect, in the cases
below. A read that completes with ``pslverr`` has no side effect either (no
event is popped and no index moves).

==========================================================  ========================================
Case                                                        State left unchanged
==========================================================  ========================================
Address outside the register map or not a multiple of 4     Everything
Write with any strobe low                                   Everything
Write to a read-only register                               Everything
Write of ``CHANNELS`` or more to ``CHAN_INDEX``             The index register
Write of ``CHANNELS`` or more to ``STATUS_INDEX``           The index register
Write to ``PROFILE_INDEX`` of 1,024 or more                 The index register
Write to ``PFB_COEF_INDEX`` of 3,072 or more                The index register
Write of 1 to ``COMMIT.START`` while a commit is pending    The pending commit and its result
Write to ``CHAN_DATA0..2`` while a commit is pending        The shadow table
Access to ``PFB_COEF_DATA`` while ``CTRL.RUN`` is 1         The coefficient and ``PFB_COEF_INDEX``
Access that the unit behind it refuses                      The unit's memory and the index register
==========================================================  ========================================

An index register is compared as the whole 32-bit value written, so a write
with bits set above its field (0x805 to ``CHAN_INDEX``, for example) is
refused.

A transfer is decoded from ``paddr``, ``pwrite``, ``pwdata`` and ``pstrb`` as
they stand in its setup phase. ``pprot`` has no effect on any transfer, so a
non-secure, unprivileged or instruction access is served like any other.

4.4 Reset
---------

No port takes a transfer while the logic behind it is in reset.
``s_axis_tready``, ``pready`` and ``m_axis_tvalid`` are low in every clock in
which ``rst_n`` is low, and ``s_axis_tready`` is high from the first clock
after reset, in which a sample is transferred (and discarded, because
``CTRL.RUN`` is 0). A transfer whose setup phase starts in reset is taken in
the first clock after reset and has one wait state more than section 4.1
gives. For example, a write to a direct register whose setup phase is the last
clock of reset, with ``penable`` high from the first clock after it, sees
``pready`` high in its second access-phase clock. A transfer that starts in
the first clock after reset is served normally, with the wait states of
section 4.1 if it reaches into a unit. A transfer whose access phase is under
way when ``rst_n`` falls is served after reset against the reset values, so an
indirect access reaches the entry of the reset index. A write to a table that
reset does not clear can also have reached the entry it was addressed to
before reset. One clock of ``rst_n``
low resets the block. Reset sets every register to its reset value, empties
the event queue and the record FIFO, and cancels a pending commit. After reset
there is no active plan, ``CHAN_DATA`` reads every channel as disabled and
``STATUS_DATA`` reads 0.

5 Register Map
==============

The registers are listed below. Access types are RO (read only), RW (read and
write), W1C (write 1 to clear), RC (read pops) and WC (a write of any value
clears).

=========  =========================  ======  ============  ==============================
Offset     Register                   Access  Reset         Function
=========  =========================  ======  ============  ==============================
0x0000     ``ID``                     RO      0x4744_0100   Block identifier and version
0x0004     ``CTRL``                   RW      0x0000_0000   Run control
0x0008     ``COMMIT``                 RW      0x0000_0000   Commit start and result
0x000C     ``COMMIT_STATUS``          RO      0x0000_0000   Reason of a rejection
0x0010     ``IRQ_STATUS``             W1C     0x0000_0000   Interrupt status
0x0014     ``IRQ_ENABLE``             RW      0x0000_0000   Interrupt enables
0x0020     ``INPUT_OVERFLOW_COUNT``   WC      0x0000_0000   Dropped input samples
0x0024     ``RECORD_DROP_COUNT``      WC      0x0000_0000   Dropped records
0x0028     ``SUBBAND_OVERRUN_COUNT``  WC      0x0000_0000   Skipped forward jobs
0x0030     ``OVERLOAD_THRESHOLD``     RW      0x0000_7000   Overload magnitude
0x0034     ``OVERLOAD_WINDOW``        RW      0x0000_0400   Overload window in samples
0x0038     ``OVERLOAD_LIMIT``         RW      0x0000_0010   Overload count limit
0x0040     ``AGC_CONFIG``             RW      see 6.4       AGC reference and gain
0x0044     ``TIMING_GAIN``            RW      see 6.4       Timing loop gains
0x0048     ``CARRIER_GAIN``           RW      see 6.4       Carrier loop gains
0x004C     ``LOCK_THRESHOLD``         RW      see 6.4       Lock detector thresholds
0x0050     ``EVENT_DATA``             RC      0x0000_0000   Oldest event
0x0054     ``EVENT_STATUS``           RO/W1C  0x0000_0000   Event count and lost flag
0x0060     ``CHAN_INDEX``             RW      0x0000_0000   Channel of CHAN_DATA
0x0064     ``CHAN_DATA0``             RW      see 7.1       Channel entry, word 0
0x0068     ``CHAN_DATA1``             RW      see 7.1       Channel entry, word 1
0x006C     ``CHAN_DATA2``             RW      see 7.1       Channel entry, word 2
0x0070     ``STATUS_INDEX``           RW      0x0000_0000   Channel of STATUS_DATA
0x0074     ``STATUS_DATA0``           RO      0x0000_0000   Channel status, word 0
0x0078     ``STATUS_DATA1``           RO      0x0000_0000   Channel status, word 1
0x0080     ``PROFILE_INDEX``          RW      0x0000_0000   Profile bin, p * 128 + b
0x0084     ``PROFILE_DATA``           RW      0x0000_0000   Profile coefficient
0x0088     ``PFB_COEF_INDEX``         RW      0x0000_0000   Prototype tap
0x008C     ``PFB_COEF_DATA``          RW      0x0000_0000   Prototype coefficient
=========  =========================  ======  ============  ==============================

6 Register Fields
=================

6.1 Control and Commit
----------------------

``CTRL.RUN`` (bit 0) starts the receiver. When it goes from 0 to 1 the front
end primes its delay line and the sub-band buffers before any forward job is
issued. When it goes from 1 to 0 the front end stops taking samples at once.
A fold that has started completes and the samples of the unfinished PFB frame
are discarded, so the stop never waits on the input. Jobs already issued
complete, including every channel job of their spectra, and no new forward job
starts.

A write with ``COMMIT.START`` (bit 0) set starts a commit of the shadow table,
and a write with bit 0 clear has no effect. A commit is pending from that write
until it is applied or rejected, which happens within three frames while
``CTRL.RUN`` is 1. While ``CTRL.RUN`` is 0 and no job is in flight, a commit
that passes admission is applied as soon as its build completes. A built plan
that still waits for its boundary when ``CTRL.RUN`` falls becomes active once
no job is in flight, as applied at once. A frame boundary is taken about 1,330
clocks after the sample that completes the last PFB frame before it. A read of
``COMMIT`` returns the fields below.

=====  ==========  ============================================================
Bit    Field       Meaning
=====  ==========  ============================================================
0      PENDING     A commit is pending
1      APPLIED     The last finished commit was applied
2      REJECTED    The last finished commit was rejected
=====  ==========  ============================================================

``APPLIED`` and ``REJECTED`` are both 0 after reset, and exactly one of them is
1 once a commit has finished. They keep the result of the last finished commit
while the next one is pending. ``COMMIT_STATUS`` describes the last finished
commit. It reads 0 after reset and after a commit that was applied.

Field ranges are checked when a commit is built, never when a channel word is
written. Only enabled channels are checked. A channel fails when its
``SUBBAND`` is ``SUBBANDS`` or more (reason 1), its ``PROFILE`` is 8 or more
(reason 2, which the 3-bit field cannot reach), its ``HALFBANDS`` is 3
(reason 3), or its ``MOD`` is 5 to 7 (reason 4), and the first of these in
that order gives the reason. The commit is rejected for the lowest-numbered
failing channel, whose number goes to ``INDEX``. A commit-rejected event
carries the same reason and channel, and sets ``IRQ_STATUS.COMMIT_REJECTED``.
The active plan and the shadow table are left as they are.

=======  ==========  ==========================================================
Bits     Field       Meaning
=======  ==========  ==========================================================
3:0      REASON      0 none, 1 sub-band not below ``SUBBANDS``, 2 profile,
                     3 half-band count, 4 modulation, 5 load check failed
26:16    INDEX       First offending channel
=======  ==========  ==========================================================

6.2 Interrupts
--------------

``irq`` is high while any bit of ``IRQ_STATUS`` and the same bit of
``IRQ_ENABLE`` are both 1, and follows them one clock later. A status bit is
set when a unit posts an event of its kind, whether or not the event queue has
room, and a write of 1 clears it. ``INPUT_OVERFLOW`` and ``ADC_OVERLOAD`` show
the front end's sticky flags. A write of 1 clears the flag in the front end, and
clearing ``INPUT_OVERFLOW`` also clears ``INPUT_OVERFLOW_COUNT``. Because the
front end posts its event only when a flag rises, a new event of these kinds
follows only after the flag is cleared. ``EVENT_PENDING`` is 1 while the event
queue holds an event, and writes to it are ignored, so it is cleared only by
reading the queue empty. ``EVENT_LOST`` is set when an event is dropped at a
full queue. Every bit is raised by its source whatever ``IRQ_ENABLE`` holds,
and the enable only masks it from ``irq``. Writes to bits 31:9 are ignored,
and they read 0 in both registers.

=====  ===================  ===================================================
Bit    Field                Set by
=====  ===================  ===================================================
0      COMMIT_APPLIED       Commit-applied event
1      COMMIT_REJECTED      Commit-rejected event
2      INPUT_OVERFLOW       Front-end overflow flag (level)
3      ADC_OVERLOAD         Front-end overload flag (level)
4      RECORD_DROP          Record-drop event
5      SUBBAND_OVERRUN      Sub-band overrun event
6      EVENT_PENDING        Event queue not empty (level)
7      EVENT_LOST           An event was dropped at a full queue
8      LOCK_CHANGE          Lock-change event
=====  ===================  ===================================================

6.3 Counters and Overload Detection
-----------------------------------

The counters saturate and are cleared by a write of any value.
``INPUT_OVERFLOW_COUNT`` (bits 15:0) counts dropped input samples, and a write
also clears the front end's overflow flag. ``RECORD_DROP_COUNT`` (32 bits)
counts dropped records, and ``SUBBAND_OVERRUN_COUNT`` (32 bits) counts forward
jobs skipped because no spectrum buffer was free.

``OVERLOAD_THRESHOLD``, ``OVERLOAD_WINDOW`` and ``OVERLOAD_LIMIT`` (bits 15:0
each) set the threshold, window and limit of the overload detection described
in the Front End section. The front end takes them as static while it runs, so
they must be changed only while ``CTRL.RUN`` is 0.

6.4 Loop Gains and Thresholds
-----------------------------

These registers feed every channel of the symbol engine. A change takes effect
at the next visit of each slot. Their meaning and reset values are given with
the loops in the Symbol Engine section.

==================  =======  ========================  ========================
Register            Bits     Field                     Loop parameter
==================  =======  ========================  ========================
``AGC_CONFIG``      15:0     REFERENCE                 ``agc_reference``
``AGC_CONFIG``      23:16    SHIFT                     ``agc_shift``
``TIMING_GAIN``     7:0      KP_SHIFT                  ``timing_kp_shift``
``TIMING_GAIN``     15:8     KI_SHIFT                  ``timing_ki_shift``
``CARRIER_GAIN``    7:0      PLL_KP_SHIFT              ``pll_kp_shift``
``CARRIER_GAIN``    15:8     PLL_KI_SHIFT              ``pll_ki_shift``
``CARRIER_GAIN``    23:16    FLL_SHIFT                 ``fll_shift``
``LOCK_THRESHOLD``  15:0     TIMING                    ``timing_lock_threshold``
``LOCK_THRESHOLD``  31:16    CARRIER                   ``carrier_lock_threshold``
==================  =======  ========================  ========================

6.5 Event Queue
---------------

The event queue holds 64 events. A read of ``EVENT_DATA`` returns the oldest
event and removes it from the queue. A read of an empty queue returns 0 (kind 0
does not occur as an event) and has no effect. ``EVENT_DATA`` is read-only.
``EVENT_STATUS.LOST`` and ``IRQ_STATUS.EVENT_LOST`` are set together but
cleared separately.

=======  ======  ==============================================================
Bits     Field   Meaning
=======  ======  ==============================================================
6:0      COUNT   Events held, 0 to 64
31       LOST    An event was dropped because the queue was full (write 1 to
                 clear)
=======  ======  ==============================================================

7 Indirect Access
=================

7.1 Channel Entries
-------------------

``CHAN_INDEX`` (bits 10:0) selects a channel of the shadow table, whose entry
is seen as three words. Every access to ``CHAN_DATA0..2`` reads or writes one
word of that entry in the shadow table, and the index does not advance. Only
the commit copies the shadow table into a plan, so the words can be written in
any order. The range of every field is checked at commit admission, not at the
write. After reset every entry reads 0 (disabled).

=========  =======  ===========  ===============================================
Word       Bits     Field        Meaning
=========  =======  ===========  ===============================================
DATA0      0        ENABLE       Channel enabled
DATA0      6:4      MOD          0 BPSK, 1 QPSK, 2 8PSK, 3 pi/4-QPSK, 4 DQPSK
DATA0      15:8     SUBBAND      Sub-band number
DATA0      25:16    BIN_OFFSET   Signed bin offset of the window centre
DATA1      15:0     FINE_FREQ    Fine frequency of the channel NCO
DATA1      18:16    PROFILE      Matched-filter profile
DATA1      21:20    HALFBANDS    Half-band stages, 0 to 2
DATA2      19:0     RATE_STEP    Timing step, unsigned with 19 fraction bits
=========  =======  ===========  ===============================================

7.2 Channel Status
------------------

``STATUS_INDEX`` (bits 10:0) selects a channel. A read of ``STATUS_DATA0``
takes a snapshot of both words of the channel's status, as stored at the end
of one job, and returns word 0. A read of ``STATUS_DATA1`` returns word 1 of
the latest snapshot, whatever ``STATUS_INDEX`` holds by then, with no wait
state and no access to the unit. Firmware therefore reads ``STATUS_DATA0``
and then ``STATUS_DATA1``, and the two words always come from the same job.
The index does not advance. The snapshot is 0 after reset. A channel that is
disabled in the active plan reads 0 in both words.

The register file fetches the two words one after the other. When the status
of the selected channel is stored, or a plan is activated or a commit rejected,
between the two fetches, it fetches both again, so a read of ``STATUS_DATA0``
can take up to three pairs of fetches.

=========  =======  ============  ==============================================
Word       Bits     Field         Meaning
=========  =======  ============  ==============================================
DATA0      0        TIMING_LOCK   Timing loop locked
DATA0      1        CARRIER_LOCK  Carrier loop locked
DATA0      31:16    AGC_GAIN      AGC gain in log2, 2^-8 units, signed
DATA1      15:0     FREQ_ERROR    Carrier frequency error, 2^-16 turn per
                                  symbol, signed
DATA1      31:16    DROP_COUNT    Dropped symbols, saturating
=========  =======  ============  ==============================================

7.3 Profiles and Prototype
--------------------------

``PROFILE_INDEX`` (bits 9:0) selects bin ``b`` of profile ``p`` as
``p * 128 + b``. ``PROFILE_DATA`` (bits 12:0) is the signed coefficient, with 4,095 for unity.
``PFB_COEF_INDEX`` (bits 11:0) selects tap 0 to 3,071 of the prototype, and
``PFB_COEF_DATA`` (bits 13:0) is its signed coefficient. Every read or write of
a data register that completes without error advances its index by one, and
the index wraps from the last entry to 0. Prototype reads and writes are
refused while ``CTRL.RUN`` is 1.

8 Events
========

An event is one 32-bit word with the kind in bits 31:28 and the information in
bits 27:0. Bits of the information that are not listed are 0.

====  ==================  =====================================================
Kind  Event               Information
====  ==================  =====================================================
1     Lock change         10:0 channel, 12 lock (0 timing, 1 carrier), 13 new
                          value of the flag
2     Commit applied      7:0 frame from which the plan is active, 8 applied
                          at once (``CTRL.RUN`` 0, frame field 0)
3     Commit rejected     3:0 reason, 14:4 channel (as ``COMMIT_STATUS``)
4     Input overflow      15:0 ``INPUT_OVERFLOW_COUNT`` when the flag rose
5     ADC overload        15:0 overload windows counted by the front end
6     Record drop         10:0 channel
7     Sub-band overrun    7:0 sub-band, 15:8 frame
====  ==================  =====================================================

A lock-change event is posted by the symbol engine when it stores the status
of a channel at the end of a job. It compares the timing lock and carrier lock
flags that it stores with the flags of the context that it loaded at the start
of the job, or with 0 for a job that has ``restart`` set, and posts one event
for each flag that differs. When both flags differ, the timing event comes
first and the carrier event follows in the next clock. A flag that sets and
clears again within one job posts nothing, and a disabled or restarted channel
posts no event for the flags it held before. The events of one channel are
posted in job order, and the order between channels is not specified. When
many channels lock at about the same time, for example after a commit that
restarts hundreds of channels, their events can fill the queue and set
``EVENT_STATUS.LOST``, and the lock flags in STATUS stay the reference.

Events from different units that arrive in the same clock are all queued, in
the order front end, scheduler, symbol engine, output formatter. When the queue
has room for only some of them, the earlier ones in that order are kept, and
``EVENT_STATUS.LOST`` and ``IRQ_STATUS.EVENT_LOST`` are set.

9 Requests that Meet
====================

Requests that meet on one register or resource are resolved as below.

====================================================  =========================================
Case                                                  Outcome
====================================================  =========================================
APB access to ``PFB_COEF_DATA`` while the fold runs   Refused while ``CTRL.RUN`` is 1. After
                                                      RUN is cleared, the access waits until
                                                      the front end has stopped
APB access to ``PROFILE_DATA`` while bins are read    The access waits for a free cycle. A job
                                                      that reads the profile during a write
                                                      may see old and new bins
APB access to ``CHAN_DATA`` during a commit build     Reads wait for a free cycle. Writes
                                                      are refused
APB read of ``STATUS_DATA0`` during a status store    The read waits. The order is free, so
                                                      the snapshot holds the old or the new
                                                      status, both words from one job
``COMMIT`` write while a commit is pending            Refused with ``pslverr``
Event posted in the clock that ``EVENT_DATA`` pops    Both take place. Room is judged before
                                                      the pop, so a full queue still loses
                                                      the new event
Status bit set in the clock that a write clears it    The bit stays 1
Sample dropped as the overflow flag is cleared        The clear is lost, and the count
                                                      increments
Record drop or overrun counted as a write clears it   The counter reads 1 afterwards
Event lost in the clock that ``LOST`` is cleared      The flag stays 1
Record arrives at a full FIFO as another leaves       The arriving record is dropped
====================================================  =========================================
