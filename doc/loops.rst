.. ============================================================================
.. loops.rst : measured lock time and bit error rate of the loops
.. ============================================================================

================
Loop Performance
================

The carrier loop of the symbol engine measures the angle of every derotated
symbol and folds it by the number of constellation points, so its phase
detector, its frequency detector and its lock detector are free of the data
and of the signal level. The loop acquires with a wide second-order loop and an
FLL, and shifts to a narrower loop without the FLL once the carrier lock flag
is set. The Symbol Engine section, Carrier Loop to Lock Detectors, gives the
arithmetic. This section gives the reasons for the design, the conditions of
the measurements and their results.

The requirements are lock within 300 symbols for QPSK and 8PSK at Es/N0 of 10
and 16 dB with +/-200 ppm rate offset and +/-300 Hz carrier offset, and a QPSK
bit error rate after lock within 0.5 dB of theory at 1e-3.

1 Design
========

**Frequency detector.** The largest offset of the requirements, 300 Hz at
6.25 kbaud, turns the carrier by 17.3 degrees per symbol. The earlier loop
took a hard decision on the phase step between successive symbols and used the
distance to the decided step as the frequency error. For 8PSK at 10 dB the
phase step carries the noise of two symbols, about 18 degrees RMS, against a
decision sector of plus or minus 22.5 degrees, so the decided step is often
wrong and the mean error is nearly flat in the offset. The folded angle
removes the data without a decision, and the triangle of the folded step gives
a step near the sector edge, which is as likely to be noise as offset, almost
no weight. Both detectors keep their sign up to half the point spacing per
symbol. At 10 dB the folded 8PSK angle is itself spread over nearly the whole
turn (eight times 12.8 degrees RMS), and every detector that compares
successive symbols is then mostly noise. A frequency estimate at this level
needs a coherent average over many symbols, which the offset prevents until it
has been removed.

**Gear shift.** The acquisition gear has four times the integral gain and
twice the proportional gain of the tracking gear, and the FLL. The tracking
gear keeps the phase jitter, and with it the QPSK loss, low. The carrier lock
flag selects the gear, so the gear changes with the same dwell as the flag.

**Frequency wrap.** The loop frequency wraps within half the point spacing per
symbol. A loop whose frequency is one point spacing per symbol away from the
signal turns every symbol by exactly one point, and every per-symbol statistic
then looks locked. That false lock set both flags of the earlier loop at
8PSK, 16 dB, 6.25 kbaud, +200 ppm and +300 Hz with a symbol error rate of
0.78. In the wrapped range the state does not exist. A clamp at the same limit
was tried first on the model, and a loop that noise had pushed the wrong way
during timing acquisition then stayed at the limit, so the frequency wraps
instead.

**Lock detector.** The metric is the mean triangle cosine of the folded angle.
It is 0 for an angle spread over the turn, whatever its cause: noise alone, a
carrier not yet acquired, or a modulation with more points than the setting.
The flag changes only after 64 successive records on the other side of its
level, and its clear level is three quarters of its set level. A lock on a
constellation turned by a multiple of the point spacing, and a lock of a
constellation whose points are a subset of those of the setting, cannot be
told from a correct lock and are not flagged as false. In the second case the
decisions are correct.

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
the loop testbench (``make test``), and every record and final status beat
matched the transaction model.

The table gives the lock time in symbols per case, at the reset values of
the loop settings. None marks a case that never set both flags. No case
dropped a flag, slipped or locked falsely.

=========  ======  ======  ========  ========  ==========  ==========
Mod        Es/N0   Rate    Carrier   25 kbaud  12.5 kbaud  6.25 kbaud
=========  ======  ======  ========  ========  ==========  ==========
QPSK       10 dB   +200    +300 Hz   117       123         188
QPSK       10 dB   -200    -300 Hz   284       142         170
QPSK       10 dB   +200    -300 Hz   84        107         265
QPSK       10 dB   -200    +300 Hz   106       156         142
QPSK       16 dB   +200    +300 Hz   151       96          132
QPSK       16 dB   -200    -300 Hz   95        100         124
QPSK       16 dB   +200    -300 Hz   127       149         174
QPSK       16 dB   -200    +300 Hz   87        107         124
8PSK       10 dB   +200    +300 Hz   none      none        none
8PSK       10 dB   -200    -300 Hz   none      none        none
8PSK       10 dB   +200    -300 Hz   none      none        none
8PSK       10 dB   -200    +300 Hz   none      none        none
8PSK       16 dB   +200    +300 Hz   208       140         292
8PSK       16 dB   -200    -300 Hz   178       157         244
8PSK       16 dB   +200    -300 Hz   80        136         179
8PSK       16 dB   -200    +300 Hz   205       228         183
BPSK       10 dB   +200    +300 Hz   88        174         99
BPSK       10 dB   -200    -300 Hz   92        158         102
BPSK       10 dB   +200    -300 Hz   79        95          99
BPSK       10 dB   -200    +300 Hz   81        162         108
pi/4-QPSK  10 dB   +200    +300 Hz   106       127         230
pi/4-QPSK  10 dB   -200    -300 Hz   455       263         171
pi/4-QPSK  10 dB   +200    -300 Hz   111       208         134
pi/4-QPSK  10 dB   -200    +300 Hz   203       111         232
DQPSK      10 dB   +200    +300 Hz   197       88          307
DQPSK      10 dB   -200    -300 Hz   131       149         216
DQPSK      10 dB   +200    -300 Hz   214       205         227
DQPSK      10 dB   -200    +300 Hz   179       128         365
=========  ======  ======  ========  ========  ==========  ==========

