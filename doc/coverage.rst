.. ============================================================================
.. coverage.rst : line, branch and cover-point coverage of the RTL
.. ============================================================================

========
Coverage
========

Line and branch coverage of the RTL and the hits of the cover properties are
measured in Verilator with ``make coverage``. The goal is 90% of the lines and
90% of the branches of every RTL file, a written reason for every exclusion,
and a hit on every cover point of the test plan.

1 Measurement
=============

In CI the tests themselves are built with ``--coverage-line --coverage-user``
(``make test`` with ``TEST_COVERAGE=1``), each test writes its own database
in ``build/<unit>/cov``, and ``make coverage`` then only merges and reports.
Run alone, ``make coverage`` builds every testbench a second time with these
options and runs its tests again. The database of a failing test is deleted,
so only passing tests count. The databases are merged with
``verilator_coverage``, first per testbench and then over all testbenches.

The figures cover the RTL only, which is every file under ``rtl/`` except the
checkers (``*_checker.sv``) and bind files (``*_bind.sv``). A line is covered
when a block that holds it has run in any instance in any testbench. A branch
is one arm of an ``if`` (the implicit ``else`` included), one arm of a
conditional operator or one item of a ``case``, and it is covered when it has
been taken in any instance. Each figure of a file, a unit or the total
passes at 90% or more. Cover points are read from the database, since
``get_coverage()`` returns 0 in Verilator, and they are counted in every file,
testbenches included.

Verilator places no coverage points in a generate branch or an ``ifdef``
section that it has not elaborated. Such code is neither counted nor missed,
and it is listed in section 5.

The target writes the files below.

======================================  ======================================
File                                    Contents
======================================  ======================================
``build/results/coverage.txt``          One pass or fail line per file, unit,
                                        total, cover point and waiver
``build/results/coverage-tests.txt``    Results of the tests in the coverage
                                        builds, when ``make coverage`` runs
                                        them itself
``build/coverage/coverage.dat``         Merged database, for
                                        ``verilator_coverage --annotate``
``build/coverage/coverage.info``        The same in lcov format
``build/coverage/uncovered.txt``        Uncovered line ranges, largest first,
                                        then untaken branch arms on covered
                                        lines
======================================  ======================================

2 Results
=========

The figures below were measured by the last CI run of ``make test`` with
coverage and ``make coverage`` over every testbench in ``dv/``, the
transmitter's included, with the waivers of section 5 applied. The FFT
and RAM rows hold the transmitter's instances of the shared modules. Every unit and the total reach the goal for lines and
branches.

==============  ======================  ======================
Unit            Lines                   Branches
==============  ======================  ======================
condition       100.0% (807/807)        100.0% (573/573)
fft             99.8% (1,646/1,649)     99.9% (1,447/1,448)
output          100.0% (130/130)        100.0% (54/54)
pfb             99.1% (315/318)         98.2% (108/110)
ram             100.0% (92/92)          100.0% (36/36)
regs            100.0% (242/242)        99.0% (98/99)
scheduler       98.6% (780/791)         99.6% (260/261)
spectrum        100.0% (160/160)        98.4% (62/63)
subband         100.0% (134/134)        100.0% (56/56)
symbol          97.5% (996/1,022)       95.2% (257/270)
tx/input        100.0% (342/342)        97.2% (105/108)
tx/modulator    99.8% (492/493)         98.7% (151/153)
tx/pfb          100.0% (313/313)        100.0% (106/106)
tx/place        100.0% (230/230)        100.0% (80/80)
tx/regs         98.9% (176/178)         100.0% (68/68)
tx/scheduler    96.6% (395/409)         98.0% (144/147)
tx/subband      100.0% (205/205)        96.2% (77/80)
Total           99.2% (7,455/7,515)     99.2% (3,682/3,712)
==============  ======================  ======================

One file misses the goal on its own. The branch figure of
``rtl/symbol/gdc_carrier.sv`` is 81.8% (36/44) and its line figure 92.8%
(180/194), because the saturation arms of its loop arithmetic are reached by
no test. It is listed as a known issue. The saturation functions of
``gdc_requantize.sv`` and ``gdc_farrow.sv`` were rewritten with one return at
the end, because Verilator counted no hit on an arm that returned early, and
both files now reach 100% of their lines.

The case items of the sine table and the twiddle tables are branches, so the
branch totals of the condition and FFT units are dominated by table entries.
The scheduler testbenches use the formal and full builds of the scheduler
alone, and the reduced build is measured through no test.

3 Uncovered Code
================

The uncovered code is listed below, the larger blocks first, with the
stimulus that would reach it. Most of it is the saturating arm of a rounding
function.

==========================================  ===============================================
Code                                        Stimulus that reaches it
==========================================  ===============================================
``gdc_scheduler.sv:477-481``                A write to the status window, or a read past
                                            its last channel, both answered with an error
``gdc_agc.sv:300-303``                      A gain update that would pass either gain limit
``gdc_agc.sv:53-56``, ``66-67``             AGC output saturation, and a preshift amount
                                            of 1 or more
