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

The top-level testbenches also carry a concurrent twin of the scheduler
property ``a_no_overrun``. It is bound to the ``pool`` port of
``gdc_spectrum_select`` and fails on any ``overrun`` pulse in every test
whose source keeps to the rate that the load check allows for. Only the
fast-source test ``overrun`` turns it off, and counts the pulses against the
model instead.

Every testbench runs with assertions on, on fixed seeds, and has a cycle
watchdog. ``make test`` builds each testbench once with Verilator and runs its
tests in parallel.

2 Unit Tests
============

The table lists the unit tests and what each covers.

=====================  ==============================================================
Testbench              Cases
=====================  ==============================================================
``dv/ram``             The single-port RAM wrapper with the macro models: a
                       distributed full-size sub-band bank (64 macros), a
                       distributed and a plain 256x32 tiling of two columns, and
                       two flop arrays, each read checked against a reference
                       at exactly ``ram_read_latency``, with random and
                       back-to-back reads and writes
``dv/fft``             Impulses, a tone in every bin, full-scale and low-level
                       random, back-to-back transforms, random input gaps and the
                       flush after the last transform, for the 256-point inverse,
                       1,024-point forward and 128-point inverse instances, and
                       the value tests with ties to even on the receiver's
                       256-point set and the transmitter's 1,024-point set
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
                       0, 1 and 2 half-bands, restart jobs, all 16 slots in use,
                       zero input (frequency wrap), a signal lost after lock (flag
                       cleared after the dwell), gear shifts of 24 and more, a
                       carrier threshold whose 8PSK set level is 0, and overload
                       bursts 42 dB above the signal with the AGC gain back within
                       0.25 of its level before the burst
``dv/output``          FIFO full with drops counted per channel and globally, random
                       ready, reset in mid-traffic, event queue full and lost flag
``dv/regs``            Every register, ``PSLVERR`` cases, partial strobes, wait
                       states, an access in the first cycle after reset, ``irq``,
                       front-end flags set in the clock of their clear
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
``reset_mid``          Random inputs from a random initial state, then a reset,
                       a run and a reset in mid-traffic, then an APB access and
                       an input sample in the first cycle after reset
``reset_x``            The same from X in the four-state simulator, with every
                       control output known after reset
``throughput``         All 2,048 channels at 25 kbaud with random ready on half
                       the cycles, four frames after fill, no sample dropped and
                       no record lost
``registers``          Every ``PSLVERR`` case of the interface section that the
                       full build can reach, strobes, ``pprot``, commit
                       rejection with reason and channel, the interrupt sources
                       of commits and of the event queue, and a queue overflow.
                       It runs on the synthesized reduced netlist as well
                       (``make gate``), with the channel numbers scaled to the
                       build
``input``              Over-range and threshold hits in overload windows, gaps
                       in ``s_axis_tvalid``, input overflow bursts, their counts,
                       flags, events and interrupts
``input_rate``         The fastest input that the interface section allows,
                       with no drop and every record checked
``retune``             The firmware example committed under traffic together
                       with a move from an odd to an even sub-band, a disable
                       and a change of a channel whose old job is in flight at
                       the boundary, with refused writes while it is pending
``drop``               Record FIFO overflow with ready held low, drops counted
                       per channel and globally, drop events, records resumed
``overload``           ADC overload burst, flagged records, overload event and
                       interrupt, AGC gain falling and recovering within the
                       bound of the design description
``lock``               Lock-set and lock-clear events and their interrupt, and
                       STATUS read back to back while a channel's jobs end
``overrun``            A plan at the load limit from a source 23% fast, within
                       what the input accepts, so that two forward jobs find
                       every pool buffer held. The dropped jobs, the missing
                       records, a restart carried past a dropped job, the
                       events, counter and interrupt come from a pool model
                       whose every claim holds with 32 clocks of spread
``reset_ports``        Reset with a commit pending and in a commit build, a
                       transfer set up in reset, and an access on every port in
                       the first clock after reset, first with 16 clocks of
                       ``rst_n`` low and then with one
``flag_meets_clear``   Clears of ``INPUT_OVERFLOW`` and ``ADC_OVERLOAD`` that a
                       drop or an overloaded sample meets as they reach the front
                       end: the bit reads 1 in four reads back to back, ``irq``
                       holds, no new event follows and the count keeps growing. A
                       clear that nothing meets reads 0 at once
``reset_one``          ``reset_x`` with ``rst_n`` low for one rising edge, from a
                       random initial state
``reset_irq``          An empty commit applied with every interrupt enabled, so
                       that ``irq`` is high, then one clock of reset, a read of
                       ``IRQ_STATUS`` set up in the first clock after it, ``irq``
                       low, every control register at its reset value, and a
                       commit that raises ``irq`` again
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
``two_waiting``        The plan of ``overrun`` in four groups of slots 64 apart,
                       from a source of one sample per 6.25 clocks, so that one
                       forward job of each group is dropped, and commits that
                       the range check rejects, each written so that its result
                       waits in the clock of the next overrun event. The
                       overrun event is read first and the rejection second,
                       and the records, counts and events are checked against
                       the model
``lock_target``        17 QPSK and 8PSK channels at Es/N0 10 and 16 dB with
                       +/-200 ppm, +/-300 Hz and initial timing spread over a
                       symbol, the loop registers at their reset values, for
                       ten frames from a source of one sample per 6.05 clocks.
                       Every channel sets both lock flags within 300 symbols
                       and holds them, delivers within one symbol of elapsed
                       time times rate, and every record is bit-exact
=====================  =========================================================

3.1 One-Clock Resets
--------------------

``rst_n`` is a synchronous reset with no minimum length. Every reset test
therefore also runs with ``rst_n`` low for one rising edge, as the following
table lists.

=====================  =========================================================
Testbench              Tests with one clock of reset
=====================  =========================================================
``dv/pfb``             ``reset_one``, which is ``reset_traffic`` with one clock
``dv/fft``             ``*_reset_one`` beside every ``*_reset``
``dv/subband``         ``reset_one``, which is ``reset_traffic`` with one clock,
                       also in ``dv/subband_reduced``
``dv/spectrum``        ``reset_one``, which is ``reset_mid_traffic`` with one
                       clock
``dv/condition``       ``reset_one``, which is ``reset_mid_job`` with one clock
``dv/symbol``          ``reset_one``, which is ``reset_traffic`` with one clock
``dv/scheduler``       ``reset_mid_one``, and every second reset of a script
                       (the random and admission tests, also those of
                       ``dv/scheduler_pool`` and ``dv/scheduler_full``)
``dv/output``          ``reset_mid``, whose second reset is one clock long
``dv/regs``            ``reset_mid_one``, which is ``reset_mid`` with one clock
                       (both reset with ``irq`` high), and two resets of
                       ``reset``
``dv/top``             ``reset_one``, ``reset_irq`` and ``reset_ports``
``dv/top_load``        Every reset between two phases of a test
=====================  =========================================================

``make test4-top`` runs ``top/reset_one`` from X and from three random
states in the four-state simulator, beside ``top/reset_x``. ``dv/loops``
resets only once, before its traffic, for one clock in ``lock_qpsk_16`` and
``relock_step`` and for eight in its other tests. ``dv/ram`` has no reset.

