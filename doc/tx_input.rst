.. ============================================================================
.. tx_input.rst : symbol records, queues, windows and requests
.. ============================================================================

============================
Transmitter Symbol Input
============================

``gdc_tx_input`` takes the symbol records from the host, keeps each channel's
queue of 8 blocks and its window, hands every channel job its four blocks, and
posts the block requests that refill the queues. All records, jobs and job
ends pass through one state pipeline that reads and writes a channel's window
state once per operation, so a record, a job and a job end of one channel are
applied in the order in which they enter it. Records enter one per clock. A
job takes 4 clocks of the pipeline, in which ``s_axis_tready`` is low, and a
job end takes a clock that no record uses. The rules that the unit implements are those of
the Transmitter Ports and Registers, sections 2, 3, 11 and 12, and of the
Transmitter Datapath Arithmetic, section 2.

1 Ports
=======

The unit has the ports below. ``CHANNELS`` is 2,048, 256 or 8 by build.

===================  ===============================  ==========================================
Port                 Type                             Use
===================  ===============================  ==========================================
``clk``, ``rst_n``   logic                            Clock, synchronous active-low reset
``s_axis_tvalid``    logic, in                        Symbol record valid
``s_axis_tready``    logic, out                       Symbol record ready
``s_axis_tdata``     ``TX_RECORD_W``, in              Symbol record, ``tx_record_t``
``m_req_tvalid``     logic, out                       Block request valid
``m_req_tready``     logic, in                        Block request ready
``m_req_tdata``      ``TX_REQUEST_W``, out            Block request, ``tx_request_t``
``job``              ``gdc_tx_job_if.sink``           Channel jobs from the scheduler
``fetch``            ``gdc_tx_fetch_if.source``       Jobs with their blocks to the modulator
``retire``           ``gdc_tx_retire_if.sink``        Job ends from the modulator, never stalled
``done``             ``gdc_tx_done_if.source``        Job done with the status word
``channel_enabled``  ``CHANNELS`` bits, in            Channels enabled in the active plan
``drop_pulse``       logic, out                       One clock per dropped record
``events``           ``gdc_event_if.source``          Record-drop events (kind 6)
===================  ===============================  ==========================================

``s_axis_tready`` is the AND of ``rst_n`` and a registered enable, and
``m_req_tvalid`` the AND of ``rst_n`` and the request FIFO's output register,
so both are low in every clock of reset. ``job.ready`` is also gated with
``rst_n``.

2 Structure and Memories
========================

The unit is made of the modules below.

================================  ===================================================
Module                            Function
================================  ===================================================
``gdc_tx_input``                  State pipeline, memories, fetch, done and events
``gdc_tx_input_retire_buffer``    Job ends waiting for a clock of the pipeline
``gdc_tx_input_arbiter``          Takes clocks from the records for jobs and for
                                  waiting job ends, within the ready limits
``gdc_tx_input_poster``           Queue of 4 posting tasks, one request per clock
``gdc_tx_input_late_queue``       Queue of 4 job ends with late drops, one drop
                                  event per clock
``gdc_stream_fifo``               Request FIFO of 512 entries, shared with the bank
``gdc_tx_input_checker``          Assertions, bound by ``gdc_tx_input_bind``
================================  ===================================================

Every memory is behind a RAM wrapper. The memories are listed below.

=====================  ===============================  ============================================
Memory                 Organization                     Wrapper, latency
=====================  ===============================  ============================================
Window state           ``CHANNELS`` x 57                ``gdc_ram_1r1w``, 128x64 macros, 3 clocks
Symbol queues          ``CHANNELS`` x 8 x 49,           ``gdc_ram_sp``, 2048x39 macros with
                       address channel and slot         distribution, 5 clocks
Request FIFO           512 x 32                         ``gdc_ram_1r1w``, 128x64 macros, 3 clocks
Known bits             ``CHANNELS`` flip-flops          Reset to 0
=====================  ===============================  ============================================

A block with sequence number ``q`` is kept in slot ``q mod 8`` of its channel.
The window state word of a channel has the fields below.

