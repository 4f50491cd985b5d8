.. ============================================================================
.. loops.rst : loop lock time and bit error rate
.. ============================================================================

================
Loop Performance
================

The carrier loop of the symbol engine measures the angle of every derotated
symbol and folds it by the number of constellation points, so its phase
detector, its folded frequency detector and its lock detector are free of the
data and of the signal level. BPSK and the 4-point modulations acquire with a
wide second-order loop and an FLL, whose gain falls to an eighth once the
carrier lock metric reaches a quarter of its set level. They run in a narrower loop without
the FLL while the metric counts its dwell towards the set level and while the
flag is set. 8PSK starts in a gear of the same kind with four times the
integral gain and an FLL whose gain steps down after timing lock, and counts
its set dwell only once timing is locked. If it has not locked by symbol 320
it follows a schedule of gears by symbol count: a cross-product FLL with a
first-order loop, then second-order loops that narrow in four steps. Its
count waits at symbol 128 until timing lock. While the
timing lock flag is clear and its metric is low, the timing loop output is
nudged off the Gardner detector's unstable zero. The Symbol Engine section,
Gardner Detector and Timing Filter and Carrier Loop to Lock Detectors, gives
the arithmetic.

The requirements are lock within 300 symbols for QPSK and 8PSK at Es/N0 of 10
and 16 dB with +/-200 ppm rate offset and +/-300 Hz carrier offset, and a QPSK
bit error rate after lock within 0.5 dB of theory at 1e-3.

1 Design
========

**Frequency detectors.** The largest offset of the requirements, 300 Hz at
6.25 kbaud, turns the carrier by 17.3 degrees per symbol. The folded detector
takes the triangle of the step of the folded angle between successive
symbols. It needs no decision, but it keeps its sign only up to half the point
spacing per symbol, and at 8PSK 10 dB the folded angle is spread over nearly
the whole turn (eight times 12.8 degrees RMS), so the step of two such angles
is mostly noise. The cross-product detector multiplies the on-time interpolant
by the conjugate of the mid interpolant half a symbol earlier. The data term
of that product has no mean for any constellation, so its mean follows the
offset up to half a turn per symbol without folding, and its noise is mostly
the data term itself, whatever the level.

The table gives both detectors with the carrier loop held, for 8PSK at 10 dB
and 25 kbaud (``python3 dv/model/loops.py --detector-stats``). The slope is the
mean output per unit of phase advance, taken between -100 and +100 Hz, and the
spread is the RMS output at 0 Hz divided by the slope.

=============  =====  ======  ==============  ==================  ==================
Detector       Slope  Noise   Spread          Symbols for 1 deg   Symbols for 0.5 deg
=============  =====  ======  ==============  ==================  ==================
Folded         0.043  1,186   152 deg/symbol  23,040              92,158
Cross product  1.522  24,567  89 deg/symbol   7,859               31,436
=============  =====  ======  ==============  ==================  ==================

**Estimation limit.** A frequency estimate from N independent outputs has an
RMS error of the spread divided by the square root of N. With the cross
product, 300 symbols give 5.1 degrees per symbol RMS, more than the whole
offset at 25 kbaud (4.3 degrees per symbol) and a third of it at 6.25 kbaud.
The narrowest gear that holds the 8PSK carrier at 10 dB (``pll_kp_shift`` 5,
``pll_ki_shift`` 11) pulls in 0.3 to 0.7 degrees per symbol, and the next wider
one (4, 9) about 1.4 degrees per symbol, in runs of the model outside the make
targets. The cross product reaches 1 degree RMS only after about 7,900 symbols,
and the folded detector after about 23,000. The carrier lock flag needs its
64-record dwell on top of that, with the held metric (about 2,500 in the narrow
gear) little above its set level of 2,048, and took 466 and 611 symbols from
restart at 25 kbaud with no offset at all and the narrow gear from the start,
in runs of the model outside the make targets. At this level no detector that
compares symbols within one symbol of each other leaves any part of 300 symbols
for the lock, and the estimate needs more than one order of magnitude more
symbols than the target.

**Acquisition candidates.** The estimation limit above holds for detectors
that compare symbols less than one symbol apart, and two designs that do not
were evaluated on the model (``python3 dv/model/acquisition_study.py``, the 12
cases of ``lock_8psk_10``, 400 symbols each). The stimulus of the study is
built at 50 kHz before the matched filter, so that the 128-bin window of each
job can be taken from it, and its lock times at 8PSK 16 dB agree with those of
section 3 within the spread between seeds.

