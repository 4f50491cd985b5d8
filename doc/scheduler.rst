.. ============================================================================
.. scheduler.rst : channel scheduler and context manager
.. ============================================================================

=====================================
Channel Scheduler and Context Manager
=====================================

1 Function
==========

``gdc_scheduler`` decides which forward jobs start, walks each complete spectrum
and issues one channel job per channel of its sub-band, and keeps the channel
contexts and status. Firmware writes channel entries into a shadow table and
commits them. A commit builds a plan into one of two plan buffers, and the plan
becomes active at a frame boundary, so that every changed channel switches at
the same boundary and untouched channels run on with their contexts.

The unit is built from the modules below, which share the package
``gdc_pkg``.

=================================  ================================================
Module                             Contents
=================================  ================================================
``gdc_scheduler``                  Slot decision, RUN rise, STATUS access
``gdc_scheduler_shadow``           Shadow table, clearing walk, CHAN access
``gdc_scheduler_builder``          Plan builder and range check
``gdc_scheduler_admit``            Admission load check and the carried queue state
``gdc_scheduler_plans``            Two plan buffers (entries, job lists, indexes)
``gdc_scheduler_commit``           Commit, build start, activation, old-plan release
``gdc_scheduler_marks``            Restart and STATUS blank marks of every channel
``gdc_scheduler_events``           Commit and overrun events
``gdc_scheduler_issue``            Forward queue, spectrum walks, in-flight marks,
                                   issue queue, credits
``gdc_scheduler_context``          One context memory with its load and store port
``gdc_scheduler_checker``          Bound assertions (simulation and formal only)
``gdc_scheduler_admit_checker``    Bound assertions of the load check
``gdc_scheduler_commit_checker``   Bound assertions of the commit and activation
``gdc_scheduler_marks_checker``    Bound assertions of the restart and blank marks
``gdc_scheduler_events_checker``   Bound assertions of the event order
=================================  ================================================

The commit, mark and event modules are also used by the transmit scheduler.
Their defaults are the receiver's. The receive scheduler with them was proved
equal to the scheduler from before the split, at the formal size, by
``make formal-scheduler-split``.

2 Ports
=======

The ports are listed in the table. Interfaces are those of ``rtl/if``.

===================  ============================  ===========================================
Port                 Type                          Use
===================  ============================  ===========================================
``clk``, ``rst_n``   input                         Core clock, synchronous active-low reset
``run``              input                         ``CTRL.RUN``
``slot``             ``gdc_slot_if.scheduler``     Slot starts in, forward-job decision out
``spectrum``         ``gdc_spectrum_if``           Spectrum complete, overrun, release
``job``              ``gdc_job_if.source``         Channel-job descriptors (``job_desc_t``)
``credit``           ``gdc_credit_if``             Credit return with the channel
``cond_ctx``         ``gdc_ctx_if.manager``        Conditioning context, ``COND_CTX_BEATS`` beats
``sym_ctx``          ``gdc_ctx_if.manager``        Symbol context, ``SYM_CTX_BEATS`` beats
``status_ctx``       ``gdc_ctx_if.manager``        Status, one beat of ``STATUS_W`` bits
``chan_access``      ``gdc_access_if``             CHAN window, index ``channel * 4 + word``
``status_access``    ``gdc_access_if``             STATUS window, index ``channel * 2 + word``
``commit_request``   input                         One-clock pulse for a write of 1 to COMMIT
``commit_pending``   output                        Commit accepted and not yet applied or rejected
``commit_applied``   output                        Last commit was applied
``commit_rejected``  output                        Last commit was rejected
``reject_reason``    output ``reject_reason_e``    Reason of the last rejection
``reject_index``     output, 11 bits               First offending channel of the last rejection
``events``           ``gdc_event_if.source``       Commit applied, commit rejected, sub-band overrun
===================  ============================  ===========================================

``chan_access`` needs ``INDEX_W`` of at least ``CHANNEL_W + 2`` and
``status_access`` at least ``CHANNEL_W + 1``. Index bits above the channel
field must be zero, or the access ends with an error.

3 Channel Table
===============

3.1 Entry Layout
----------------

A channel entry (``chan_entry_t``) is written as three 32-bit words. Bits not
listed read as zero and are ignored on write.

