.. ============================================================================
.. formal.rst : formal proofs at the formal size
.. ============================================================================

=============
Formal Proofs
=============

The scheduler, its job issue and the record path of the output formatter are
checked with SymbiYosys on the formal build (``+define+GDC_FORMAL``), which
has 4 sub-bands and 8 channels. Its time base is scaled down and priming is taken as done, so a
slot lasts 30 clocks and a frame 120. The datapath is left out and replaced
by an abstract environment. Each proof set has one harness in ``formal/`` and
one ``.sby`` file. ``make formal`` runs every proof set and writes one line
per run to ``build/results/formal.txt``, and ``make formal-deep`` adds a
deeper bounded run (section 4).

1 Proof Sets
============

The proof sets, their units and their environments are listed below.

===========  ============================  ===============================================
Set          Units under proof             Environment
===========  ============================  ===============================================
record_fifo  ``gdc_record_fifo``           Free ``in_valid`` and ``out_ready``, one record
                                           chosen by the solver and marked
output       ``gdc_output`` with its       Records, ``job_end`` and ``tready`` from the
             record FIFO                   solver, one record marked, events tied off
issue        ``gdc_scheduler_issue``,      Plan stand-in, pool stand-in, credits and
             ``gdc_subband_timer``         descriptor ready from the solver
scheduler    ``gdc_scheduler``,            Pool stand-in, credits, descriptor ready, CHAN
             ``gdc_subband_timer``         writes, COMMIT pulses and RUN from the solver
===========  ============================  ===============================================

The record FIFO is proved with ``DEPTH`` of 8 records and an output buffer of
4, in place of 4,096 and 16, alone and inside the output formatter, whose
``RECORD_DEPTH`` and ``STAGING_DEPTH`` parameters are set to these values.
The FIFO logic does not depend on these values beyond the pointer widths,
and the smaller sizes let the RAM path, the lone half pair and a full FIFO
all be reached. The record width is 1 bit in the
FIFO set, which is enough because the FIFO never looks at the data. The
output set takes full 64-bit records at the record port of the symbol engine,
marks the chosen one in its reserved bit and finds it again in
``m_axis_tdata``.

2 Environment
=============

2.1 Spectrum Pool
-----------------

``gdc_formal_pool`` stands in for ``gdc_spectrum_select``. It claims the
lowest free buffer when the first output of a forward job would be written,
16 clocks after the job starts, and reports ``complete`` at 32 clocks. When no
buffer is free at the claim it reports ``overrun`` and drops the job. The last
channel job of a spectrum frees its buffer ``CHANNEL_JOB_CLOCKS`` after the
descriptor is taken.

2.2 Symbol Engine and Bin Selector
----------------------------------

A credit comes back for a channel with a job in flight, at most one per
clock, no earlier than ``SYMBOL_JOB_CLOCKS`` and no later than 40 clocks after
the descriptor handshake. Descriptor ready may be low for at most 4
consecutive clocks while a descriptor waits.

2.3 Register Side
-----------------

Only one APB access is in progress at a time, so a COMMIT write never
overlaps a CHAN write. CHAN writes set ``ENABLE``, ``SUBBAND`` (0 to 7, so
that a commit can fail its range check) and the two low bits of
``FINE_FREQ``. Every data field of an entry takes the same path from the
shadow table to the descriptor, so these two bits stand for all of them.
Context ports, STATUS reads and the event output are tied off.

In the admitted runs of the scheduler set (``GDC_FORMAL_ADMITTED``) the
register side is scripted instead. Every channel is written once, in
channel order, with ``ENABLE`` and ``SUBBAND`` chosen by the solver, one
COMMIT follows with RUN at 0, and RUN is set once the commit is applied and
held at 1. No later access is made, so a plan that the range check or the
load check rejects leaves the unit idle, and every forward job of these runs
belongs to an admitted plan. RUN rises at clock 91 at the earliest. Credits
and descriptor ready stay free within the bounds of section 2.2.

2.4 Record Port
---------------

