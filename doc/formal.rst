.. ============================================================================
.. formal.rst : formal proofs at the formal size
.. ============================================================================

=============
Formal Proofs
=============

The scheduler, its job issue and the record path of the output formatter are
checked with SymbiYosys on the formal build (``+define+GDC_FORMAL``), which
has 4 sub-bands and 8 channels. Its time base is scaled down and priming is
taken as done, so a slot lasts 22 clocks and a frame 88 (section 2.1). The
datapath is left out and replaced by an abstract environment. Each proof set
has one harness in ``formal/`` and one ``.sby`` file. ``make formal`` runs
every proof set and writes one line per run to ``build/results/formal.txt``,
and ``make formal-deep`` adds deeper bounded runs (section 4). The
transmitter's proof sets, which ``make formal`` runs as well, are described
in the Transmitter Design, section 7.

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

The receive scheduler is also compared with the released scheduler, in which
the commit control, the restart and blank marks and the events were its own
logic, by ``make formal-scheduler-split``. It uses eqy at the formal size, with
the other submodules and the RAM wrappers as black boxes in both designs.
With the marks written bit by bit, all 831 partitions were proved in 86 s of
CPU time with one job.

2 Environment
=============

2.1 Time Base
-------------

The formal build counts slots in clocks and starts primed, so that three
frames and a commit fit into a proof depth. Its constants are set in
``gdc_pkg`` and listed in the table, with the full build's values for
comparison.

=======================  ======  ======  =================================================
Constant                 Formal  Full    Use
=======================  ======  ======  =================================================
``SLOT_CLOCKS``          22      1,920   Slot length, 4 slots to a frame of 88 clocks
``FWD_JOB_CLOCKS``       12      1,024   Sub-band buffer reads of one forward job
``FWD_SPECTRUM_CLOCKS``  24      2,074   Forward job start to complete spectrum
``CHANNEL_JOB_CLOCKS``   2       128     Issue pacing of channel jobs
``SYMBOL_JOB_CLOCKS``    6       300     Shortest credit return after a descriptor
``ADMIT_SLOT_CLOCKS``    22      1,916   Slot length of the load check
``ADMIT_CLAIM_CLOCKS``   12      1,040   Claim time of the load check
``ADMIT_READY_CLOCKS``   32      2,120   First job time of the load check
``ADMIT_WALK_CLOCKS``    16      0       Walk restart time of the load check
``RETRY_MARGIN_H``       11      48      Retry margin of the load check, in jobs
=======================  ======  ======  =================================================

The values keep every relation that the scheduler and the load check rely on.
The relations are the following.

* A forward job is shorter than a slot (12 against 22 clocks), so that one
  forward job starts per slot and its sub-band buffer reads end before the
  next one starts.
* A spectrum takes longer than a slot (24 against 22 clocks), as in the full
  build, so that two forward jobs can be in the pool at once and the forward
  queue holds more than one job.
* The engine time that a plan can ask for in a frame, ``CHANNELS *
  ADMIT_JOB_CLOCKS + SLOTS * ADMIT_WALK_CLOCKS`` (80 clocks), is less than a
  frame (88 clocks), which the carried state of the load check needs.
* ``ADMIT_CLAIM_CLOCKS`` is ``FWD_SPECTRUM_CLOCKS - FWD_JOB_CLOCKS`` and the
  pool stand-in claims one clock later, 13 clocks after the slot start, so
  the check's claim is never late.
* ``ADMIT_READY_CLOCKS`` is ``FWD_SPECTRUM_CLOCKS + 8``. The first job of a
  walk that finds the engine idle is taken 44 clocks after the slot start and
  frees a one-job spectrum 3 clocks later, which ``ADMIT_READY_CLOCKS +
  ADMIT_JOB_CLOCKS + ADMIT_WALK_CLOCKS`` (50 clocks) covers.
* ``CHANNEL_JOB_CLOCKS``, ``SYMBOL_JOB_CLOCKS``, ``ADMIT_WALK_CLOCKS`` and
  ``RETRY_MARGIN_H`` keep their earlier values, because they follow from the
  issue pacing and the walk of the RTL, which do not scale.