In the first clock after a reset, ``$past`` and the checkers' unreset
registers still show the state from before the reset edge. Each checker keeps
``rst_n`` delayed by one clock (``reset_done``), as the transmitter's checkers
do. An assertion that looks back (``$past``, ``$rose``, ``$fell``,
``$stable``, ``|=>`` or a sequence over several clocks) or reads an unreset
checker register is disabled while the sampled ``rst_n`` or ``reset_done`` is
low. Every other assertion is disabled only while the sampled ``rst_n`` is
low, so it is checked in the first clock after reset. The assertions that
check the state after a reset clock (for example ``a_stopped_after_reset`` of
the run control checker) have no disable condition.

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
Loops           Lock within 300 symbols, QPSK BER within  loop testbench
                0.5 dB of theory at 1e-3 (section 8)      (``make test``),
                                                          ``make model-loops``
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
ADC overload burst, AGC recovery     top-level testbench (``overload``)
Record FIFO full                     output checker
Event queue full                     output checker
Transmitter cover points             section 10.2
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

Forty-five one-line faults are planted on purpose in copies of the RTL and
listed with their tests in the mutant table of the testbench folder. Thirty
were drawn across the receive units and fifteen across the transmit units, in
each draw about half in control logic. They are deliberate test bugs and never
enter the product. A row names no line number but its file, the text of the
line that it changes and which copy of that text, counted from the top of the
file, so the row still finds its line after the RTL around it is edited. A row
whose copy is gone fails as line gone. M04, M15, M36 and M37 left the table
when their lines moved into shared modules, and M52, M53, M54 and M55 were
drawn in their units in their place. For the receive rows the table gives the
outcome of ``make mutants`` run from a clean build folder after the two-state
tests of the six units that carry mutants (fft, output, pfb, regs, scheduler
and symbol). M02, M54 and M55 were run again with ``run.py --only`` after the
scheduler's tests had passed on the product with the shared modules.

=====================================  =======================================
Outcome                                Mutants
=====================================  =======================================
Killed by their test                   M01, M03, M06, M08, M09, M11, M12, M18,
                                       M19, M21, M25, M26, M29, M30, M31, M32,
                                       M33, M34, M52, M54, M55
Proved equivalent by eqy               M02, M07, M16, M20, M22, M23, M27
Proved equivalent by SymbiYosys        M13
Waived with a reason                   M10
=====================================  =======================================

M06 is killed by ``a_gain_update_from_visit`` of the symbol-engine checker,
which requires every AGC gain update to follow a sample visit eight clocks
earlier. M13 is proved equivalent by an unbounded
proof that every held fold sum fits 33 signed bits.

Every mutant listed as equivalent has its proof run again by ``make
mutants`` whenever it survives its test, from the eqy or SymbiYosys set-up
kept with the mutants. The row passes only when that proof passes in the same
run, and it fails when the proof fails, cannot run, has no set-up or reaches
its limit of CPU time.

The transmit rows fall in five units (6 in ``tx_scheduler``, 5 in
``tx_modulator``, 2 in ``tx_pfb`` and 1 each in ``tx_input`` and
``tx_place``). None was drawn in the register file or the top level. They
were run with ``python3 dv/mutants/run.py --only`` after the tests of their
units had passed on the product in the same build folder, and their outcomes
are given in the following table.

=====================================  =======================================
Outcome                                Mutants
=====================================  =======================================
Killed by their test                   M38, M39, M40, M41, M42, M43, M44, M45,
                                       M47, M48, M49, M53
Proved equivalent by eqy               M44, M46, M50, M51
=====================================  =======================================

M41 is killed by the new assertion ``a_stopped_written`` of the
synthesis-bank checker, which requires the last sample of a drain to reach
the output FIFO before the bank reports ``stopped``. The kill of M44 depends
on the simulator, which writes a part-select past the end of a packed field
into the next field where the language drops the write, and eqy proves the
mutant equivalent under the language's rule. M53 is killed by the
testbench's check that the first tick of a run comes two clocks after the
restart. M49 spaces the
channel-job loads two clocks further apart than the product, and the new
assertion ``a_pace_range`` of the transmit scheduler checker, which holds the
pacing counter between 1 and ``TX_CHANNEL_JOB_CLOCKS``, fails on it in
``full_load``. M39 inverts the mark of a sub-band whose last block had
channel jobs, so no empty inverse job is ever queued. It is killed by
``tx_scheduler/empty_block``, which expects the empty inverse job of a
sub-band that loses its only channels after the first frame has walked it.

8 Loop Tests
============

The loop testbench drives the symbol engine with conditioned-domain samples
from its own channel simulation (raised-cosine pulse of roll-off 0.35, white
noise through the root-raised-cosine pulse, a carrier rotation and a
``rate_step`` offset) and compares every record and the final status beat of
every channel with the transaction model. The lock figures are then taken
from the records that the RTL sent. Each channel is restarted once and runs
without a gap.

The lock time of a channel is the number of the first record that carries
both the timing lock and the carrier lock flag, counted from the restart
record 0. From that record on, the decisions are cut into blocks of 128
records. For each block the testbench finds the symbol delay (0 to 23) and
the constellation rotation that match the sent symbols best. Only the delay
is searched for pi/4-QPSK and DQPSK, whose decisions are phase steps. A case
misses when any of the following holds:

* no record within the first 300 carries both flags (late lock),
* a record after the lock record lacks either flag (drop),
* the delay or the rotation of a block differs from the previous block (slip),
* a block has a symbol error rate above 0.25 at its best match (false lock).

The false-lock threshold lies well above the symbol error rate of every
modulation at 10 dB (0.087 for 8PSK) and well below that of decisions
unrelated to the sent symbols (0.5 for BPSK, 0.75 for four points and 0.875
for 8PSK). A negative case misses when any record or the final status beat
of the channel carries the carrier lock flag.

Every test also checks the number of records of each channel, including any
record that the model does not expect. A channel that carries a signal fails
when its count differs by more than one symbol from the elapsed input time
times its symbol rate. The elapsed time is the number of samples that the
testbench fed the channel divided by its sample rate (50 kHz, halved by each
half-band stage). The symbol rate is that of the signal, which is the nominal
rate of the rate column, because the stimulus applies the rate offset to
``rate_step``. Every case spans a whole number of symbols, so the expected
count is an integer whatever the initial timing phase. A noise-only channel
has no symbol rate for its timing loop to follow, so its count is printed and
not checked.

The tests are listed below. The rate columns are 25 kbaud with no half-band,
12.5 kbaud with one and 6.25 kbaud with two, and the offsets take the four
sign pairs of +/-200 ppm and +/-300 Hz. Every lock case runs for 800 symbols
and every negative case for 2,000, except ``lock_8psk_10_long``, whose late
lock limit is 5,000 symbols (``+lock_target=5000``), and the sweep cases,
which run for 480 symbols. The first sample of a case falls at a random
timing phase of a symbol, except in the sweep tests, which place it at each
of 16 phases (0, 1/16 to 15/16 of a symbol after a symbol centre).

========================  ====================================================
Test                      Cases
========================  ====================================================
``lock_qpsk_10``          QPSK at Es/N0 10 dB, 3 rate columns by 4 offsets
``lock_qpsk_16``          QPSK at 16 dB, the same 12 and one input 18 dB above
                          the AGC output level
``lock_8psk_10``          8PSK at 10 dB, 12 cases
``lock_8psk_10_long``     The 12 cases of ``lock_8psk_10`` over 5,000 symbols
``lock_8psk_16``          8PSK at 16 dB, 12 cases and one high input
``lock_bpsk``             BPSK at 10 dB, 12 cases
``lock_pi4qpsk``          pi/4-QPSK at 10 dB, 12 cases
``lock_dqpsk``            DQPSK at 10 dB, 12 cases
``sweep_8psk_16``         8PSK at 16 dB, 25 kbaud with no half-band, 16
                          timing phases by 4 offsets by 3 noise seeds,
                          192 cases