``gdc_carrier.sv:74-77``, ``88-91``,        Saturation arms of the carrier loop
``105-106``, ``126-128``                    arithmetic
``gdc_fft_ram_fifo.sv:68-69``               A new transform that starts while a RAM FIFO
                                            holds half a pair, which a truncated
                                            1,024-point transform gives
``gdc_fft.sv:324-325``, ``340``             The same truncated transform after its output
                                            has begun, so that its tag is skipped
``gdc_pfb.sv:548-551``                      Saturation of a folded output
``gdc_pfb.sv:213`` (else)                   An overflow burst long enough for the overflow
                                            count to reach all ones
``gdc_scheduler_builder.sv:149-150``        A channel entry whose sub-band is at or past
                                            ``SUBBANDS``
``gdc_timing.sv:60-63``, ``74``             Saturation of the timing error, and a timing
                                            gain shift of 0
``gdc_regs.sv:485`` (else)                  The respond state entered with ``psel`` and
                                            ``penable`` not both high
``gdc_spectrum_select.sv:438`` (then)       Negation of the most negative window value
==========================================  ===============================================

The full list is written to ``build/coverage/uncovered.txt`` on every run.

4 Cover Points
==============

The cover points of the test plan are counted under the property names
below, which ``dv/cover_points.txt`` holds. Every one of the fourteen is hit.

===================================  ===========================  ============
Plan cover point                     Property                     Hits
===================================  ===========================  ============
Odd sub-band in an odd PFB frame     ``c_odd_subband_odd_frame``  5,158,208
Odd bin shift in an odd frame        ``c_odd_shift_odd_frame``    7,404
Window wrapping past bin 0           ``c_wrap_past_bin_0``        7,376
Window wrapping past bin 1,023       ``c_wrap_past_bin_1023``     6,564
Farrow skip at the offset limit      ``c_farrow_skip_limit``      51,324
Farrow stuff at the offset limit     ``c_farrow_stuff_limit``     56,634
Commit while the channel's previous  ``c_commit_in_flight``       55
job is in flight
Retried channel                      ``c_retried_channel``        19
Restart job after a change           ``c_restart_after_change``   14,573
Pool buffer overrun                  ``c_pool_overrun``           2
ADC overload burst                   ``c_adc_overload_burst``     239
AGC recovery after a burst           ``c_agc_recovery``           4
Record FIFO full                     ``c_drop``                   4,421
Event queue full                     ``c_event_queue_full``       5,150
===================================  ===========================  ============

The spectrum select checker also holds ``c_access_held_off``, which is not in
the plan and was hit 211 times. Every cover property found in the database
is reported, and one with no hit fails.

5 Exclusions
============

Each waiver names a file, the first line of the waived point, text that this
line must still hold and a reason. The waivers are kept in
``dv/coverage_waivers.txt`` and are listed below. A waiver whose line no
longer holds its text, or that matches no point, fails the run.

==================================  ===============================================
Code                                Reason
==================================  ===============================================
``gdc_reg_access.sv:179``           The default arm of the APB state machine. The
                                    state register is only loaded with its three
                                    named states, so the arm is reached only from
                                    the unused encoding.
``gdc_halfband.sv:35``, ``38``      The constant function that sizes ``ACC_W``,
                                    which runs during elaboration only
==================================  ===============================================

Code that no testbench elaborates carries no coverage points and is left out
without a waiver. It is listed below.

==========================================  =======================================
Code                                        Why it is not measured
==========================================  =======================================
``g_macro`` in ``gdc_ram_1r1w.sv``          Macro tiling, built with ``GDC_MACROS``
                                            for synthesis only
Twiddle tables ``g_128_forward``,           No FFT instance uses these sizes and
``g_256_forward``, ``g_1024_inverse``       directions
``gdc_top.sv``                              Instances and continuous assignments,
                                            which take no line or branch points.
                                            The top-level tests cover its wiring.
Functions of ``gdc_symbol_pkg.sv`` and      Verilator placed no points in them,
``gdc_halfband_pkg.sv``                     so each is reported as not measured
==========================================  =======================================

Note that ``carrier_mode`` in ``gdc_symbol_pkg.sv`` holds a ``case`` on the
modulation that runs in simulation, so its figures are missing rather than
waived.

6 Not Run
=========

Every testbench is built and run. The tests below fail, as the known issues
list, so their databases are deleted and their stimulus does not count.

=================================  =============================================
Test                               Outcome
=================================  =============================================
``loops/lock_8psk_10``             8PSK at 10 dB does not lock in 300 symbols
``loops/lock_8psk_10_long``        8PSK at 10 dB locks 3 of 12 cases without a
                                   drop or slip in 5,000 symbols
``loops/no_lock_qpsk_as_8psk``     QPSK read as 8PSK locks at 16 dB
``top/overrun``                    Its overloaded plan is rejected by the load
                                   check
=================================  =============================================