2.2 Spectrum Pool
-----------------

``gdc_formal_pool`` stands in for ``gdc_spectrum_select``. It claims the
lowest free buffer when the first output of a forward job would be written,
12 clocks after the job starts, and reports ``complete`` at 24 clocks. When
no buffer is free at the claim it reports ``overrun`` and drops the job. The
last channel job of a spectrum frees its buffer ``CHANNEL_JOB_CLOCKS`` after
the descriptor is taken. The pool holds ``SPEC_POOL`` (4) buffers, except in
the admitted runs of the scheduler set, where it holds 2 and the load check is
given the same pool (``ADMIT_POOL``). With 4 buffers the 8 channels of the
formal build never fill the pool, so only 2 make the check reject for load
and let ``a_no_overrun`` test it.

2.3 Symbol Engine and Bin Selector
----------------------------------

In the free runs a credit comes back for a channel with a job in flight, at
most one per clock, no earlier than ``SYMBOL_JOB_CLOCKS`` and no later than
40 clocks after the descriptor handshake, and descriptor ready may be low for
at most 4 consecutive clocks while a descriptor waits. In the admitted runs
of the scheduler set every credit comes back exactly ``SYMBOL_JOB_CLOCKS``
after its descriptor and ready is held high, which is what the load check
assumes (Channel Scheduler and Context Manager, section 4.4.4).

The credit-hold bound of that section (``ENGINE_SLOTS *
CHANNEL_JOB_CLOCKS``, 32 clocks in the formal build), which
``a_credit_hold`` checks in simulation, has no twin in the harnesses. A
harness returns the credits itself, so the bound would only restate its own
assumption, which is wider (40 clocks) in the free runs and narrower (6
clocks) in the admitted runs.

2.4 Register Side
-----------------

Only one APB access is in progress at a time, so a COMMIT write never
overlaps a CHAN write. CHAN writes set ``ENABLE``, ``SUBBAND`` (0 to 7, so
that a commit can fail its range check) and the two low bits of
``FINE_FREQ``. Every data field of an entry takes the same path from the
shadow table to the descriptor, so these two bits stand for all of them.
Context ports, STATUS reads and the event output are tied off.

In the admitted runs of the scheduler set (``GDC_FORMAL_ADMITTED``) the
register side is scripted instead. Channels 0 to 3 are written once, in
channel order, with ``ENABLE`` and ``SUBBAND`` chosen by the solver, and one
COMMIT follows with RUN at 0. RUN is set once that commit is applied and held
at 1. Two more CHAN writes follow, each to a channel, word and fields chosen
by the solver, and then a second COMMIT, which is applied at a frame boundary
or rejected. No later access is made, so every forward job of these runs
belongs to an admitted plan. The first commit is applied at clock 77, and the
second can become active at the boundary of the second frame, at clock 168.

2.5 Record Port
---------------

The output set drives ``valid``, the record and ``job_end`` of the record
port freely, in reset as well, and ``tready`` freely. The event sources and
the event access port are tied off, since no record property depends on
them.

2.6 Plans in the Issue Set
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
``a_commit_progress``       scheduler     A commit is applied or rejected within 264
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
No buffer overrun under an admitted plan    ``a_no_overrun``                ``a_no_overrun``
                                                                            (top-level testbenches, sources
                                                                            within the checked rate)
==========================================  ==============================  =================================

Note that the simulation checks of the first property show order and
uniqueness, not that every active channel is served. That a job is owed and
paid for each active channel is shown only by the harness, and in simulation
through the record counts of the top-level tests.

4 Runs and Results
==================

4.1 Kinds of Run
----------------