The rate column is the offset of ``rate_step`` in ppm. The 12.5 kbaud column
uses one half-band stage, and the 6.25 kbaud column two. The two high-level
cases (QPSK and 8PSK at 25 kbaud, 16 dB, +200 ppm and +300 Hz) locked at 85
and 163 symbols.

QPSK at 10 and 16 dB, 8PSK at 16 dB and BPSK meet the 300-symbol target in
every case, with 292 symbols as the latest (8PSK, 16 dB, 6.25 kbaud,
+200 ppm, +300 Hz, the false lock of the earlier loop). 8PSK at 10 dB never
locks, one pi/4-QPSK case and two DQPSK cases lock late (section 5).

Noise alone, in every modulation setting and rate column (15 channels), and
an 8PSK signal read as QPSK at 10 and 16 dB (24 cases) set no carrier lock
flag in 2,000 symbols. A QPSK signal read as 8PSK sets carrier lock in the 12
cases at 16 dB and in none at 10 dB, as the Symbol Engine section, Lock
Detectors, allows.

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
8.8 dB   5.79 dB  157,686   4.20e-3   2.94e-3
9.8 dB   6.79 dB  158,820   1.32e-3   1.00e-3
10.8 dB  7.79 dB  158,940   4.59e-4   2.63e-4
11.8 dB  8.79 dB  158,958   8.81e-5   5.00e-5
=======  =======  ========  ========  ===========

BER 1e-3 is reached at Eb/N0 of 7.05 dB, a loss of 0.26 dB against the 0.5 dB
allowed. At Es/N0 of 10.30 dB (test ``ber``), sixteen channels of 2,500
symbols gave 58 errors in 75,552 bits (7.68e-4), below the 1e-3 limit.

5 Known Issues
==============

The cases below miss the lock target and are listed in the known issues of
the testbench.

**8PSK at 10 dB** (``lock_8psk_10``, 0 of 12 cases). The carrier is not
acquired at any rate, and the carrier lock flag is never set. The figures of
this paragraph come from runs of the model outside the make targets. The loop
was run on the model with the acquisition gear held (carrier lock threshold 0)
and the offsets removed: at the reset gains it slips, and only a gear of
``pll_kp_shift`` 5 and ``pll_ki_shift`` 11 or narrower holds the carrier,
which then cannot pull in even 50 Hz at 25 kbaud. Two designs were tried on
the model beyond the one specified: the FLL at ``fll_shift`` 0 to 8 with
acquisition gears of ``pll_kp_shift`` 2 to 5, and a phase detector on the
angle of a running mean of the folded vector over 4 to 16 symbols, which
averages the noise before the angle is taken. Neither acquired a single case.
At this level the folded 8PSK angle is spread over most of the turn, so any
detector that needs no decision sees mostly noise, and one that takes
decisions is wrong too often while the carrier still turns. The mean of the
lock metric of a held carrier, at most about 2,700 (Symbol Engine section,
Lock Detectors), also lies within three times the RMS noise of the metric for
a spread angle, about 1,200, so a flag at this level would also set on
noise. Best figure: none of the 12 cases locks.

**pi/4-QPSK at 10 dB** (``lock_pi4qpsk``, 11 of 12). The 25 kbaud case at
-200 ppm and -300 Hz locks at symbol 455. Its timing lock flag is first set
at symbol 367, and the carrier locks 88 symbols later.

**DQPSK at 10 dB** (``lock_dqpsk``, 10 of 12). The 6.25 kbaud cases at
+200 ppm, +300 Hz and at -200 ppm, +300 Hz lock at symbols 307 and 365. In
the second, timing lock comes at symbol 353. In the first, timing lock comes
at symbol 132, and the carrier lock metric crosses its set level near symbol
190 and falls back below it several times before the 64 records of the dwell
are complete. The late timing lock of the pi/4-QPSK case and of the second
DQPSK case comes from the timing loop, whose gains were left as they were.

6 Commands
==========

The table lists the runs that produced these figures.

=================================  ==================================================
Command                            Result
=================================  ==================================================
``make test``                      Loop testbench among the others, figures of
                                   sections 3 and 4 from its ``loops`` tests
``python3 dv/run_tests.py loops``  The loop tests alone, with the build
``make model-loops``               The same cases on the model alone
=================================  ==================================================

The loop tests are ``lock_qpsk_10``, ``lock_qpsk_16``, ``lock_8psk_10``,
``lock_8psk_16``, ``lock_bpsk``, ``lock_pi4qpsk``, ``lock_dqpsk``,
``no_lock_noise``, ``no_lock_8psk_as_qpsk``, ``no_lock_qpsk_as_8psk``,
``ber`` and ``ber_curve``, as described in the Test Plan, Loop Tests. Other
loop settings are given to the model as ``--config FIELD=VALUE``, for example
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
