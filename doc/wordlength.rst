.. ============================================================================
.. wordlength.rst : word lengths of the front half
.. ============================================================================

=======================
Word-Length Study
=======================

The widths and shifts of the chain from the polyphase fold to the
matched-filter output were chosen on the bit-exact model by the per-kernel
method of "Plasticine: A Cross-Layer Approximation Methodology for
Multi-Kernel Applications through Minimally Biased, High-Throughput, and
Energy-Efficient SIMD Soft Multiplier-Divider", section 5.2. The budget is the
accuracy target, a matched-filter error at least 55 dB below the signal at
-50 dBFS, and the study keeps a margin of 3 dB on it. The arithmetic itself is
defined in the Datapath Arithmetic section.

1 Method
========

Every word length is moved at its LSB end only. The MSB of each stage, and so
its headroom, stays where the package puts it. A knob moves the LSB of one
group of stages. The fold output and the 256-point engine form one group,
because an engine input is only sign-extended, and likewise the sub-band
samples with the 1,024-point engine and the windowed bins with the 128-point
engine. The three instances share one twiddle width.

The error is the power of the difference between the fixed-point
matched-filter output and the double-precision twin with unquantized
coefficients, relative to the twin output. Each test channel is run alone with
one tone 1,234.5 Hz above its centre at -50 dBFS, over frames 0 to 2, and the
worst channel counts. The channels are listed below.

=======  ========  ==========  =======  ==================================
Channel  Sub-band  Bin offset  Profile  Case
=======  ========  ==========  =======  ==================================
0        3         -37         1        Odd sub-band, odd bin shift
1        130       256         0        Negative frequency, sub-band edge
2        77        -255        5        Narrowest profile, sub-band edge
3        200       0           3        Centre of an even sub-band
=======  ========  ==========  =======  ==================================

The sensitivity of each knob is measured alone, with that knob moved and every
other knob 4 LSBs finer than the package. The greedy search then starts with
every knob 4 LSBs finer and removes one LSB per step. At each step it takes
the knob that saves the most area per dB of error lost, with the loss floored
at 0.05 dB, among the moves that keep the error at 58 dB or better and the
prototype stopband at 80 dB or better. It stops when no knob can lose a bit.
An output may not carry an LSB finer than the engine that feeds it.

2 Area Proxy
============

Area is counted as memory bits plus multiplier bit products (the product of
the two operand widths), per LSB of each knob, in the full build. The table
gives the terms.

========  =====================================================  ========
Knob      Terms                                                  Area/LSB
========  =====================================================  ========
coef      Coefficient memory, 4 lanes of 2 multipliers by IN_W   3200
fold      Fold buffer, 256-point delay and reorder, 3 rotators   1750
sub       Sub-band buffer, 1,024-point delay line, 4 rotators    526622
spec      Spectrum pool                                          8192
profile   Profile memory, 2 window multipliers by SPEC_W         1072
window    128-point delay and reorder, 2 rotators                654
mf        Output register                                        2
twiddle   Twiddle tables and all rotator multipliers by W        2988
========  =====================================================  ========

3 Scaling of the 256-Point Instance
===================================

The prototype is scaled so that its largest tap just fits in ``PFB_COEF_W``
bits, which makes its DC gain 128 in units of the coefficient LSB weight.
With eight shifting stages the sub-band gain is therefore 1/2, and the
sub-band samples use one bit less of their range than they could. The study
compares the package mask with a mask that leaves stage 0 unshifted, which
gives unity sub-band gain, and continues with the better one. The table gives
the error at package widths.

==============  ===========  ========
FFT256_SHIFTS   Sub-band     Error dB
                gain
==============  ===========  ========
1111_1111       1/2          49.2
1111_1110       1            55.3
==============  ===========  ========

Note that round-half-up on a one-bit shift adds a mean of a quarter LSB at
every shifting stage. In the 256-point instance these offsets add up to about
half an LSB of ``SUB_W`` in both parts of every sub-band sample. The offset is
constant over frames, so it lands at the centre of even sub-bands, and at
their edge for odd sub-bands after the (-1)^m rotation, where it appears as a
spur in channel 3. This is why the fold knob is the most sensitive one and
keeps 2 LSBs more than the package.

4 Per-Stage Sensitivity
=======================

The table gives the error in dB with one knob moved by the stated number of
LSBs against the package and every other knob 4 LSBs finer. With all knobs 4
LSBs finer the error is 79.0 dB below the signal.

========  ======  ======  ======  ======  ======  ======
Knob      +2      0       -1      -2      -3      -4
========  ======  ======  ======  ======  ======  ======
coef      78.9    79.0    78.9    79.0    78.8    79.0
fold      68.7    57.3    51.3    45.2    39.3    33.1
sub       72.4    67.1    59.7    54.8    49.7    42.3
spec      78.4    71.0    66.1    59.7    54.1    49.0
profile   79.0    78.7    77.7    75.3    71.3    65.9
window    74.9    65.0    58.8    53.5    47.4    41.1
mf        76.8    70.7    65.8    59.7    53.7    47.5
twiddle   79.1    78.1    75.0    71.0    65.9    57.9
========  ======  ======  ======  ======  ======  ======