A prove run is unbounded. A bounded run (bmc) checks its assertions on every
trace of its environment up to its depth, counted in clocks from reset, and
every bounded run of the issue and scheduler sets has a cover task of the
same depth (section 5), which must meet all of its covers on one trace within
that depth. ``formal/formal.mk`` runs the cover task after its bounded run and
fails the run when the cover task finds no such trace, when its depth differs
from that of the run, or when its result line cannot be read. A run that
times out (``FORMAL_TIMEOUT``, 1,500 s by default) fails.

Four kinds of bounded run are used in the issue and scheduler sets:

* A free run (bmc) leaves every input of section 2 free and checks every
  assertion except the ``a_inv_*`` assertions, which the flight runs prove.
* The admitted run (admitted) takes the register script of section 2.4 with
  free entries and checks ``a_no_overrun``.
* A scenario run (scenario) follows one scripted trace, the trace of its own
  cover task, and checks the assertions along it. It shows the assertions on
  the jobs, switches and restarts of that trace only, not on every trace. The
  issue set's scenario run checks every assertion. The scheduler set shares
  its trace among three runs, because one run with every assertion did not
  finish reliably within the deep timeout. Its scenario run checks the
  assertions other than ``a_restart_*`` and the progress assertions, and its
  restart run checks ``a_restart_*`` only.
* A progress run (progress) follows the trace of the scenario run of its set
  and checks only the progress assertions (``a_owed_served``,
  ``a_plan_released_*``, ``a_forward_issue`` and ``a_commit_progress``), to a
  depth at which each of them can fail. The depth is at least the limit of
  each assertion past the clock at which the trace first owes it something
  (section 6).

The assertions on descriptors and owed jobs are in the free runs and the
scenario runs only. Every environment tried slows to minutes per clock from
the first descriptor on when one of them is checked (section 4.3).
``a_no_overrun`` slows at each claim that can find the pool full, which with
2 buffers is every claim from the first one under load.

4.2 Results
-----------

The runs of ``make formal`` are listed below with their depth in clocks and
in frames of 88 clocks, counted from reset, and the wall time of the run and
its cover task. The times were taken with ``make -j2 formal`` beside a
deeper run and the jobs of other users, on a machine loaded about twice over.
The runs added last (issue-progress and scheduler-progress) also give their
CPU time, which on that machine was about a quarter of the wall time. The
depth given for a k-induction run is that of its induction step. The base
case is checked to the same depth, and the proof holds for every depth.

==================  ============  ===========  ================================================
Run                 Engine        Depth        Result
==================  ============  ===========  ================================================
record_fifo-prove   abc pdr       unbounded    Proved, in 243 s
record_fifo-cover   smtbmc        40           Both covers reached at clock 11, in 2 s
output-prove        abc pdr       unbounded    Proved, in 266 s
issue-bmc           abc bmc3      48 (0.5)     No failure, in 247 s, covers met by clock 45
                                               in 24 s
issue-scenario      abc bmc3      150 (1.7)    No failure along the scripted trace, in
                                               602 s, covers met by clock 148 in 52 s
issue-progress      abc bmc3      260 (3.0)    No failure of the progress assertions along
                                               the scripted trace, in 382 s (100 s of CPU
                                               time), covers met by clock 148 in 66 s
issue-flight        smtbmc        8            ``a_one_in_flight`` and ``a_inv_*`` proved,
                    bitwuzla                   unbounded, in 55 s
scheduler-bmc       abc bmc3      72 (0.8)     No failure, in 408 s, covers met by clock 70
                                               in 43 s
scheduler-flight    smtbmc        8            ``a_one_in_flight`` and ``a_inv_*`` proved,
                    bitwuzla                   unbounded, in 83 s
scheduler-admitted  smtbmc        182 (2.1)    No failure of ``a_no_overrun``, in 707 s,
                    yices                      covers met by clock 180 in 144 s
scheduler-restart   abc bmc3      280 (3.2)    No failure of ``a_restart_*`` along the
                                               scripted trace, in 200 s, covers met by
                                               clock 257 in 112 s
==================  ============  ===========  ================================================

The longest run is scheduler-admitted, 851 s with its cover task, so ``make
-j8 formal`` takes about 15 minutes of wall time on such a machine.