``sweep_qpsk_10``         QPSK at 10 dB, 16 phases by 4 offsets by 3 seeds
``sweep_qpsk_16``         QPSK at 16 dB, 16 phases by 4 offsets by 3 seeds
``sweep_8psk_16_12k5``    8PSK at 16 dB, 12.5 kbaud with one half-band, 16
                          phases by 4 offsets by 2 seeds, 128 cases
``sweep_8psk_16_6k25``    8PSK at 16 dB, 6.25 kbaud with two half-bands, 16
                          phases by 4 offsets by 2 seeds, 128 cases
``sweep_qpsk_10_12k5``    QPSK at 10 dB, 12.5 kbaud, 128 cases
``sweep_qpsk_10_6k25``    QPSK at 10 dB, 6.25 kbaud, 128 cases
``sweep_qpsk_16_12k5``    QPSK at 16 dB, 12.5 kbaud, 128 cases
``sweep_qpsk_16_6k25``    QPSK at 16 dB, 6.25 kbaud, 128 cases
``late_8psk_16``          8PSK at 16 dB, runs of the model's phase sweep that
                          lock late, drop a flag or set carrier lock off
                          frequency, 12 cases
``late_qpsk_10``          QPSK at 10 dB, the 2 late runs of the phase sweep
``no_lock_noise``         Noise alone at the signal level, every modulation
                          setting in every rate column, 15 channels
``no_lock_8psk_as_qpsk``  8PSK signal with QPSK configured, 10 and 16 dB,
                          24 cases
``no_lock_qpsk_as_8psk``  QPSK signal with 8PSK configured, 10 and 16 dB,
                          24 cases
``burst_after_silence``   QPSK at 30 dB after 64 symbols of noise only, 25 and
                          6.25 kbaud by 4 offsets, lock within 364 records and
                          no clear of the timing flag after its first set
``relock_step``           QPSK at 10 dB and 8PSK at 16 dB, 25 and 6.25 kbaud,
                          a carrier step of +300 Hz at symbol 3,700, 4 cases
                          of 5,000 symbols
``relock_fade``           The same 4 cases with the signal off from symbol
                          3,700 to 3,956, noise only in between
``ber``                   QPSK at Es/N0 10.30 dB, 16 channels of 2,500
                          symbols, pooled BER after lock at most 1e-3
``ber_curve``             QPSK at 8.8 to 11.8 dB, 4 channels of 20,000 symbols
                          per level, loss at 1e-3 at most 0.5 dB
========================  ====================================================

The sweep tests apply the miss rules of the lock tests. Their 480 symbols
leave at least one block of 128 records after a lock at record 300, and
each case has a noise seed of its own. Every sweep case also has a channel
that no other loop test uses. The 2,048 channels leave room for 2 seeds per
case in the 12.5 and 6.25 kbaud sweeps. The channels are listed below.

========================  ===========  ==========  =====  =====  ==============
Test                      Symbol rate  Half-bands  Seeds  Cases  Channels
========================  ===========  ==========  =====  =====  ==============
``sweep_8psk_16``         25 kbaud     0           3      192    1,000 to 1,191
``sweep_qpsk_10``         25 kbaud     0           3      192    1,200 to 1,391
``sweep_qpsk_16``         25 kbaud     0           3      192    1,400 to 1,591
``sweep_8psk_16_12k5``    12.5 kbaud   1           2      128    1,600 to 1,727
``sweep_8psk_16_6k25``    6.25 kbaud   2           2      128    1,728 to 1,855
``sweep_qpsk_10_12k5``    12.5 kbaud   1           2      128    1,856 to 1,983
``sweep_qpsk_10_6k25``    6.25 kbaud   2           2      128    256 to 383
``sweep_qpsk_16_12k5``    12.5 kbaud   1           2      128    640 to 767
``sweep_qpsk_16_6k25``    6.25 kbaud   2           2      128    768 to 895
========================  ===========  ==========  =====  =====  ==============

The late tests rebuild single runs of the phase sweep of Loop Performance,
section 1, that miss on the model. Each case keeps the sweep's modulation,
rate column, offsets, noise seed number and initial timing phase and runs for
600 symbols, as in the sweep, on a channel that no other loop test uses
(1,984 to 1,995 for ``late_8psk_16``, 2,000 and 2,001 for ``late_qpsk_10``).
The miss rules are those of the lock tests. The sweep also counts a carrier
lock flag that sets while the loop frequency is more than 364 x 2^-16 turn
per symbol (about 2 degrees per symbol) off the carrier. The testbench does
not apply that rule. It sees the loop frequency only in the context stored at
the end of each job and in the final status beat, and by the end of the job
in which the flag sets the loop can already be within the bound. Such a case
therefore misses in the testbench only through a later drop, slip or false
lock.

A relock case misses when no record before the event carries both flags, or
when the last record of the run lacks either flag. Drops, slips and false
locks are not counted, because the event is meant to clear the flags and a
fade may leave the carrier on another rotation. The relock time is the number
of records from the end of the event (``+event_end``, or ``+event_at`` for
the step) to the first record from which both flags stay set to the end of
the run, and 0 when they never cleared.

The BER reference is the closed form Q(sqrt(2 Eb/N0)), evaluated with SciPy
when the vectors are written. The same cases run on the model alone with
``make model-loops``, which prints the lock table, the negative cases, the
QPSK curve, the 8PSK cases at 10 dB over 5,000 symbols and the number of those
cases that lock within 300 symbols at carrier offsets from 0 to 300 Hz.

9 Continuous Integration
========================

9.1 Steps and Results
---------------------

CI runs ``make ci`` in a fresh clone and then merges the result files of
every step into one summary with ``dv/results.py``. Every step writes one
line per check into ``build/results``, starting with ``pass``, ``fail`` or
``known``. A failure whose key is listed in ``dv/known_issues.txt`` is
marked ``known`` in the step's own result file, and the step fails only on
the other failures. ``make ci`` therefore exits with 0 exactly when the
summary counts no failure, and the summary counts one more failure if the
two disagree. A step that does not write its result file counts as a
failure, and so does every piece that its time-out stopped (section 9.3).
The summary logic is tested by ``dv/tests/test_ci.py``, which ``make
selftest`` runs in every CI run.

The two-state tests run in two parts with coverage. The top-level
testbenches (``top_load``, ``top``, ``tx_top_load``, ``tx_loopback``,
``tx_top`` and ``loops``) write ``test.txt``, and every other testbench, a
new one included, writes ``test-units.txt``. The mutant rows and the
four-state unit runs use unit testbenches only, so they start as soon as
the unit part has ended. A new top-level testbench is added to
``TOP_BENCHES`` in the Makefile, which also keeps it out of the four-state
unit runs.

9.2 Schedule
------------

Every job count is derived from the number of cores that ``nproc`` reports,
which ``taskset`` limits, as the following table shows for N cores. Every
share is at least one job, and the proofs take at least two. On 8 cores
the proofs take four jobs, because with three they ended after the
top-level tests once those took less CPU time. On 2 cores they take two,
so that the longest proofs do not queue behind each other at the end of
the run.

=================  ==================================================  ==========
Start              Steps                                               Jobs
=================  ==================================================  ==========
At once            Proofs, the six longest first                       N/2, two or more
At once            Model and CI self-tests, lint, elaboration,         One each
                   top-level four-state resets
At once            Top-level two-state tests                           N
At once            Unit two-state tests                                N/2
Unit tests done    Mutants and four-state unit tests side by side      N/2 each
All tests done     Coverage report                                     One
=================  ==================================================  ==========

