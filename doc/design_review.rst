.. ============================================================================
.. design_review.rst : review findings and their coverage
.. ============================================================================

=============
Design Review
=============

1 Findings
==========

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults that they could
show. Every finding was accepted and the plan was fixed. The table gives each
finding with the test or run that covers it today.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - All 2,048 channels at 8 per sub-band. With the pool buffer claimed at
       job start and the spectrum reordered first, every second forward job
       slipped until a sub-band missed its deadline.
     - High
     - Forward jobs start at their slot and never wait. The 1,024-point output
       is written bit-reversed straight into the pool, which is claimed at the
       first write. Pool of 4 buffers.
     - Top-level ``throughput`` tests of ``dv/top`` and ``dv/top_load``, whose
       plan of 8 channels in every sub-band is admitted and runs with no
       overrun. ``dv/top_load`` ``admission_limit`` runs a plan grown to the
       admission limit across the frame boundary for four frames with no
       overrun and every record bit-exact, and ``reject_running`` rejects the
       plan one job beyond it under traffic. ``dv/scheduler_full``
       ``admission_directed`` checks limit pairs one job apart against the
       model.
   * - R2
     - A contiguous 12.5 kHz raster needs 16 channels per sub-band, and a fixed
       cap of 14 rejected it.
     - High
     - Slots in bit-reversed sub-band order. Admission runs the
       inverse-transform queue against the pool instead of a cap.
     - ``dv/scheduler_full`` ``admission_directed`` admits both rasters and
       rejects plans one job beyond the limit with reason 5 and the offending
       channel, against the model. ``dv/top_load`` ``raster`` runs the
       contiguous 12.5 kHz raster through the whole chain with every record
       bit-exact. The 6.25 kHz raster is checked for admission only.
   * - R3
     - A commit moves the last channel of the last slot's sub-band to the first
       place of slot 0's sub-band. Strict list order held 13 jobs behind its
       in-flight old job and the next spectra overran.
     - High
     - A channel still in flight is passed over and retried after the rest of
       its list. Admission keeps a margin for one retry.
     - Scheduler test ``move_in_flight``. The formal run ``issue-bmc`` finds no
       second job in flight and no pool overrun to depth 52.
   * - R4
     - Reset in mid-traffic left the old plan in RAM, so jobs ran from it after
       RUN while CHAN read all disabled, and a recommit restarted nothing.
     - High
     - After reset there is no active plan and both plan buffers are free. The
       first commit compares against an all-disabled plan.
     - Scheduler test ``reset_mid_traffic`` and top-level ``reset_mid``.
   * - R5
     - The restart bit was the plan's changed mark, so a changed channel
       restarted in every frame and never locked.
     - High
     - A restart-pending bit per channel, set at activation and cleared when
       the channel's next job issues.
     - Scheduler test ``fine_freq_change``. The formal property of exactly one
       restart job per change is not run, because the formal harness ties the
       restart marks off.
   * - R6
     - The old plan buffer was released only when the last job of its epoch
       issued. Jobs suppressed by priming or RUN at 0 never issue, so every
       later commit failed.
     - High
     - Release on the slot timeline, with slots without a forward job
       counting as ended.
     - Scheduler test ``run_toggle_commits``. The formal progress bound of
       three frames lies beyond the depth of the bounded run.
   * - R7
     - The formal build kept full-size time, so no proof reached a job, a frame
       boundary or a commit.
     - Medium
     - The formal build scales its time base down through parameters and takes
       priming as done.
     - ``make formal``. The reach runs show a commit, two frame boundaries and
       a retried channel.

2 Second Review
===============

A second review of the plan found the cases below. Each held for the plan.
Every case is fixed in the design.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A late old-plan job of the last slot issues after activation and
       consumes the restart bit, so the new configuration never restarts.
     - High
     - The restart bit is copied and cleared only by a job whose frame number
       is at or after the activation frame.
     - Scheduler test ``late_restart``.
   * - S2
     - Two plans that each pass admission overrun the pool at the switch and
       drop an unchanged channel's frame.
     - High
     - The load check runs the queue across the switch from the active plan's
       backlog and rejects such a commit.
     - ``dv/scheduler_full`` ``admission_switch`` rejects the pair under
       traffic and admits each plan from an idle start. ``admission_margin``
       of ``dv/scheduler_full`` and ``dv/scheduler_pool`` rejects commits for
       the retry margin alone and admits their twins without a move.
   * - S3
     - RUN off and on resumes channels from stale contexts with no restart flag
       and a rotated carrier.
     - High
     - RUN from 0 to 1 sets restart-pending for every enabled channel of the
       active plan.
     - Scheduler test ``run_restart``.
   * - S4
     - STATUS shows the old configuration's lock after a retune, or forever
       after a channel is disabled.
     - Medium
     - STATUS reads zero for a changed channel until its first new job stores
       status, and while the channel is disabled.
     - Scheduler test ``status_blank``.

The scheduler tests run in the formal build with a scaled time base, against a
reference in the testbench written from the specification.
