.. ============================================================================
.. tx_wordlength.rst : word lengths of the transmit chain
.. ============================================================================

===================================
Transmitter Word-Length Study
===================================

The widths and shifts of the transmitter, from the constellation points to the
output samples, were studied on the bit-exact model by the same per-kernel
method as the receiver's (Word-Length Study, section 1). Each stage's effect
on the end-to-end error is first measured alone, and LSBs are then removed
greedily, taking at each step the stage that saves the most area per dB of
error lost, until no stage can lose a bit within the budget. The budget is the
accuracy target, an output error at least 55 dB below the signal in the
channel's band at -50 dBFS, with a margin of 3 dB. The arithmetic itself is
defined in the Transmitter Datapath Arithmetic section.

1 Method
========

Every word length is moved at its LSB end only, so the MSB of each stage and
its headroom stay where the package puts them, and the FFT shift masks do not
change. A knob moves the LSB of one group of stages, and the shifts around the
group change with it so that every other stage keeps its scale. An FFT engine
belongs to the group of its input, because an engine input is only
sign-extended. The three FFT instances share one twiddle width. The knobs are
listed below.

=========  ==========================================================  ======================================
Knob       Constants moved                                             Stage
=========  ==========================================================  ======================================
point      ``TX_POINT_W``                                              Constellation points
pulse      ``TX_PULSE_W``                                              Pulse table
mod        ``TX_MOD_W``, ``TX_FFT128_W``, ``TX_CHAN_BIN_W``            Modulator samples, 128-point engine
profile    ``TX_PROFILE_COEF_W``                                       Profile table
pool       ``TX_POOL_W``, ``TX_FFT1024_W``                             Accumulated bins, 1,024-point engine
sub        ``TX_SUB_W``, ``TX_FFT256_W``                               Sub-band samples, 256-point engine
hist       ``TX_HIST_W``                                               Synthesis history
prototype  ``TX_PFB_COEF_W``                                           Prototype
bank       ``TX_BANK_W``                                               Bank output before the scale
twiddle    ``TWIDDLE_W``                                               Twiddles of the three instances
=========  ==========================================================  ======================================

The error is the power of the difference between the fixed-point output and
the double-precision twin, which runs the same structure in floating point
with the unquantized pulse and prototype. Both are windowed (Blackman-Harris)
over the third frame, 65,536 output samples, and the power is summed over the
channel's occupied band, ``(1 + 0.35) R / 2`` either side of its centre for
symbol rate ``R``. Each test channel runs alone with random QPSK symbols, and
its level is set by the channel gain, with ``OUT_SCALE`` above unity only
where the gain range ends. The worst channel counts.

The search keeps three limits besides the budget:

* The spectral purity target, measured as in section 7 on three channels
  alone at unity gain and unity scale (about -25 dBFS), must hold with the
  same 3 dB margin.
* The prototype response beyond 287.5 kHz must stay 80 dB below DC, as in the
  receiver.
* The pulse and profile tables are loaded by the user, so the smallest value
  they can hold must stay 80 dB below their unity value.

The sensitivity of each knob is measured alone, with that knob moved and every
other knob 4 LSBs finer than the package. The greedy search then starts with
every knob 4 LSBs finer and removes one LSB per step. The dB lost is floored at
0.05 dB in the merit.

The test channels are listed below. Profiles 0, 1 and 2 are lowpass profiles
flat to 3 kHz beyond the band edge of 25, 12.5 and 6.25 kbaud, time-limited to
plus or minus 32 samples so that no job wraps, and the pulse is a
root-raised-cosine pulse of roll-off 0.35 over 8 symbols with a Kaiser taper.
The prototype is the receiver's design, a 3,072-tap Kaiser lowpass flat to
112.5 kHz.

=========  ========  ==========  =========  =======  =========
Use        Sub-band  Bin offset  Symbols/s  Profile  Fine freq
=========  ========  ==========  =========  =======  =========
Accuracy   3         -37         25,000     0        300
Accuracy   77        -255        12,500     1        -256
Accuracy   130       255         6,250      2        -512
Purity     200       41          25,000     0        0
Purity     2         -256        25,000     0        0
Purity     1         -255        12,500     1        0
=========  ========  ==========  =========  =======  =========

2 Area Proxy
============

Area is counted as memory bits plus multiplier bit products per LSB of each
knob, in the full build. The table gives the terms.

=========  ==========================================================  ========
Knob       Terms                                                       Area/LSB
=========  ==========================================================  ========
point      4 lanes of 2 shaper multipliers by the pulse                144
pulse      Pulse table, 4 lanes of 2 multipliers by the point          640
mod        Gain and mix multipliers, 128-point delay line, rotators    540
profile    Profile table, 2 multipliers by the channel bin             1,072
pool       Accumulation pool, 1,024-point delay line, rotators         10,420
sub        Sub-band tails and half-blocks, 256-point delay line        787,124
hist       Synthesis history, 4 lanes of 2 multipliers                 12,432
prototype  Prototype memory, 4 lanes of 2 multipliers                  3,232
bank       Scale multipliers                                           32
twiddle    Twiddle tables and all rotator multipliers                  1,568
=========  ==========================================================  ========