=====  ========  ===============  ============================================
Word   Bits      Field            Meaning
=====  ========  ===============  ============================================
0      0         ``enable``       Channel enabled
0      6:4       ``mod``          Modulation (``mod_e``)
0      15:8      ``subband``      Sub-band, below ``SUBBANDS``
0      25:16     ``bin_offset``   Signed bin offset
1      15:0      ``fine_freq``    Fine frequency
1      18:16     ``profile``      Matched-filter profile
1      21:20     ``halfbands``    Half-band stages, 0 to 2
2      19:0      ``rate_step``    Timing-loop rate step
=====  ========  ===============  ============================================

3.2 Access
----------

A CHAN access completes in at most ``RAM_READ_LATENCY + 2`` clocks once it is
taken. Word 3 and channels past ``CHANNELS`` end with an error. A write while
``commit_pending`` is 1 ends with an error and has no effect. Reads are always
allowed, and a read during a build takes the shadow memory for one clock ahead
of the builder.

After reset the table is cleared by a walk of ``CHANNELS`` clocks, during which
CHAN accesses wait. Every entry then reads as zero (disabled). The walk does
not delay a commit request, which waits for it.

4 Plans and Commit
==================

4.1 Plan Buffers
----------------

Each plan buffer contains a copy of every channel entry, a job list and a
sub-band index. The job list holds the channel numbers of the enabled
channels, sorted by sub-band and, within a sub-band, by channel number. The
index gives for each sub-band the start of its range in the job list and its
length. The active plan's per-sub-band "has channels" bits and per-channel
enable bits are also held in flops for the slot decision and for STATUS.

4.2 Build
---------

A commit request while no commit is pending sets ``commit_pending``. The build
starts once the clearing walk is done and the previous plan buffer has been
released (section 5.2), into the buffer that is not active. It runs in four
steps:

1. The count walk reads every shadow entry together with the active plan's
   entry for the same channel, checks the fields of every enabled entry and
   counts the enabled channels of each sub-band. It also notes whether the
   commit moves a channel, which is a channel enabled in both the active plan
   and the shadow table with two different sub-bands.
2. The load check (section 4.4) runs on the counts, unless the range check
   has failed.
3. The prefix step turns the counts into range starts, one sub-band per clock,
   and writes the sub-band index.
4. The fill walk reads every shadow entry together with the active plan's
   entry for the same channel, copies the entry, appends the channel to its
   sub-band's range and marks the channel changed when the two entries differ.
   A disabled entry compares as all zero, and with no active plan every
   entry is compared with a disabled one.

A range failure ends the build after the count walk. A load failure ends it
after the fill walk, which finds the offending channel. The fill walk then
writes only the buffer that is not active, and its marks are never used.

The build takes ``2 * CHANNELS + SUBBANDS + 4 * SLOTS`` clocks plus at most
64 clocks of read latency and pipeline, and longer only when CHAN reads or job
issue take the memories it shares. A commit request while one is pending is
ignored, so the register file must answer it with an error.

4.3 Range Check
---------------

The field check covers enabled entries only. The first failing check in
channel order, and the first failing field of that entry in the order below,
rejects the commit. The load check runs only when every field is in range.

====================  =====  ===========================================
Reason                Code   Failing check
====================  =====  ===========================================
``REJECT_SUBBAND``    1      ``subband`` at or above ``SUBBANDS``
``REJECT_PROFILE``    2      ``profile`` at or above ``PROFILES``
``REJECT_HALFBANDS``  3      ``halfbands`` above 2
``REJECT_MOD``        4      ``mod`` above ``MOD_DQPSK``
``REJECT_LOAD``       5      A spectrum overruns in the load check
====================  =====  ===========================================

A rejection clears ``commit_pending``, sets ``commit_rejected``, records the
reason and the offending channel in ``reject_reason`` and ``reject_index``,
and posts a commit-rejected event with the same two values. The active plan,
the carried queue state of section 4.4.3, every running channel and its marks
are left as they were.

4.4 Load Check
--------------

4.4.1 Queue Model
~~~~~~~~~~~~~~~~~

The load check runs the inverse-transform job queue of the new plan twice
around the frame against the spectrum pool. It sees the plan only as the count
``n(b)`` of enabled channels in each sub-band ``b``, taken by the count walk.
Every time is a whole number of clocks, counted from the frame boundary at
which the plan becomes active. The pool size ``P`` and the retry margin ``H``
are parameters of the unit, ``SPEC_POOL`` and ``RETRY_MARGIN_H`` by default.
The other constants are those of section 4.4.4.

