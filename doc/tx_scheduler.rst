.. ============================================================================
.. tx_scheduler.rst : transmit scheduler and context manager
.. ============================================================================

======================================
Transmit Scheduler and Context Manager
======================================

1 Function
==========

``gdc_tx_scheduler`` holds the transmitter's channel plans, issues one channel
job per enabled channel and one inverse job per sub-band block on the issue
timeline, checks new plans against the engines and the spectrum pool, and
stores the channel status. Firmware writes channel entries into a shadow
table and commits them. A commit builds a plan into one of two plan buffers,
and the plan becomes active at an issue-frame boundary, so that every changed
channel switches at the same boundary and untouched channels run on.

The shadow table, the plan builder, the plan buffers, the commit control,
the restart and blank marks and the events are the receiver's modules, with
parameters that select the transmit entry (``tx_chan_entry_t``), its word
layout, its range checks, the recheck of a plan after a RUN rise and the
transmit event codes. Their defaults keep the receiver as it is. The unit is
built from the modules below.

==================================  ==============================================
Module                              Contents
==================================  ==============================================
``gdc_tx_scheduler``                RUN grant, issue timeline
``gdc_scheduler_shadow``            Shadow table, clearing walk, CHAN access
                                    (``TX_LAYOUT`` set)
``gdc_scheduler_builder``           Plan builder and range check (``RATE_CHECK``
                                    set)
``gdc_scheduler_plans``             Two plan buffers (entries, job lists, indexes)
``gdc_scheduler_commit``            Commit, build start, activation, old-plan
                                    release (``RECHECK`` set)
``gdc_scheduler_marks``             Restart and STATUS blank marks of every
                                    channel, cleared by the end of a job
``gdc_scheduler_events``            Commit events (transmit event codes)
``gdc_tx_scheduler_admit``          Admission load check and the carried queue
                                    state
``gdc_tx_scheduler_issue``          Slot queue, block walks, in-flight marks,
                                    spectrum pool, channel and inverse job issue
``gdc_tx_scheduler_status``         Status memory and STATUS access
``gdc_tx_scheduler_checker``        Bound assertions (simulation and formal only)
==================================  ==============================================

The checkers of the shared commit, mark and event modules are bound into
both schedulers.

2 Ports
=======

The ports are listed in the table. Interfaces are those of ``rtl/if`` and
``rtl/tx/if``.

===================  ================================  ===========================================
Port                 Type                              Use
===================  ================================  ===========================================
``clk``, ``rst_n``   input                             Core clock, synchronous active-low reset
``run``              input                             ``CTRL.RUN``
``timeline``         ``gdc_tx_timeline_if.follower``   PFB frames made by the bank
``job``              ``gdc_tx_job_if.source``          Channel jobs (``tx_job_desc_t``)
``inverse``          ``gdc_tx_inverse_if.scheduler``   Inverse jobs out, spectrum releases in
``done``             ``gdc_tx_done_if.sink``           End of a channel job with its status
``chan_access``      ``gdc_access_if.completer``       CHAN window, index ``channel * 4 + word``
``status_access``    ``gdc_access_if.completer``       STATUS window, index ``channel * 2 + word``
``commit_request``   input                             One-clock pulse for a write of 1 to COMMIT
``commit_pending``   output                            Commit accepted and not yet applied or
                                                       rejected
``commit_applied``   output                            Last commit was applied
``commit_rejected``  output                            Last commit was rejected
``reject_reason``    output, 4 bits                    Reason of the last rejection
``reject_index``     output, 11 bits                   First offending channel of the last
                                                       rejection
``channel_enabled``  output, ``CHANNELS`` bits         Channel enabled in the active plan
``running``          output                            ``run`` as granted to the transmitter
                                                       (section 6.6)
``events``           ``gdc_event_if.source``           Commit applied, commit rejected
===================  ================================  ===========================================

``chan_access`` needs ``INDEX_W`` of at least ``CHANNEL_W + 2`` and
``status_access`` at least ``CHANNEL_W + 1``. Index bits above the channel
field must be zero, or the access ends with an error. ``timeline.running`` is
not used, because ``run`` gates the ticks.

3 Channel Table
===============

A channel entry is written as the three CHAN words of the Transmitter Ports
and Registers, section 8.1. The shadow memories hold 25, 32 and 20 bits of the
three words, and bits outside the fields read as zero. Access, the clearing
walk after reset, the refusal of a write while ``commit_pending`` is 1 and the
timing are those of the receiver's Channel Scheduler, section 3.2.

4 Plans and Commit
==================

4.1 Plan Buffers and Build
--------------------------