The output set drives ``valid``, the record and ``job_end`` of the record
port freely, in reset as well, and ``tready`` freely. The event sources and
the event access port are tied off, since no record property depends on
them.

2.5 Plans in the Issue Set
--------------------------

``gdc_formal_plans`` holds two plan buffers whose entries (enable, sub-band
and the two ``FINE_FREQ`` bits) are chosen by the solver at reset. It derives
the job list and the sub-band index from the entries and returns reads with
the latency of the plan memories. The harness may reload the inactive buffer
whenever ``plan_busy`` is low for it, and may switch forward jobs to it at a
slot-0 start under the same condition, which is what a commit does.

3 Properties
============

Every property is written as an immediate assertion in the harness, with
helper registers for history, because ``read_slang`` takes no sequences. The
harness keeps a queue of owed jobs per channel, filled when a spectrum
completes for each channel that the plan of that spectrum's frame places in
its sub-band, and emptied by the descriptor handshake. A channel is marked
blocked while it is owed and has a job in flight, or while an older job of
it is still owed.

The properties are listed below with the sets that carry them.

==========================  ============  ================================================
Property                    Sets          Statement
==========================  ============  ================================================
``a_job_owed``              issue,        Every descriptor pays an owed job of its channel
                            scheduler
``a_job_frame``             issue,        The descriptor frame is that of the oldest owed
                            scheduler     job of the channel
``a_job_spectrum``          issue,        The descriptor names the buffer of that spectrum
                            scheduler
``a_owed_served``           issue,        An owed job is paid within 120 (issue) or 160
                            scheduler     (scheduler) clocks
``a_owed_room``             issue,        No channel is owed more than two jobs
                            scheduler
``a_slot_order``            issue,        No job is issued while an earlier spectrum still
                            scheduler     owes one
``a_list_order``            issue,        No job passes a lower channel of the same
                            scheduler     spectrum unless that channel is blocked
``a_list_order_retry``      issue,        A job issued after a higher channel of its
                            scheduler     spectrum belongs to a blocked channel
``a_one_in_flight``         issue,        No descriptor for a channel with a job in flight
                            scheduler
``a_job_entry``,            issue,        The descriptor carries the entry of the plan of
``a_job_fields``            scheduler     its own frame
``a_job_enabled``           scheduler     The channel is enabled in that plan
``a_forward_issue``         scheduler     Once RUN has been 1 for 120 clocks, a slot
                                          issues a forward job exactly when the plan of
                                          its frame has channels in its sub-band
``a_forward_needed``        scheduler     No forward job for a sub-band without channels
``a_activation_boundary``   scheduler     A commit is applied at a slot-0 start, or with
                                          RUN at 0 and no work in flight
``a_no_overrun``            issue,        The pool never drops a forward job
                            scheduler
``a_plan_held_0``,          issue         A plan buffer is busy while a forward job, a
``a_plan_held_1``                         spectrum or an owed job uses it
``a_plan_released_0``,      issue         An inactive plan buffer is released within 160
``a_plan_released_1``                     clocks
``a_commit_progress``       scheduler     A commit is applied or rejected within 360
                                          clocks (three frames) while RUN is 1
``a_restart_taken``         scheduler     The first job of a changed channel under its
                                          new entry carries the restart mark
``a_restart_once``          scheduler     A job carries the restart mark only for a change
                                          or a rise of RUN that no earlier job has taken
``a_inv_held``              issue,        The in-flight mark of a channel is set exactly
                            scheduler     when one of its jobs is between its decision
                                          and its credit, and never for two
``a_inv_credits``           issue,        Credits, a waiting descriptor and the jobs in
                            scheduler     flight add up to ``ENGINE_SLOTS``
``a_inv_occupancy``,        issue,        The issue-queue reservation counts every list
``a_inv_occupancy_bound``   scheduler     read, decision, entry read and queued job, and
                                          stays within ``ISSUE_QUEUE_DEPTH``
``a_inv_queue_count``,      issue,        The issue queue pointers agree with its count
``a_inv_queue_tail``        scheduler
``a_inside_bound``          record_fifo,  No more than ``DEPTH`` records are held
                            output