The state of the queue is the engine free time ``g`` and the release times
``r[0] <= r[1] <= ... <= r[P-1]`` of the ``P`` most recent spectra, newest
last. The check makes ``2 * SLOTS`` steps, ``k = 0`` to ``2 * SLOTS - 1``.
Step ``k`` stands for slot ``s = k mod SLOTS``, which starts at
``t = k * ADMIT_SLOT_CLOCKS``, and for its sub-band ``b = rev(s)``, where
``rev`` reverses the ``log2(SUBBANDS)`` bits of the slot number. A step with
``n(b) = 0`` leaves the state as it is. A step with ``n = n(b) > 0`` does the
following, in order:

1. The spectrum claims a pool buffer at ``a = t + ADMIT_CLAIM_CLOCKS``. If
   ``r[0] > a``, all ``P`` buffers are still held, the spectrum overruns and
   the check stops with a rejection.
2. Its walk starts at ``w = max(t + ADMIT_READY_CLOCKS, g)`` and releases the
   buffer at ``f = w + n * ADMIT_JOB_CLOCKS + ADMIT_WALK_CLOCKS``.
3. ``g`` becomes ``f``, and ``r[0]`` to ``r[P-1]`` become ``r[1]`` to
   ``r[P-1]`` and ``f``.

Walks are served first come, first served and one at a time, so release times
never decrease, and ``r[0] > a`` holds exactly when the ``P`` most recent
spectra are all still held at the claim. A release at ``a`` frees the buffer
for a claim at ``a``.

4.4.2 Start State
~~~~~~~~~~~~~~~~~

The check starts from the carried state ``q[0]`` to ``q[P-1]`` (section 4.4.3),
which stands for the backlog and the held buffers of the active plan at the
end of its last frame. It is chosen in the clock in which the check starts,
the first clock after the count walk ends:

* If ``run`` is 0, the check starts idle, with ``r[i] = 0`` and ``g = 0``. The
  new plan can then meet no work of the active one, because no forward job
  starts before priming has ended, and priming takes longer than a frame.
* Otherwise ``r[i] = q[i]`` and ``g = q[P-1] + m * H * ADMIT_JOB_CLOCKS``,
  where ``m`` is 1 when the commit moves a channel (section 4.2) and
  ``q[P-1] > 0``, and 0 otherwise.

After reset every ``q[i]`` is 0, so the first commit, and every commit made
with no active plan, starts idle. Tests that need a definite start keep
``run`` steady during the build.

The margin covers the retry of a moved channel (section 6.2). A moved
channel's old job can still be in flight when the walk of its new sub-band
reaches it, and the walk then waits for the credit and for a retry pass over
its range. Every job of the active plan is issued before the first walk of
the new plan starts, so the wait ends at most ``H * ADMIT_JOB_CLOCKS`` after
the carried engine free time, once per switch. When ``q[P-1]`` is 0 the old
jobs were issued before the boundary, their credits return before
``ADMIT_READY_CLOCKS``, and no channel is passed over.

4.4.3 Result and Carried State
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The plan is admitted when no step overruns. The first step in check order
that overruns rejects the commit with ``REJECT_LOAD``. Its sub-band is the
offending sub-band, and the offending channel (``reject_index`` and event
bits 14:4) is the lowest-numbered channel enabled in the new plan with that
sub-band, which is the first channel of the sub-band's job list.

When the plan is admitted, the carried state is replaced by

``q[i] = max(0, u[i] - SLOTS * ADMIT_SLOT_CLOCKS, v[i] - 2 * SLOTS * ADMIT_SLOT_CLOCKS)``

where ``u[i]`` is ``r[i]`` after step ``SLOTS - 1`` and ``v[i]`` is ``r[i]``
after step ``2 * SLOTS - 1``. A rejected commit leaves the carried state as
it is. The carried state changes at no other time than an admission and a
reset.

The two laps cover every frame of the plan. Every plan asks for less engine
time per frame than a frame lasts (at most ``CHANNELS * ADMIT_JOB_CLOCKS +
SLOTS * ADMIT_WALK_CLOCKS``, which is 264,192 clocks in the full build against
490,496). A backlog that reaches back more than a frame is therefore never
the largest, so the second lap holds the queue of every later frame, and the
first lap holds the switch. Each ``q[i]`` bounds the state at every later
frame boundary of the plan, because the model is monotone in its start state.

The table gives examples in the full build, from an idle start unless stated.

==================================================================  ===========================
Plan                                                                Result
==================================================================  ===========================
8 channels in every sub-band (2,048 channels)                       Admitted
16 channels in each of 128 consecutive sub-bands (12.5 kHz raster)  Admitted
32 channels in each of 64 consecutive sub-bands (6.25 kHz raster)   Admitted
51 channels in each of slots 0 to 4                                 Admitted
52 channels in slot 0 and 51 in each of slots 1 to 4                Rejected at step 4,
                                                                    sub-band 32