Builds start in the order of ``CI_TOP_FIRST`` and ``CI_UNIT_FIRST``, the
benches with the longest tests first, N/4 at a time, and the compiler jobs
of a build share the cores left to it. ``tx_loopback`` is built first,
because its one test is the longest piece of the run. Built fourth, it
waited for the builds of ``top_load``, ``top`` and ``tx_top_load``, and its
test started last, 101 s after its build had ended, when every test slot
was held by a test of ``top``. The tests of a testbench start as
soon as its build ends, and the model writes the vectors of a testbench
while it compiles. The longest tests, listed in ``CI_LONGEST`` and
``CI_UNIT_LONGEST``, start ahead of every other test once their testbench is
built, so that none of them is left to the end of the run. The mutant rows
with a proof start first, and the other rows take one row of each unit in
turn.

A build is verilated and compiled in two timed pieces. Verilator writes the
model in a fixed number of compiler files (``--output-groups 4``), because
by default the grouping follows the build's job count, and a mutant built
with another job count than its unit's test build then found none of its
grouped files in the compiler cache.

The simulator's run-time library is compiled at -O2 in every build, and
the per-clock code of a model is compiled at -O1 or -O2 (section 9.5) in
the testbenches whose tests take a minute or more in all. These are the
top-level testbenches, ``tx_scheduler``, ``scheduler_full``, ``subband``,
``subband_reduced`` and ``tx_place``, listed in ``LONG_BENCHES`` of
``dv/run_tests.py``. Every other testbench compiles its per-clock code
without optimisation, which cuts its build by a third
to three quarters and makes its tests three to seven times slower, and a
new testbench whose tests take longer must be added to the list. The code
that runs once, at the start of a test, is compiled without optimisation
everywhere, because at -O2 the largest such file of a top-level model took
more than ten minutes of CPU time.

Every build goes through the compiler cache in ``build/ccache`` where the
cache is installed, which CI installs. The unit testbenches that the
mutants use are built without precompiled headers, whose file differs in
every build and keeps the cache from matching any file of the model. The
mutants are then built with the same options as the tests, so that only the
files that the fault changes are compiled again. In the last run before the
fixed grouping, the first mutant build of each unit found no grouped file in
the cache and took up to 94 s of CPU time (M32 of ``symbol``). With the
grouping fixed at 4 files and the functions split (section 9.5), the builds
of M06, M18 and M33 of ``symbol`` after its test build took 8.7 to 9.8 s of
CPU time each, verilation included, with 60 of 63 compiler calls served by
the cache (``dv/mutants/run.py --coverage --only M18 M33 M06``). With the
grouping turned off they took about as long, but the test build of
``symbol`` took 127.5 s of CPU time against 76.7 s, because each of its
files then reads the headers that a precompiled header cannot hold in these
builds.

9.3 Time-outs
-------------

The limits of tests and proofs are on CPU time, which does not depend on
the load of the machine or on its number of cores. Each process of a run
may use its limit, and the run is stopped at four times the limit of wall
time in case it waits without using the CPU. Builds have a wall-clock limit
of 5,400 s for each of their two pieces. The limits are given in the next
table.

======================================  ===================================
Run                                     Limit
======================================  ===================================
Two-state test                          2,400 s of CPU time
Four-state unit test                    900 s of CPU time
Four-state top-level reset              150 s of CPU time
Proof or cover task of ``make formal``  1,500 s of CPU time
Mutant test                             600 s of CPU time
Mutant proof                            3,600 s of CPU time
Testbench build or vector generation    5,400 s
Lint, elaboration, model and CI         900 s of CPU time
self-tests, coverage report
======================================  ===================================

A run stopped by its limit fails with a result line that names the limit,
for example ``fail test top/lock stopped by its time-out of 2400 s of CPU
time, see build/top/cov/lock.log``, and its log ends with the same reason.
Such a line stays a failure where its check is a known issue, because the
run did not reach the result that the issue describes. Every stopped piece
is also recorded with exit code 124 in ``build/timing``, and the summary
adds a line for each of them, such as ``fail time-out formal proof
issue-bmc stopped by its time-out after 6000 s of wall time``, so that no
step can lose a time-out in its own result file.

9.4 Measured Time
-----------------

Every build, vector generation, test, proof and mutant is run through
``dv/timing.py``, which records its wall time and the user and system time
of its processes in ``build/timing``. ``make ci`` ends with the report of
``dv/timing.py --report`` in ``build/timing/report.txt``. It gives the CPU
time of each step, the ten largest pieces and the critical path, which is
followed back from the piece that ended last to the piece that ended last
before it started.

CI is required to finish within 30 minutes on 8 cores and within 90
minutes on 2. The last run of ``.ci/run`` (``make ci``) before the changes
of this section took 4,296 s of wall time and 21,340 s of CPU time, on an
8-core machine that other jobs also loaded. Its ten largest pieces are
listed in the following table, each with the make target that runs it
alone. The builds and tests ran with coverage, as ``make test
TEST_COVERAGE=1`` runs them.

==============================  ==========  ===========  ===================================
Piece                           CPU time s  Wall time s  Make target
==============================  ==========  ===========  ===================================
Proof of mutant M51             1,736       1,880        ``make mutants``
Build of ``tx_loopback``        1,035       1,299        ``make test``
Build of ``tx_top``             807         777          ``make test``
Build of ``top``                700         1,134        ``make test``
``tx_loopback/loopback_all``    603         726          ``make test``
Build of ``tx_top_load``        497         978          ``make test``
Vectors of ``top_load``         476         707          ``make test``
Build of ``top_load``           432         649          ``make test``
Proof ``scheduler-admitted``    394         580          ``make formal-scheduler-admitted``
``top/lock``                    348         654          ``make test``
==============================  ==========  ===========  ===================================

``python3 dv/timing.py --estimate N`` replays the pieces of the last run on
N cores, and the time report ends with the replay on 2 and on 8 cores. It follows the steps, job counts and order of ``make ci``, starts
the builds and tests longest first, and shares the cores among the running
pieces by their threads. ``--cpu 'PATTERN=SECONDS'`` sets the CPU time of
the matching pieces, to try a change before a run. Replayed on 2 cores with
the schedule of section 9.2, the run above takes 11,281 s (188 minutes),
and 9,941 s (166 minutes) with the proof of M51 at its earlier 150 s. On 2
cores the estimate stands within 20 s of the CPU time divided by two, so
only less CPU time can shorten a 2-core run, and it must fall to about
10,800 s to meet 90 minutes. On 8 cores the same run is estimated at 3,939 s,
and 2,547 s with the proof of M51 at 150 s. With the build options of
section 9.5 as well, taken as the measured 0.59 of the ``top`` build and
0.18 of the ``tx_loopback`` build, 0.66 of the other builds at -O2 and 0.45
of those at -O1, 0.6 of each mutant build, 0.94 of the tests at -O2 and 1.1
of those at -O1, the estimate is 8,734 s (146 minutes) on 2 cores and
2,211 s (37 minutes) on 8 (``python3 dv/timing.py --estimate 2 --cpu
'mutants proof M51=150' --cpu 'test-top build top=x0.59'`` and so on for
each testbench). Neither meets its target, and the rest of the CPU time lies in
the tests, the vectors and the proofs.

The run of ``.ci/run`` from a clean clone with an empty HOME after the
changes of sections 9.5 to 9.7, on an idle 8-core machine, took 1,928 s of
wall time and 13,626 s of CPU time and counted 849 checks passed and none
failed. Replayed, it takes 1,840 s on 8 cores and 6,820 s (114 minutes) on
2, so both targets are still missed, the 2-core one by 24 minutes.