``a_drop_only_full``        record_fifo,  A record is dropped, and reported to the engine,
                            output        exactly when ``DEPTH`` records are held
``a_mark_in_turn``          record_fifo,  The marked record leaves only when every record
                            output        taken before it has left
``a_mark_delivered``        record_fifo,  The record in turn is the marked one
                            output
``a_mark_ahead``            record_fifo,  Records ahead of the marked one are held
                            output
``a_no_output_empty``       record_fifo,  No output while the FIFO is empty
                            output
``a_output_wait``           record_fifo,  A held record is offered within 8 clocks
                            output
``a_valid_held``,           record_fifo,  A stalled output keeps its valid and its data
``a_data_held``             output
``a_reset_quiet``           output        No record is offered while reset is asserted
==========================  ============  ================================================

The marked record is any one record, chosen by the solver. Together the
record properties show that every record taken in leaves in order exactly
once and that a record is dropped, and reported through ``in_drop`` or the
``dropped`` signal of the record port, only when the FIFO is full. In the
output set a record offered during reset is not taken and is not counted.

The ``a_inv_*`` assertions tie the harness's own count of jobs in flight to
the in-flight marks, the credits and the issue queue of the unit. They are
the strengthening invariants that make ``a_one_in_flight`` inductive.

The restart reference follows the restart rule of the specification. A
change marks its channel at activation. The mark of the latest activation is
owed to the next job of the new plan, since a late job of the old plan still
runs the old entry, and a mark that a later activation has superseded is
owed to the next job of any plan. A rise of RUN may restart every channel
enabled in the active plan once more.

3.1 Required Properties
-----------------------

The five properties of the requirements map onto the harness assertions and
onto the concurrent assertions of the bound checkers, which run in every
unit and top-level test that binds them.

==========================================  ==============================  =================================
Requirement                                 Harness assertions              Concurrent assertions
==========================================  ==============================  =================================
One job per active channel and frame,       ``a_job_owed``,                 ``a_job_frame_order``,
in order                                    ``a_owed_served``,              ``a_job_from_complete_spectrum``,
                                            ``a_owed_room``,                ``a_epoch_of_job``
                                            ``a_slot_order``,               (``gdc_scheduler_checker``)
                                            ``a_list_order``,
                                            ``a_forward_issue``
No channel with two jobs in flight          ``a_one_in_flight``             ``a_no_two_in_flight``
A commit changes all affected channels at   ``a_activation_boundary``,      ``a_activation_boundary``,
one frame boundary                          ``a_job_fields``,               ``a_boundary_is_slot_zero``,
                                            ``a_job_entry``                 ``a_epoch_of_job``
A change restarts its channel exactly once  ``a_restart_taken``,            ``a_restart_taken``,
                                            ``a_restart_once``              ``a_restart_once``
Records neither lost nor duplicated, from   ``a_mark_*``,                   ``a_record_in_turn``,
the record port to the output stream        ``a_drop_only_full``            ``a_record_count``,
                                                                            ``a_drop_only_full``
                                                                            (``gdc_output_checker``)
No buffer overrun under an admitted plan    ``a_no_overrun``                None yet
==========================================  ==============================  =================================

Note that the simulation checks of the first property show order and
uniqueness, not that every active channel is served. That a job is owed and
paid for each active channel is shown only by the harness, and in simulation
through the record counts of the top-level tests.

4 Runs and Results
==================

The runs of ``make formal`` and their results are listed below, with the
time each took. The flight and admitted runs give wall time on a machine
that other jobs kept loaded about twice over, and the others processor
time. A bounded run states its depth in clocks from reset, and a run with
no depth is unbounded. A run that times out (``FORMAL_TIMEOUT``, 900 s by
default) fails. A reach run passes when its trace is found. The longest run
is scheduler-admitted, so ``make formal -j8`` is expected to take about 6
minutes of wall time.