32 channels in each of slots 252 to 255 and 1 in slot 4 (plan A)    Admitted
32 channels in each of slots 0 to 3 and 1 in slot 4 (plan B)        Admitted
Plan B committed while plan A is active, ``run`` at 1               Rejected at step 2,
                                                                    sub-band 64
==================================================================  ===========================

Plan A carries ``q = (0, 2718, 6846, 10974)``. Plan B is rejected from it
whether or not a channel moves, and it is admitted from it when ``run`` is 0.

4.4.4 Constants
~~~~~~~~~~~~~~~

The constants of the check are set in ``gdc_pkg`` for each build. The table
gives their values.

=======================  ======  ========  =======
Constant                 Full    Reduced   Formal
=======================  ======  ========  =======
``ADMIT_SLOT_CLOCKS``    1,916   15,328    22
``ADMIT_CLAIM_CLOCKS``   1,046   1,046     12
``ADMIT_READY_CLOCKS``   2,126   2,126     32
``ADMIT_JOB_CLOCKS``     129     129       2
``ADMIT_WALK_CLOCKS``    0       0         16
``RETRY_MARGIN_H``       48      21        11
``SPEC_POOL``            4       4         4
=======================  ======  ========  =======

Each value is set so that a plan the check admits never overruns in the RTL.
The reasons are the following.

* ``ADMIT_SLOT_CLOCKS`` is the slot 0.2% short of its nominal length
  (``SLOT_CLOCKS``), because slots are counted in input samples and a fast
  source shortens them. An admitted plan never overruns while every slot, from
  its first sample to the first sample of the next, spans at least
  ``ADMIT_SLOT_CLOCKS``, which a steady source at 7.485 clocks per sample
  meets. The formal build counts slots in clocks and uses ``SLOT_CLOCKS``.
* ``ADMIT_CLAIM_CLOCKS`` is early of the claim. In the full build the first
  forward sample reaches the 1,024-point engine 8 clocks after the slot start
  (the distributed sub-band buffer banks read in 5 clocks), its first output
  leaves 1,055 clocks later, and the pool claims a buffer one clock after
  that, 1,064 clocks after the slot start. The check takes 18 clocks less for
  the timing of input samples around the slot start. In the formal build the
  pool stand-in claims 13 clocks after the slot start.
* ``ADMIT_READY_CLOCKS`` is late of the first bin read of a walk that finds
  the engine idle. The spectrum is complete 2,088 clocks after the slot start,
  and the walk, the plan reads and the issue queue put the first job into the
  bin selector, whose first bin read is 2,107 clocks after the slot start. The
  check adds 19 clocks. In the formal build the first job is taken 44 clocks
  after the slot start and frees a one-job spectrum 3 clocks later, which
  ``ADMIT_READY_CLOCKS + ADMIT_JOB_CLOCKS + ADMIT_WALK_CLOCKS`` (50) covers.
* ``ADMIT_JOB_CLOCKS`` is ``CHANNEL_JOB_CLOCKS`` plus one clock in the full and
  reduced builds, because a profile access that waits at the end of a window
  holds the next job for one clock. The formal pool stand-in has no profile
  port.
* ``ADMIT_WALK_CLOCKS`` is the gap between the last job of one walk and the
  first job of the next. It is 0 in the full and reduced builds, because the
  walk and the issue queue run ahead of issue while a job takes 128 clocks. In
  the formal build a walk restarts in about 14 clocks, which is longer than a
  job.
* ``RETRY_MARGIN_H`` covers one credit wait and two retry passes. A job holds
  its credit for at most ``ENGINE_SLOTS * CHANNEL_JOB_CLOCKS`` (2,048) clocks
  (section 4.4.5), and a retry pass over a range of up to ``CHANNELS``
  channels takes one clock per channel. The wait is therefore at most
  ``2,048 + 2 * CHANNELS + 32`` clocks, which is 6,176 clocks (48 jobs) in the
  full build and 2,592 (21 jobs) in the reduced build. The formal build takes
  a credit returned within ``SYMBOL_JOB_CLOCKS`` (6) and two passes over 8
  channels, 22 clocks or 11 jobs.
* ``SPEC_POOL`` is the pool of section 3 of the architecture, 4 buffers. The
  pool size and ``H`` are parameters of ``gdc_scheduler`` (``ADMIT_POOL`` and
  ``ADMIT_MARGIN``), so that a formal or simulation harness can reach a
  rejection in the formal build, where 8 channels over 4 slots never hold 4
  buffers at once.

