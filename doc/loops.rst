.. ============================================================================
.. loops.rst : measured lock time and bit error rate of the loops
.. ============================================================================

================
Loop Performance
================

The timing and carrier loops of the symbol engine were measured for lock time
and bit error rate with the loop settings at their reset values. Each case was
run on the bit-exact transaction model and, for the cases of the loop
testbench in ``dv/loops``, on the RTL of ``gdc_symbol_engine``. Every record and every final
status beat of the RTL matched the model bit for bit in these runs, so the two
give the same figures for the same case.

The requirements are lock within 300 symbols for QPSK and 8PSK at Es/N0 of 10
and 16 dB with +/-200 ppm rate offset and +/-300 Hz carrier offset, and a QPSK
bit error rate after lock within 0.5 dB of theory at 1e-3. The loops meet the
lock time for QPSK at both levels with no slip, and the QPSK loss at 1e-3 is
0.33 dB. They miss the lock time for 8PSK at 10 dB, and one 8PSK case at
16 dB locks falsely.

1 Conditions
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

2 Lock Time
===========

The lock time is the number of the first record that carries both the timing
lock and the carrier lock flag, counted from the restart record 0. After lock,
the records are compared with the sent symbols in blocks of 128. A change of
symbol alignment or constellation rotation between blocks is a slip, and a
record without both flags after the lock is a drop. Each case ran for 800
symbols.

The table gives the lock time in symbols per case. S marks a case that
slipped after lock, D a case that dropped a flag, and none a case that never
locked.

=====  =======  ======  =======  ========  ==========  ==========
Mod    Es/N0    Rate    Carrier  25 kbaud  12.5 kbaud  6.25 kbaud
=====  =======  ======  =======  ========  ==========  ==========
QPSK   10 dB    +200    +300 Hz  53        103         236
QPSK   10 dB    -200    -300 Hz  186       126         170
QPSK   10 dB    +200    -300 Hz  85        70          243
QPSK   10 dB    -200    +300 Hz  61        147         119
QPSK   16 dB    +200    +300 Hz  130       48          82
QPSK   16 dB    -200    -300 Hz  57        54          75
QPSK   16 dB    +200    -300 Hz  95        118         180
QPSK   16 dB    -200    +300 Hz  60        56          104
8PSK   10 dB    +200    +300 Hz  none      none        none
8PSK   10 dB    -200    -300 Hz  none      none        none
8PSK   10 dB    +200    -300 Hz  none      none        none
8PSK   10 dB    -200    +300 Hz  none      none        none
8PSK   16 dB    +200    +300 Hz  182       122         228 S
8PSK   16 dB    -200    -300 Hz  170       124         261
8PSK   16 dB    +200    -300 Hz  112       149         167
8PSK   16 dB    -200    +300 Hz  157       192         121
=====  =======  ======  =======  ========  ==========  ==========

The rate column is the offset of ``rate_step`` in ppm. The 12.5 kbaud column
uses one half-band stage, and the 6.25 kbaud column two. The two high-level
cases (QPSK and 8PSK at 25 kbaud, 16 dB, +200 ppm and +300 Hz) locked at 41
and 129 symbols with no slip.

For 8PSK at 10 dB the carrier lock flag is never set, so the FLL stays on, and
the decisions change rotation or lose the symbol alignment within a few
hundred symbols. The flag is therefore right to stay clear, but the loops do
not acquire 8PSK at this level. The 8PSK case at 16 dB, 6.25 kbaud, +200 ppm
and +300 Hz sets both flags at symbol 228 while its decisions are mostly wrong
(symbol error rate 0.78 after the flags), which is a false lock. The
testbench runs the 25 kbaud and 6.25 kbaud columns.

3 Bit Error Rate
================

The reference curves are the closed forms below, with Q the Gaussian tail
function.

====  ==================================  =======================
Mod   Curve                               Note
====  ==================================  =======================
QPSK  BER = Q(sqrt(2 Eb/N0))              Exact, 1e-3 at 6.79 dB
8PSK  SER = 2 Q(sqrt(2 Es/N0) sin(pi/8))  Nearest-neighbour bound
8PSK  BER = SER / 3                       Gray mapping
====  ==================================  =======================