Plan buffers, the build steps and the compare with the active plan are those
of the receiver's Channel Scheduler, sections 4.1 and 4.2. The build takes
``2 * CHANNELS + SUBBANDS + 16 * SLOTS`` clocks plus at most 64 clocks of read
latency and pipeline (8,448 to 8,512 clocks in the full build). An entry read
of a walk of the active plan delays the compare read of that clock by one
clock, and walks load at most one job per 128 clocks, so under traffic the
build takes at most 8,580 clocks. CHAN reads made by firmware during the build
delay it further. The compare
marks the channels that the commit restarts (section 7) rather than every
changed channel, and the builder's list of sub-bands with channels is kept at
activation for the load check (section 4.3.2).

4.2 Range Check
---------------

The field check covers enabled entries only. The first failing check in
channel order, and the first failing field of that entry in the order of the
table, rejects the commit. The load check runs only when every field is in
range.

======  ===========================================================
Reason  Failing check
======  ===========================================================
1       ``subband`` at or above ``SUBBANDS``
2       ``profile`` at or above ``PROFILES``
4       ``mod`` above ``MOD_DQPSK``
6       ``rate_step`` below ``TX_RATE_STEP_MIN`` or above
        ``TX_RATE_STEP_MAX``
5       A block misses its deadline in the load check
======  ===========================================================

A rejection clears ``commit_pending``, sets ``commit_rejected``, records the
reason and the offending channel, and posts a commit-rejected event. The
active plan, the carried queue state and every running channel are left as
they were.

4.3 Load Check
--------------

4.3.1 Queue Model
~~~~~~~~~~~~~~~~~

The load check runs the block queue of the new plan twice around the frame,
against the channel-job engine, the pool of ``P`` spectra, the inverse engine
and the inverse deadlines. It sees the plan as the count ``n(b)`` of enabled
channels in each sub-band ``b``, and the active plan only as the set of
sub-bands that hold channels in it. Times are whole clocks, counted from the
start of issue slot 0 of the activation frame.

The state is the channel engine free time ``g``, the inverse engine free time
``h`` and the release times ``r[0] <= ... <= r[P-1]`` of the ``P`` most recent
spectra, newest last. Step ``k`` (``k = 0`` to ``2 * SLOTS - 1``) stands for
issue slot ``u = k mod SLOTS``, which starts at ``t = k * TS``, and for
sub-band ``b = rev(u)``. A step with ``n = n(b) > 0`` does the following:

1. The walk claims a spectrum before the first job and waits while all ``P``
   are held. It starts at ``w = max(t + TR, g, r[0])``, once the engine is
   free and the spectrum claimed ``P`` blocks before has been released.
2. The channel jobs end at ``c = w + n * TJ + TW``, and ``g`` becomes ``c``.
3. The inverse job starts at ``v = max(c + TP, h)`` and its input ends at
   ``e = v + TI``, which is the release of the spectrum and the new ``h``.
   ``r`` drops ``r[0]`` and takes ``e`` as its newest entry.
4. The block is complete at ``e + TO``. If that is later than ``t + TD``, the
   block misses its deadline and the check stops with a rejection.

A step with ``n(b) = 0`` in the first lap of a check that starts from the
carried state, whose sub-band holds channels in the active plan, charges the
inverse engine for the empty inverse job that sends the sub-band's tail,
``h = max(t + TR, h) + TI``. Every other step with ``n(b) = 0`` leaves the
state as it is, because its sub-band had no block in the frame before.
Walks and inverse jobs are served first come, first served, so release times
never decrease. An empty inverse job needs no deadline of its own, because it
follows a block that met its deadline by at least a slot and takes ``TI``,
less than ``TS``.

The wait for a spectrum matters after a large block. With 51 channels in slot
0 and one channel in each of slots 1 to 4, the jobs of slots 0 to 3 end at
7,052 clocks, and the walk of slot 4 waits from 7,696 to 8,262 clocks for the
release of slot 0's spectrum. Slot 4's block then completes at 13,446 clocks,
5,782 clocks after its slot starts, and the plan is admitted. A model that
rejected a step whenever all spectra were held at its start would reject this
plan, although every deadline holds.

4.3.2 Start State, Result and Carried State
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``run`` at 0 the check starts idle (every time 0, no empty inverse job
charged). Such a plan may only be applied while ``run`` is still 0 (section
5.2). Otherwise the check starts from the carried state ``q`` of the active
plan,
with ``g`` raised by ``H * TJ`` when the commit moves a channel between
sub-bands. The margin covers the retry of a moved channel whose job of the old
sub-band is still in flight when the walk of its new sub-band reaches it
(section 6.2). The set of sub-bands with channels in the active plan is
captured at each activation and is empty after reset and while no plan is
active.