In the formal build the check follows the scheduler and the pool stand-in
with descriptor ready held high and credits returned within
``SYMBOL_JOB_CLOCKS``. Later credits and held-off descriptors of a harness
are not covered by it.

4.4.5 Engine Budgets
~~~~~~~~~~~~~~~~~~~~

The table lists each budget a plan could load and how it is kept. Only the
first two depend on where the channels are placed. The others follow from
the issue pacing of one job per ``CHANNEL_JOB_CLOCKS`` and from the
``CHANNELS`` limit, so no admitted plan can exceed them.

========================  =====================================================================
Budget                    How it is kept
========================  =====================================================================
Inverse transform         Checked. The queue model serves one job per ``ADMIT_JOB_CLOCKS``
                          through the bin selector and the 128-point engine, and every job
                          of a spectrum must be read before the buffer is needed again.
Pool hold time            Checked. A buffer is held from the claim to the release of the
                          walk's last job, and a claim that finds ``P`` buffers held rejects.
Forward transform         Not plan dependent. At most one forward job of 1,024 points, and
                          its 1,024 sub-band buffer reads, start per slot, which is longer
                          than the job.
Symbol-engine credits     Not checked. A job holds its credit from its load until its status
                          is stored, at most 2,048 clocks (bin selection 136, inverse
                          transform 283, conditioning about 40, 64 visits of 16 clocks, the
                          drain and the stores about 70). At one load per 128 clocks no more
                          than 16 credits are ever taken, so issue never waits for one. The
                          hold bound is asserted by ``a_credit_hold`` (section 12).
Back-end sample rate      Not checked. Conditioning takes 64 samples per job at one per clock,
                          and a job starts at most once per ``CHANNEL_JOB_CLOCKS``.
Record rate               Not checked. A job yields at most 32 records, one per slot visit
                          at most, and the output formatter takes one record per clock.
                          A slow consumer drops records, which is not a plan property.
========================  =====================================================================

4.4.6 Duration and Commit Bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A step takes two clocks, so the check takes ``4 * SLOTS`` clocks plus at most
16 clocks of pipeline and result: at most 1,040 clocks in the full build, 144
in the reduced build and 32 in the formal build. The check adds a few adds
and compares per step and no search.

A commit is applied or rejected within three frames while ``run`` is 1. A
build waits at most for the release of the previous plan buffer, which comes
once the walks of the last frame of that plan have ended, less than a frame
after its last boundary because the backlog is always shorter than a frame.
The build itself takes about 5,400 clocks in the full build (section 4.2). A
rejection then ends the commit at once, and an admitted plan becomes active at
the next frame boundary, at most a frame later. A commit therefore ends
within two frames and 6,000 clocks.

5 Epochs
========

5.1 Activation
--------------

A built plan becomes active at the first slot start of slot 0 after the build
completes, with the frame number of that start as its activation frame. While
``run`` is 0 and no work is outstanding (no forward job, spectrum walk or
channel job in flight and every credit returned), it becomes active as soon as
the build completes. Activation clears ``commit_pending``, sets
``commit_applied`` and posts a commit-applied event.

After reset there is no active plan and both buffers are free. No forward job
is issued until a plan is active.

5.2 Plan of a Job
-----------------

The slot decision always uses the active plan, and the forward job carries the
buffer of that plan to its spectrum walk and to every channel job of the walk.
A channel job therefore reads the plan of its own frame, including a late job
of the last slots of frame ``n - 1`` that issues after the boundary of frame
``n``.

The previous plan buffer is released once no forward job, spectrum walk or
channel job of it is outstanding. A forward job is outstanding from its
decision until its spectrum is dropped (overrun) or the last job of its walk
has been accepted. A slot without a forward job leaves nothing outstanding, so
priming, ``run`` at 0 or an empty sub-band never hold a buffer. A new build
waits for the release.

6 Job Issue
===========

6.1 Slot Decision
-----------------

In the clock after ``slot.start`` the scheduler drives ``slot.issue`` to 1 when
``run`` and ``slot.primed`` were 1 at the start, a plan is active and the
active plan has channels in ``slot.subband``. Forward jobs are also held back
after a rise of ``run`` until the work from before it has drained (section 7).

6.2 Spectrum Walk
-----------------

Forward jobs wait in a queue of ``FWD_QUEUE_DEPTH`` entries and complete in
order. A ``spectrum.complete`` pairs with the oldest forward job, and the
spectrum then waits in a walk queue of ``SPEC_POOL`` entries. Walks run one at
a time in completion order. A walk reads the sub-band's range from the index
and then the job list, one position per clock, ahead of issue.