The spectral FLL sums the power of the window's bins, weighted by the slope of
the profile's squared magnitude (the difference of its two neighbours), and
divides by the window power, which the AGC gain would stand in for. The sum
is odd in the offset and takes no decision. A second weighting, the
likelihood score dS/df / S^2 of the expected window power S at 10 dB, was
tried beside it. The table gives the RMS error of the estimate in hertz, per
job and as the mean of 16 jobs, as the range over the four offset cases of
each rate column (1,200 symbols per case).

===========  ===========  ============  ===============  ================
Symbol rate  Slope, job   Slope, 16     Likelihood, job  Likelihood, 16
===========  ===========  ============  ===============  ================
25 kbaud     737 to 994   205 to 439    384 to 431       60 to 205
12.5 kbaud   556 to 702   180 to 326    258 to 356       82 to 149
6.25 kbaud   393 to 515   135 to 182    289 to 361       81 to 159
===========  ===========  ============  ===============  ================

Each job's window covers 2.56 ms, which is 16 symbols at 6.25 kbaud, and the
periodogram of so few symbols varies by its full value from bin to bin
whatever the noise. After 16 jobs at 6.25 kbaud (128 symbols) the slope
weighting is still 135 to 182 Hz RMS off, 8 to 10 degrees per symbol, and not
tens of hertz. In degrees per symbol the error after a given number of symbols
is nearly the same at every rate, because a wider channel has more edge bins
per job but fewer jobs per symbol.

The hypothesis search runs 15 copies of a narrow gear (``kp`` 4, ``ki`` 9)
from preset frequencies 2.5 degrees per symbol apart, which cover +/-17.5
degrees per symbol, and keeps the copy with the highest ``lmetric`` at record
192. The spectral FLL was run as a first-order loop with the FLL term
``rq(256 (F - freq) >> 8, fll_shift + Df, 24)`` of the estimate ``F`` in
rows of 128 records, followed by the narrow second-order loop (S1), or with
the narrow loop and the FLL together from record 0 (S3). The bound is the
narrow gear (``kp`` 5, ``ki`` 11) started on the true frequency. Each design
ran with the present lock detector and with a faster one for 8PSK
(``LOCK_METRIC_SHIFT`` 6, set level 1,536, dwell 32). The table counts the
cases that lock within 300 symbols without a drop, slip or false lock.

=====================================  ========  =============
Design                                 Present   Faster lock
=====================================  ========  =============
Cross-product schedule (section 1)     0         0
Spectral FLL, slope weights, S1 or S3  0         0
Spectral FLL, likelihood, S1 or S3     0 to 1    1
Hypothesis search, 15 copies           2         2
True frequency, narrow gear            4         7
=====================================  ========  =============

Neither candidate comes near the bound, and the bound itself misses five of
the 12 cases. Timing lock alone comes after record 100 in four cases and not
within 400 records in the 25 kbaud case at +200 ppm and -300 Hz, and a carrier
held on the true frequency needs the dwell of a metric that stands little
above its set level. The hypothesis search would also need
15 derotations, angles and loop updates per record, which the carrier loop's
one update per visit does not allow. Neither design is built, and the
cross-product schedule stays.

**Lock statistic.** The folded cosine of a held 8PSK carrier at 10 dB has a
mean of about 0.29 of its spread per symbol, so a metric that separates a held
carrier from noise by 5 of its RMS needs about 300 symbols, the whole target.
In runs of the model outside the make targets, the faster detector of the
table let 2 of 48 noise channels set the flag in 2,000 symbols. A slow metric
(shift 8, set level 1,536) in the narrowing rows locked 8 of the 12 cases of
``lock_8psk_10_long`` against 7, but let 4 of 24 noise channels set the flag
in 5,000 symbols and locked one case falsely, because the metric carried from
the cross-product rows starts above the set level. The present detector is kept.

**Acquisition schedule.** The gear steps by the count of symbols since the
restart, and the carrier lock flag selects the tracking gear. The count stops
at 3,584 while the flag is set and wraps to 0 at 4,096 while it is clear, so a
lost lock starts the schedule again (section 3, Relock after a lost lock).
While the timing lock flag is clear the count waits at 128, and while the
carrier lock flag's dwell counts rows 0 to 2 run in their tracking gear. The steps
for 8PSK, with the loop settings at their reset values, are listed below
(kp and ki shifts).