The plan is admitted when no step misses its deadline. The first failing step
rejects the commit with reason 5, and the offending channel is the
lowest-numbered channel enabled in the new plan with that step's sub-band.
When the plan is admitted, each of the ``P + 2`` values
``max(0, x1 - SLOTS * TS, x2 - 2 * SLOTS * TS)`` is kept, where ``x1`` and
``x2`` are the value after the first and the second lap, and they become the
carried state when the plan is applied. A rejected commit, and an admitted
plan that a rise of ``run`` makes the scheduler build again (section 5.2),
leave the carried state as it is.

4.3.3 Constants
~~~~~~~~~~~~~~~

The constants are local to ``gdc_tx_scheduler_admit`` and are derived from
``gdc_tx_pkg`` as the table gives. ``P`` and ``H`` are the parameters
``ADMIT_POOL`` and ``ADMIT_MARGIN`` of ``gdc_tx_scheduler``.

=====  ================================================  ======  ========  ========
Name   Meaning                                           Full    Reduced   Formal
=====  ================================================  ======  ========  ========
TS     Slot at the consumer's fastest rate,              1,916   15,328    128
       ``TX_SLOT_PFB_FRAMES * 958`` (formal:
       ``TX_SLOT_PFB_FRAMES * TX_PFB_FRAME_CLOCKS``)
TD     Deadline, the lead of ``TX_LEAD *                 27,689  27,689    224
       TX_SLOT_PFB_FRAMES`` PFB frames at 958 clocks
       less 2,967 (formal: at the bank's fastest
       less 32)
TR     From the slot tick to the first job of an idle    32      32        32
       engine
TJ     Channel job, ``TX_CHANNEL_JOB_CLOCKS + 2``        130     130       12
       (formal: one walk step)
TW     Walk overhead per block                           0       0         16
TP     Last job to complete spectrum (modulator,         576     576       16
       128-point transform, placement)
TI     Inverse job input, ``TX_INVERSE_JOB_CLOCKS``      1,024   1,024     12
TO     Inverse output and overlap-add after the input    1,088   1,088     24
P      Spectrum pool, ``TX_POOL``                        4       4         4
H      Retry margin in jobs                              6       6         6
=====  ================================================  ======  ========  ========

The reasons are the following.

* ``TS`` is two PFB frames at the fastest rate that the consumer can sustain,
  958 clocks for 128 samples at 7.485 clocks (transmitter design, section
  2.1), rounded down. Real slots can come as close as 1,536 clocks after a
  start or a consumer burst, and ``TD`` takes that crowding into account.
* ``TD`` follows from the bound ``958 D - 2,935`` on ``D`` PFB frames of the
  transmitter design, section 2.1. A block of slot ``k`` meets its deadline
  when the work from any earlier slot ``j`` to its last sample fits between
  the tick of slot ``j`` and the tick of the block's first read, which are
  ``TX_SLOT_PFB_FRAMES * (k - j + TX_LEAD)`` PFB frames apart. Every time of
  the model is a maximum of sums of slot starts and constants, so a check with
  slots ``TS`` apart and ``TD = 958 * TX_SLOT_PFB_FRAMES * TX_LEAD - 2,935 -
  32`` covers every pair at once.
  The 32 clocks are kept for the tick register, the slot decision and the
  sub-band buffer's last write. The formal build's bank stub has no consumer,
  so its slots and deadline are taken at the fastest bank.
* ``TR`` covers the tick register, the slot queue, the index, list and entry
  reads (4 clocks each) and the pool claim, 18 clocks in all.
* ``TJ`` is the issue pacing with two clocks for a job sink that takes a job
  a clock late. The walk reads the next list position and entry while the
  pacing counter runs, so the walk never adds to it in the full and reduced
  builds. In the formal build one walk step (list read, decision, entry read
  and load) takes 11 clocks, more than the pacing.
* ``TP`` covers the input unit's fetch (16 clocks), the modulator's last
  point (211 clocks after it takes the job), the 128-point transform (290
  clocks from its last input to its last output) and placement (10 clocks),
  527 clocks in all, with margin. ``TO`` covers the 1,024-point inverse
  transform's 1,065 clocks from its last input to its last output and the
  sub-band buffer's write (4 clocks), 1,069 clocks in all. These and the done report bound of 384 clocks
  behind ``H`` are the latencies that the unit chapters give.
* ``H`` covers a done report up to 384 clocks after the job's issue and one
  retry pass over a list of up to 64 positions at 5 clocks each, 704 clocks,
  which is 6 jobs.

4.3.4 Worked Budgets
~~~~~~~~~~~~~~~~~~~~