``make formal-deep`` runs the deeper bounded runs, which take too long for
every merge and are not part of ``make formal``. Its timeout is
``FORMAL_DEEP_TIMEOUT`` (3,600 s by default), and it writes
``build/results/formal-deep.txt``. Its runs are listed below, with the wall
time of each on the same machine.

=======================  ========  ===========  ================================================
Run                      Engine    Depth        Result
=======================  ========  ===========  ================================================
scheduler-admitted_deep  smtbmc    226 (2.6)    No failure of ``a_no_overrun``, in 1,258 s,
                         yices                  covers met by clock 180 in 58 s
scheduler-scenario       abc bmc3  280 (3.2)    Time-out at 3,600 s with clock 230 reached,
                                                no failure up to it
scheduler-progress       abc bmc3  380 (4.3)    No failure of the progress assertions along
                                                the scripted trace, in 2,463 s (696 s of CPU
                                                time), covers met by clock 257 in 326 s
=======================  ========  ===========  ================================================

With every assertion, scheduler-scenario once passed in 3,367 s. It now
leaves the restart and progress assertions to scheduler-restart and
scheduler-progress, and still slows to over a minute per clock past clock
190. It is listed in the known issues with the clock that it reached.
``make formal-deep`` also runs the transmitter's symbol input proof with jobs
to four channels (tx_input-prove_four) and the synthesis bank's history
through its wrap (tx_pfb-wrap), which the Transmitter Design, section 7.4,
describes. ``make formal-tx_scheduler-timed`` checks the transmit scheduler
over every job timing of its register script with a limit of 7,200 s of CPU
time (``FORMAL_LONG_TIMEOUT``), outside both targets.

4.3 Tries Without a Result
--------------------------

The tries below, on the time base of section 2.1, gave no result within the
time shown and are not part of either target.

==========================================  ============  ====================================
Try                                         Engine        Outcome
==========================================  ============  ====================================
Issue set, every assertion, free inputs     abc bmc3      Depth 43 in 59 s, slowing by about
                                                          8 s a clock
Issue set, every assertion, RUN held at 1,  smtbmc        Depth 51 in 3 minutes, at the first
one reload, one credit delay, ready high    yices         descriptors
The same                                    smtbmc        Depth 33 in 84 s
                                            bitwuzla
The same                                    abc pdr       No decision in 3 minutes
The same environment, ``a_no_overrun``,     smtbmc        Depth 53 in 2.5 minutes, at the
``a_plan_*`` and ``a_owed_*``               yices         first descriptors
The same environment, ``a_no_overrun``      smtbmc        Depth 127 in 160 s, then no
alone                                       yices         decision on clock 127, the sixth
                                                          claim, in 9 minutes
Admitted run with all 8 channels written    smtbmc        Depth 98 in 290 s
first, every assertion                      yices
The same, ``a_no_overrun`` with             smtbmc        Depth 129 in 524 s
``a_forward_*``, ``a_activation_boundary``  yices
and ``a_commit_progress``
The same, ``a_no_overrun`` alone            smtbmc        Depth 162 in 467 s
                                            yices
Issue set, free run, the descriptor         abc bmc3      Depth 48 in 104 s of CPU time,
carrying only the two signature bits and                  against 110 s without the cut
the plan read stages cleared in reset
(1,528 latches against 2,016)
Scheduler set, free run, the table reads    abc bmc3      Depth 72 in 157 s of CPU time
keeping only ``ENABLE``, ``SUBBAND`` and                  (569 s wall). The restart run took
the signature (3,283 latches against                      90 s of CPU time
4,907)
Issue set, order, frame, list and room      abc pdr       2 of 37 assertion instances proved
assertions with the ``a_inv_*``                           in 18 minutes, no decision on the
assertions, descriptor cut as above                       others
Issue set, ``a_owed_served`` alone, free    abc bmc3      Depth 148 in 31 s, then no decision
inputs                                                    on clock 149, the first at which it
                                                          can fail, in 11 minutes