The prototype width does not show in this error, because a coefficient error
changes the response by less than the noise at -50 dBFS. It is held instead by
the stopband limit. The prototype stopband beyond 287.5 kHz is 109.1 dB at 18
bits, 90.3 dB at 15 bits and 84.6 dB at 14 bits.

5 Greedy Steps
==============

The table lists every step in order, with the knob position after the step,
the error it gives, the area per LSB of the knob and the dB lost.

====  ========  ===============  ========  ========  =======
Step  Knob      LSBs vs package  Error dB  Area/LSB  dB lost
====  ========  ===============  ========  ========  =======
1     spec                   +3      78.9      8192     0.12
2     sub                    +3      73.4    526622     5.51
3     spec                   +2      73.4      8192     0.02
4     sub                    +2      72.4    526622     1.03
5     twiddle                +3      72.3      2988     0.03
6     coef                   +3      72.3      3200     0.06
7     coef                   +2      72.3      3200    -0.02
8     coef                   +1      72.3      3200    -0.02
9     coef                   +0      72.4      3200    -0.13
10    spec                   +1      72.4      8192     0.09
11    sub                    +1      70.7    526622     1.67
12    coef                   -1      70.7      3200     0.01
13    coef                   -2      71.1      3200    -0.46
14    coef                   -3      71.2      3200    -0.10
15    coef                   -4      71.3      3200    -0.06
16    twiddle                +2      71.2      2988     0.06
17    twiddle                +1      71.3      2988    -0.09
18    profile                +3      71.3      1072     0.05
19    profile                +2      71.3      1072    -0.04
20    profile                +1      71.3      1072    -0.01
21    profile                +0      71.2      1072     0.12
22    twiddle                +0      70.7      2988     0.50
23    spec                   +0      69.5      8192     1.21
24    sub                    +0      66.7    526622     2.83
25    twiddle                -1      66.7      2988     0.01
26    profile                -1      66.6      1072     0.10
27    twiddle                -2      66.2      2988     0.41
28    spec                   -1      63.3      8192     2.83
29    sub                    -1      59.9    526622     3.40
30    fold                   +3      59.8      1750     0.16
31    fold                   +2      59.8      1750    -0.01
32    profile                -2      59.6      1072     0.15
33    twiddle                -3      59.0      2988     0.57
34    profile                -3      58.8      1072     0.29
35    mf                     +3      58.6         2     0.15
36    window                 +3      58.7       654    -0.07
37    mf                     +2      58.4         2     0.28
38    window                 +2      58.4       654     0.02
====  ========  ===============  ========  ========  =======

6 Chosen Widths
===============

The search ends at an error of 58.4 dB. The table gives the package constants
that produce the chosen LSB positions, next to the starting values that the
study began from. The chosen values are the ones in the package.
The chosen set saves 554,982 units of the area proxy, almost all of it one bit
of the sub-band buffer.

================  ==========  ==========
Constant          Starting    Chosen
================  ==========  ==========
PFB_COEF_W        18          14
PFB_ACC_W         38          34
FOLD_W            20          22
FOLD_SHIFT        15          9
FFT256_W          21          23
FFT256_SHIFTS     1111_1111   1111_1110
SUB_W             19          18
SUB_SHIFT         0           3
FFT1024_W         25          24
SPEC_W            24          23
SPEC_SHIFT        0           0
PROFILE_COEF_W    16          13
WINDOW_W          24          26
WINDOW_SHIFT      15          9
FFT128_W          28          30
MF_W              24          26
MF_SHIFT          0           0
TWIDDLE_W         18          15
================  ==========  ==========

The study, with the sensitivity and greedy tables above, is run by
``make model-study``, which writes the chosen positions to
``build/model/wordlength.json``.

7 Accuracy and Selectivity
==========================

Accuracy is the matched-filter error of the fixed-point model against the
double-precision twin fed with the same quantized input. The table gives the
worst of the four channels of section 1 at each input level, for the starting
widths and for the chosen widths. The twin uses the same quantized
coefficients, and the last column repeats the chosen widths against the twin
with unquantized coefficients.

==========  ===========  ===========  ==================
Level dBFS  Starting dB  Chosen dB    Chosen, ideal dB
==========  ===========  ===========  ==================
-50         49.2         58.8         58.4
-40         59.2         64.5         61.5
-30         69.3         64.2         61.3
-20         78.3         65.0         61.7
-10         83.3         64.8         61.6
-6          83.4         64.8         61.6
==========  ===========  ===========  ==================

Selectivity is the output of an unwanted tone relative to an equal wanted tone
1,234.5 Hz from the channel centre, both at -6 dBFS and run separately. The
unwanted tone takes 64 positions per channel at 12.5 kHz or more beyond the
occupied band edge. They include the window alias points at 50, 100 and 150
kHz, the sub-band edges at 100 and 112.5 kHz, the prototype band edge, the
polyphase alias points at 400 and 800 kHz from the channel, and a
logarithmic sweep to the band edge 0.37 bin off the grid. The table gives the
worst position of each channel.

=======  =======  ===========  ===========
Channel  Profile  Starting dB  Chosen dB
=======  =======  ===========  ===========
0        1        100.7        89.8
1        0        99.4         89.5
2        5        101.1        89.5
3        3        90.3         90.3
=======  =======  ===========  ===========

The chosen-width figures are measured by ``make model-measure`` on the package
values. The starting-width figures were measured by the same target before the
chosen values were written into the package.