The full-load plan (8 channels in every sub-band) has, at every step,
``w = t + 32``, ``c = t + 1,072``, ``v = t + 1,648`` and completion at
``t + 3,760``, against a deadline of ``t + 27,689``. Its spectrum is released
at ``t + 2,672``, so at most two spectra are held. The 12.5 kHz raster (16
channels in each of sub-bands 64 to 191) fills two slots in every four, and
the second block of each pair completes at ``t + 4,964``. The 6.25 kHz raster
(32 channels in each of sub-bands 64 to 127) fills every fourth slot, and a
block of 32 channels needs ``32 * 130 + 2,720 = 6,880`` clocks from its slot
start to its last completed sample. In sub-bands 32 to 95 the same raster puts
blocks two slots apart and completes at ``t + 7,208``. Consecutive slots of 36
channels add 2,764 clocks of backlog per slot, so 36 channels in each of slots
0 to 7 complete at ``t + 26,748`` and one more slot is rejected.

The table gives examples in the full build, from an idle start unless stated.
Every plan of the receiver's own examples (Channel Scheduler, section 4.4.3)
that holds at most 36 channels in each sub-band is among them.

==================================================================  =============================
Plan                                                                Result
==================================================================  =============================
8 channels in every sub-band (2,048 channels)                       Admitted
16 channels in each of sub-bands 64 to 191 (12.5 kHz raster)        Admitted
32 channels in each of sub-bands 64 to 127 (6.25 kHz raster)        Admitted
32 channels in each of sub-bands 32 to 95                           Admitted
36 channels in each of sub-bands 0 to 55                            Admitted
36 channels in each of slots 0 to 4                                 Admitted
36 channels in each of slots 0 to 7                                 Admitted
36 channels in each of slots 0 to 8                                 Rejected at step 8,
                                                                    sub-band 16
36 channels in slot 0 and 1 in each of slots 1 to 4                 Admitted
51 channels in slot 0 and 1 in each of slots 1 to 4                 Admitted
51 channels in each of slots 0 to 4                                 Rejected at step 4,
                                                                    sub-band 32
64 channels in one sub-band                                         Admitted
64 channels in each of slots 60 to 63                               Rejected at step 63,
                                                                    sub-band 252
32 channels in each of slots 252 to 255 and 1 in slot 4 (plan A)    Admitted
32 channels in each of slots 0 to 3 and 1 in slot 4 (plan B)        Admitted
Plan B committed while plan A is active, ``run`` at 1               Admitted
Plan B with one moved channel, committed while plan A is active     Admitted
==================================================================  =============================

Plan A carries ``q = (0, 2,288, 6,448, 10,608)`` for the pool, ``g = 9,008``
and ``h = 10,608``. Plan B completes slot 3's block at ``t + 22,588`` from it,
and at ``t + 23,368`` with the margin of a moved channel. The receiver
rejects plan B in both cases.

No plan or switch within the bound of 36 channels per sub-band is known that
the receiver admits and this check rejects, and the random test of section 14
fails on any that it finds. Outside the bound the receiver admits plans that
are rejected here, for example 51 channels in each of slots 0 to 4 (slot 4's
block would complete at ``t + 28,206``) and 64 channels in each of slots 60 to
63 (``t + 30,252``).

4.3.5 Duration and Commit Bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A step takes eight clocks (two for the count and one for each compare or add),
so the check takes ``16 * SLOTS + 4`` clocks: 4,100 in the full build, 516 in
the reduced build and 68 in the formal build. A commit while ``run`` is 1
waits at most for the release of the previous plan buffer. The last channel
job of issue frame ``n - 1`` belongs to issue slot ``SLOTS - 1``, whose block
is first read at bank slot ``SLOTS - 1`` of frame ``n - 1``, so under an
admitted plan it has ended before the bank's frame boundary, ``TX_LEAD`` slots
after the plan boundary of frame ``n``. The build then takes at most 8,580
clocks, or twice that when a rise of ``run`` makes it build again (section
5.2), and the plan is applied at the next issue slot 0, at most a frame later.
A commit therefore ends within a frame, ``TX_LEAD`` slots and 17,200 clocks.
Frames here are frames of the bank's timeline, ``TX_FRAME_PFB_FRAMES`` ticks
each (512, or 8 in the formal build), because a
consumer that stops pulling stops the ticks and with them the issue slots. In
the full build the bound is less than 1.1 frames of the timeline at the
nominal rate, well inside the bound of three frames.

5 Issue Timeline and Plan Boundary
==================================

5.1 Timeline
------------

The scheduler follows the bank's ticks, ``TX_LEAD`` slots ahead (16 in the
full build, 2 in the reduced and formal builds, as the transmitter design,
section 2.2, gives). A tick whose ``pfb_frame`` is a multiple of
``TX_SLOT_PFB_FRAMES`` starts bank slot
``b = pfb_frame / TX_SLOT_PFB_FRAMES`` of ``frame``, and with it issue slot
``u = (b + TX_LEAD) mod SLOTS`` of issue frame ``frame + 1`` when
``b + TX_LEAD`` reaches ``SLOTS``, and of ``frame`` otherwise. The first tick
after a rise of ``run`` is PFB frame 0 of frame 0, so the issue timeline starts
with issue slot ``TX_LEAD`` of issue frame 0. The issue slot starts two clocks
after its tick (the tick register and the slot decision). Ticks while ``run``
is 0 are ignored.

