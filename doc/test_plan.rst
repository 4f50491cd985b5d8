.. ============================================================================
.. test_plan.rst : verification plan and cover points
.. ============================================================================

=========
Test Plan
=========

1 Approach
==========

The block has one transaction-level reference model in Python
(``dv/model``). It is bit-exact in fixed point from the input samples to the
records and has a double-precision twin on ``numpy.fft`` and
``scipy.signal``. The model and the top-level tests are written from the
specification by verifiers who do not read the RTL. Where model and RTL
disagree, the specification decides which one is fixed.

The FFT engine, the scheduler and the symbol engine have testbenches of their
own. The other units have unit testbenches that compare against the model.
The top-level testbench drives the flat ports with an ADC model, an APB4
driver whose offsets come from the register header through DPI-C, and a
record consumer with random ready, and it checks every record against the
model. A bound monitor compares the matched-filter output at the input of the
conditioning unit against the model per job.

Every testbench runs with assertions on, on fixed seeds, and has a cycle
watchdog. ``make test`` builds each testbench once with Verilator and runs its
tests in parallel.

2 Unit Tests
============

The table lists the unit tests and what each covers.

=====================  ==============================================================
Testbench              Cases
=====================  ==============================================================
``dv/fft``             Impulses, a tone in every bin, full-scale and low-level
                       random, back-to-back transforms, random input gaps and the
                       flush after the last transform, for the 256-point inverse,
                       1,024-point forward and 128-point inverse instances
``dv/pfb``             Folds against the model with 7 and 8 clock input cadence,
                       MAC budget, input overflow burst, overload detection, RUN
                       stop and restart, coefficient write refused while running
``dv/subband``         Rotation of odd sub-bands, forward-job windows oldest first,
                       job start within one PFB frame of its slot, no overwrite
``dv/spectrum``        Windows wrapping past bin 0 and past bin 1,023, odd and even
                       bin shifts in odd and even frames, every profile, 1 to 16
                       jobs on one spectrum, back-to-back jobs, pool overrun,
                       profile reads within their bound during 200 back-to-back jobs
``dv/condition``       NCO mix with positive and negative fine frequency, 0, 1 and 2
                       half-bands, restart, context continuity across jobs
``dv/scheduler``       Job order and descriptors, the design-review cases R3 to R6,
                       the second-review restart and status cases, refused writes
                       while a commit is pending, range-check order, commits while
                       running checked against the admission model
``dv/scheduler_pool``  The scheduler testbench with a load-check pool of one buffer
                       and a margin of 30 jobs, so that the formal build reaches
                       rejections: 480 random commits near the limit from idle and
                       running starts, and rejections for the margin alone
``dv/scheduler_full``  The scheduler testbench in the full build: the examples of
                       the load-check description, both rasters, the throughput
                       plan, limit pairs one job apart, the switch pair under
                       traffic, rejections for the margin alone, 42 random commits
``dv/symbol``          Records of several channels at 6.25, 12.5 and 25 kbaud with
                       0, 1 and 2 half-bands, restart jobs, all 16 slots in use
``dv/output``          FIFO full with drops counted per channel and globally, random
                       ready, reset in mid-traffic, event queue full and lost flag
``dv/regs``            Every register, ``PSLVERR`` cases, partial strobes, wait
                       states, an access in the first cycle after reset, ``irq``
=====================  ==============================================================

3 Top-Level Tests
=================

The table lists the top-level tests. Each runs a few frames after priming.

=====================  =========================================================
Test                   Stimulus and check
=====================  =========================================================
``firmware_example``   One QPSK channel at 12.5 kbaud with one half-band, opened
                       by the firmware sequence of the interface section
``odd_odd``            Odd sub-band with an odd bin offset, and even with even
``wrap``               Windows that wrap past bin 0 and past bin 1,023
``mixed16``            16 channels over several sub-bands with mixed rates and
                       half-band counts
``reset_mid``          Reset in mid-traffic, then an APB access and an input
                       sample in the first cycle after reset
``reset_random``       The same from a random initial state
``reset_x``            The same from X in the four-state simulator, with every
                       control output known after reset