=======  ==============  =========  =========  ================  =========  =========
Row      First symbol    kp shift   ki shift   FLL               Settling   Tracking
=======  ==============  =========  =========  ================  =========  =========
0        0               2          4          Folded, 2^-2      3, 7       3, 7
1        160             2          4          Folded, 2^-3      3, 7       3, 7
2        192             2          4          Folded, 2^-4      3, 7       3, 7
3        320             3          none       Cross, 2^-7       none       3, 8
4        704             3          none       Cross, 2^-10      none       3, 8
5        1,792           2          7          none              none       5, 11
6        2,240           3          8          none              none       5, 11
7        2,816           4          9          none              none       5, 11
8        3,392           5          11         none              none       5, 11
=======  ==============  =========  =========  ================  =========  =========

Rows 0 to 2 acquire 8PSK at 16 dB, and four effects set their gears. First,
at 6.25 kbaud a 300 Hz offset folds to 138 degrees per symbol, where the
folded detector has little slope, and before timing lock the detector and the
integral term often walk the frequency away from the carrier, up to the
detector's null at 22.5 degrees per symbol. The FLL of row 0 has four times
the gain of the other orders to pull it back quickly, and rows 1 and 2 halve
it twice, 32 and 64 symbols after a late timing lock, so that its noise falls
once the frequency has come in. Once timing is locked and the lock metric is
near, the FLL takes a quarter of the gain of its row. Second, the set dwell
runs in the tracking gear, a loop narrow enough that a frequency 3 to 4
degrees per symbol off the carrier turns the constellation and ends the
dwell. A wide settling gear (proportional gain 1/2) set
the flag on such a frequency, while its noise slipped the phase by a point
every 15 symbols or so and walked the integral term further off, and the flag
cleared about 100 symbols later. Third, an 8PSK dwell counts only with timing
lock, because before it the tracking gear held the metric above the set level
14 to 18 degrees per symbol off. Fourth, a channel whose timing locked after
record 200 or so would reach row 3 before its carrier could lock, and rows 3
and 4 then hold the flag at 0 until record 1,792. The wait at 128 keeps such
a channel in rows 0 to 2 for at least 192 records after timing lock.

In a map of the tracking gear alone, started on the carrier plus a fixed
frequency error (model runs outside the make targets, 32 runs per point),
shifts of 3 and 7 set the flag within 120 symbols of timing lock up to 400
x 2^-16 turn per symbol off, and shifts of 2 and 6 up to 700. The wider gear
removed the late runs of the model's phase sweep, but in the loop testbench
it set the flag before the frequency had come in, and 4 of the 448 cases of
the 8PSK sweeps then slipped or held a block above the false-lock error rate,
so the narrower gear is kept.

Rows 3 and 4 pull the frequency in with the cross product, first fast and then
with a longer average. Their first-order loop keeps the lock flag from being
set, because such a loop follows the carrier closely enough to set it while
the frequency error is still beyond the reach of the tracking gear. Rows 5 to
8 narrow the second-order loop, each pulling in what the wider one left, to the
gear that holds the carrier. The tracking gear narrows at row 3 and again at
row 5, so a channel locked at 16 dB in rows 0 to 2 settles its frequency in
the wider tracking gears first. BPSK, QPSK, pi/4-QPSK and DQPSK keep a single row without wait, whose
gear is chosen as in the next paragraph.

The step points and gains were chosen on the model over 5,000 symbols. In runs
outside the make targets on 24 cases, step points moved by 250 to 500 symbols
or a third cross-product stage gave 10 to 11 locks without slip against 12 for
the table, a difference smaller than the spread between seed sets, so the
schedule is not fitted to the cases of the tests.

**Gear of BPSK and the 4-point modulations.** At Es/N0 10 dB the folded FLL at
full gain (shift 4) moves the loop frequency of QPSK by 3 to 6 degrees per
symbol from record to record, while the wide proportional term keeps the
symbols on their points. The lock metric can then stay above its set level for
the 64 records of the dwell with the frequency 3 to 9 degrees per symbol off,
beyond the reach of the tracking gear, which has no FLL. Such a lock turns the
constellation within about 25 records, and the clear dwell holds the flag over
a block of errors before it clears. The set dwell therefore runs in the
tracking gear, so a frequency that the tracking gear cannot hold ends the
dwell instead of setting the flag. The FLL takes half its gain once the metric
reaches a quarter of its set level, where the detector's noise rather than the
offset sets the frequency error. The gear and the FLL step were chosen on
seeds 0 to 7 of the phase sweep below, and seeds 8 to 15 were held out.

**Detector comparison.** The schedule was run with each detector in rows 1
and 2, the folded one with its FLL shifts 5 lower to make up for its slope
(``python3 dv/model/loops.py --compare-detectors``, four seed sets of the 12
lock cases, 48 cases over 5,000 symbols). The table
counts the cases that set both flags without a slip or a false lock in the
5,000 symbols, and among them those whose flags never dropped afterwards.