A run of ``make ci`` on the next commit, with the same RTL and tests, from
a clean clone held to 2 cores of an otherwise loaded machine, took 6,521 s
(109 minutes) of wall time and 12,858 s of CPU time, and its own replay on
2 cores gives 6,437 s. It counted 848 checks passed and one failed, the CI
self-tests, whose log was not kept. The test of the CPU-time limit is the
one of them that depends on the load. Its spinning process gets a share of
the two cores with every other process at the start of the run, and the
wall-clock guard of four times the limit can stop it before it has used
its second of CPU time. That test now has a guard of 60 times its limit.

The changes of section 9.6 that followed that run were measured on single
tests and builds, not yet in a run of ``make ci``. They are taken on the
pieces of the run of 1,928 s as the measured share of the CPU time of each
top-level test, 0.83 in ``top`` (``top/odd_odd``), 0.91 in ``top_load``
(``top_load/reject_running``), 0.77 in ``tx_top`` (``tx_top/basic``) and
0.97 in ``tx_loopback`` (``tx_loopback/loopback_all``), with 0.97, the
smallest saving, for the two benches not measured, as 0.77 of every
``tx_scheduler`` test (``tx_scheduler/random_6``), and without
``top/reset_random`` and ``tx_top/random_ram``. The builds, which took 0.94
to 1.00 of their CPU time, are left at the times of the run. With the build
order and proof jobs of section 9.2, the estimate is 6,320 s (105 minutes)
on 2 cores and 1,640 s (27 minutes) on 8, with 12,626 s of CPU time. The
command is ``python3 dv/timing.py --estimate 2`` with one ``--cpu`` option
for each of these, such as ``--cpu 'test-top test top/*=x0.83'`` and
``--cpu 'test-top test top/reset_random=0'``. The 8-core estimate meets its
target, and the 2-core estimate misses it by about 900 s, so the CPU time
must still fall by about 1,800 s. With the proofs at 1.47 times their CPU
time in the run, about 1,000 s more, the estimate is 6,822 s on 2 cores and
1,880 s on 8, where the proofs then end last. With one proof job on 2 cores
it would be 7,156 s.

The run of ``.ci/run`` from a clean clone with an empty HOME after those
changes, with the new top-level tests (``top/two_waiting``,
``tx_top/random``, ``tx_top/late_restart``, ``tx_place/late_behind``) and
the new transmitter proofs, on an idle 8-core machine, took 1,832 s of wall
time and 13,260 s of CPU time and counted 861 checks passed and none
failed, with 10 known issues. Its steps took 7,471 s of CPU time for the
top-level builds, vectors and tests, 2,143 s for the proofs, 1,607 s for
the unit testbenches, 1,431 s for the mutants and 486 s for the unit runs in
the four-state simulator. The largest pieces were ``tx_loopback/loopback_all``
(813 s), the ``top`` build (713 s), the ``tx_top`` build (394 s) and the
proof ``scheduler-admitted`` (321 s). Replayed, it takes 6,638 s
(111 minutes) on 2 cores and 1,683 s on 8 (``python3 dv/timing.py
--estimate``). The 8-core run misses its target by 32 s, the 2-core replay
by 21 minutes, and the 2-core run stands 9 minutes inside the CI's limit of
120 minutes. A proof of the equivalence checker ran beside the first
minutes of that run. The run of the next commit, which changed only
documents, on the same machine with nothing else running, took 1,638 s of
wall time and 12,235 s of CPU time and counted 861 checks passed and none
failed. It meets the 8-core target and replays at 6,125 s (102 minutes) on
2 cores.

A run of ``.ci/run`` of the commit before the present acquisition, with the
timing phase sweeps at three symbol rates and the top-level lock test, on an
8-core machine with nothing else running, took 1,189 s of wall time and
8,361 s of CPU time and counted 934 checks passed and none failed, with 8
known issues. The top-level builds, vectors and tests took 4,757 s of CPU
time, the proofs 1,401 s, the unit testbenches 1,039 s and the mutants
814 s. Replayed, it takes 4,186 s (70 minutes) on 2 cores and 1,355 s on 8
(``python3 dv/timing.py --estimate``). The replay meets both targets, but
no run of it was held to 2 cores, and the CPU time of earlier runs was up
to 1.5 times as large.

The last run, of the present acquisition with the loop tests
``late_8psk_16`` and ``late_qpsk_10`` added, from a clean clone with an
empty HOME on an 8-core machine with nothing else running, took 1,951 s of
wall time and 14,712 s of CPU time and counted 936 checks passed and none
failed, with 8 known issues. It misses the 8-core target of 1,800 s, and
replays at 7,365 s (123 minutes) on 2 cores, beyond both the 90-minute
target and the 120-minute limit. Its pieces took about 1.5 times the CPU
time of the run before, unchanged pieces as much as changed ones
(``tx_loopback/loopback_all`` 933 s against 603 s, the ``top`` build 995 s),
so the difference lies in the machine rather than in the two new tests.
A run held on this machine an hour earlier, with a synthesis run beside its
first minutes, took 1,861 s and 14,085 s of CPU time.

9.5 Build Options
-----------------

The testbench builds took 5,700 s of the 21,340 s of CPU time above, and the
five top-level builds 3,471 s of them. Nearly all of a top-level build is
the compiler's work on the per-clock code, and Verilator itself takes 13 to
19 s. The compiler's time grows faster than the length of a function, and
the largest functions of a top-level model held 7,000 to 23,000 lines.
The next table gives the CPU time of single files of the ``tx_loopback``
model with coverage, compiled alone with the options of its build by g++ 12.

============================================  ======  ======  ======  ======
File of the model                             -O0 s   -Os s   -O1 s   -O2 s
============================================  ======  ======  ======  ======
Initial block, 1.5 MB, 23,000-line function           16.3    13.8    22.2
Per-clock code, 0.8 MB, 7,200-line function                   17.8    44.1
Coroutines and evaluation loop, 0.9 MB                        27.1    58.9
Coverage set-up, 8.7 MB, one function         39.2
Code that runs once, 1.5 MB                   6.9
============================================  ======  ======  ======  ======

The time of a file follows its functions, not its size, and grouping files
changes nothing: at -O2 a group of four files of the ``tx_loopback`` model
took 120.7 s, and its three large files compiled one by one 125.2 s.

Split at 1,000 statements (``--output-split-cfuncs 1000``), the ``loops``
model compiled at -O2 in 98.7 s of CPU time against 120.7 s, and the
``top`` model with coverage in 486 s at -O2 and 325 s at -O1, against 700 s
for its unsplit -O2 build in the last CI run. Of the 325 s, 151 s went to
the file with the testbench's coroutines and the evaluation loop, which
took 31 s at -O0. The test ``top/firmware_example`` was run on each build
at the same time, so that the machine's load was the same for all. It took
97.0 s of CPU time on the unsplit -O2 build of the last CI run, 91.6 s on
the split -O2 build and 106.4 s on the split -O1 build. With the file of
the coroutines and the evaluation loop at -O0 it took 136.4 s, against
109.5 s on the split -O1 build in an earlier pair of runs, so that file
keeps the level of the rest.

Every build is therefore split at 1,000 statements. In the testbenches of
``LONG_BENCHES`` the per-clock code is compiled at -O2 where 16% of the
tests' CPU time outweighs a fifth of the unsplit build (``top``,
``top_load``, ``tx_top`` and ``tx_scheduler``) and at -O1 in the others
(``tx_loopback``, ``tx_top_load``, ``loops``, ``scheduler_full``,
``subband``, ``subband_reduced`` and ``tx_place``). The ``loops`` build with
coverage then took 50.4 s of CPU time against 69.7 s in the last CI run, and
its passing tests 29.8 s against 20.9 s. With the build commands of
``dv/run_tests.py`` alone, at a load of about 12, the ``tx_loopback`` build
with coverage at -O1 took 182 s of CPU time, against 1,035 s in the last CI
run, and the ``top`` build with coverage at -O2 took 413 s, against 700 s.
Verilation took 18 s and 11 s of them. The other figures of this section
were measured with ``dv/run_tests.py`` on its own and with g++ on the files
that it writes, on a machine that other jobs kept at a load of about 20.