Issue set, ``a_job_owed``, ``a_job_frame``  smtbmc        Base case holds to 12. The induction
and ``a_job_spectrum`` with the             yices,        step fails in 51 s at the list-stage
``a_inv_*`` assertions and two new          depth 12      invariant, which needs invariants on
invariants that tie the descriptor, the                   the walk in progress and the walk
issue queue and the entry and list read                   queue in turn
stages to the channel's oldest owed job
==========================================  ============  ====================================

The last try writes the invariants named at the end of this section for the
read stages only. The owed jobs of a channel are also bounded only by timing (a
channel owed two jobs must be paid before its sub-band completes again), so
that ``a_owed_room`` and with it the order assertions need timing invariants
on the pool and the walk as well, which were not written.

The cut of the entry fields made the models smaller but no run faster,
because the engines drop the bits that no assertion reads on their own, and
it was not kept. The scripted runs meet no conflict in the solver, so their
time goes into the size of the unrolled model rather than into search.

The tries below were made on the earlier time base (slots of 30 clocks,
spectra of 32) and are kept for the engines and the assertions they show.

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
=================================  ===============  ==================================

The induction steps of the order and frame assertions fail from states in
which the unit holds a descriptor, a decision or a walk that the harness
does not owe, or owes a job that no queue of the unit holds. An inductive
proof needs invariants that tie each owed job of the harness to the walk
queue, the walk in progress (its position, its read pipeline and its
deferred channels) and the plan buffer it reads, and the plan buffer in use
to the unit's count of outstanding forward jobs. These invariants are not
written. ``a_activation_boundary`` would need the same invariants, since an
immediate activation is allowed only while the harness owes no job.
``a_one_in_flight`` needs none of them, because the in-flight mark is set at
the decision and held until the credit, whatever the walk did.

5 Covers
========

The record FIFO covers are ordinary cover statements, run in cover mode.

In the issue and scheduler sets every cover is a cover statement in the
harness and a bit of a sticky register. A cover task drives a script in
place of the free inputs and asserts that not every cover of its set has
been met (``a_reach_covers``), with every other assertion removed. It passes
when abc bmc3 finds the trace that breaks this assertion within the depth of
its run (``expect fail``). The script keeps within the environment of its
run, so the trace is one that the run explores, and the run therefore reaches
each of its covers. A script, rather than free inputs, lets the engine find
a trace of 280 clocks in about a minute.

The scripts are the following. In the issue set, channels 1 and 5 are
enabled, channel 1 in the sub-band of slot 3 and channel 5 in that of slot 0,
RUN is held at 1, the inactive buffer is loaded at clock 40 with channel 1
moved to the sub-band of slot 0, the switch takes effect at the second frame
boundary, and every credit comes back 24 clocks after its descriptor. In the
free run of the scheduler set, channel 1 is written and committed with RUN at
0. In the admitted and scenario runs of the scheduler set, channel 0 is placed
in slot 0, channel 1 in slot 1 and channels 2 and 3 in slot 2, and the second
commit moves channel 1 to slot 0 and changes the ``FINE_FREQ`` bits of
channel 0.

The covers, the runs that carry them and the clock at which each trace meets
them are listed below.

==========================  =====================  =====  ==============================================
Cover                       Runs                   Clock  Event
==========================  =====================  =====  ==============================================
``c_job_paid``              issue-bmc              45     A descriptor pays an owed job
``c_switch_owed``           issue-scenario,        90     A plan switch at a frame boundary while the
                            issue-progress                old plan still owes work
``c_retry_in_flight``       issue-scenario,        147    A channel passed over while its job of the
                            issue-progress                old plan is in flight is retried
``c_second_frame``          issue-scenario,        148    Every channel enabled in the plan of the
                            issue-progress                second frame has been paid a job of it
``c_commit_applied``        scheduler-bmc          70     A commit is applied
``c_claim_full``            scheduler-admitted,    114    A claim under an admitted plan takes the last
                            scheduler-restart,            free buffer, so that all buffers are busy
                            scheduler-scenario,
                            scheduler-progress