=======  ================  ==================================================
Bits     Field             Meaning
=======  ================  ==================================================
15:0     ``base``          Window base, the oldest block the modulator needs
19:16    ``ahead``         Next-request number less ``base``, 0 to 8
23:20    ``generation``    Current generation
31:24    ``present``       Block present, one bit per slot
47:32    ``drop_count``    Dropped records since the restart, saturating
55:48    ``late``          Block written while the channel's job is in
                           flight, one bit per slot
56       ``busy``          Job in flight, from its update to its job end
=======  ================  ==================================================

The next-request number is ``base + ahead`` modulo 2^16. Keeping the distance
rather than the number bounds every requested block that has not been freed to
the window, and lets a job end work on 4-bit quantities.

3 Record Pipeline
=================

3.1 Stages
----------

Every operation passes the stages below, counted from the clock ``t`` in
which it enters (the clock of a record's transfer).

=========  ==================================================================
Clock      Action
=========  ==================================================================
``t``      Record transferred, first clock of a job, or job end taken
``t + 1``  Window state read issued, known bit and ``channel_enabled`` bit
           of the channel sampled
``t + 4``  Window state word, forwarding, checks and the updated word
``t + 5``  Window state written, queue written (record) or read (job),
           drop event, ``drop_pulse``, done report, posting task
=========  ==================================================================

A record's channel is thus checked against ``channel_enabled`` as it stands
one clock after the record's transfer.

3.2 Forwarding
--------------

The word read at ``t + 1`` misses the writes of the four operations ahead of
it, those updated at ``t`` to ``t + 3``. Their updated words and channels are
kept in four registers, and the update at ``t + 4`` takes the youngest one of
its own channel in place of the RAM word. Records of one channel can therefore
follow each other in every clock, and a second record for a block is dropped
as a duplicate even in the clock after the first. A channel whose known bit is
clear has not been written since reset, and its word reads as the reset state
(section 7).

3.3 Checks
----------

The checks are made in the order of the Transmitter Ports and Registers,
section 2.2, and the first one that fails gives the reason. A channel number
of ``CHANNELS`` or more is dropped as disabled and is counted only globally,
and its window state is neither read nor written. A record that passes every
check sets its slot's present bit and is written into its queue slot at
``t + 5``. If ``busy`` is set and the block is one of ``base`` to
``base + 3``, the record also sets its slot's ``late`` bit, because the job in
flight fetched that block as absent (section 5.4). A dropped record raises the channel's drop count (16 bits,
saturating) and posts one event with the channel in bits 10:0 and the reason
in bits 13:12 of the information, in the same clock as ``drop_pulse``.

4 Jobs
======

A job is taken into a one-entry job register, and ``job.ready`` is low while it
is held. The arbiter starts a job only when no other job is in the pipeline and
the fetch register is free, and gives it four consecutive clocks. The first one
reads the window state. With ``restart`` set it empties the queue by clearing
every present bit, advances the generation by one modulo 16, moves ``base`` to
the next-request number (``ahead`` becomes 0) and clears the drop count, and
writes the word back. Every job sets ``busy`` and clears the ``late`` bits.
The base and the present bits of blocks ``base`` to
``base + 3`` are then fixed for the job. The four clocks read slots ``base`` to
``base + 3`` of the queue in turn at ``t + 5`` to ``t + 8``, and the job leaves
on ``fetch`` with its descriptor, ``base_sequence``, the four blocks and the
present flags once the fourth block has returned. An absent block is passed as
zero, so nothing read from an unwritten queue slot leaves the unit.

A record of the channel that enters before the job's first clock is seen by
the job, and one that enters after it is not. The three later clocks of a job
use the queue RAM alone, so a job end can take them. The job register is freed
at the first clock's update, so the scheduler can hand over the next job while
the blocks are read.

5 Job Ends, Requests and Done
=============================

5.1 Window Advance
------------------