==================  ============  =====  ============================================
Run                 Engine        Depth  Result
==================  ============  =====  ============================================
record_fifo-prove   abc pdr       none   Proved, unbounded, in 69 s
record_fifo-cover   smtbmc        40     Both covers reached at clock 11, in under 1 s
output-prove        abc pdr       none   Proved, unbounded, in 76 s
issue-bmc           abc bmc3      52     No failure to depth 52, in 121 s
issue-reach         abc bmc3      200    Cover trace found at clock 181, in 18 s
issue-flight        smtbmc        8      ``a_one_in_flight`` and ``a_inv_*`` proved,
                    bitwuzla             unbounded, by k-induction of depth 8, in 12 s
scheduler-bmc       abc bmc3      50     No failure to depth 50, in 53 s
scheduler-flight    smtbmc        8      ``a_one_in_flight`` and ``a_inv_*`` proved,
                    bitwuzla             unbounded, by k-induction of depth 8, in 24 s
scheduler-admitted  smtbmc        232    No failure of ``a_no_overrun`` to depth 232
                    yices                in the admitted run, through the fifth
                                         claim of a buffer (section 6), in 357 s
scheduler-scenario  abc bmc3      310    No failure of the restart assertions along
                                         the scripted scenario, in 131 s
scheduler-reach     abc bmc3      320    Cover trace found at clock 296, in 69 s
==================  ============  =====  ============================================

The depth given for a k-induction run is that of its induction step. The
base case is checked to the same depth, and the proof holds for every depth.
The ``a_inv_*`` assertions are proved by the flight runs and are left out
of the bmc runs.

``make formal-deep`` runs the deeper bounded proofs, which take too long
for every merge and are not part of ``make formal``. Its timeout is
``FORMAL_DEEP_TIMEOUT`` (3,600 s by default), and it writes
``build/results/formal-deep.txt``. Its run is listed below.

=======================  ========  =====  ==========================================
Run                      Engine    Depth  Result
=======================  ========  =====  ==========================================
scheduler-admitted_deep  smtbmc    260    No failure of ``a_no_overrun`` to depth 260
                         yices            in the admitted run, in 468 s
=======================  ========  =====  ==========================================

The tries below gave no result and are not part of either target. Each is
listed with its engine and the time it was given.

=================================  ===============  ==================================
Try                                Engine           Outcome
=================================  ===============  ==================================
Issue set, all assertions          abc pdr          No decision in 17 minutes
Scheduler set, all assertions      abc pdr          No decision in 9 minutes
``a_one_in_flight`` alone,         abc pdr          No decision in 7 minutes
without the ``a_inv_*``
assertions
Issue set, ``a_no_overrun`` alone  abc pdr          No decision in 10 minutes
Issue set, all assertions          smtbmc,          Induction step fails at
                                   depth 24         ``a_job_owed``, ``a_job_frame``
                                                    and ``a_job_spectrum``
Scheduler set,                     smtbmc,          Induction step fails
``a_activation_boundary``          depth 20
Scheduler set,                     smtbmc,          Induction step fails
``a_forward_needed``               depth 20
Issue set, order and frame         abc bmc3         Depth 56 in 270 s, against 52 in
assertions alone                                    121 s for the whole set
Issue set, ``a_no_overrun`` alone  abc bmc3         Depth 70 in 320 s
Admitted run, ``a_job_owed``,      abc bmc3         Depth 142 in 152 s, then no
``a_job_frame`` and                                 further clock in 3 minutes, at the
``a_job_spectrum`` alone                            first descriptors
Admitted run, ``a_restart_*``      abc bmc3         Depth 149 in 280 s, slowing at
alone                                               the first descriptors
Admitted run, ``a_no_overrun``     abc bmc3         Depth 229 in 5 minutes, then
alone                                               no decision on the next clock, at
                                                    the fifth claim, in 7 minutes
Admitted run, ``a_no_overrun``     smtbmc yices     No decision on clock 260, at the
alone, clocks 228 to 261                            sixth claim, in 14 minutes
=================================  ===============  ==================================