``throughput``         All 2,048 channels at 25 kbaud with random ready on half
                       the cycles, four frames after fill, no sample dropped and
                       no record lost
``admission_limit``    A plan grown to the admission limit, 6 channels in every
                       sub-band and a burst across the frame boundary, four
                       frames with no overrun and every record bit-exact
``admission_fast``     The same from a source 0.2% fast, the fastest that the
                       load check allows for
``admission_dense``    All 2,048 channels in four adjacent slots, which the load
                       check admits, with no overrun and every record bit-exact
``raster``             The contiguous 12.5 kHz raster (16 channels in each of 128
                       sub-bands), admitted, with every record bit-exact
``reject_running``     A commit one job beyond the limit under traffic, rejected
                       with reason and channel in ``COMMIT_STATUS`` and the
                       event, every record bit-exact
``switch_limit``       Plan A of the switch pair, then a plan at the limit from
                       its backlog that moves its channels, applied under
                       traffic with no overrun and every record bit-exact
``switch_tight``       Channels whose walk ends just before the boundary move to
                       the front of slot 0 in a plan at the limit, which carries
                       no margin, with no overrun and every record bit-exact
=====================  =========================================================

4 Target Measurements
=====================

The stated targets are measured as follows.

==============  ========================================  =======================
Target          Measurement                               Make target
==============  ========================================  =======================
Selectivity     64 tone positions beyond the band edge,   ``make model-measure``
                75 dB below an in-channel tone            (model), top-level
                                                          monitor (RTL)
Accuracy        -50 to -6 dBFS, fixed point against the   ``make model-measure``
                double twin, 55 dB                        (model), top-level
                                                          monitor (RTL)
Throughput      ``throughput`` test                       ``make test``
Loops           Lock within 300 symbols, QPSK BER within  symbol-engine
                0.5 dB of theory at 1e-3                  testbench
==============  ========================================  =======================

5 Cover Points
==============

The cover points below are collected as SystemVerilog cover properties in the
checkers and the testbenches.

===================================  ===========================================
Cover point                          Where
===================================  ===========================================
Odd sub-band in an odd PFB frame     sub-band buffer checker
Odd bin shift in an odd frame        spectrum select checker
Window wrapping past bin 0           spectrum select checker
Window wrapping past bin 1,023       spectrum select checker
Farrow skip at the offset limit      symbol engine checker
Farrow stuff at the offset limit     symbol engine checker
Commit while the channel's previous  scheduler checker
job is in flight
Retried channel                      scheduler checker
Restart job after a change           scheduler checker
Pool buffer overrun                  spectrum select checker
Profile access held off by a window  spectrum select checker
ADC overload burst, AGC recovery     front end checker, symbol engine testbench
Record FIFO full                     output checker
Event queue full                     output checker
===================================  ===========================================

6 Second-Review Cases
=====================

The plan was reviewed a second time after the first fixes. Each case below
has a directed test or a rule in the specification.

=====  =======================================================  ====================
Case   Check                                                    Where
=====  =======================================================  ====================
1      A late old-plan job of the last slot does not consume    ``dv/scheduler``
       the restart bit of a changed channel
2      The admission check runs the queue across the switch     ``dv/scheduler_full``,
       and rejects a commit that would overrun the pool         ``dv/top_load``
3      RUN from 0 to 1 restarts every enabled channel           ``dv/scheduler``
4      STATUS reads zero after a change until the first new     ``dv/scheduler``
       job stores status, and while a channel is disabled
=====  =======================================================  ====================

7 Mutants
=========

Thirty one-line faults are planted on purpose in copies of the RTL, drawn
across the units and listed with their tests in the mutant table of the
testbench folder. The table gives the outcome of the last run of ``make
mutants``.

=====================================  =======================================
Outcome                                Mutants
=====================================  =======================================
Killed by their test                   M01, M03, M04, M08, M09, M11, M12, M14,
                                       M18, M19, M21, M24, M25, M26, M29, M30,
                                       M31, M32, M33
Proved equivalent by eqy               M16, M22, M23, M27
Argued equivalent, not proved          M02, M06, M07, M13, M20
Waived with a reason                   M10, M15
=====================================  =======================================

The five argued survivors stand in the known issues until a proof or a test
settles them.