A channel whose in-flight mark is set is passed over and retried after the
rest of the range. Retry passes repeat over the range until every passed-over
channel has been issued. The in-flight mark is set when the channel is taken
into the issue queue and cleared by the credit return for that channel, so a
channel waiting in the issue queue also blocks its next spectrum.

6.3 Descriptor and Pacing
-------------------------

A channel job carries the fields of ``job_desc_t``: the channel, the frame
number and pool buffer of its spectrum, the entry fields of its plan, the
spectrum's overload bit, the restart bit (section 7) and ``last_of_spectrum``,
which is set on the last job of the walk, after any retry. Jobs leave through
a queue of ``ISSUE_QUEUE_DEPTH`` entries. A job is loaded into the output
register only when a credit is held and at least ``CHANNEL_JOB_CLOCKS`` clocks
have passed since the previous load. Within a frame the job order is slot
order, then job-list order, except for a retried channel.

6.4 Credits
-----------

The scheduler starts with ``ENGINE_SLOTS`` credits, takes one per job and gets
one back per ``credit.valid``. The symbol engine must return the credit only
after the job's last store to every context memory, because the next job of
the channel may load its context at once.

6.5 Overrun
-----------

A ``spectrum.overrun`` drops the oldest forward job. Its channels get no job
in that frame and a sub-band overrun event is posted.

7 Restart
=========

Each channel has two restart marks. The new mark is set at activation for
every changed channel and is taken only by a job of the active plan, which is
a job whose frame is at or after the activation frame. The old mark is taken
by any job. At each activation a new mark not yet taken turns into an old mark,
because every job still outstanding is then at or after the activation that
set it. A job carries ``restart`` = 1 when it takes a mark, and the marks are
cleared when it is loaded into the output register (the old mark always, the
new mark when the job is of the active plan). A change therefore restarts a
channel exactly once, even when its first job under the new entry is skipped,
and a late job of the old plan never takes the restart of the change.

When ``run`` rises, the old mark is set for every enabled channel of the
active plan. If work from before the rise is still outstanding, forward jobs
are held back and the marks are set only when it has drained, so that they go
to jobs of the new run. With the full-size priming time this hold never
delays a forward job.

8 Contexts and Status
=====================

8.1 Memories
------------

The table gives the context memories. Each is ``CTX_BEAT_W`` bits wide, and a
channel's beats sit at ``channel * beats + beat``. A memory is split into banks
of 4,096 beats (two macro rows), each a ``gdc_ram_sp`` with request registers
of its own, so that no address or data net drives more than one bank.

===============  ==================  ====================
Memory           Beats per channel   Full-build depth
===============  ==================  ====================
Conditioning     ``COND_CTX_BEATS``  53,248
Symbol           ``SYM_CTX_BEATS``   16,384
Status           1                   2,048
===============  ==================  ====================

8.2 Load and Store
------------------

``store_ready`` is 1 whenever the unit is out of reset, and a store beat is
written three clocks after it is taken. A read reaches the banks one clock
after it wins the memory, and its beat returns four clocks after it wins. A
load request is held in a one-entry buffer and read one beat per clock in
index order. Stores take the memory ahead of loads, so load beats can arrive
with gaps, and each beat comes with its ``load_index``. A client must not
request a second load before the first has started. Because a channel has at
most one job in flight and the credit follows the job's last store, a context
is never read before its previous write-back.

8.3 STATUS
----------

A STATUS read (word 0 is bits 31:0 of the status beat, word 1 bits 63:32)
takes a clock in which the status memory has no load and no store, so it never
delays the engines. Writes end with an error.

A read returns zero while the channel is disabled in the active plan, and from
the activation of a plan that changed the channel until the first job under
the new entry has stored its status. Otherwise it returns the status stored
at the end of the channel's latest completed job. After reset every read
returns zero.

9 Events
========

Events are posted one per clock in the priority order of the table. The table
gives the ``info`` field of each.

=========================  =========  ================================================
Event                      Priority   ``info``
=========================  =========  ================================================
``EVENT_SUBBAND_OVERRUN``  1          Bits 7:0 sub-band, bits 15:8 frame number
``EVENT_COMMIT_REJECTED``  2          Bits 3:0 reason, bits 14:4 channel
``EVENT_COMMIT_APPLIED``   3          Bits 7:0 activation frame, bit 8 set when the
                                      plan was applied at once with ``run`` at 0