A job end is taken into a retire buffer of 4 entries, because ``retire`` has
no ready. The oldest one enters the pipeline in the first clock without a
record transfer, which may be one of the three later clocks of a job. If none
comes within 256 clocks, the arbiter takes one clock from the records for it
(section 6). Its update moves ``base`` by
``advance``, clears the present bits of the blocks it passes, clears ``busy``
and the ``late`` bits, and ``ahead`` falls by ``advance``. If the modulator has moved the base past the
next-request number (possible only when requests were held back by a full FIFO
or a record arrived unrequested), ``ahead`` stops at 0, so the next-request
number is raised to the new base, because blocks behind the base can no longer
enter the window.

5.2 Requests
------------

The update then promises one request for each block from the next-request
number to ``base + 7`` (``8 - ahead`` blocks), in sequence order, as many as
the FIFO has room for, and moves the next-request number past them. The room is
512 less the requests already promised and not yet taken by the host, counted
at the start of the update clock, which is the clock before the done report.
Requests that do not fit wait for the channel's next job end. A promise is
never withdrawn, so no request is lost or posted twice.

A promise becomes a posting task (channel, generation, first sequence number,
count) in the poster, which pushes one request per clock into the FIFO. A job
end is given its clock only while the poster has room for its task. The FIFO
keeps its entries in RAM and feeds a buffer of 4 entries and the output
register, which presents the oldest request on ``m_req_tdata``.

5.3 Done
--------

The done report leaves at ``t + 5`` with the channel and the whole status
word. ``running``, ``underrun_count`` and ``start_frame`` are those of the job
end, and ``level`` (blocks present after the update), ``drop_count`` and
``generation`` come from the window state.

5.4 Late Blocks
---------------

A block whose slot has both its present and its ``late`` bit set and that the
job end passes was written after its job took the window, so the modulator
never received it. The update adds the number of such blocks (at most 4) to
``drop_count``, saturating, so the done report already holds them, and hands
the channel and the number to the late queue at ``t + 5``. The late queue
posts one record-drop event with reason 2 (window) and one ``drop_pulse`` in
each clock whose update is not a dropped record, which takes precedence. A
late drop that has found no such clock for 8 clocks makes the arbiter take one
clock from the records, as a starving job end does, and the job end that
waits, if any, enters in it. A job end is given its clock only while the late
queue has room for it, counted like the poster's tasks. A late block that the
job end does not pass keeps its present bit and is fetched by the channel's
next job.

6 Record Ready
==============

The arbiter decides in each clock whether the next clock belongs to the
records, and ``s_axis_tready`` is low in a clock that does not. It takes four
clocks for each job, and one clock for a job end that has waited 256 clocks
without a free clock, which happens only while records arrive in every clock
and no job comes (at full load a job comes every 128 clocks). It also takes
one clock for a late drop that has waited 8 clocks, which happens only while
every record is dropped. A waiting job
end goes before a job. A grant is made only when its clocks, added to the low
clocks of the last 128 clocks and to the low clocks of the current run, keep
the totals within 16 and 8. ``s_axis_tready`` is therefore low for at most 8
clocks in a row and at most 16 clocks in any 128, and never because of a
channel's state. At one job per 128 clocks it is low for 4 clocks in 128.

7 Reset
=======

Reset empties the retire buffer, the job and fetch registers, the pipeline,
the poster and the request FIFO, and clears the known bit of every channel.
No RAM is cleared and no clearing walk is made. A channel whose known bit is
clear reads with ``base``, ``ahead``, ``generation``, ``present`` and
``drop_count`` all 0, and its first update writes the whole word and sets the
bit. ``s_axis_tready`` is high from the first clock after reset, and a record
transferred in that clock is checked against the reset state.

8 Timing
========

The latencies below hold when the arbiter grants at once.

==================================================  ===========
Path                                                Clocks
==================================================  ===========
``job`` transfer to ``fetch.valid``                 16
``retire.valid`` to ``done.valid``                  6
Record transfer to its drop event                   5
Done report to its first request on ``m_req``       7
==================================================  ===========

A job end waits for a clock without a record transfer, and for at most 256
clocks and the ready limits when records arrive in every clock. At one job per
128 clocks the limits never hold a job back. The update clock holds the unit's longest path: the
choice among the RAM word and four forwarded words (whose channel compares are
made one clock earlier), a 16-bit subtraction and compare for the window
check, and the selection of the updated word.