``c_restart_taken``         scheduler-admitted,    122    A job takes an owed restart mark
                            scheduler-restart,
                            scheduler-scenario,
                            scheduler-progress
``c_switch_admitted``       scheduler-admitted,    168    The second admitted plan becomes active at a
                            scheduler-restart,            frame boundary while work is outstanding
                            scheduler-scenario,
                            scheduler-progress
``c_commit_in_flight``      scheduler-admitted,    168    A commit is applied with RUN at 1 and jobs in
                            scheduler-restart,            flight
                            scheduler-scenario,
                            scheduler-progress
``c_claim_after_switch``    scheduler-admitted,    180    A claim of the new plan after that switch
                            scheduler-restart,
                            scheduler-scenario,
                            scheduler-progress
``c_second_frame``          scheduler-restart,     257    Every channel enabled in the plan of the
                            scheduler-scenario,           second frame has been paid a job of it
                            scheduler-progress
==========================  =====================  =====  ==============================================

A claim that finds all buffers busy is an overrun, which an admitted plan
must never cause, so ``c_claim_full`` covers the tightest claim that the load
check allows, the one that takes the last free buffer. The
scheduler-admitted_deep run carries the covers of scheduler-admitted.

6 Limits
========

The record path is proved unbounded, at the port of the symbol engine and at
the output stream. That no channel has two jobs in flight is proved
unbounded in the issue and scheduler sets, under the credit bounds of
section 2.3.

The other properties of the issue and scheduler sets are bounded. Over every
trace of their environments, the assertions on descriptors and owed jobs
hold to the first job of the first frame (issue-bmc, 48 clocks) and to the
first commit applied with RUN at 0 (scheduler-bmc, 72 clocks), and no job,
second frame, restart or plan switch is reached there. The jobs of the second
frame, the retry of a channel in flight, the restart marks and the plan
switch are checked along the scripted traces of the scenario and restart
runs only (issue-scenario and scheduler-restart in ``make formal``,
scheduler-scenario in ``make formal-deep``), and in simulation. Two tries
to go further over every trace are listed in section 4.3. Cutting the entry
fields that no property reads out of the cone removed a quarter to a third
of the latches but did not make the free runs faster, and an inductive
proof still lacks the invariants that tie each owed job to the walk queue,
the walk in progress and the plan buffer, and the timing invariants that
bound how many jobs a channel is owed.

The progress assertions cannot fail within the depths of the free runs, and
``a_owed_served`` alone gave no decision on clock 149 of the issue set, the
first at which it can fail. They are checked along the scripted traces by
the progress runs, to depths at which each of them can fail. In the issue
trace the first job is owed at clock 29 and the first inactive plan
buffer is busy from clock 91, so ``a_owed_served`` (120 clocks) and
``a_plan_released_*`` (160 clocks) can fail within the 260 clocks of
issue-progress. In the scheduler trace RUN rises at clock 78, the first
job is owed at clock 106 and the second commit is requested at clock
84 with RUN at 1, so ``a_forward_issue`` (after 120 clocks of RUN),
``a_owed_served`` (160 clocks) and ``a_commit_progress`` (264 clocks) can
fail within the 380 clocks of scheduler-progress.

``a_no_overrun`` is checked over every admitted plan pair of the admitted
run, with 2 buffers, to 182 clocks in ``make formal``. That depth reaches
the second plan becoming active at the frame boundary while work of the
first is outstanding (clock 168) and the first claim of the new plan (clock
180). The deep run takes it to 226 clocks, through the claims of slots 1
and 2 of the new plan's first frame. The first plan of the admitted run has
up to 4 channels, and the second commit changes at most two entries. The run follows the credit and ready timing that the load check
assumes (section 2.3), so later credits and held-off descriptors are not
covered by it. In the issue set the plans bypass the admission, and
``a_no_overrun`` holds there to depth 48 for every plan.

STATUS and the events are not covered by these proofs.