5.2 Activation
--------------

A built plan becomes active at the first start of issue slot 0 after its build
completes, with that issue frame as its activation frame, which the
commit-applied event carries in bits 7:0. Issue slot 0 of issue frame ``n``
starts with bank slot ``SLOTS - TX_LEAD`` of frame ``n - 1``, so a build that
ends in the last ``TX_LEAD`` bank slots of a frame applies one frame later
than one that ends before them. While ``run`` is 0 and no work is outstanding
(no slot queued, no walk, no job or inverse job waiting and no channel job in
flight), a built plan becomes active as soon as its build completes, and the
event has bit 8 set and frame 0. Activation clears ``commit_pending``, sets
``commit_applied`` and updates ``channel_enabled``.

A plan whose load check started with ``run`` at 0 was checked from idle, and
it is valid only on a stopped timeline. If ``run`` rises before such a plan is
applied, whether its build is still running or has ended and waits for
outstanding work, the built plan is discarded when the build ends and the
commit builds again, now checked from the carried state of the active plan.
It is then applied at an issue slot 0 like any commit made while ``run`` is 1.
A rejection of the first check stands, because the check from the carried
state can only be later.

5.3 Plan of a Job
-----------------

Each issue slot is queued with the buffer of the plan active at its start, so
every job of issue frame ``n`` reads the plan that was active at issue slot 0
of frame ``n``, including jobs that a backlog delays past the next boundary. A
moved channel therefore gets one job in its old sub-band's block of frame
``n - 1`` and one in its new sub-band's block of frame ``n``. The previous
plan buffer is released once no queued slot, walk or channel job in flight
uses it, which is when the last job of frame ``n - 1`` has ended. A new build
waits for the release.

6 Job Issue
===========

6.1 Slot Queue
--------------

Every issue slot start while ``run`` is 1 and a plan is active is queued with
its sub-band ``rev(u)``, issue frame and plan buffer in a queue of 32 entries.
Slots are walked one at a time in order. A fall of ``run`` empties the queue.
The queue keeps a count of its slots for each plan buffer, raised by a push
and lowered by a pop of that buffer and cleared with the queue, and a buffer
with a nonzero count is in use (section 5.3). The counts are registers, so
the plan release reads no logic over the queue's entries.
Under an admitted plan a walk starts at most ``TD - TP - TI - TO - TJ``
(24,871) clocks after its slot in the load check's time, which is at most
27,806 clocks in the bank's time, so with slots crowded to 1,536 clocks fewer
than 20 of them are queued.

6.2 Walk and Retry
------------------

A walk reads the sub-band's range from the index. A sub-band with channels
claims a spectrum (section 6.3) and then reads its job list one position at a
time. A channel whose in-flight mark is set is passed over and marked
deferred. When the list ends with deferred channels, the walk makes retry
passes over the whole range, taking only deferred channels that are no longer
in flight, until every channel of the list has been issued. A taken channel's
entry is read from the plan and loaded into the job register (section 6.4).
The in-flight mark is set at the load and cleared by the done report of the
channel.

The job issue also counts the channel jobs in flight for each plan buffer.
A count is raised at the load and lowered one clock after the done report,
because the report's valid and channel are registered first and the plan of
the job is looked up from that register. The mark clears in the clock of the report, so the walk, the retry
passes and the load check see the report as before. A plan buffer is
therefore released, and the unit is idle (sections 5.3 and 6.6), one clock
later than the done report alone would allow. No job of the channel can load
in that clock, because the walk reads the mark several clocks before a load.

6.3 Spectrum Pool
-----------------

The pool has ``TX_POOL`` spectra, each held from its claim until
``inverse.release_valid`` names it. A walk claims the lowest-numbered free
spectrum and waits while all are held. A block walk that ``run`` ends before
its first job returns its spectrum to the pool at once.

6.4 Descriptor and Pacing
-------------------------

A channel job carries the fields of ``tx_job_desc_t``: the channel, the issue
frame, the sub-band, the spectrum, the entry fields of its plan and the
restart bit (section 7). A job is loaded only when ``job.valid`` is 0 and at
least ``TX_CHANNEL_JOB_CLOCKS`` clocks have passed since the previous load,
and ``job.valid`` stays 1 with the descriptor held until ``job.ready``. The
pacing counter runs from 1 at a load up to ``TX_CHANNEL_JOB_CLOCKS`` and holds
there, so a job that the walk has ready and the sink has room for is loaded
exactly ``TX_CHANNEL_JOB_CLOCKS`` clocks after the previous one. The checker
asserts the counter's range and step (``a_pace_range``, ``a_pace_step``). Within
an issue frame the order is issue-slot order, then job-list order (ascending
channel), except for a retried channel.