clang 19, installed from Debian's packages, compiled the 1.5 MB
initial-block file in 14.0 s at -O1 and 16.5 s at -O2, the coverage set-up in 53.4 s and
the code that runs once in 6.8 s. It gains nothing at -O1 and loses on the
coverage set-up, so the builds stay with g++. Verilator passes no -g, so
the variable tracking of g++ is already off. Every testbench uses delays
and events inside its tasks, at least in its clock generator, so every
build needs ``--timing``. Dropping it would need a clock driven from C++
and test sequences without delays.

9.6 Reductions
--------------

The transmit and receive schedulers updated their restart and status marks
in loops over the 2,048 channels, and the receive scheduler's checker its
restart marks in a third. The simulator ran each loop bit by bit in every
clock, and in a ``tx_scheduler`` test the transmit loop took 92% of the CPU
time. All three then updated the marks as vectors from one decode of each
channel number, with the same logic. The old and new next-state functions
were proved equal at 8 channels, and the checker's also at 256.

The decode is a shift of a 2,048-bit vector, which the simulator also ran
in every clock, and in a profile of ``top/odd_odd`` these shifts and the
vector logic around them were among the largest costs outside the
datapath. The marks module, which the transmit scheduler shares, and the
receive scheduler's checker therefore clear or set only the bit of the
issued, restarted or stored channel, and work on whole vectors only at an
activation or a restart of every channel. The marks module was proved equal
to its earlier text by eqy at 8 and 256 channels, the receive scheduler with
it to the released scheduler by ``make formal-scheduler-split``, and the
checker's next-state functions by a SAT proof of the two texts at 8 and 256
channels. ``top/reset_x`` passes from X and from three random states in the
four-state simulator (``make test4-top``).

The symbol model took the sine and cosine of the carrier and cross-product
phases from the NumPy function of the conditioning model, on arrays of one
element and twice in every record, which was 45% of the time of the vector
writers of the receiver's top-level benches. It now uses an equal function
on Python integers, and its rounding and saturation compare instead of
calling ``min`` and ``max``. The vector files of ``top``, ``top_load`` and
``loops`` are byte for byte the same as before.

The top-level testbenches summed the queues of every channel to find the
missing records in every clock of the drain, and now keep the count as the
records are checked. ``tb_top_load`` read the ready percentage from its
configuration table in every clock, and ``tb_top`` converted the sample
number of a script line in every time step of the wait for it.

None of these changes shortened or merged a test, so every test runs what
sections 4 to 8 and 10 give. The CPU time of each change, measured before
and after it on the same run or build, is listed in the next table. The rows marked CI
compare a run of ``make ci`` from a clean clone on the commit before these
changes with one on the commit that made them, both built with coverage as
CI builds. The other rows were measured alone, the test on a build made
with the options of ``dv/run_tests.py`` without coverage.

=================  ==========================================  ========  ========
Change             Run                                         Before s  After s
=================  ==========================================  ========  ========
Transmit marks     ``tx_scheduler/full_load``                  41.5      3.8
Receive marks      ``scheduler_full`` tests                    194.2     28.7
                   ``admission_switch``, ``admission_margin``
                   and ``admission_random_2``, CI
Unit builds -O0    Builds of 11 unit testbenches, CI           681       384
Unit builds -O0    Tests of the same testbenches, CI           17.5      67.7
Reversal table     ``tx_scheduler`` vectors                    46.0      29.0
Slot queue proof   Proof of mutant M51, before in CI           1,375     41.6
Marks bit writes   ``top/odd_odd``, side by side               106.0     80.9
Marks bit writes   ``top/retune``, side by side                221.4     161.7
Marks and drain    ``top_load/throughput``, side by side       138.1     120.5
Symbol model       ``top_load`` vectors, CI before             475.8     166.6
Symbol model       ``top`` vectors, CI before                  242.7     135.1
Symbol model       ``loops`` vectors, CI before                236.3     95.6
=================  ==========================================  ========  ========

The proof of M51 now compares the slot queue of the transmit job issue alone
(Mutants, section Equivalent mutants), and its figure after the change was
measured with ``python3 dv/mutants/run.py --only M51``.

The rows measured side by side ran the testbench of the commit before these
changes and the new one at the same time on the same vectors, both built
with coverage as CI builds them. ``top/odd_odd`` has no scripted wait and
few channels to drain, so its row shows the marks alone, and ``top/retune``
adds the scripted waits. The rows of the
vectors compare the last run of ``.ci/run`` from a clean clone before these
changes, 21,434 s of CPU time in all, with a run of the new model on the
same kind of loaded machine.

The 11 testbenches are ``condition``, ``header``, ``output``, ``pfb``,
``ram``, ``regs``, ``scheduler``, ``scheduler_pool``, ``spectrum``,
``subband_formal`` and ``tx_header``. With the marks as vectors every one
of the 23 ``tx_scheduler`` tests passed, and together they took 181 s
without coverage and 219 s with it in ``make ci``. In an earlier run of
``make ci``, at commit 4477fde, the 16 ``tx_scheduler`` tests of the time
took 1,640 s and the build of ``top_load`` with coverage 818 s.

The verilated model asks the simulator's run-time library whether
assertions are on, and whether their failures are reported, before every
group of assertions in every clock, through a call that the compiler cannot
inline. In a profile of ``top/odd_odd`` on the build of the last CI run
these calls took 9.6% of the samples. No testbench or checker changes
assertion control, so after verilation ``dv/ci_assert_control.py`` makes
each query of the model answer once, when the model first reaches it, which
is after the command line (``+verilator+noassert``) has been read. A model
that contains a call to change assertion control, from ``$asserton``,
``$assertoff``, ``$assertkill`` or ``$assertcontrol``, is left as it is. The
builds with coverage also take no line coverage in the testbenches, the
checkers and the binds (``dv/coverage.vlt``), whose lines the coverage goal
of section 5 does not count. Their cover properties are kept. On
``top/odd_odd`` the coverage database of the new build holds the same line,
branch and cover points of the RTL with the same counts as that of the old
build.

The receiver's ``reset_random`` and the transmitter's ``random_ram`` ran the
scenario of ``reset_mid`` again from a random initial state, with another
symbol seed. Each pair is merged into ``reset_mid``, which now starts with
every memory and register of the simulation at random values
(``+verilator+rand+reset+2``). The merged test keeps every check of both
tests: the reset in mid-traffic with the accesses of the first clock after
it, the reset values and the bit-exact run that follows, and in the
receiver the random inputs before the first reset. Only the second symbol
seed of each pair is gone. The vector files of every other test are
unchanged. Those of ``tx_top/reset_mid`` are byte for byte the same, and
those of ``top/reset_mid`` differ only in the ``random_state`` line of
their configuration.

The next table gives the CPU time of these changes. The builds were made
with coverage as CI makes them, and each pair of runs marked side by side ran
at the same time on the same vectors, at a load of 20 to 32 on 8 cores. The
merged tests were run on builds with coverage and are compared with the two
tests of the last CI run.