=============  ==================  ===============
FLL detector   Locked, no slip     Also no drop
=============  ==================  ===============
Cross product  22 of 48            16
Folded         13 of 48            9
=============  ==================  ===============

The cross-product detector acquires more cases and is kept.

**Frequency wrap.** The loop frequency wraps within half the point spacing per
symbol. A loop whose frequency is one point spacing per symbol away from the
signal turns every symbol by exactly one point, and every per-symbol statistic
then looks locked. That false lock set both flags of an earlier loop at
8PSK, 16 dB, 6.25 kbaud, +200 ppm and +300 Hz with a symbol error rate of
0.78. In the wrapped range the state does not exist. A clamp at the same limit
was tried first on the model, and a loop that noise had pushed the wrong way
during timing acquisition then stayed at the limit, so the frequency wraps
instead.

**Lock detector.** The metric is the mean triangle cosine of the folded angle.
It is 0 for an angle spread over the turn, whatever its cause: noise alone, a
carrier not yet acquired, or a modulation with more points than the setting.
The flag changes only after 64 successive records on the other side of its
level, and its clear level is three quarters of its set level, or half of it
for 8PSK. The metric of a held 8PSK carrier at 10 dB lies within one RMS of the
set level. With the clear level at three quarters, the flag cleared after lock
in six of the seven cases of ``lock_8psk_10_long`` that locked, four of them
without a slip. With the clear level at half, 16 of the 48 cases of the
detector comparison hold both flags to the end. A lock on a
constellation turned by a multiple of the point spacing, and a lock of a
constellation whose points are a subset of those of the setting, cannot be told
from a correct lock and are not flagged as false. In the second case the
decisions are correct.

**Timing acquisition.** A channel whose first samples fall within about a
sixteenth of a symbol of a symbol centre starts with its on-time interpolants
on the symbol transitions. The Gardner detector has its unstable zero there,
with little slope, and the loop alone can take 200 records or more to leave
it, which leaves the carrier too few of the 300. The timing lock metric is
then clearly negative, because the mid interpolants sit on the symbol centres.
While the timing flag is clear and the metric is below -512, each record
nudges the timing loop output by 1/32 symbol, at most 15 times per restart and
always in the direction of the integrator's sign at the first nudge (Symbol
Engine section, Gardner Detector and Timing Filter). No record is dropped or
added, the mid and on-time interpolants keep alternating, and the 15 nudges
move the timing by less than half a symbol, so the symbol count of a channel
stays within one of elapsed time times rate.

Other designs were run on the model outside the make targets and not built. A
wider proportional timing gain while the timing flag is clear shortens the
records on average through its jitter, so a channel whose timing does not
lock loses symbols (up to 3 of 128 in the ``top_load`` throughput test). A
half-symbol jump of the timing drops a record, and one that adds a record
places two records of a channel one step apart, which the carrier loop's
pipeline cannot serve. Nudges that take the integrator's sign at every record
cancel while the integrator stays near 0, and a level of -256 fires on records
whose metric has not settled.

The table gives the phase sweep on the model
(``python3 dv/model/acquisition_study.py --phase-sweep --seeds 8`` with
``--first-seed 0`` and ``--first-seed 8``, 16 initial timing phases, the four
offset sign pairs, 600 symbols, 512 runs per line and seed set). A miss is a
run that holds both flags only after record 300, or not at all. The worst
column gives the latest record from which both flags stay set, the medians
column its median in each seed set, and the last column the latest first
timing lock, each over both seed sets.

=========================  ==========  ===========  =====  ========  ===========
Configuration              Seeds 0-7   Seeds 8-15   Worst  Medians   Timing lock
=========================  ==========  ===========  =====  ========  ===========
8PSK, 16 dB, 25 kbaud      0           0            285    151, 150  162
8PSK, 16 dB, 12.5 kbaud    0           0            287    150, 152  167
8PSK, 16 dB, 6.25 kbaud    0           0            298    154, 154  176
QPSK, 10 dB, 25 kbaud      0           0            254    125, 128  189
QPSK, 10 dB, 12.5 kbaud    0           0            300    141, 145  174
QPSK, 10 dB, 6.25 kbaud    0           0            291    168, 166  201
QPSK, 16 dB, 25 kbaud      0           0            174    102, 101  163
QPSK, 16 dB, 12.5 kbaud    0           0            176    111, 111  175
QPSK, 16 dB, 6.25 kbaud    0           0            213    127, 127  178
=========================  ==========  ===========  =====  ========  ===========