6.5 Inverse Jobs
----------------

When the walk has issued every channel of the list and the last job has been
taken, it queues the block's inverse job with the spectrum and the number of
channel jobs. Inverse jobs wait in a queue of 32 entries and leave in order on
``inverse``. Each queued job belongs to a slot that started less than ``TD``
clocks before, so the queue never fills under an admitted plan and a walk
never waits to queue an inverse job, which the load check assumes. A sub-band whose previous walked block had channel jobs and whose
current block has none gets an empty inverse job (``empty`` set, spectrum 0,
``jobs`` 0) without a claim. A sub-band with no channel jobs in either gets
nothing. A rise of ``run`` forgets the previous blocks, because the sub-band
buffer clears its tails then.

6.6 RUN
-------

When ``run`` falls, no further job is loaded. A walk that has issued jobs
queues its inverse job with the count issued so far, so that its spectrum is
released, a walk that waits for a spectrum or has issued nothing is dropped,
and a job waiting in the job register stays until it is taken.

The scheduler grants each rise of ``run`` to the whole transmitter through
``running``, which the top level passes to the sub-band buffer, the bank and
the scheduler itself in place of ``CTRL.RUN``. ``running`` falls with ``run``,
and it rises with ``run`` only once the work of the previous run has drained:
no slot queued, no walk, no channel job in flight, no inverse job queued or
offered, every spectrum released, and then ``DRAIN_CLOCKS`` (8,192) clocks
more for inverse jobs still in the transform and the sub-band buffer's
writes. Only the proof harness, which has no transform or buffer behind the
unit, sets the parameter lower. A rise that comes
later than that, and the first one after reset, is granted in the next clock.
A rise that comes sooner is held, at most about 16,000 clocks after the fall,
so that nothing from the earlier run reaches the sub-band buffer after it has
cleared its tails and no spectrum is held when the new run's first walk
claims one. When ``running`` rises, every channel enabled in the active plan
owes a restart. Elsewhere in this chapter ``run`` stands for ``running``.

7 Restart
=========

A commit restarts a channel that is enabled in the new plan and was disabled
in the active plan, or whose ``mod`` or ``rate_step`` differs from the active
plan. With no active plan every enabled channel restarts. A change of
``gain``, ``fine_freq``, ``bin_offset``, ``profile`` or ``subband`` alone
restarts nothing. The channel's first job of the new plan carries the new
fields with ``restart`` at 0, and the input unit and the modulator keep the
queue, window, generation, burst state, phases and counts. A change that
includes ``mod`` or ``rate_step`` restarts the channel, whatever else it
changes.

Each channel has two restart marks, as in the receiver's Channel Scheduler,
section 7. The new mark is set at activation for every channel that the
commit restarts and is taken only by a job of the active plan. The old mark is taken by any job, and
a new mark not yet taken turns into an old mark at the next activation. A job
carries ``restart`` = 1 when it takes a mark, and the marks are cleared when
it is loaded. A rise of ``run`` sets the old mark of every channel enabled in
the active plan. A change therefore restarts a channel exactly once, and a
late job of the old plan never takes the restart of the change.

8 Status
========

8.1 Store
---------

The status memory holds ``CHANNELS`` words of ``TX_STATUS_W`` bits in one
``gdc_ram_sp``. Each done report is written in the next clock, and a STATUS
read takes a clock with no write, so a read never delays a store.

8.2 STATUS Access
-----------------

A read of word 0 reads both words of the channel from the memory in one access
(``done`` ``RAM_READ_LATENCY + 2`` clocks after the request when no store
meets it), keeps word 1 as the snapshot and returns word 0. A read of word 1 returns the
snapshot without a memory access. Both words of a snapshot therefore come
from one job, whether the read meets a store or not. Writes end with an error.

A read returns zero while the channel is disabled in the active plan, and from
the activation of a plan that restarts the channel until the done report of
the channel's first job whose issue frame is at or after that plan's
activation frame. That job carries the restart. When a backlog makes it load
after a later activation, it still ends the blank. A change that restarts
nothing leaves STATUS as it is. The blank is armed by the load of that job and
cleared by the done report that follows, which is that job's, because a
channel has one job in flight at most. After reset every read returns zero.

9 Events
========

Events are posted one per clock in the priority order of the table. The table
gives the ``info`` field of each.

=============================  ========  ================================================
Event                          Priority  ``info``
=============================  ========  ================================================
Commit rejected (kind 3)       1         Bits 3:0 reason, bits 14:4 channel
Commit applied (kind 2)        2         Bits 7:0 activation frame, bit 8 set when the
                                         plan was applied at once with ``run`` at 0
