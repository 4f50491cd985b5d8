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
     - Scheduler test ``move_in_flight``. The run ``issue-scenario`` of
       ``make formal`` reaches a retry of a channel in flight along its
       scripted trace, and ``issue-flight`` proves unbounded that no channel
       has a second job in flight.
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
     - Scheduler test ``fine_freq_change``. The run ``scheduler-restart`` of
       ``make formal`` checks the restart marks to depth 280 along its
       scripted trace only, through a plan switch and the second frame.
   * - R6
     - The old plan buffer was released only when the last job of its epoch
       issued. Jobs suppressed by priming or RUN at 0 never issue, so every
       later commit failed.
     - High
     - Release on the slot timeline, with slots without a forward job
       counting as ended.
     - Scheduler test ``run_toggle_commits``. The formal progress bound of
       three frames lies beyond the depth of ``scheduler-bmc`` (72 clocks),
       so it is checked only along the trace of ``scheduler-scenario`` in
       ``make formal-deep``.
   * - R7
     - The formal build kept full-size time, so no proof reached a job, a frame
       boundary or a commit.
     - Medium
     - The formal build scales its time base down through parameters and takes
       priming as done.
     - ``make formal``. The cover tasks of ``issue-scenario``,
       ``scheduler-admitted`` and ``scheduler-restart`` must reach a job in
       the second frame for every active channel, a retried channel, a
       restart mark and a plan switch under load within their depths, or the
       run fails.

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

The tests of ``dv/scheduler`` and ``dv/scheduler_pool`` run in the formal
build with a scaled time base, and those of ``dv/scheduler_full`` in the full
build. Each checks against a reference in the testbench written from the
specification.

3 Later Findings
================