Every run sets its timing flag by record 201, and no run misses in these two
seed sets. Over more seeds a few runs still lock late (section 5).

2 Conditions
============

The stimulus is made directly in the conditioned domain, as ``COND_W``-bit
samples at the post-half-band rate of the channel. Random symbols with the
raised-cosine pulse of roll-off 0.35 (the transmit and matched root-raised-cosine
pulses together) are summed over 8 symbols either side. White noise is passed
through the unit-energy root-raised-cosine pulse, so Es/N0 holds at the symbol
instant exactly as it would after the matched filter. The timing phase, the
carrier phase and the data are random per case. The signal level is 2^13 RMS
at the symbol instants, the AGC output level, except in the two cases marked
high, which are 18 dB louder. The carrier offset is a rotation of the samples,
and the rate offset is applied to ``rate_step``, which is set 200 ppm above or
below the ratio of twice the symbol rate to the sample rate.

The channel settings are listed below.

===========  =========  ===========  ===================  ===================
Symbol rate  Half-band  Sample rate  Samples per symbol   Used for
===========  =========  ===========  ===================  ===================
25 kbaud     0          50 kHz       2                    Lock time and BER
12.5 kbaud   0          50 kHz       4                    BER
12.5 kbaud   1          25 kHz       2                    Lock time and BER
6.25 kbaud   2          12.5 kHz     2                    Lock time and BER
===========  =========  ===========  ===================  ===================

QPSK symbols sit at 45 + 90k degrees and carry Gray bits (I < 0, Q < 0).
8PSK symbols sit at 45k degrees and carry the Gray code of k. A decision is
the sign pair for QPSK and the nearest point for 8PSK, taken from the soft
outputs of the record.

3 Lock Time
===========

The lock time is the number of the first record that carries both the timing
lock and the carrier lock flag, counted from the restart record 0. The miss
rules (late lock, drop, slip and false lock) are those of the Test Plan, Loop
Tests. Every case ran for 800 symbols on the RTL of ``gdc_symbol_engine`` in
the loop testbench (the ``loops`` tests of ``make test``, run as
``python3 dv/run_tests.py loops``) with the acquisition schedule, and every
record and final status beat matched the transaction model.

The table gives the lock time in symbols per case, at the reset values of
the loop settings. None marks a case that never set both flags. No case
dropped a flag, slipped or locked falsely.

=========  ======  ======  ========  ========  ==========  ==========
Mod        Es/N0   Rate    Carrier   25 kbaud  12.5 kbaud  6.25 kbaud
=========  ======  ======  ========  ========  ==========  ==========
QPSK       10 dB   +200    +300 Hz   115       130         164
QPSK       10 dB   -200    -300 Hz   187       151         149
QPSK       10 dB   +200    -300 Hz   87        99          261
QPSK       10 dB   -200    +300 Hz   105       172         179
QPSK       16 dB   +200    +300 Hz   129       97          139
QPSK       16 dB   -200    -300 Hz   97        100         123
QPSK       16 dB   +200    -300 Hz   126       122         114
QPSK       16 dB   -200    +300 Hz   88        106         127
8PSK       10 dB   +200    +300 Hz   none      none        none
8PSK       10 dB   -200    -300 Hz   none      none        none
8PSK       10 dB   +200    -300 Hz   none      none        none
8PSK       10 dB   -200    +300 Hz   none      none        none
8PSK       16 dB   +200    +300 Hz   170       143         205
8PSK       16 dB   -200    -300 Hz   147       117         196
8PSK       16 dB   +200    -300 Hz   93        138         133
8PSK       16 dB   -200    +300 Hz   206       141         129
BPSK       10 dB   +200    +300 Hz   87        97          104
BPSK       10 dB   -200    -300 Hz   92        109         107
BPSK       10 dB   +200    -300 Hz   79        95          99
BPSK       10 dB   -200    +300 Hz   81        106         109
pi/4-QPSK  10 dB   +200    +300 Hz   100       129         205
pi/4-QPSK  10 dB   -200    -300 Hz   121       223         153
pi/4-QPSK  10 dB   +200    -300 Hz   95        169         136
pi/4-QPSK  10 dB   -200    +300 Hz   148       113         175
DQPSK      10 dB   +200    +300 Hz   143       88          178
DQPSK      10 dB   -200    -300 Hz   111       126         249
DQPSK      10 dB   +200    -300 Hz   151       135         142
DQPSK      10 dB   -200    +300 Hz   153       138         150
=========  ======  ======  ========  ========  ==========  ==========