9 Assertions
============

``gdc_tx_input_checker`` asserts, with reset disabling all but the first two:

* ``s_axis_tready`` and ``m_req_tvalid`` low in reset;
* ``s_axis_tready`` low for at most 8 clocks in a row and 16 in any 128;
* ``m_req`` and ``fetch`` held stable while not taken, and ``job`` held by
  the scheduler;
* an advance of at most 4 and no job end into a full retire buffer;
* the request FIFO never pushed when full, the promised count covering the
  FIFO level and within 512, and the poster within its 4 tasks;
* every channel's requests posted in rising sequence order since reset, so
  none twice;
* every written record enabled, of the current generation and inside the
  window;
* every record queued or dropped at its update four clocks after its
  transfer, a drop counted by ``drop_pulse`` and its event, and an absent
  block fetched as zero;
* a present bit cleared only by a restart or by a job end, every block that a
  job end clears without the channel's last fetch having presented it added
  to ``drop_count``, and every ``drop_pulse`` without a dropped record one
  clock before paying for such a block, with reason 2, within 512 clocks;
* every fetch presenting exactly the blocks that its channel held at the
  job's update, by a record of written, restarted and passed slots kept apart
  from the window state, and every done report carrying the drops of that
  record since the restart;
* ``ahead`` never above 8, and ``level`` never above 8.

10 Verification
===============

The unit testbench (``tb_tx_input``) runs the reduced build, so channel numbers
of 256 and above are out of range. It checks the unit against a reference of
the window rules written from the Transmitter Ports and Registers, without
reference to the RTL. A scheduler stub issues jobs with random descriptors and
restarts, and a restart follows every re-enable. A modulator stub takes the
fetched jobs, at random ready, and returns the advance of the Transmitter
Datapath Arithmetic, sections 2.4 to 2.6, after a random delay. A host model
answers requests after random delays, and adds second copies, old
generations, blocks past the window, late answers and records for disabled or
out-of-range channels. In most tests the records of a channel are held back
while its job waits for its fetch and while its job end waits for its done
report, so the order in which the reference applies them needs nothing from
inside the unit. The ``meet`` test lets records meet jobs and job ends as
section 12 of the ports and registers allows, and takes the order that the
unit chose from the clock in which each job and job end enters the pipeline.
The reference marks a block written while the channel's job is in flight as
late and expects a drop for it when the job end passes it. A record's drop
event must come 5 clocks after its transfer, and any other drop event must
pay such a late block.
The testbench checks every fetch (base, present flags, blocks), every request
in order, every drop event and ``drop_pulse``, every status word, the ready
limits, and that every request is delivered by the end. The advance function
of the modulator stub is checked first against the transaction model's
modulator on 400 random cases.

The tests are listed below. Each one also requires a least number of the
events it exists to exercise.

=====================  ========================================================
Test                   Traffic
=====================  ========================================================
``advance_reference``  Advance function against the model, then light traffic
``steady``             24 channels, host delays up to 300 clocks
``misbehave``          Faulty and late answers, junk records, enable changes
``forwarding``         2 channels, host delays up to 3 clocks, second copies
``fifo_full``          Every channel, the host stalling 4,000 clocks at a time,
                       so requests wait for later jobs
``reset_traffic``      Three resets in mid-traffic, a record in the first clock
                       after each
``meet``               4 channels, records meeting restarts and job ends
``full_rate``          A record offered in every clock and a job every 128
                       clocks, ``s_axis_tready`` low for exactly 4 clocks per
                       job and no job held back
``starved_retire``     A record offered in every clock and sparse jobs, so job
                       ends wait and take clocks from the records
``late_record``        6 channels, 30% of the answers held until a fetch of
                       their channel that reads their block at a chosen
                       offset, so they arrive in the job's flight and are
                       dropped at its end or kept for the next job
=====================  ========================================================

All tests pass with their listed seeds and with three further seeds each.