=========================  =========  ================================================

10 Reset
========

Reset clears every queue, mark, counter and plan state, and no RAM content
written before the reset is used again. After reset there is no active plan,
both plan buffers are free, the shadow table is cleared by its walk, STATUS
reads zero and every credit is held. ``job.valid``, both access ``done``
outputs and every ``store_ready`` are 0 during reset. The first commit
compares against an all-disabled plan, so every enabled channel restarts.

11 Builds and Time Base
=======================

The unit builds in the full, reduced and formal configurations of
``gdc_pkg``. The scheduler counts no slot time of its own. It follows
``slot.start`` and paces jobs by ``CHANNEL_JOB_CLOCKS``, which is 2 in the
formal build. The formal build's scaled time base (a slot of 22 clocks and a
frame of 88) reaches several frames and commits within a short proof depth.
Its constants and the relations they keep are given in the Formal Proofs
document, section 2.1.

12 Assertions
=============

``gdc_scheduler_checker`` is bound into ``gdc_scheduler``. Its properties are
listed in the table.

================================  ============================================================
Property                          Statement
================================  ============================================================
``a_no_two_in_flight``            No job for a channel whose previous job has no credit back
``a_credit_of_issued``            A credit returns only for a channel with a job in flight
``a_credit_count``                At most ``ENGINE_SLOTS`` jobs in flight
``a_credit_returned``             With jobs in flight, a credit returns at least every
                                  ``CREDIT_BOUND`` clocks
``a_credit_hold``                 A credit returns within ``CREDIT_HOLD_CLOCKS`` of its
                                  descriptor, by default ``ENGINE_SLOTS *
                                  CHANNEL_JOB_CLOCKS`` (section 4.4.5)
``a_job_from_complete_spectrum``  A job reads only a complete, unreleased spectrum
``a_job_frame_order``             A channel's job frames strictly increase within a run
``a_activation_boundary``         A plan activates at a slot-0 start, or at once when idle with
                                  ``run`` at 0
``a_epoch_of_job``                A job uses the active plan exactly when its frame is at or
                                  after the activation frame
``a_restart_once``                A restart job takes an owed restart
``a_restart_taken``               A job owed a restart carries it
``a_build_after_release``         The buffer under construction holds no outstanding work
``a_build_buffer_free``           The walk never reads the buffer under construction
``a_job_stable``                  A descriptor is held until accepted
``a_spectrum_matches``            A complete spectrum matches the oldest forward job
``a_*_in_flight``                 Context loads and stores only for channels in flight
================================  ============================================================

``gdc_scheduler_admit_checker`` is bound into ``gdc_scheduler_admit``. Its
properties are listed in the table.

================================  ============================================================
Property                          Statement
================================  ============================================================
``a_admit_start_idle``            A check starts only when none is running
``a_admit_release_order``         The release times of the queue never decrease from oldest
                                  to newest
``a_admit_carried_order``         The carried release times never decrease either
``a_admit_engine_after_release``  The engine free time is never before the newest release
``a_admit_no_wrap``               No time reaches the top bit of its register
``a_admit_slot_times``            The claim and ready times of a step stay
                                  ``ADMIT_READY_CLOCKS - ADMIT_CLAIM_CLOCKS`` apart
``a_admit_carried_at_clamp``      The carried state changes only at the end of an admitting
                                  check
``a_admit_duration``              A check ends within ``4 * SLOTS + 16`` clocks
``a_admit_done_pulse``            ``done`` lasts one clock
================================  ============================================================

13 Verification
===============