The weaknesses below were found in the design after the second review, and
each is fixed or, where a target is still missed, listed in the known
issues. The table gives them in the form of the findings above.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - The load check was not built, so every plan whose fields were in range
       was admitted. A plan that overloads the inverse-transform engines then
       lost forward jobs with overrun events.
     - High
     - The build runs the inverse-transform queue of the new plan against the
       spectrum pool, with the retry margin and from the active plan's
       backlog, and rejects a failing plan with reason 5.
     - ``dv/scheduler_full`` tests ``admission_directed``,
       ``admission_switch``, ``admission_margin``, ``admission_random_1`` and
       ``admission_random_2``, ``dv/scheduler_pool`` tests
       ``admission_random_1`` to ``admission_random_4`` and
       ``admission_margin``, scheduler test ``admission_running``, and
       ``dv/top_load`` tests ``admission_limit``, ``admission_fast``,
       ``admission_dense``, ``switch_limit``, ``switch_tight`` and
       ``reject_running``. The run ``scheduler-admitted`` of ``make formal``
       checks ``a_no_overrun`` over every admitted plan pair to depth 182,
       through a plan switch under load. The top-level ``a_no_overrun``
       checker runs in every top-level test whose source keeps to the checked
       rate.
   * - L2
     - Each context memory sat behind one request register. In the full build
       the context address multiplexer drove 52 macros and showed -1,914 ps
       on the bare netlist.
     - Medium
     - Every memory is split into banks of 4,096 beats (two macro rows), each
       with request registers of its own, so no address or data net drives
       more than four macros.
     - ``make synth``, in which no context endpoint is below 200 ps, and the
       top-level ``throughput`` test, whose 2,048 channels use every bank.
   * - L3
     - The carrier loop, whose frequency detector decided the phase step
       between symbols, never locked 8PSK at Es/N0 10 dB. At 16 dB, 6.25 kbaud, +200 ppm and +300 Hz it set both lock flags one
       point per symbol away from the signal, with a symbol error rate of
       0.78 (false lock).
     - High
     - Phase, frequency and lock detectors on the folded angle, a loop
       frequency that wraps within half the point spacing per symbol, a gear
       shift on lock, and a lock flag that changes after 64 records.
     - Loop tests ``lock_8psk_16``, ``no_lock_noise`` and
       ``no_lock_8psk_as_qpsk``, and symbol tests ``carrier_edges``,
       ``gear_limits``, ``fll_fast`` and ``lock_flags``. 8PSK at 10 dB still
       does not lock (``lock_8psk_10``, a known issue).
   * - L4
     - Lock-change events were reserved and never posted, so firmware saw a
       lock or a loss of lock only by polling STATUS of every channel.
     - Medium
     - The symbol engine posts one event for each lock flag that differs
       from the flag loaded at the start of the job, and the events have an
       interrupt bit of their own (``IRQ_STATUS`` bit 8).
     - Top-level test ``lock`` and register test ``irq``.
   * - L5
     - The two STATUS words were fetched by separate reads, so a job that
       ended between the reads gave words of two different jobs.
     - Medium
     - A read of ``STATUS_DATA0`` fetches both words as one snapshot, and
       fetches them again when the channel's status is stored in between.
       ``STATUS_DATA1`` returns the snapshot.
     - Register test ``status_snapshot`` and top-level test ``lock``, which
       reads STATUS back to back while the channel's jobs end.
   * - L6
     - Input ready was a register, so it stayed low in the first clock after
       reset and refused a sample that the source cannot hold back.
     - Medium
     - ``s_axis_tready`` is ``rst_n`` itself, and ``pready`` and
       ``m_axis_tvalid`` are registers gated low while ``rst_n`` is low. The
       constraints give these three paths an input budget of their own.
     - Top-level tests ``reset_ports`` and ``reset_mid`` (from a random
       start), ``reset_x`` from X and from random states (``make test4-top``) and on
       the netlist (``make gate``), and front-end test ``reset_traffic``.
   * - L7
     - The overload bit of a forward job covered the last 1,024 PFB frames,
       although the job depends on 1,047, so an overload in the oldest frames
       reached no record. A flag clear in the clock of an overloaded sample
       cleared the flag.
     - Low
     - The bit covers every PFB frame of the job's input, and an overloaded
       sample wins over a clear in the same clock.
     - Sub-band tests ``forward_jobs``, ``stream_gaps`` and ``min_spacing``,
       with overloaded frames at both edges of a job's input, front-end test
       ``overload``, and top-level tests ``input`` and ``overload``.
   * - L8
     - Each sub-band buffer bank of the full build tiled 64 macros behind one
       address net and one 64-way read multiplexer, which showed -575.8 ps on
       the bare netlist and cannot be met by buffering over a floorplan.
     - High
     - The RAM wrapper registers the request into one copy per group of at
       most 8 macros and reads through a registered tree, and the sub-band
       buffer accounts for the read latency of 5 clocks.
     - RAM wrapper tests ``random_access`` and ``back_to_back``, sub-band
       tests, top-level ``throughput``, and ``make synth``, in which no
       sub-band buffer endpoint is below +200 ps.
   * - L9
     - The carrier gear was chosen by the lock flag alone, so 8PSK at 10 dB
       slipped in the wide gear, never set the flag and never narrowed.
     - High
     - 8PSK that has not locked by symbol 320 steps through a schedule of
       gears by record count, with a cross-product FLL on the on-time and
       mid-symbol interpolants before the narrowing second-order gears.
     - Symbol tests ``acquisition_gears``, ``acquisition_settings`` and
       ``acquisition_no_fll``, loop tests
       ``lock_8psk_10_long`` and ``lock_8psk_16``. 8PSK at 10 dB still misses
       300 symbols and locks 7 of 12 cases within 5,000 (known issue).
   * - L10
     - Once the load check rejected the overloaded plan of the top-level
       overrun test, no top-level test reached a dropped forward job.
     - Medium
     - The overrun test runs an admitted plan at the load limit from a source
       23% above the rate the check allows for, with the dropped jobs,
       records, events and counters predicted by the pool model.
     - Top-level test ``overrun``.
   * - L11
     - The formal free runs stopped at 50 and 52 clocks, before the first job
       at clock 181, so no bounded run checked a job, a restart or a switch.
     - Medium
     - A shorter formal time base (slots of 22 clocks) and cover tasks that
       must reach the job, restart, retry and switch of each run.
     - ``make formal``. The free runs still reach only the first job (48 and
       72 clocks), which stands in the known issues.

4 Transmit Synthesis Path
=========================