3 Per-Stage Sensitivity
=======================

The table gives the accuracy error and the purity margin in dB, as
``accuracy / purity``, with one knob moved by the stated number of LSBs against
the package and every other knob 4 LSBs finer. With all knobs 4 LSBs finer the
error is 76.9 dB below the signal and the purity margin is 88.7 dB.

=========  =============  =============  =============  =============  =============
Knob       +1             0              -1             -2             -3
=========  =============  =============  =============  =============  =============
point      77.5 / 88.7    77.5 / 88.7    77.5 / 88.7    75.8 / 88.7    75.8 / 88.7
pulse      77.5 / 88.7    77.5 / 88.7    77.3 / 88.8    76.7 / 88.8    76.9 / 88.8
mod        75.6 / 88.7    72.5 / 88.7    64.4 / 88.7    59.5 / 88.8    53.1 / 89.1
profile    77.0 / 88.7    76.9 / 88.6    77.0 / 88.7    77.0 / 88.7    76.8 / 88.6
pool       71.9 / 82.2    66.0 / 76.8    62.4 / 71.6    56.7 / 65.4    50.6 / 59.2
sub        67.8 / 74.7    64.2 / 68.5    55.9 / 62.6    49.0 / 56.5    43.8 / 50.6
hist       76.7 / 84.5    74.8 / 84.3    64.7 / 84.5    62.3 / 79.4    55.0 / 73.4
prototype  76.9 / 88.7    76.8 / 88.8    76.9 / 88.7    77.0 / 88.7    76.5 / 88.9
bank       78.2 / 73.8    77.4 / 90.8    64.6 / 90.6    64.3 / 88.6    55.3 / 84.8
twiddle    71.5 / 88.7    65.9 / 89.1    59.1 / 89.0    52.4 / 83.7    45.3 / 77.4
=========  =============  =============  =============  =============  =============

The pool and sub knobs limit the purity, through the round-half-up offsets of
the 1,024-point and 256-point instances. A one-bit shift that rounds half up
adds a mean of a quarter LSB at each shifting stage, and because the offset is
constant over blocks and PFB frames it comes out as fixed spurs. The offset of
the 1,024-point instance lands at the centre of the channel's own sub-band,
which lies in a purity window when the channel sits near the sub-band edge.
The offset of the 256-point instance lands at the centres of other sub-bands
(for a channel in sub-band 200, at 1.6 MHz and 14.4 MHz). Their level does not
follow the channel gain, so the purity margin falls by 1 dB for every dB the
channel gain falls. Rounding half to even in the 256-point instance was
measured to give about 16 dB more margin at the position where it limits, but
it is not part of the arithmetic. The bank knob at +1 shows the same effect in
the output scale product, which then rounds ties at unity scale and adds a DC
offset.

The pulse, profile and prototype widths hardly show in the error, because a
coefficient error changes the response by less than the noise at -50 dBFS.
They are held by the stopband and table limits instead. The prototype
stopband is 109.1 dB at 18 bits and 84.6 dB at 14 bits, and a table of
``w`` bits holds values down to ``20 log10(2^(w-2))`` dB below unity, 84.3 dB
at 16 bits.

4 Greedy Steps
==============

The table lists every step in order, with the knob position after the step
in LSBs against the package, the accuracy error and purity margin it gives,
the area per LSB of the knob and the dB lost.

====  =========  ========  ========  ========  ========  =======
Step  Knob       Position  Error dB  Purity    Area/LSB  dB lost
====  =========  ========  ========  ========  ========  =======
1     sub        +3        76.1      85.4      787,124   0.79
2     sub        +2        74.3      80.2      787,124   1.81
3     hist       +3        74.3      80.2      12,432    0.00
4     hist       +2        74.3      80.2      12,432    0.00
5     prototype  +3        74.3      80.2      3,232     0.02
6     prototype  +2        74.3      80.2      3,232     -0.04
7     prototype  +1        74.3      80.2      3,232     -0.03
8     prototype  +0        74.2      80.2      3,232     0.10
9     prototype  -1        74.4      80.2      3,232     -0.18
10    profile    +3        74.4      80.2      1,072     0.00
11    twiddle    +3        74.4      80.3      1,568     -0.01
12    pool       +3        74.6      79.7      10,420    -0.12
13    pool       +2        75.0      79.1      10,420    -0.47
14    profile    +2        75.0      79.2      1,072     0.02
15    prototype  -2        74.9      79.2      3,232     0.15
16    prototype  -3        75.0      79.2      3,232     -0.10
17    profile    +1        75.0      79.2      1,072     -0.02
18    profile    +0        75.0      79.1      1,072     0.00
19    pulse      +3        75.0      79.1      640       0.01
20    pulse      +2        75.3      79.2      640       -0.36
21    pulse      +1        75.4      79.3      640       -0.08
22    prototype  -4        75.0      79.2      3,232     0.40
23    bank       +3        75.3      79.3      32        -0.26
24    twiddle    +2        72.4      79.1      1,568     2.84
25    pulse      +0        72.5      79.3      640       -0.04
26    pulse      -1        72.9      79.3      640       -0.45
27    mod        +3        73.1      79.2      540       -0.22
28    pulse      -2        73.3      79.1      640       -0.13
29    twiddle    +1        71.0      79.3      1,568     2.26
30    point      +3        71.1      79.3      144       -0.05
31    mod        +2        69.9      79.1      540       1.12
32    mod        +1        70.3      79.3      540       -0.34
33    point      +2        70.0      79.2      144       0.24
34    twiddle    +0        66.8      79.1      1,568     3.21
35    point      +1        66.3      79.1      144       0.52
36    point      +0        66.3      79.1      144       0.00
37    point      -1        66.3      79.1      144       0.00
38    mod        +0        64.1      79.1      540       2.17
39    point      -2        64.0      79.0      144       0.11
40    point      -3        64.0      79.0      144       0.00
41    twiddle    -1        58.7      79.0      1,568     5.34
====  =========  ========  ========  ========  ========  =======

