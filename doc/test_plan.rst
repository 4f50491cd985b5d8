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
                       the first clock after reset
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
Request FIFO full, then taken        transmitter top-level testbench (``bursts``)
End-of-burst record                  transmitter top-level testbench (``bursts``)
Held record taken                    transmitter top-level testbench (``bursts``,
                                     ``commits``)
Transmit event queue full while      transmitter top-level testbench (``bursts``)
running
Commit rejected while running        transmitter top-level testbench (``commits``)
Clipped output sample                transmitter top-level testbench (``clip``)
Pull with the output FIFO empty      transmitter top-level testbench (``clip``)
under traffic
Transmit record of each modulation   transmitter top-level testbench (``mixed``)
Record dropped as disabled, as an    transmitter top-level testbench
old generation, outside the window   (``reset_mid``, ``commits``, ``bursts``,
and as a duplicate                   ``overrun``)
Underrun and burst-end events        transmitter top-level testbench (``bursts``)
Sub-band overrun event, block late   transmitter top-level testbench
for its first read                   (``overrun``), sub-band buffer checker
Clip and underflow events            transmitter top-level testbench (``clip``)
Request of a new generation after a  transmitter top-level testbench
restart                              (``commits``)
Transmit reset in mid-traffic, with  transmitter top-level testbench
a commit pending and with the        (``reset_mid``, ``reset_commit``,
request FIFO full                    ``reset_full``)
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
were drawn across the receive units and fifteen across the transmit units,
in each draw about half in control logic. They are deliberate test bugs and
never enter the product. A row names its line, and a line that has moved is
found by its text in the same file. A row whose text is gone fails as line
gone. M04, M15, M36 and M37 left the table when their lines moved into
shared modules, and M52, M53, M54 and M55 were drawn in their units in their
place. For the receive rows the table gives the outcome of ``make mutants``
run from a clean build folder after the two-state tests of the six units
that carry mutants (fft, output, pfb, regs, scheduler and symbol). M02, M54
and M55 were run again with ``run.py --only`` after the scheduler's tests had
passed on the product with the shared modules.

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
``full_load``.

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

The tests are listed below. The rate columns are 25 kbaud with no half-band,
12.5 kbaud with one and 6.25 kbaud with two, and the offsets take the four
sign pairs of +/-200 ppm and +/-300 Hz. Every lock case runs for 800 symbols
and every negative case for 2,000, except ``lock_8psk_10_long``, whose late
lock limit is 5,000 symbols (``+lock_target=5000``).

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
summary counts no failure, and the closing line of the CI run counts one
more failure if the two disagree. A step that does not write its result
file counts as a failure.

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
share is at least one job.

=================  ==============================================  ==========
Start              Steps                                           Jobs
=================  ==============================================  ==========
At once            Proofs, the six longest first                   N/4
At once            Lint, elaboration, top-level four-state resets  One each
After model tests  Top-level two-state tests                       N
After model tests  Unit two-state tests                            N/2
Unit tests done    Mutants and four-state unit tests side by side  N/2 each
All tests done     Coverage report                                 One
=================  ==============================================  ==========

Builds start in the order of the list above, two at a time on 8 cores and
one at a time on 2, and the compiler jobs of a build share the cores left
to it. The tests of a testbench start as soon as its build ends, and the
model writes the vectors of a testbench while it compiles. The four longest
top-level tests (``tx_top_load/purity``, ``top/lock``,
``tx_loopback/loopback_all`` and ``top_load/accuracy``, listed in
``CI_LONGEST``) start ahead of every other test once their testbench is
built, so that none of them is left to the end of the run. The mutant rows
with a proof start first, and the other rows take one row of each unit in
turn.

The simulator's run-time library is compiled at -O2 in every build, and
the per-clock code of a model is compiled at -O2 in the testbenches whose
tests take a minute or more in all.
These are the top-level testbenches, ``tx_scheduler``, ``scheduler_full``,
``subband``, ``subband_reduced`` and ``tx_place``, listed in
``LONG_BENCHES`` of ``dv/run_tests.py``. Every other testbench compiles
its per-clock code without optimisation, which cuts its build by a third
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
files that the fault changes are compiled again. A build of the output
testbench took 46 s of CPU time (``dv/run_tests.py --coverage --cacheable
output output``), and the builds of its mutants M07 and M12 after it took
15 s and 14 s (``dv/mutants/run.py --coverage --only M07 M12``).

9.3 Time-outs
-------------

The limits of tests and proofs are on CPU time, which does not depend on
the load of the machine or on its number of cores. Each process of a run
may use its limit, and the run is stopped at four times the limit of wall
time in case it waits without using the CPU. Builds have a wall-clock limit
of 5,400 s. The limits are given in the next table.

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
======================================  ===================================

A run stopped by its limit fails with a result line that names the limit,
for example ``fail test top/lock stopped by its time-out of 2400 s of CPU
time, see build/top/cov/lock.log``, and its log ends with the same reason.

9.4 Measured Time
-----------------

Every build, vector generation, test, proof and mutant is run through
``dv/timing.py``, which records its wall time and the user and system time
of its processes in ``build/timing``. ``make ci`` ends with the report of
``dv/timing.py --report`` in ``build/timing/report.txt``. It gives the CPU
time of each step, the ten largest pieces and the critical path, which is
followed back from the piece that ended last to the piece that ended last
before it started.