The transmitter's plan was reviewed in the same way before its design work.
The table gives each finding with the test or run that covers it today. Where
a top-level test that the finding calls for is not written yet, the row says
so.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Slots counted in samples taken by the consumer, while the bank runs
       ahead by its FIFO level, let the bank read the first samples of a block
       from the buffer of two frames before, with no overrun posted.
     - High
     - Slots and frames count PFB frames made by the bank, and deadlines are
       checked against the bank's read position. The consumer paces the block
       only through FIFO room.
     - Top-level tests ``jitter``, ``mixed`` and ``random`` of
       ``dv/tx_top``, bit-exact with jittered and nominal consumers, and
       ``overrun``, whose consumer runs 15% faster than the bound so that the
       bank reads one block before it is complete, which is dropped with its
       event, count and interrupt. The sub-band checker asserts
       that no completed half-block is read before its inverse job has
       written it (``a_read_after_write``) and that no block begins in a
       half before the bank has read the last sample of the block there
       (``a_write_after_read``), and ``dv/tx_place`` ``late_block`` drops
       late blocks with their events. The full-load top-level test is in
       ``dv/tx_top_load``. The pool run of ``make formal`` (tx_place-prove)
       proves without a depth limit that no spectrum is added to or freed
       before its inverse job has read it. The half-block run of ``make
       formal`` (tx_subband-prove) proves without a depth limit, against the
       bank's read position, that no completed half-block is read before it
       is written and none is written while it is still being read, under
       the scheduler's issue order and lead (Transmitter Design, section
       7.2).
   * - T2
     - With the plan boundary at the bank's frame boundary, a commit that
       ended in the last lead slots gave a moved channel two jobs in one
       frame on two frequencies, and one moved the other way none.
     - High
     - The plan boundary sits on the issue timeline, at the first issue slot 0
       after the build ends, and the restart marks of the channels that the
       commit restarts are set there. Each issue slot is queued with the plan
       active at its start, so every job of an issue frame reads that
       frame's plan, also when a backlog delays it past the next boundary.
       The old plan buffer is released when no queued slot, walk or channel
       job in flight uses it, which the job issue reads from registered
       counts of queued slots and of jobs in flight for each plan buffer.
     - Scheduler test ``move_t2`` (moves both ways, with the commit ending in
       and just before the last lead slots) and the checker's
       ``a_activation_boundary`` and ``a_frame_in_turn``. The scripted trace
       of ``make formal`` (tx_scheduler-scenario, with the checker bound)
       moves a channel in flight between sub-bands at a plan boundary and
       checks one job in every frame for it. Over every job timing of the
       same register script, ``make formal-tx_scheduler-timed`` (outside
       ``make formal``) checks them to clock 166, past the move's activation
       at the first boundary and the moved channel's first job of the new
       plan. At the top level ``tx_top`` ``commits`` swaps two channels
       between slots 250 and 1 with the commit ending in the last ``TX_LEAD``
       slots of the frame, and moves a channel of slot 255 whose job is in
       flight to slot 0, and ``random`` moves channels between sub-bands
       under traffic. Every request is checked against the model and the
       output is bit-exact across each boundary.
   * - T3
     - Reset clears no RAM, so the first inverse job added an unwritten tail
       and the bank summed unwritten history. A sub-band's last channel
       leaving cut its tail off, a re-enabled one sent a ghost of the old
       burst, and a dropped block made the next add a shifted tail.
     - High
     - Tail-valid bits, a flush of the valid tail by an empty inverse job
       after a sub-band's last block, and valid bits on the bank's history,
       cleared at reset and when RUN is set. A dropped block invalidates the
       tail.
     - ``dv/tx_place`` ``overlap_add``, ``run_restart`` and ``late_block``,
       ``dv/tx_pfb`` ``run_restart``, ``dv/tx_scheduler`` ``empty_block``,
       and the top-level test ``reset_mid``, bit-exact after a reset in
       mid-traffic with every memory and register started at random values. At the top level ``tx_top`` ``commits`` and ``random``
       disable and re-enable a sub-band's only channel, and ``overrun``
       forces a drop with a consumer 15% faster than the bound and checks the
       next block bit-exact with no tail. The bank checker asserts that a MAC pass
       starts only on a written transform (``a_frame_written``) and that the
       valid bit of every slot read matches its age since the rise of RUN
       (``a_read_valid_age``). The history run of ``make formal``
       (tx_pfb-prove and tx_pfb-prove_numbers) proves without a depth limit
       that every tap of a MAC pass reads a whole transform of its own age
       and that a tap older than the rise of RUN reads as zero. Its cover
       trace sets RUN again over valid slots, and the wrap run of ``make
       formal-deep`` (tx_pfb-wrap) reads across the wrap of the history.
   * - T4
     - 64-bit records left 4 bits of sequence, so a late host or a restart
       aliased old records into the new window.
     - Medium
     - 128-bit records with a 16-bit sequence and the channel's restart
       generation, both checked against the window. A job takes the window
       when it starts, and a block written after that and before the job's
       end is sent as absent by the job. When the job's end moves the window
       past the block, the block is dropped for the window and counted, and
       otherwise the next job fetches it.
     - ``dv/tx_input`` ``misbehave`` (old generations, blocks past the
       window, duplicates, disabled channels), ``meet`` and ``late_record``,
       and the top-level ``reset_mid`` test, whose first record after reset
       is dropped and counted. At the top level ``commits`` drops a held
       record of the old generation after a modulation change, ``bursts``
       drops a held block that the window has passed, ``overrun`` drops a
       second copy of a queued block as a duplicate, and ``random`` holds,
       withholds and repeats records beside its restarts. A record written after its job has taken the
       window is dropped for the window when the job's end passes it and
       kept for the next job otherwise, so every written block is fetched by
       a job that passes it, emptied by a restart, or counted. The top-level
       ``late_record`` test sends such records under traffic and checks the
       output, the drop count, the events and STATUS against the model. The
       checker asserts that no queued block is cleared unless fetched or
       counted, and that every fetch presents exactly the blocks held at its
       job's update. ``make formal`` proves the same without a depth limit
       over every trace of records to any channel and jobs of two channels
       at 4 sub-bands and 8 channels (tx_input-prove, k-induction at depth
       8, and with jobs of four channels in ``make formal-deep``), and its
       cover trace reaches a restart, a stale record, a late block with its
       drop posted, a second job of a channel and a late queue holding two
       job ends. The top-level ``late_restart`` test holds the records of
       the old generation across restarts by a modulation and a rate change,
       sends old-generation records whose sequence numbers lie in the new
       window ahead of the new first block, and stalls one channel's host
       for more than its window before it sends the blocks it owes. Every
       old record is dropped and counted with its reason, the counters,
       events and STATUS are checked against the model, and the output
       matches it bit for bit.
   * - T5
     - On single-port macros, placement needed 256 clocks per job, a clearing
       pass cost as much as the inverse job, and the overlap-add buffer needed
       more accesses than one port has.
     - Medium
     - Even and odd bin banks with an odd read-modify-write latency,
       first-touch marks instead of clearing, and tails and completed
       half-blocks in separate macros with a small FIFO for the bank.
     - ``dv/tx_place`` ``forwarding`` and ``random_load`` at one bin per
       clock, ``dv/tx_modulator`` (every job accepted 128 clocks after the
       last), and the full-size synthesis of the transmitter
       (``make synth-tx``). At the top level ``tx_top_load`` ``throughput``
       runs 2,048 channels at 25 kbaud, one channel job per 128 clocks, with
       no underrun, dropped record, overrun or underflow and every sample
       bit-exact, and ``tx_top`` ``pool_wait`` runs walks that wait for a
       spectrum.