The testbench ``tb_scheduler`` runs the formal build with the slot and
spectrum times stretched by eight, so that full-size context traffic fits the
frame. It contains stub models of the slot timer, the spectrum pool (complete
a fixed time after the forward job, release after the walk's last job) and the
symbol engine (context loads checked against the last write-back, stores,
status and a credit after a programmable delay). Its reference computes every
expected forward job, job list, descriptor, restart bit and STATUS value from
the entries it writes, and checks the order rule of section 6.3. Every
activation must fall in the clock of a slot start of slot 0, with the frame
of that start in the commit-applied event, or, for an immediate one, in a
clock with ``run`` at 0 and no work outstanding (section 5.1). A commit
requested with ``run`` at 0 and no work outstanding must end within the
build time of section 4.2, counted from the later of the request and the end
of the clearing walk.

The engine stub holds a credit for its programmable delay, up to two
stretched slots, and for its own queue, which is far longer than the bound of
section 4.4.5, so that in-flight retries are reached. The scheduler
testbenches therefore bind the checker with ``CREDIT_HOLD_CLOCKS`` set to 16
frames of the build's time base, and ``a_credit_hold`` checks the specified
bound only where the symbol engine itself returns the credits. At that bound
it held in seven tests of ``dv/top_load`` (``throughput``, ``selectivity``,
``accuracy``, ``admission_limit``, ``reject_running``, ``switch_limit`` and
``admission_fast``). ``admission_dense``, ``switch_tight``, ``raster`` and
the tests of ``dv/top`` were not run with it.

The tests are listed in the table. All passed in their last run with the
checker bound, in both simulators. The reduced
build keeps the full time base and takes about a minute per test, so it is not
in the test list. ``basic``, ``move_in_flight``, ``fine_freq_change``,
``reset_mid_traffic``, ``run_restart``, ``status_blank``, ``pending_refused``
and ``run_toggle_commits`` were run once by hand in it and passed.
``late_restart`` cannot reach its case there, because a short list ends long
before the next frame boundary.

=======================  ==================================================================
Test                     Case
=======================  ==================================================================
``basic``                One plan, eight frames, one restart per channel, STATUS
``move_in_flight``       A channel last in the last slot moves to first in slot 0 while its
                         job is in flight, and is passed over and retried
``reset_mid_traffic``    Reset in traffic, access in the first clock, RUN with no plan
                         gives no job, recommit of the same set restarts every channel
``fine_freq_change``     A fine-frequency change restarts that channel exactly once
``run_toggle_commits``   RUN toggle, then three commits, all applied
``pending_refused``      CHAN write and COMMIT while pending refused, range rejections
``late_restart``         A late old-plan job of the last slot keeps ``restart`` 0, and a
                         second commit waits for its walk
``run_restart``          RUN rise restarts every enabled channel once
``status_blank``         STATUS zero after a change until the first new job stores, and
                         while disabled
``overrun``              A stalled job sink fills the pool, forward jobs are dropped with
                         events
``run_quick_toggle``     RUN falls and rises with jobs outstanding, and the restarts go to
                         jobs of the new run
``random``               Random entries, commits, RUN toggles, CHAN and STATUS reads, sink
                         and engine timing, with the outcome of every commit from the
                         admission model
``random_dense``         As ``random`` with all channels in the first and last slots
``run_fall_activation``  A plan built while ``run`` falls becomes active once the work
                         has drained
``admission_fields``     Field checks in channel order and field order, disabled entries
                         ignored
``admission_running``    Commits while running, with the package pool and margin, checked
                         against the admission model
=======================  ==================================================================

The random tests run scripts that the model writes, one sequence from reset
per seed. Each of the eleven ``random`` tests runs four seeds and each of
the four ``random_dense`` tests three, 56 seeds in all. A commit is expected
to be applied or rejected, with the reason and the offending channel, as the
admission model of section 4.4 decides from the entries and the level of
``run`` at the commit, and a CHAN write made during the build must be
refused. In the last run of ``make test`` their 698 commits met the model,
18 of them rejected for load (every one a commit that moves a channel while
the carried state is not idle, admitted without the retry margin), and
``make test4`` passed the same scripts. The testbench's seed of each test
drives only its ready and engine randomness.

The load check has two more testbenches, built on ``tb_scheduler``, whose
expected outcome of every commit (applied or rejected, reason and offending
channel) comes from the admission model. ``dv/scheduler_pool`` runs the
formal build with a pool of one buffer and a margin of 30 jobs, so that
rejections are reached. ``dv/scheduler_full`` runs the full build. Their tests
are listed in the table.

==========================  ===============================================================
Test                        Case
==========================  ===============================================================
``admission_random``        Random commits near the limit from idle and running starts
                            (pool testbench on four seeds, full testbench on two)
``admission_margin``        Commits rejected for the retry margin alone, and their twins
                            without a move admitted
``admission_directed``      The examples of section 4.4.3, both rasters, the throughput
                            plan and limit pairs one job apart (full build)
``admission_switch``        The switch pair under traffic, and each plan from an idle
                            start (full build)
==========================  ===============================================================

At the top level, ``dv/top_load`` runs the admitted plans through the whole
chain. ``throughput`` (all 2,048 channels), ``admission_limit`` (a plan at
the limit across the frame boundary), ``admission_fast`` (the same from a
source 0.2% fast), ``admission_dense``, ``raster``, ``switch_limit`` and
``switch_tight`` check that an admitted plan never overruns, alone or across
a switch, and ``reject_running`` checks a load rejection under traffic.