=============================  ========  ================================================

10 Reset
========

Reset clears every queue, mark, counter and plan state, and no RAM content
written before the reset is used again. After reset there is no active plan,
both buffers are free, the shadow table is cleared by its walk, every spectrum
is free, STATUS reads zero and ``channel_enabled`` is 0. ``job.valid``,
``inverse.valid``, both access ``done`` outputs and ``events.valid`` are 0
during reset. An access in the first clock after reset is taken, and a CHAN
access completes after the clearing walk.

11 Builds and Time Base
=======================

The unit builds in the full, reduced and formal configurations of
``gdc_pkg``. It counts no time of its own except the job pacing. The formal
build has a frame of 8 PFB frames (``TX_FRAME_PFB_FRAMES = 2 * SUBBANDS``), so
a slot is 2 PFB frames as in the full build, and ``TX_PFB_FRAME_CLOCKS`` is 64.
A block of 8 channels then completes 196 clocks after its slot
(``TR + 8 * TJ + TW + TP + TI + TO``) against a ``TD`` of 224 with a walk step
of 11 clocks, and a frame lasts 512 clocks at the bank's fastest. The proofs
that use this time base are described in the transmitter design, section 7.

12 Timing
=========

Every output is a register. The longest paths are the following.

* ``issue_restart`` selects one of ``CHANNELS`` restart marks with the job
  register's channel and feeds the descriptor register (an 11-level
  multiplexer in the full build).
* The in-flight decision selects one of ``CHANNELS`` marks with the list
  read's channel and drives the entry read enable.
* A done report decodes its channel into the in-flight, restart and status
  marks. The plan lookup for the in-flight counts starts from the registered
  report, so no port reaches the counts.
* Each load-check phase holds one add or one compare of 22-bit times.

13 Assertions
=============

``gdc_tx_scheduler_checker`` is bound into ``gdc_tx_scheduler`` by
``gdc_tx_scheduler_bind``. Its properties are listed in the table.

============================  ============================================================
Property                      Statement
============================  ============================================================
``a_one_job_per_frame``       A channel gets at most one job per issue frame within a run
``a_no_two_in_flight``        No job for a channel whose previous job has not reported done
``a_done_of_in_flight``       A done report names a channel with a job in flight
``a_retry_after_rest``        A retry pass takes only channels passed over by the first
                              pass of the list
``a_list_order``              The first pass of a block loads its channels in list
                              (channel) order
``a_frame_in_turn``           A channel enabled in the active plan since its last job gets
                              its next job in the next issue frame, also after a move
``a_job_stable``              A job descriptor is held until taken
``a_job_under_run``           No job is loaded while ``run`` is 0
``a_inverse_after_jobs``      An inverse job is queued only after the block's last channel
                              job was taken
``a_inverse_count``           The inverse job counts exactly the channel jobs of its block
``a_inverse_full_block``      With ``run`` at 1 the count is the length of the list
``a_inverse_empty``           An empty inverse job follows no channel job
``a_inverse_stable``          An inverse descriptor is held until taken
``a_claim_free``              A claim takes a free spectrum
``a_release_held``            A release names a held spectrum
``a_job_spectrum_held``       A channel job's spectrum is held
``a_slot_queue_room``         No issue slot finds the slot queue full
``a_queued_plan``             The count of queued slots of each plan buffer equals the
                              number of entries of that buffer from the queue's head
``a_activation_boundary``     A plan activates at issue slot 0 with ``run`` at 1, or at
                              once when idle with ``run`` at 0
``a_epoch_of_job``            While the old plan is held, a job reads the new plan exactly
                              when its frame is at or after the activation frame
``a_active_plan_only``        Otherwise every job reads the active plan
``a_restart_once``            A change or RUN rise restarts a channel at most once
``a_restart_of_change``       The first job of the active plan after a restarting change
                              restarts, unless an earlier job of the channel took the
                              restart
``a_restart_owed``            A job restarts only after a restarting change or a rise of
                              ``run``
``a_build_buffer_free``       The buffer under construction holds no outstanding work
``a_enabled_stable``          ``channel_enabled`` changes only at an activation
============================  ============================================================

14 Verification
===============

The testbench ``tb_tx_scheduler`` runs the full build with the checker bound.
Its bank stub keeps the output FIFO level of section 2.1 of the transmitter
design and ticks whenever ``running`` is 1, 768 clocks have passed since the
last tick and the level is at most 384. Its consumer takes one sample every
7.5 clocks, with random jitter that keeps its total within 16 clocks of the
nominal, or in the fast mode takes a sample whenever the bound of
``T / 7.485 + 8`` samples allows it (a bucket of 8 samples refilled at one
sample per 7.485 clocks). Its job stub takes jobs with random ready, reports each
done after a programmable delay with a status word that names the job in both
words, and releases a spectrum a fixed time after its inverse job, checking
that the count matches the jobs accumulated. The driver writes CHAN and
STATUS through the access ports and pulses ``commit_request``.