5 Chosen Widths
===============

The search ends at an error of 58.7 dB and a purity margin of 79.0 dB. The
table gives the package constants that produce the chosen LSB positions, next
to the starting widths of the search. The chosen widths are the package values
that the Transmitter Datapath Arithmetic, section 11, lists, except
``TWIDDLE_W``, which stays at the receiver's 15 because the FFT engine and its
twiddle table are shared with the receiver. Constants that the study does not
move are left out.

======================  ========  ========
Constant                Starting  Chosen
======================  ========  ========
``TX_POINT_W``          16        13
``TX_PULSE_W``          18        16
``TX_SHAPE_SHIFT``      16        11
``TX_MOD_W``            18        18
``TX_PROFILE_COEF_W``   16        16
``TX_PLACE_SHIFT``      14        12
``TX_POOL_W``           24        26
``TX_FFT1024_W``        26        28
``TX_SUB_W``            20        22
``TX_SUB_SHIFT``        0         0
``TX_FFT256_W``         24        26
``TX_HIST_W``           20        22
``TX_HIST_SHIFT``       0         0
``TX_PFB_COEF_W``       18        14
``TX_BANK_SHIFT``       17        12
``TX_BANK_W``           24        27
``TX_SCALE_SHIFT``      12        15
``TWIDDLE_W``           15        14
======================  ========  ========

The chosen set costs 1,603,840 units of the area proxy more than the starting
widths, almost all of it two bits of the sub-band buffer, which the purity
limit needs while both instances round half up. The accuracy budget alone is
met by the starting widths with room to spare.

6 Accuracy
==========

The table gives the worst in-band error of the three accuracy channels at
each channel level, for the starting and the chosen widths. The twin uses the unquantized pulse and prototype.

==========  ===========  =========
Level dBFS  Starting dB  Chosen dB
==========  ===========  =========
-50         61.0         58.7
-40         65.6         57.9
-30         66.4         57.6
-20         65.6         57.7
-10         65.6         57.7
-6          65.6         57.7
==========  ===========  =========

7 Spectral Purity
=================

The purity margin of a channel alone is its own power over the power in the
worst channel-wide window (twice the occupied half-band) whose near edge lies
12.5 kHz or more beyond its band edge, on either side and over the whole
output band. Powers come from a Welch spectrum with a Blackman-Harris window of
32,768 samples over frames 3 and 4 of a run of five, so that every channel has
started. The twin reaches 109.9 dB for the first purity channel, so the margin
of the fixed-point output is set by its rounding. The table gives the worst
of the three purity channels at unity gain and scale.

==============  ===========  =========
Level           Starting dB  Chosen dB
==============  ===========  =========
About -25 dBFS  67.1         79.0
==============  ===========  =========

The margin follows the channel gain. For the first purity channel at the
starting widths it is 45.6 dB at -49 dBFS, 57.5 dB at -37 dBFS, 69.4 dB at
-25 dBFS and 75.6 dB at -19 dBFS.

The 64 positions of the purity target (sub-bands 0 to 3 and 126 to 129, each
at bin offsets -256, -255, -128, -37, 0, 41, 255 and 256, 25 kbaud, profile
0) were swept once at each width set. The table gives the worst margin and
the number of positions below 75 dB. At -6 dBFS the gain is 2.2 and
``OUT_SCALE`` is 4.

==========  ====================  ====================
Level       Starting              Chosen
==========  ====================  ====================
-6 dBFS     73.9 dB, 10 below     82.4 dB, none below
-25 dBFS    67.1 dB, 49 below     76.0 dB, none below
==========  ====================  ====================

8 Running the Study
===================

The study is the script ``dv/model/tx_wordlength_study.py``. It prints the
tables of sections 3 to 6 and the purity figure of section 7, writes them to
a JSON file, and takes about 20 minutes on one core. The figures are from one
run of it on the model of the Transmitter Datapath Arithmetic. The other
purity figures of section 7 come from the model's purity measurement run
separately on the same model. ``make model-tx-study`` runs the study.