===========================  ===========================================  ========  ========
Change                       Run                                          Before s  After s
===========================  ===========================================  ========  ========
Assertion control, coverage  ``top/odd_odd``, side by side                83.9      69.6
Assertion control, coverage  ``tx_top/basic``, side by side               55.3      42.6
Assertion control, coverage  ``top_load/reject_running``, side by side    107.0     96.9
Assertion control, coverage  ``tx_loopback/loopback_all``, side by side   637.1     620.6
Assertion control, coverage  ``tx_scheduler/random_6``, side by side      26.4      20.4
Assertion control, coverage  Build of ``top``                             463.0     433.6
Assertion control, coverage  Build of ``tx_top``                          484.5     469.1
Assertion control, coverage  Build of ``top_load``                        200.7     198.8
Assertion control, coverage  Build of ``tx_loopback``                     190.4     189.8
Assertion control, coverage  Build of ``tx_scheduler``                    74.4      69.2
Merged test                  ``top/reset_mid`` and ``reset_random``, CI   352       161.8
Merged test                  ``tx_top/reset_mid`` and ``random_ram``, CI  210       73.4
===========================  ===========================================  ========  ========

9.7 Transmitter Tests and Vectors
---------------------------------

The transmitter's tests and vector writers were cut as follows, every check
kept. The register saturation test forces the underrun count near its
carries instead of walking it from zero, the purity test runs its 64
positions in two phases instead of eight, and ``throughput_jitter`` takes
the symbols of ``throughput``, so that both share one run of the model. The
writers keep their output files byte for byte, apart from the purity and
``throughput_jitter`` folders. The transmit model transforms the channel
jobs of a block as one batch, finds sub-band slots in a table and saturates
with ``np.minimum`` and ``np.maximum``. The purity writer runs the bank of
each single-channel reference only over the measured span, the top-level
writer runs the bank only in the last of the four model passes of a phase,
since the others need only the jobs and requests, and the loopback writer
applies each trial ``OUT_SCALE`` to the bank sums of one model run.

The CPU time of each changed piece is given in the next table. The figures
before are from the last ``make ci`` run before these changes where marked
CI, and otherwise from the earlier code run alone on the same machine. The figures
after were measured alone, the tests on builds with coverage made as
``dv/run_tests.py --coverage`` makes them. On the loaded machine the CPU
time of one writer varied by about a tenth from run to run.

==========================================  ========  ========
Piece                                       Before s  After s
==========================================  ========  ========
``tx_regs/saturation``                      330.6 CI  0.2
``tx_top_load/purity``                      297.7 CI  70.9
Vectors of ``tx_top_load``                  283.0     91.5
Vectors of ``tx_top``                       225.7     47.4
Vectors of ``tx_place``                     180.7 CI  5.6
Vectors of ``tx_loopback``                  37.7      27.5
==========================================  ========  ========

``tx_top_load/throughput_jitter`` runs the same 3.5 million clocks with the
symbols of ``throughput``. The register saturation test now runs about
10,600 clocks, of which 10,000 count from zero, and the purity test 3.7
million clocks instead of 14.7 million.

10 Transmitter
==============

10.1 Testbenches
----------------

The transmitter is tested by the benches below, each against the transaction
model or a reference written from the transmitter's specification. Every
bench with a top-level design binds the checkers of every unit.

=======================  ==============================================================
Testbench                Cases
=======================  ==============================================================
``dv/tx_input``          Records, checks and drop reasons, forwarding of back-to-back
                         records, requests with a full FIFO, restarts meeting records,
                         ready limits at one record per clock, reset in mid-traffic,
                         records held until a fetch that reads their block and then
                         dropped at the job end or kept for the next job
``dv/tx_modulator``      Every modulation, underruns and their saturation, restarts,
                         gaps between jobs, full-scale pulses and gains, pulse table
                         access while jobs run, one job per 128 clocks, reset in
                         mid-job
``dv/tx_place``          Placement with wrap past both ends, odd offsets in odd
                         frames, forwarding between jobs, saturation, overlap-add and
                         flushes, late blocks, RUN restart, one inverse job per slot
``dv/tx_pfb``            Bank against the model, a tone, clipping, scale changes,
                         jittered and fast consumers, RUN restarts, prototype access,
                         a run across the frame wrap, reset in mid-frame
``dv/tx_scheduler``      Full load, a 12.5 kHz raster, moves both ways at the plan
                         boundary, retry in flight, disable and enable, RUN toggles,
                         load and range rejections, STATUS snapshots, random plans
``dv/tx_regs``           Register access, errors, interrupts, bank flags set in the
                         clock of their clear, counters, events and indirect
                         windows with stub units. The saturation test
                         counts 10,000 clocks from zero and then forces the
                         underrun count to values near the carries into bit 31
                         and past bit 31 before it counts across them. A reset
                         of one clock with ``irq`` high (section 10.5)
``dv/tx_header``,        Register header against the ports and registers tables, and
``dv/tx_ports``          the top's port list against the ports table
``dv/tx_top``            Bit-exact output for a plan of every modulation and several
                         rates, odd sub-bands, odd bin offsets and wrapping windows,
                         with nominal and jittered consumers, registers, and reset in
                         mid-traffic with random initial memories. Burst end with a
                         silent job and a new burst, a withheld block, records held
                         two frames and across a restart and then dropped, a request
                         FIFO filled with ``m_req_tready`` low, a full event queue.
                         Clears of ``UNDERFLOW`` that an underflow meets, with the
                         bit read as 1 and ``irq`` held (``flag_meets_clear``).
                         Commits under traffic: moves both ways completing in the last
                         ``TX_LEAD`` slots, a move of a channel in flight, a retune, a
                         modulation change, disable and enable of a sub-band's only
                         channel, and a load rejection. Clipping and underflow under
                         traffic. A large block in slot 0 with single channels in the
                         next four slots, whose walks wait for a spectrum. A consumer
                         15% faster than the bound that forces a block drop, whose
                         next block carries no tail, and a record sent twice. Resets in
                         mid-traffic with a commit pending and with the request FIFO
                         full. Records sent as the symbol input fetches the job that
                         reads their block, dropped and counted when the job's end
                         passes them and sent by the next job otherwise.
                         Records of the old generation arriving after restarts by a
                         modulation and a rate change, some with sequence numbers in
                         the new window, and a host that stalls on one channel for
                         more than its 8-block window and then sends the blocks it
                         owes, with the stale ones dropped for the window and the
                         burst resumed by the fresh ones (``late_restart``).
                         A full request FIFO drained in the order of posting,
                         a burst that starts and ends in one job with its burst-end
                         event read, and a reset with the data inputs unknown, which
                         also runs in the four-state simulator from X and from a
                         random state with every control output known after reset
                         (``make test4-top``). A random test draws its plan,
                         commits, burst ends, host and consumer from one seed
                         (section 10.3). Resets of one clock, with ``irq`` high
                         and from a random state (section 10.5)
``dv/tx_top_load``       Throughput of 2,048 channels, the 6.25 kHz raster of 2,048
                         channels, spectral purity at 64 positions and accuracy from
                         -50 to -6 dBFS (Transmitter Design, section 5). The purity
                         test runs its positions in two phases of 32 channels, each
                         channel in a sub-band of its own, 3.7 million clocks in all
``dv/tx_loopback``       The transmitter's output into the receiver, every modulation
                         locked and every symbol returned
=======================  ==============================================================

The scenarios of the transmitter's review that are not yet run at the top
level are listed in the review table (Design Review, section 4) and in the
README's known issues.

10.2 Cover Points
-----------------

The transmitter's cover points are cover properties of the top-level
testbench ``tb_tx_top``, apart from the late block, which is a property of
the sub-band buffer's checker. The table gives the tests of ``dv/tx_top``
whose coverage database holds a hit of each (``python3 dv/run_tests.py
--coverage tx_top``). Every point is hit at the top level, so none rests on a
unit testbench alone. The drop and event points count only events that the
testbench reads from the event queue and checks against the model.

