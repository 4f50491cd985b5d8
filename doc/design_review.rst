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

=====  ==========================================  ========  ==========================================  ==========================================
Row    Failing case                                Severity  Fix                                         Covered by
=====  ==========================================  ========  ==========================================  ==========================================
R1     All 2,048 channels at 8 per sub-band. With  High      Forward jobs start at their slot and never  No covering test yet. The full-load
       the pool buffer claimed at job start and               wait. The 1,024-point output is written     throughput test is planned at the top
       the spectrum reordered first, every second             bit-reversed straight into the pool, which  level.
       forward job slipped until a sub-band                   is claimed at the first write. Pool of 4
       missed its deadline.                                   buffers.
R2     A contiguous 12.5 kHz raster needs 16       High      Slots in bit-reversed sub-band order.       No covering test yet. The load check is
       channels per sub-band, and a fixed cap of              Admission runs the inverse-transform queue  not built.
       14 rejected it.                                        against the pool instead of a cap.
R3     A commit moves the last channel of the      High      A channel still in flight is passed over    Scheduler testbench, see section 2.
       last slot's sub-band to the first place of             and retried after the rest of its list.
       slot 0's sub-band. Strict list order held              Admission keeps a margin for one retry.
       13 jobs behind its in-flight old job and
       the next spectra overran.
R4     Reset in mid-traffic left the old plan in   High      After reset there is no active plan and     Scheduler testbench, see section 2.
       RAM, so jobs ran from it after RUN while               both plan buffers are free. The first
       CHAN read all disabled, and a recommit                 commit compares against an all-disabled
       restarted nothing.                                     plan.
R5     The restart bit was the plan's changed      High      A restart-pending bit per channel, set at   Scheduler testbench, see section 2.
       mark, so a changed channel restarted in                activation and cleared when the channel's
       every frame and never locked.                          next job issues.
R6     The old plan buffer was released only when  High      Release on the slot timeline, with slots    Scheduler testbench, see section 2.
       the last job of its epoch issued. Jobs                 without a forward job counting as ended.
       suppressed by priming or RUN at 0 never
       issue, so every later commit failed.
R7     The formal build kept full-size time, so    Medium    The formal build scales its time base       No proof runs yet. The scaled time base is
       no proof reached a job, a frame boundary               down through parameters and takes priming   in the package.
       or a commit.                                           as done.
=====  ==========================================  ========  ==========================================  ==========================================

2 Second Review
===============

A second review of the plan found the cases below. Each held for the plan and
was settled in the specification.

=====  ==========================================  ========  ==========================================  ==========================================
Case   Failing case                                Severity  Fix                                         Covered by
=====  ==========================================  ========  ==========================================  ==========================================
S1     A late old-plan job of the last slot        High      The restart bit is copied and cleared only  Scheduler testbench, see below.
       issues after activation and consumes the               by a job whose frame number is at or after
       restart bit, so the new configuration                  the activation frame.
       never restarts.
S2     Two plans that each pass admission overrun  High      The load check runs the queue across the    Not built. The load check is pending and
       the pool at the switch and drop an                     switch from the active plan's backlog and   the case is in the test plan.
       unchanged channel's frame.                             rejects such a commit.
S3     RUN off and on resumes channels from stale  High      RUN from 0 to 1 sets restart-pending for    Scheduler testbench, see below.
       contexts with no restart flag and a                    every enabled channel of the active plan.
       rotated carrier.
S4     STATUS shows the old configuration's lock   Medium    STATUS reads zero for a changed channel     Scheduler testbench, see below.
       after a retune, or forever after a channel             until its first new job stores status, and
       is disabled.                                           while the channel is disabled.
=====  ==========================================  ========  ==========================================  ==========================================