The rate column is the offset of ``rate_step`` in ppm. The 12.5 kbaud column
uses one half-band stage, and the 6.25 kbaud column two. The two high-level
cases (QPSK and 8PSK at 25 kbaud, 16 dB, +200 ppm and +300 Hz) locked at 84
and 199 symbols.

Every case of QPSK at 10 and 16 dB, 8PSK at 16 dB, BPSK, pi/4-QPSK and DQPSK
meets the 300-symbol target, with 261 symbols as the latest (QPSK, 10 dB,
6.25 kbaud, +200 ppm, -300 Hz). 8PSK at 16 dB locks in rows 0 to 2, before the
schedule steps. 8PSK at 10 dB does not lock within 800 symbols (section 5).

**8PSK at 10 dB over 5,000 symbols.** The same 12 cases ran for 5,000 symbols
on the RTL (test ``lock_8psk_10_long`` of ``python3 dv/run_tests.py loops``),
and every record and status beat matched the model. The table gives the lock
time in symbols, and for the cases that locked the number of later drops of
a flag, of slips and of blocks with a false lock. The rate column is the
offset of ``rate_step`` in ppm.

===========  ======  ========  =====  =====  =====  =====
Symbol rate  Rate    Carrier   Lock   Drops  Slips  False
===========  ======  ========  =====  =====  =====  =====
25 kbaud     +200    +300 Hz   none
25 kbaud     -200    -300 Hz   none
25 kbaud     +200    -300 Hz   none
25 kbaud     -200    +300 Hz   2,084  1      1      2
12.5 kbaud   +200    +300 Hz   none
12.5 kbaud   -200    -300 Hz   2,073  1      0      0
12.5 kbaud   +200    -300 Hz   2,910  0      0      0
12.5 kbaud   -200    +300 Hz   2,677  2      0      1
6.25 kbaud   +200    +300 Hz   2,640  0      0      0
6.25 kbaud   -200    -300 Hz   none
6.25 kbaud   +200    -300 Hz   2,121  0      0      0
6.25 kbaud   -200    +300 Hz   1,869  2      8      8
===========  ======  ========  =====  =====  =====  =====

Seven of the 12 cases set both flags within 5,000 symbols, from symbol 1,869
to 2,910. Three of them hold both flags from then on without a slip, which
passes the rule of the test with a 5,000-symbol limit. Two clear a flag after
lock without a slip, one of them twice and with one block above the
false-lock error rate, and two slip. The other five do not lock in 5,000
symbols.

**Relock after a lost lock.** A channel whose carrier lock flag stays clear
for 512 records after a lock held past record 3,584 starts its schedule again
at row 0 (Symbol Engine section, Carrier Loop). The relock tests lock QPSK at
10 dB and 8PSK at 16 dB, then at symbol 3,700 either step the carrier by
+300 Hz or turn the signal off for 256 symbols, leaving the noise. The table
gives the relock time in records after the end of the event, on the RTL
(tests ``relock_step`` and ``relock_fade`` of ``python3 dv/run_tests.py
loops``), with every record matching the model. A time of 0 means that the
flags never cleared.

==========  ===========  ======  ========  ==========  ==========
Mod         Symbol rate  Rate    Carrier   Step        Fade
==========  ===========  ======  ========  ==========  ==========
QPSK 10 dB  25 kbaud     +200    +300 Hz   0           176
QPSK 10 dB  6.25 kbaud   -200    -300 Hz   247         190
8PSK 16 dB  25 kbaud     +200    -300 Hz   846         93
8PSK 16 dB  6.25 kbaud   -200    +300 Hz   867         37
==========  ===========  ======  ========  ==========  ==========

After the 8PSK step the carrier flag clears, the count runs for 512 records
and row 0 relocks. Without the restart such a channel would stay in the
narrowest gear, which cannot pull in 300 Hz. The fade is short enough that the
8PSK loop keeps its frequency and relocks in the last row before the count
wraps. Each test has 4 channels of 5,000 symbols and runs in about 9 s on one
core.

**Burst after silence.** After silence the AGC gain has risen far above its
settled value, and the first records of a burst leave the AGC several times
too large. The timing lock metric scales with the amplitude, so it could
cross its set level before the timing loop had converged and clear once the
gain had settled. The timing detector therefore holds its metric and flag in a
record with an interpolant part beyond twice the AGC output level (Symbol
Engine section, Lock Detectors). The test ``burst_after_silence`` runs 8 QPSK
channels (25 and 6.25 kbaud, the four offset pairs) whose first 64 symbols
carry only noise 30 dB below the burst, with a lock limit of 364 records from
the restart. On the RTL no timing flag clears after it was first set, and the
channels lock at records 149 to 212. Without the hold, the model clears the
timing flag after its first set in 13 of 24 such channels (the 8 of the test
and 16 more with other seeds), in runs outside the make targets.