================================  ==============================  ==========================================
Cover point                       Property                        Top-level tests
================================  ==============================  ==========================================
Record of a BPSK channel          ``c_tx_mod_bpsk``               ``mixed``, ``jitter``, ``bursts``,
                                                                  ``overrun``, ``pool_wait``, ``backlog``,
                                                                  ``random``
Record of a QPSK channel          ``c_tx_mod_qpsk``               ``basic``, ``mixed``, ``commits``,
                                                                  ``random`` and 11 others
Record of an 8PSK channel         ``c_tx_mod_8psk``               ``mixed``, ``jitter``, ``backlog``,
                                                                  ``random`` and 5 others
Record of a pi/4-QPSK channel     ``c_tx_mod_pi4qpsk``            ``mixed``, ``jitter``, ``commits``,
                                                                  ``random`` and 3 others
Record of a DQPSK channel         ``c_tx_mod_dqpsk``              ``mixed``, ``jitter``, ``commits``,
                                                                  ``burst_end`` and 3 others
Dropped as disabled               ``c_tx_drop_disabled``          ``reset_mid``, ``reset_commit``,
                                                                  ``reset_full``
Dropped as an old generation      ``c_tx_drop_generation``        ``commits``
Dropped outside the window        ``c_tx_drop_window``            ``bursts``, ``late_record``, ``random``
Dropped as a duplicate            ``c_tx_drop_duplicate``         ``overrun``
Held record taken                 ``c_tx_held_record``            ``bursts``, ``commits``, ``overrun``,
                                                                  ``random``
End-of-burst record               ``c_tx_end_of_burst_record``    ``bursts``, ``burst_end``, ``random``
Underrun event                    ``c_tx_underrun_event``         ``bursts``, ``late_record``, ``random``
Burst-end event                   ``c_tx_burst_end_event``        ``burst_end``
New generation requested after a  ``c_tx_restart_request``        ``commits``, ``random``
restart
Request FIFO full, then taken     ``c_tx_request_backlog``        ``backlog``, ``bursts``
Commit rejected while running     ``c_tx_rejected_running``       ``commits``
Clipped output sample             ``c_tx_clipped_sample``         ``clip``
Clip event                        ``c_tx_clip_event``             ``clip``
Pull with the output FIFO empty   ``c_tx_underflow_pull``         ``clip``
under traffic
Underflow event                   ``c_tx_underflow_event``        ``clip``
Block late for its first read     ``c_late_block``                ``overrun``
Sub-band overrun event            ``c_tx_overrun_event``          ``overrun``
Event queue full while running    ``c_tx_events_lost_running``    ``bursts``, ``overrun``
Reset in mid-traffic              ``c_tx_reset_in_flow``          ``reset_mid``, ``reset_commit``
Reset with a commit pending       ``c_tx_reset_commit_pending``   ``reset_commit``
Reset with the request FIFO full  ``c_tx_reset_request_full``     ``reset_full``
================================  ==============================  ==========================================

The covers of the placement unit's, the sub-band buffer's and the bank's
checkers are hit by the top-level tests as well.

10.3 Random Test
----------------

``tx_top/random`` draws a test from one seed. The plan has eight channels
with random sub-bands, two of them in one sub-band, bin offsets, rates from
6.25 to 25 kbaud, modulations, profiles, gains and fine frequencies. Three
commits under traffic each make three changes of their own kinds (a move, a
modulation change and a gain, then a disable, a retune and a profile, then
the enable of the disabled channel, a rate change and a second move) and
enable one new channel. Two channels carry an end-of-burst flag, and one
record is held, one withheld and one sent twice. The host delay, the shares
of clocks on which requests are taken and records offered, and the output
scale are drawn as well, and the consumer is jittered. Every sample, request,
event, counter and STATUS word is checked against the model.

A change that restarts or disables a channel is drawn only for a channel in
a slot early enough that the records of its last jobs arrive before the plan
boundary, and a move only by as many slots earlier as the host delay leaves
room for, because the model's host answers a request before the channel's
next job. The host delay is at most 56 PFB frames, so that the last records
arrive within the testbench's 60,000 quiet clocks. With seed 0xA11CE the test
runs 2,061 PFB frames (2.07 million clocks) in 65 s of CPU time on a build
with coverage, and its vectors take 6 s.

10.4 Line and Branch Coverage
-----------------------------

The transmitter's files were measured on the unit testbenches and
``dv/tx_top`` alone, without ``dv/tx_top_load`` and ``dv/tx_loopback``
(``python3 dv/run_tests.py --coverage`` on those benches, then ``python3
dv/coverage_report.py`` on the same list). The table gives the result, and
``make coverage`` adds the two benches left out. No transmitter point is
waived.

====================================  =====================  ================
Figure                                Lines                  Branches
====================================  =====================  ================
All files of ``rtl/tx``               99.1% (2,077/2,096)    98.2% (709/722)
Least file in lines,                  90.0% (45/50)          94.4% (17/18)
``gdc_tx_scheduler_status.sv``
Least file in branches,               100.0% (22/22)         91.7% (11/12)
``gdc_tx_input_late_queue.sv``
====================================  =====================  ================

10.5 Resets of One Clock
------------------------

``rst_n`` is a synchronous reset with no minimum length, so every bound
assertion must hold after a reset of a single clock. In the first clock after
such a reset the clock before is the reset clock, whose sampled values are the
state from before the reset edge. Each transmitter checker therefore keeps a
register ``reset_done``, which follows ``rst_n`` one clock late, and every
assertion that reads the clock before (``$past``, ``$rose``, ``$stable`` or
``|=>``) is disabled while the sampled ``rst_n`` or ``reset_done`` is low. The
transmit scheduler's checker writes the same guard as ``$past(rst_n)`` inside
each property, because the formal set binds it.

The tests below hold ``rst_n`` low for exactly one clock, set by
``+reset_clocks=1`` in the tests list or, for ``tx_top/reset_x_one``, by the
test's name, so that the four-state runs of ``make test4-top`` take it as
well. Those that start from a random state reach ``a_irq_follows`` of the
register file's checker with enabled status bits set before the reset.

======================================  ==============================================================
Test                                    Reset and check
======================================  ==============================================================
``tx_top/reset_applied``                An empty commit with RUN clear and ``IRQ_ENABLE`` at 0x1FF, so
                                        ``COMMIT_APPLIED`` holds ``irq`` high, then one clock of
                                        reset. ``irq`` is low after the reset edge, a record, both
                                        ready output ports and an APB read come in the first clock
                                        after it, and the registers read their reset values
``tx_top/reset_x_one``                  ``reset_x`` after a power-up reset of one clock from a random
                                        state, and in the four-state simulator from X and from three
                                        random states
``tx_top/reset_mid_one``                ``reset_mid`` with both resets of one clock, from a random
                                        state
``tx_top/reset_commit_one``             ``reset_commit`` with one clock of reset at power-up and in
                                        mid-traffic
``tx_top/reset_full_one``               ``reset_full`` with one clock of reset at power-up and in
                                        mid-traffic
``tx_regs/reset_one``                   A power-up reset of one clock from a random state, then
                                        ``COMMIT_APPLIED`` with ``irq`` high, one clock of reset, and
                                        a read of ``ID`` set up in the first clock after it with no
                                        wait state
``tx_input/reset_traffic_one``          The three resets in traffic of ``reset_traffic``
``tx_modulator/reset_mid_job_one``      The reset in mid-job of ``reset_mid_job``
``tx_place/reset_mid_job_one``          The reset in mid-job of ``reset_mid_job``
``tx_pfb/reset_traffic_one``            The reset in mid-frame of ``reset_traffic``
``tx_scheduler/reset_mid_traffic_one``  The resets in traffic of ``reset_mid_traffic``
======================================  ==============================================================