5 Transmit Lead and Restart
===========================

The receiver admits plans that the first transmit scheduler rejected, and a
review of its restart rule found that power control broke bursts. The lead,
the load check and the restart rule were changed, and the changed chapters
were reviewed by one reviewer with no part in the change, who worked concrete
cases through them. Rows T6 to T8 are the cases that started the change, and
rows T9 to T16 are the reviewer's.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T6
     - The receiver admits the 6.25 kHz raster (32 channels in each of
       sub-bands 64 to 127). With a lead of 4 slots a block of 32 channels
       needs 32 x 130 + 2,720 = 6,880 clocks from its slot to its last
       completed sample against a deadline of 6,112, so the transmitter
       rejected it, and consecutive slots of 36 channels needed far more.
     - High
     - A lead of 16 slots (32 PFB frames), set from the receiver's densest
       plans with at most 36 channels in a sub-band. The load check takes its
       slot and deadline from a bound on the consumer's rate (1,916 and
       27,689 clocks) and charges empty inverse jobs only where the active
       plan leaves a sub-band.
     - ``dv/tx_scheduler`` ``rx_examples`` (the receiver's examples within the
       bound, and plan B while plan A runs), ``random_bounded`` (bounded plans
       and switches that the receiver admits, against the reference and the
       RTL) and ``dense_fast``. At the top level ``tx_top_load`` ``raster``
       runs the 6.25 kHz raster of 2,048 channels bit-exact.
   * - T7
     - 51 (or 36) channels in slot 0 and one channel in each of slots 1 to 4.
       The pool model needed a fifth spectrum while slot 0's spectrum waited
       for its inverse job, and rejected a plan whose deadlines all hold.
     - High
     - A sub-band's jobs claim a spectrum before the first of them issues,
       and the walk waits while none is free. The load check models the wait
       (slot 4's block completes 5,782 clocks after its slot).
     - ``dv/tx_scheduler`` ``t7_pool_wait``, admitted with one job per channel
       in time and the walk of slot 4 seen waiting for a spectrum. At the
       top level ``tx_top`` ``pool_wait`` runs the same plan bit-exact.
   * - T8
     - A gain-only change of a channel mid-burst at 25 kbaud restarted it, so
       128 queued symbols were dropped without a count and the burst gapped
       for a frame.
     - Medium
     - Only enable, a modulation change or a rate-step change restarts a
       channel. Gain, fine frequency, bin offset, profile and sub-band changes
       apply at the plan boundary with queue and context kept. A sub-band
       change shifts the channel's samples by the slot difference, which the
       ports and registers section states.
     - ``dv/tx_scheduler`` ``restart_rule`` and the checker's
       ``a_restart_owed``. At the top level ``tx_top`` ``commits`` changes
       gain, bin offset and fine frequency mid-burst, and ``random`` changes
       gains, tunings, profiles and sub-bands beside restarts by modulation
       and rate. The channels keep their generation and window, every request
       is checked against the model, and the output is bit-exact across the
       boundary.
   * - T9
     - A commit made while stopped is checked from idle. RUN rose during its
       build, so it was applied at an issue slot 0 behind the work of the
       active plan, and with plan A before it, 36 channels in each of slots 0
       to 7 missed the deadline at slot 5 (30,196 clocks).
     - High
     - A plan checked from idle is applied only while RUN is still 0.
       Otherwise it is built again and checked from the carried state.
     - ``dv/tx_scheduler`` ``run_during_build``.
   * - T10
     - RUN fell and rose 10 clocks later with four spectra held. The first
       walk of the new run waited for them, a bounded plan missed its
       deadline by 326 clocks, and the old inverse jobs wrote the sub-band
       buffer after it had cleared its tails.
     - High
     - The scheduler grants a rise of RUN to the sub-band buffer, the bank and
       itself only when the previous run has drained, plus 8,192 clocks for
       the transform and the sub-band writes.
     - ``dv/tx_scheduler`` ``run_quick_toggle``.
   * - T11
     - A restarting plan's job that a backlog loads after the next activation
       took its restart correctly, but the two blank rules of STATUS
       disagreed and ``a_restart_of_change`` failed on the correct trace.
     - Medium
     - The blank lasts until the first job whose issue frame is at or after
       the restarting plan's activation frame has ended, and the assertion
       accepts a restart taken by that job.
     - ``dv/tx_scheduler`` ``random_1`` to ``random_6`` with the checker bound.
       No directed test builds the backlog across two activations.
   * - T12
     - After a reset of the block alone the generations and sequence numbers
       start again at the values of the run before, so a host's answer to a
       request from before the reset passes every check.
     - Medium
     - The ports and registers section makes requests from before a reset
       void, and the host must not answer them.
     - None. It is a rule for the host, and no testbench plays a host that
       breaks it.
   * - T13
     - No test drove the consumer at its bound, so a wrong deadline would have
       passed every test with about 3,000 clocks to spare.
     - Medium
     - A fast mode of the testbench's consumer that takes samples as fast as
       the bound allows.
     - ``dv/tx_scheduler`` ``t7_pool_wait`` and ``dense_fast``.
   * - T14
     - The build time under traffic was open, while the commit bound and the
       expected activation frame of the testbench used 8,512 clocks.
     - Medium
     - Each walk entry read delays the build by one clock, at most one per
       128 clocks, so a build takes at most 8,580 clocks, and the testbench
       predicts with 8,644.
     - ``dv/tx_scheduler`` ``move_t2``, whose commits end clear of the
       boundary for every build time from 8,448 to 8,644 clocks.
   * - T15
     - The three-frame commit bound had no time base, and a consumer that
       holds ``m_axis_tready`` low stops the ticks and the commit.
     - Low
     - The bound is stated in frames of the bank's timeline.
     - ``dv/tx_scheduler`` ``wait_commit`` limit of every test, counted on the
       stub's timeline.
   * - T16
     - After a restart a host that keeps its bound still answers requests of
       the old generation, which are dropped and counted, and a RUN rise with
       many channels fills the event queue with them.
     - Low
     - Set aside as a change of the input unit. The ports and registers
       section states the drops and how firmware tells them apart.
     - ``dv/tx_input`` ``misbehave`` and ``meet`` (late answers and records
       that meet a restart, dropped and counted).