The figures below come from one run of ``.ci/run`` (``make ci``) from a
clean clone with an empty HOME on an 8-core machine that other jobs kept at
a load of about 30. It ran at commit 4477fde, which already timed every
piece and proved the equivalent mutants again, but still ran the tests as
one step before the mutants. It passed 688 checks with 0 failures and 16
known issues, and took 8,234 s of wall time and 27,455 s of CPU time. The
CPU time of a piece is the one that a less loaded machine would also spend,
give or take the effect of the shared caches, so the sum bounds any run of
the same work. On two cores it cannot end in less than 229 minutes, and on
eight in less than 57, whatever the schedule. The CPU time of each kind of
piece is given in the next table.

==========================================  ======  ===========
Pieces                                      Count   CPU time s
==========================================  ======  ===========
Two-state tests of ``top``, ``top_load``,   37      12,056
``tx_top_load``, ``tx_top`` and
``tx_loopback``
Two-state tests of ``tx_scheduler``         16      1,640
Other two-state tests                       204     422
Testbench builds with coverage              29      3,895
Vector generation by the model              24      1,283
Mutant proofs                               11      4,705
Mutant builds and tests                     90      1,268
Proofs and cover tasks of ``make formal``   15      1,486
Four-state runs                             208     633
Lint, elaboration and model self-tests      15      66
==========================================  ======  ===========

The ten largest pieces are listed in the following table, all measured by
``make ci`` in the step named.

======================================  ==========  =========  ===========
Piece                                   CPU time s  Wall time  Step
                                                    s
======================================  ==========  =========  ===========
Proof of mutant M51                     1,375       1,696      mutants
Proof of mutant M50                     1,011       1,436      mutants
``tx_top_load/purity``                  875         1,457      test
Build of ``top`` with coverage          792         1,097      test
``top/lock``                            763         1,360      test
Proof of mutant M02                     745         1,374      mutants
``tx_loopback/loopback_all``            701         1,161      test
Build of ``top_load`` with coverage     621         781        test
Build of ``tx_top`` with coverage       555         984        test
``top_load/accuracy``                   519         895        test
======================================  ==========  =========  ===========

In that run the critical path went through the model self-tests, the build
of ``top_load`` and nine top-level tests one after another in the same job
slot, ending with ``tx_loopback/loopback_all`` at 4,718 s. The four-state
runs then started, followed by the mutants, whose proofs of M23 and M51
ended the run at 8,230 s. The present schedule starts the mutants and the
four-state unit runs as soon as the unit tests end, with the rows that have
a proof first, so that the mutant proofs run beside the top-level tests
instead of after them. In that run the compiler cache served only the
simulator's run-time library, and the 45 mutant builds took 972 s of CPU
time.

9.5 Reductions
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

No test was shortened or merged, so every test runs what sections 4 to 8
and 10 give. The CPU time of each change, measured before and after it on
the same run or build, is listed in the next table. The rows marked CI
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
Marks bit writes   ``top/odd_odd``, side by side               106.0     80.9
Marks bit writes   ``top/retune``, side by side                221.4     161.7
Marks and drain    ``top_load/throughput``, side by side       138.1     120.5
Symbol model       ``top_load`` vectors, CI before             475.8     166.6
Symbol model       ``top`` vectors, CI before                  242.7     135.1
Symbol model       ``loops`` vectors, CI before                236.3     95.6
=================  ==========================================  ========  ========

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
without coverage and 219 s with it in ``make ci``. In the run of section
9.4 the 16 ``tx_scheduler`` tests of the time took 1,640 s. In the same
``make ci`` run the build of ``top_load`` with coverage took 818 s.

10 Transmitter
==============

The transmitter is tested by the benches below, each against the transaction
model or a reference written from the transmitter's specification. Every
bench with a top-level design binds the checkers of every unit.

=======================  ==============================================================
Testbench                Cases
=======================  ==============================================================
``dv/tx_input``          Records, checks and drop reasons, forwarding of back-to-back
                         records, requests with a full FIFO, restarts meeting records,
                         ready limits at one record per clock, reset in mid-traffic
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
``dv/tx_regs``           Register access, errors, interrupts, counters, events and
                         indirect windows with stub units
``dv/tx_header``,        Register header against the ports and registers tables, and
``dv/tx_ports``          the top's port list against the ports table
``dv/tx_top``            Bit-exact output for a plan of every modulation and several
                         rates, odd sub-bands, odd bin offsets and wrapping windows,
                         with nominal and jittered consumers, registers, and reset in
                         mid-traffic with random initial memories. Burst end with a
                         silent job and a new burst, a withheld block, records held
                         two frames and across a restart and then dropped, a request
                         FIFO filled with ``m_req_tready`` low, a full event queue.
                         Commits under traffic: moves both ways completing in the last
                         ``TX_LEAD`` slots, a move of a channel in flight, a retune, a
                         modulation change, disable and enable of a sub-band's only
                         channel, and a load rejection. Clipping and underflow under
                         traffic. A large block in slot 0 with single channels in the
                         next four slots, whose walks wait for a spectrum. A consumer
                         15% faster than the bound that forces a block drop, whose
                         next block carries no tail, and a record sent twice. Resets in
                         mid-traffic with a commit pending and with the request FIFO
                         full
``dv/tx_top_load``       Throughput of 2,048 channels, the 6.25 kHz raster of 2,048
                         channels, spectral purity at 64 positions and accuracy from
                         -50 to -6 dBFS (Transmitter Design, section 5)
``dv/tx_loopback``       The transmitter's output into the receiver, every modulation
                         locked and every symbol returned
=======================  ==============================================================

The scenarios of the transmitter's review that are not yet run at the top
level are listed in the review table (Design Review, section 4) and in the
README's known issues.
