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
decision sector of plus or minus 22.5 degrees, so the decided step is wrong so
often that the mean error is nearly flat in the offset. The folded angle
removes the data without a decision, and the triangle of the folded step gives
a step near the sector edge, which is as likely to be noise as offset, almost
no weight. Both detectors keep their sign up to half the point spacing per
symbol, and the triangle detector has the better ratio of mean to spread at
every offset where the two differ, by about half at 8PSK, 16 dB and 17
degrees per symbol. At 10 dB the folded 8PSK angle is itself spread over
nearly the whole turn (eight times 12.8 degrees RMS), and every detector that
compares successive symbols has a ratio of mean to spread near 0.05 per
symbol. A frequency estimate over a few hundred symbols at this level needs a
coherent average over many symbols, which the offset prevents until it has
been removed. For this case the loop relies on its wide acquisition gear.

**Gear shift.** The acquisition gear has four times the integral gain and
twice the proportional gain of the tracking gear, and the FLL. The tracking
gear keeps the phase jitter, and with it the QPSK loss, low. The carrier lock
flag selects the gear, so the gear changes with the same dwell as the flag.

**Lock detector.** The metric is the mean triangle cosine of the folded angle.
It is 0 for an angle spread over the turn, whatever its cause: noise alone, a
carrier not yet acquired, or a modulation with more points than the setting.
The flag changes only after 64 successive records on the other side of its
level, and its clear level is three quarters of its set level. The loop
frequency wraps within half the point spacing per symbol, which excludes the
false lock at one point spacing per symbol, in which every symbol is turned by
one point and every per-symbol statistic looks locked. A clamp at the same
limit was tried first on the model, and a loop that noise pushed the wrong way
during timing acquisition then stayed at the limit, so the frequency wraps
instead. That false lock is what set
both flags of the earlier loop at 8PSK, 16 dB, 6.25 kbaud, +200 ppm and
+300 Hz with a symbol error rate of 0.78. A lock on a constellation turned by
a multiple of the point spacing, and a lock of a constellation whose points
are a subset of those of the setting, cannot be told from a correct lock and
are not flagged as false. In the second case the decisions are correct.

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

3 Results
=========

The loops of section 1 have not yet been measured. Their lock times and bit
error rates will be given here from ``make model-loops`` and from the loop
testbench. The figures of the earlier loop no longer apply and have been
removed.

4 Commands
==========

The table lists the runs that produced these figures.

=================================  ==================================================
Command                            Result
=================================  ==================================================
``make model-loops``               Model lock and BER tables, about 30 s
``python3 dv/run_tests.py loops``  Tests ``lock_time``, ``ber`` and ``ber_curve`` on
                                   the RTL, about 90 s with the build
=================================  ==================================================

``make model-loops`` runs ``python3 dv/model/loops.py`` on eight processes. It
exits with an error while a target is missed. Other loop settings are given
as ``--config FIELD=VALUE``, for example
``python3 dv/model/loops.py --config pll_kp_shift=6``. The testbench
tests fail on a record or status mismatch with the model, and on a missed
target: ``lock_time`` when a channel locks after 300 symbols, drops a flag, or
has more than four times the theoretical BER after lock, ``ber`` when the
pooled BER at 10.30 dB exceeds 1e-3, and ``ber_curve`` when the loss at 1e-3
exceeds 0.5 dB.

The long run repeats ``ber_curve`` with 100,000 symbols per channel and is not
part of the regular tests. Its vectors are written with
``python3 dv/loops/vectors.py --out build/loops/vectors --tests ber_long``, and
the testbench is then run with ``+test=ber_long``.

5 Not Run
=========

The following were not measured:

* BPSK, pi/4-QPSK and DQPSK lock time and error rate.
* An 8PSK bit error curve, beyond the symbol error rates at 16 dB.
* Matched-filter profiles with roll-off 0.25, and signals through the front
  half, the mix and the half-band stages. The stimulus has no quantization
  other than the rounding of the samples.
* Levels other than 2^13 and 2^16 RMS, overload bursts and restarts in mid
  stream.
* Loop settings other than the reset values on the RTL. The search of
  section 4 ran on the model only.