The script of each test and its expected results come from ``vectors.py``,
which holds its own model of the range and load checks (section 4), of the
activation frame from the issue slot of the request and the build time of
section 4.1, and of every block of the checked frames: sub-band, list,
restarts and empty inverse jobs. The testbench checks the job descriptors
against the plan of the job's frame and STATUS against the stored reports and
the blank rule. A block may differ from the list order only by moving
channels to the end, and each moved channel must have been in flight at the
start of its issue slot. While the stubs report done within 384 clocks and
release a spectrum within 1,400 clocks, the last job of every checked block
must be taken at least 2,816 clocks (``TP + TI + TO`` and one job) before the
tick of the block's first read, so that every plan the check admits is seen to
keep the part of the deadline that the scheduler controls.

The random test ``random_bounded`` draws plans and switches with at most 36
channels in each sub-band near the receiver's limit and runs each through the
receiver's admission model of the transaction model. Every plan or switch
that the receiver admits must be admitted by ``vectors.py``, or the test
fails. It commits 40 plans from idle and one switch under traffic to the RTL,
whose outcomes must match, and checks 200 further plans with a switch from
each in ``vectors.py`` alone. The test reports how many plans and switches
the receiver admitted and the latest completion that the reference found among
them.

The tests are listed in the table.

=====================  ==================================================================
Test                   Case
=====================  ==================================================================
``full_load``          8 channels in every sub-band, two frames
``raster``             16 channels in each of sub-bands 64 to 191, two frames
``move_t2``            Moves in both directions between slots 1 and 250, one commit
                       ending in the last ``TX_LEAD`` bank slots and one ending just
                       before them
``retry_in_flight``    Two channels of slot 255 move to slot 0 while their jobs are in
                       flight (done after 3,000 clocks), and are retried after the rest
``disable_enable``     Disable of the only channels of the sub-band of slot 5, and enable
                       again with restarts. The first frame starts at slot ``TX_LEAD`` and
                       does not walk slot 5, so no empty inverse job is due
``run_toggle``         RUN falls and rises twice, every enabled channel restarts once,
                       and a change made while stopped
``overload_reject``    64 channels in each of slots 60 to 63, then 36 in each of slots 0
                       to 8, rejected while the active plan runs on
``rx_examples``        The receiver's admission examples within the bound (full load,
                       both rasters, plans A and B), each run for two frames, then plan B
                       committed while plan A runs, all admitted
``t7_pool_wait``       51 channels in slot 0 and one in each of slots 1 to 4 with the fast
                       consumer, one job per channel in time, with the walk of slot 4
                       waiting for a spectrum
``dense_fast``         36 channels in each of slots 0 to 7, the densest run of slots that
                       the check admits, with the fast consumer
``run_during_build``   After plan A, 36 channels in each of slots 0 to 7 committed while
                       stopped, with ``run`` rising during the build, built again and
                       rejected from plan A's carried state
``run_quick_toggle``   ``run`` falls and rises 10 clocks later while spectra are held,
                       and ``running`` waits until the earlier run has drained
``empty_block``        Disable of the only channels of the sub-band of slot 128 after the
                       first frame has walked it (one empty inverse job), and enable
                       again with restarts
``restart_rule``       Gain, fine frequency, bin offset, profile and sub-band changes
                       under traffic carry no restart and keep STATUS, while modulation
                       and rate-step changes and a re-enable restart once and blank it
``range_reject``       Reasons 4 and 6 in channel and field order, disabled entries
                       ignored
``status_snapshot``    STATUS of enabled, disabled and changed channels, and back-to-back
                       snapshots while the channel's jobs store
``reset_mid_traffic``  Reset with jobs in flight, CHAN and STATUS reads in the first
                       clock after it, recommit and restart of every channel
``random_bounded``     Plans and switches near the receiver's limit (section 14)
``random_1`` to ``6``  Random plans derived from the active one (moves, changes,
                       removals, additions, dense clusters near the load limit, bad
                       modulations), commits at random slots under traffic with ready
                       stalls, two runs with a commit while stopped. Odd seeds keep the
                       stubs inside the latencies of the load check, even seeds report
                       done after 400 to 2,700 clocks
=====================  ==================================================================

All 24 tests passed in their last run (``make test``). ``random_bounded``
found 442 bounded plans and switches that the receiver admits, none rejected
by the reference, with the latest completion 18,842 clocks after its slot
against the deadline of 27,689, and ``t7_pool_wait`` saw the walk of slot 4
wait 152 clocks for a spectrum. The reduced and formal builds are linted but
have no testbench of their own.