QPSK was run at four levels around the 1e-3 point. Each level has four
channels of 20,000 symbols, one per channel setting of section 1, with the
four sign combinations of the offsets. The bits are counted from the lock
record on. The slip-free figure aligns every block of 128 records on its own,
so a slip costs only the errors of its block. The testbench figure keeps the
alignment of the first block for the whole run, so every symbol after a slip
counts.

The table gives the measured curve, with the bits of the slip-free count.

=======  =======  ========  ==========  ==========  ===========  =====
Es/N0    Eb/N0    Bits      Slip-free   Testbench   Theory       Slips
=======  =======  ========  ==========  ==========  ===========  =====
8.8 dB   5.79 dB  158,464   4.36e-3     4.37e-3     2.94e-3      0
9.8 dB   6.79 dB  158,720   1.42e-3     1.42e-3     1.00e-3      0
10.8 dB  7.79 dB  158,720   4.91e-4     4.91e-4     2.63e-4      0
11.8 dB  8.79 dB  158,720   1.01e-4     1.01e-4     5.00e-5      0
=======  =======  ========  ==========  ==========  ===========  =====

From the slip-free curve, BER 1e-3 is reached at Eb/N0 of 7.12 dB, a loss of
0.33 dB against the 0.5 dB allowed. The testbench measures the same loss on
the RTL. No channel slipped at any level, and every channel runs 1.3 to 3
times above theory. Four of the eight channels at 8.8 and 9.8 dB cleared a
lock flag for a few records after lock.

The testbench also checks the target point directly. At Es/N0 of 10.30 dB
(Eb/N0 of 7.29 dB, theory 5.31e-4), sixteen channels of 2,500 symbols gave
57 errors in 76,570 bits (7.44e-4), with no slip. The channels ranged from
2.1e-4 to 1.4e-3.

The long run of section 5, with 100,000 symbols per channel, matched the
model on all 1,600,000 records. It gave a loss of 0.37 dB with no slip at any
level. Ten of its sixteen channels cleared a lock flag after lock for 1 to 8
records in all, three of them at 10.8 and 11.8 dB.

For 8PSK at 16 dB the symbol error rate after lock was 0 to 9.8e-3 per case,
apart from the false lock, against 6.4e-4 in theory, over about 600 symbols
per case.

4 Choice of Reset Values
========================

The reset values of the loop settings were chosen by a search on the model
over the cases of sections 2 and 3. The search varied ``pll_kp_shift`` from 5
to 10, ``pll_ki_shift`` from 9 to 19, ``timing_kp_shift`` from 3 to 5,
``timing_ki_shift`` from 10 to 13, ``fll_shift`` over 0 and 7 to 13,
``agc_shift`` from 4 to 8 and both lock thresholds, a few at a time rather
than over a full grid. The figures for three settings are given below, with
the other fields at their reset values.

================  ================  ==================  ==============
Timing kp, ki     Carrier kp, ki    Lock cases missed   QPSK loss
================  ================  ==================  ==============
3, 10             6, 10             16 of 50            0.94 dB
4, 13             7, 11             13 of 50            0.33 dB
4, 13             6, 11             12 of 50            0.59 dB
================  ================  ==================  ==============

The first row is the earlier reset, and the second row is the reset now. The
third row holds every case except 8PSK at 10 dB but misses the loss target,
so the second row was kept.

No setting tried acquired 8PSK at 10 dB with the carrier offset. A
``carrier_lock_threshold`` of 0x0700 sets the flags within 400 symbols, but
every such case then slips, and QPSK at 10 dB starts to slip as well.
In one case without carrier offset, a narrow carrier loop (``pll_kp_shift``
9, ``pll_ki_shift`` 15) with the FLL off held 8PSK at 10 dB for 800 symbols,
so the pull-in through the FLL is what fails at this level.

5 Commands
==========

The table lists the runs that produced these figures.

=================================  ==================================================
Command                            Result
=================================  ==================================================
``make model-loops``               Model tables of sections 2 and 3, about 30 s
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

6 Not Run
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