The held records still drive the Gardner detector, so after silence the
timing integrator can start far from its settled value, and the metric can
then sit near its set level for a few hundred records while the timing loop
converges. The timing flag therefore clears only after 64 successive records
below its clear level (Symbol Engine section, Lock Detectors). The dwell
leaves every lock time of this section as it was, because the flag still
sets on the first record at its level.

**Carrier offset at 300 symbols.** The model ran the 12 cases of 8PSK at
10 dB (both rate offsets, both carrier signs, the three rate columns) at
carrier offsets of 0, 25, 50, 100, 150, 200 and 300 Hz over 400 symbols
(``make model-loops``). Two of the 12 cases at 150 Hz locked within 300
symbols and no case at any other offset, and the earliest lock of any case
came at symbol 232. There is no carrier offset, not even 0 Hz, at which all
cases lock within 300 symbols. The estimation limit of section 1 explains the miss at the larger
offsets. At 0 Hz the 320 symbols of rows 0 to 2, whose wide loop slips at
this level, and the 64-record dwell of the flag, whose metric lies close to
its set level, leave no room in 300 symbols.

Noise alone, in every modulation setting and rate column (15 channels), and
an 8PSK signal read as QPSK at 10 and 16 dB (24 cases) set no carrier lock
flag in 2,000 symbols. A QPSK signal read as 8PSK sets carrier lock in the 12
cases at 16 dB and in one at 10 dB (12.5 kbaud, -200 ppm, +300 Hz, 67
records with the flag set), as the Symbol Engine section, Lock Detectors,
allows.

4 Bit Error Rate
================

QPSK was run at four levels around the 1e-3 point, with four channels of
20,000 symbols per level, one per channel setting of section 2. The bits are
counted from the lock record on, with the alignment of the first block kept
for the whole run (test ``ber_curve`` of ``make test``). The table gives the
measured curve.

=======  =======  ========  ========  ===========
Es/N0    Eb/N0    Bits      BER       Theory
=======  =======  ========  ========  ===========
8.8 dB   5.79 dB  158,582   4.21e-3   2.94e-3
9.8 dB   6.79 dB  158,846   1.32e-3   1.00e-3
10.8 dB  7.79 dB  159,048   4.59e-4   2.63e-4
11.8 dB  8.79 dB  159,018   8.18e-5   5.00e-5
=======  =======  ========  ========  ===========

BER 1e-3 is reached at Eb/N0 of 7.05 dB, a loss of 0.26 dB against the 0.5 dB
allowed. At Es/N0 of 10.30 dB (test ``ber``), sixteen channels of 2,500
symbols gave 55 errors in 76,064 bits (7.23e-4), below the 1e-3 limit.

5 Known Issues
==============

The cases below miss the lock target and are listed in the known issues of
the testbench.

**8PSK at 10 dB** (``lock_8psk_10``, 0 of 12 cases, and ``lock_8psk_10_long``,
3 of 12). No case of ``lock_8psk_10`` locks within its 800 symbols, and over
carrier offsets from 0 to 300 Hz the model locks 2 of 84 within 300 symbols,
both at 150 Hz (``make model-loops``). The miss is set by the estimation limit
of section 1. A frequency estimate at this level needs about 7,900 symbols of
the cross-product detector for an error of 1 degree per symbol RMS, against the
300 symbols of the target, and the lock flag needs a further 64-record dwell
on a metric close to its set level. Over 5,000 symbols the schedule locks 7 of the 12 cases on
the RTL (``python3 dv/run_tests.py loops``, test ``lock_8psk_10_long``), 3 of
them without a later drop or slip. Two other designs were run on the model and
acquired no case: the FLL at ``fll_shift`` 0 to 8 with acquisition gears of
``pll_kp_shift`` 2 to 5, and a phase detector on the angle of a running mean of
the folded vector over 4 to 16 symbols. Best figures: 0 of 12 within 300
symbols on the RTL, 7 of 12 within 5,000 symbols (3 of 12 without a drop or
slip), earliest lock at symbol 1,869.