The induction steps of the order and frame assertions fail from states in
which the unit holds a descriptor, a decision or a walk that the harness
does not owe, or owes a job that no queue of the unit holds. An inductive
proof needs invariants that tie each owed job of the harness to the walk
queue, the walk in progress (its position, its read pipeline and its
deferred channels) and the plan buffer it reads, and the plan buffer in use
to the unit's count of outstanding forward jobs. ``a_activation_boundary``
would need the same invariants, since an immediate activation is allowed
only while the harness owes no job. ``a_one_in_flight`` needs none of them,
because the in-flight mark is set at the decision and held until the
credit, whatever the walk did.

5 Covers
========

The record FIFO covers are ordinary cover statements, run in cover mode.
The scheduler covers need close to 200 and 300 clocks, which the cover
engine does not reach in the time allowed. They are therefore run as reach
tasks, in which the harness asserts that the cover condition never holds and
the run passes when the engine finds a trace that breaks it (``expect
fail``). In a reach task all other assertions are removed and a script
drives the unit in place of the free inputs, with every credit returned 24
clocks after its descriptor. Assumptions on free inputs would serve as well
but make the engine far slower at this depth.

The scenario task of the scheduler set runs the same script with the restart
assertions kept and every other assertion removed, so that the restart marks
are checked through two activations and a rise of RUN.

The covers and the clock at which each trace reaches them are listed below.

============================  ===========  =====  ===============================================
Cover                         Set          Clock  Trace
============================  ===========  =====  ===============================================
``c_mark_after_drop``         record_fifo  11     The marked record leaves after the FIFO has
                                                  dropped a record
``c_mark_dropped``            record_fifo  11     The marked record is dropped
``a_reach_switch_retry``      issue        181    Channel 1 moves from sub-band 3 (slot 3) to
                                                  sub-band 0 at the second frame boundary,
                                                  channel 5 stays in sub-band 0, and channel 1
                                                  is retried after channel 5 in the first new
                                                  spectrum
``a_reach_commit_retry``      scheduler    296    Channels 1 and 5 are committed with RUN at 0
                                                  and applied once the load check has passed,
                                                  RUN is set, a second commit applied at the
                                                  second frame boundary moves channel 1 from
                                                  sub-band 3 to sub-band 0, and channel 1 is
                                                  retried after channel 5
============================  ===========  =====  ===============================================

6 Limits
========

The record path is proved unbounded, at the port of the symbol engine and at
the output stream. That no channel has two jobs in flight is proved
unbounded in the issue and scheduler sets, under the credit bounds of
section 2.2.

The other properties of the issue and scheduler sets are bounded, and their
depths fall short of three frames and the commit bound (720 clocks). The
issue depth of 52 clocks reaches the first forward job, its spectrum, its
walk and the first descriptor. The scheduler depth of 50 reaches CHAN
writes, a commit and its build, rejection or immediate activation, but no
job, since writing, building and checking a plan takes about 100 clocks
from reset and its first spectrum 32 more. Job order, retry, epoch and
restart properties are therefore shown at depth only along the scripted
traces and in simulation, and ``a_commit_progress``, ``a_forward_issue``,
``a_owed_served`` and the release bounds cannot fail within these depths.

The scheduler set takes its plans through the commit path of the unit,
with the range check and the load check of the admission, so
``a_no_overrun`` covers exactly the admitted plans, under the environment
bounds of section 2. The admitted runs spend their depth on the frames of
one plan. Its first forward job starts at clock 93 at the earliest and the
next ones a slot apart, so the fifth forward job, the first that can find
all four buffers of the pool taken, claims its buffer at about clock 229,
and the sixth at about clock 259. scheduler-admitted covers the fifth
claim, and scheduler-admitted_deep runs on to clock 259, just before the
result of the sixth claim shows. The step that checks a claim takes far
longer than the others. A try to depth 262 that skipped the first 228
clocks gave no decision on clock 260, the step of the sixth claim, in
14 minutes. Neither run reaches a second commit, so a plan change under
load is not covered. In the issue set the plans bypass the admission, and
``a_no_overrun`` holds there to depth 52 for every plan.

STATUS and the events are not covered by these proofs.