**Acquisition tail on the model.** Every sweep test passes, but the phase
sweep of section 1 still has a few late runs. Over noise seeds 0 to 31
(2,048 runs per configuration, 18,432 in all) one run misses, 8PSK at 16 dB
and 12.5 kbaud (-200 ppm, +300 Hz), which sets timing lock at record 112 and
holds both flags only from record 317, so the carrier loop sets the miss
(``python3 dv/model/acquisition_study.py --phase-sweep --seeds 8`` with
``--first-seed`` 0, 8, 16 and 24). Over seeds 32 to 63 three runs miss. One
is 8PSK at 16 dB and 12.5 kbaud, which does not hold both flags within its
600 symbols, and two are QPSK at 10 dB and 6.25 kbaud, from records 306 and
315 (``--first-seed`` 32, 40, 48 and 56). Over the 32 held-out seeds from
1,000 five runs miss (``--held-out``). Two are 8PSK at 16 dB, one at
12.5 kbaud from record 305 and one at 6.25 kbaud that does not hold both
flags within its 600 symbols, and three are QPSK at 10 dB, from records 304
to 334. No QPSK run at 16 dB misses in any of these seed sets, and no run
drops a flag or sets carrier lock off frequency. The runs that missed on the
previous loops are replayed on the RTL by ``late_8psk_16`` and
``late_qpsk_10``, and all 14 now lock by symbol 265. A wider triangle for the
8PSK frequency detector while timing is locked and the lock metric is low
was tried on the previous loops, moved the late runs to other seeds rather
than removing them, and was not built. Best figure: 1 of 18,432 runs late
over seeds 0 to 31, at record 317.

6 Commands
==========

The table lists the runs that produced these figures.

=================================================  ========================================
Command                                            Result
=================================================  ========================================
``make test``                                      Loop testbench among the others, figures
                                                   of sections 3 and 4 from its ``loops``
                                                   tests
``python3 dv/run_tests.py loops``                  The loop tests alone, with the build
``make model-loops``                               The same cases on the model alone, the
                                                   8PSK 10 dB cases over 5,000 symbols and
                                                   the carrier offset sweep of section 3
``python3 dv/model/loops.py --detector-stats``     Slope and noise of both frequency
                                                   detectors (section 1)
``python3 dv/model/loops.py --compare-detectors``  The schedule with either frequency
                                                   detector, 48 cases over 5,000 symbols
                                                   (section 1)
``python3 dv/model/acquisition_study.py``          Spectral FLL and hypothesis search
                                                   against the schedule and the bound of
                                                   the true frequency (section 1)
``python3 dv/model/acquisition_study.py``          With ``--phase-sweep --seeds 8`` and
                                                   ``--first-seed`` 0 to 56 in steps of 8,
                                                   or with ``--held-out``, the timing
                                                   phase sweep (sections 1 and 5)
=================================================  ========================================

The loop tests are ``lock_qpsk_10``, ``lock_qpsk_16``, ``lock_8psk_10``,
``lock_8psk_10_long``, ``lock_8psk_16``, ``lock_bpsk``, ``lock_pi4qpsk``,
``lock_dqpsk``, ``sweep_8psk_16``, ``sweep_qpsk_10``, ``sweep_qpsk_16``,
``sweep_8psk_16_12k5``, ``sweep_8psk_16_6k25``, ``sweep_qpsk_10_12k5``,
``sweep_qpsk_10_6k25``, ``sweep_qpsk_16_12k5``, ``sweep_qpsk_16_6k25``,
``no_lock_noise``, ``no_lock_8psk_as_qpsk``, ``no_lock_qpsk_as_8psk``,
``burst_after_silence``, ``relock_step``, ``relock_fade``, ``ber`` and
``ber_curve``, as described in the Test Plan, Loop Tests. Every one of them
also checks that each channel carrying a signal delivers the elapsed input
time times its symbol rate in records, within one symbol. Other loop
settings are given to the model as ``--config FIELD=VALUE``, for example
``python3 dv/model/loops.py --config pll_kp_shift=3``.

The long run repeats ``ber_curve`` with 100,000 symbols per channel and is not
part of the regular tests. Its vectors are written with
``python3 dv/loops/vectors.py --out build/loops/vectors --tests ber_long``, and
the testbench is then run with ``+test=ber_long``. It has not been run on the
present loops.

7 Not Run
=========

The following were not measured:

* An 8PSK bit error curve, beyond the symbol error rates of the lock tests.
* Matched-filter profiles with roll-off 0.25, and signals through the front
  half, the mix and the half-band stages. The stimulus has no quantization
  other than the rounding of the samples.
* Levels other than 2^13 and 2^16 RMS, overload bursts and restarts in mid
  stream.
* Loop settings other than the reset values, except in the symbol testbench,
  whose tests compare records with the model and do not measure lock time.
