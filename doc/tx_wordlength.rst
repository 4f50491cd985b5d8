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

The first search ran with every transform rounding half up, and the purity
limit then held the sub-band samples at 22 bits. Their 44-bit words took two
columns of 2,048 x 39 macros, 384 macros in all, of which 56% of the bits were
used. The transforms now round ties to even, and the 256-point instance
halves only in its last stages, where its output reaches the history LSB. The
search was rerun on that arithmetic for the knobs of the sub-band path, with
the sub-band buffer and the history counted in whole macro columns. It brought
the sub-band words to 19 bits in one column, 192 macros at 97% use, and the
history to 20 bits. Both targets are met on the model with the 3 dB margin and
at the top level (sections 6 and 7).

1 Method
========

Every word length is moved at its LSB end only, so the MSB of each stage and
its headroom stay where the package puts them. A knob moves the LSB of one
group of stages, and the shifts around the group change with it so that every
other stage keeps its scale. An FFT engine belongs to the group of its input,
because an engine input is only sign-extended, with one exception given below.
The three FFT instances share one twiddle width. The knobs are listed below.

=========  ==========================================================  ======================================
Knob       Constants moved                                             Stage
=========  ==========================================================  ======================================
point      ``TX_POINT_W``                                              Constellation points
pulse      ``TX_PULSE_W``                                              Pulse table
mod        ``TX_MOD_W``, ``TX_FFT128_W``, ``TX_CHAN_BIN_W``            Modulator samples, 128-point engine
profile    ``TX_PROFILE_COEF_W``                                       Profile table
pool       ``TX_POOL_W``, ``TX_FFT1024_W``                             Accumulated bins, 1,024-point engine
sub        ``TX_SUB_W``                                                Sub-band samples
hist       ``TX_HIST_W``, ``TX_FFT256_W``, ``TX_FFT256_SHIFTS``        Synthesis history, 256-point engine
prototype  ``TX_PFB_COEF_W``                                           Prototype
bank       ``TX_BANK_W``                                               Bank output before the scale
twiddle    ``TWIDDLE_W``                                               Twiddles of the three instances
=========  ==========================================================  ======================================

The 256-point instance is the exception. At the starting widths it halves in
its last four stages. Each LSB that the history gains on the sub-band word
drops the first of these halvings and widens the engine by one bit, so the
engine's output LSB is always the history LSB and ``TX_HIST_SHIFT`` stays 0.
Only where the two knobs lie more than four LSBs apart in either direction
does the study use ``TX_HIST_SHIFT`` for the rest.

The error is the power of the difference between the fixed-point output and
the double-precision twin, which runs the same structure in floating point
with the unquantized pulse and prototype. Both are windowed (Blackman-Harris)
over the third frame, 65,536 output samples, and the power is summed over the
channel's occupied band, ``(1 + 0.35) R / 2`` either side of its centre for
symbol rate ``R``. Each test channel runs alone with random QPSK symbols, and
its level is set by the channel gain, with ``OUT_SCALE`` above unity only
where the gain range ends. The worst channel counts.

The search keeps three limits besides the budget:

* The spectral purity target, measured as in section 7 on five channels
  alone at unity gain and unity scale (about -25 dBFS), must hold with the
  same 3 dB margin.
* The prototype response beyond 287.5 kHz must stay 80 dB below DC, as in the
  receiver.
* The pulse and profile tables are loaded by the user, so the smallest value
  they can hold must stay 80 dB below their unity value.

The sensitivity of each knob is measured alone, with that knob moved and every
other knob 4 LSBs finer than the starting widths. The first search started
with every knob 4 LSBs finer and removed one LSB per step. The rerun starts at
the positions that the first search chose and moves only the sub and hist
knobs, because every other knob saves at most 10,420 units per LSB, against
15,335,424 for one macro column of the sub-band buffer. Besides one LSB, a
move of the sub knob can go straight to the next width at which the buffer
needs fewer macro columns, and a move that saves no area is not taken. The
merit of a move is the area it saves over the dB it loses, with the loss
floored at 0.05 dB.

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
Purity     128       0           25,000     0        0
Purity     192       255         25,000     0        0
=========  ========  ==========  =========  =======  =========

Sub-bands 128 and 192 were added for the rerun. Their carriers sit at a
simple fraction of the output rate, which section 3.3 shows to be the worst
case for the 256-point instance.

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
sub        The sub-band buffer only (see below)                        0
hist       4 lanes of 2 multipliers, 256-point delay line, rotators,   836
           and the history (see below)
prototype  Prototype memory, 4 lanes of 2 multipliers                  3,232
bank       Scale multipliers                                           32
twiddle    Twiddle tables and all rotator multipliers                  1,568
=========  ==========================================================  ========

The sub-band tails and completed half-blocks hold 393,216 words of two
``TX_SUB_W``-bit parts in macros of 2,048 x 39 bits. They are counted as 192
macros for every column that a word needs, 79,872 bits each, so the sub knob
saves area only where ``2 TX_SUB_W`` crosses a multiple of 39. The history
holds 26 x 256 entries of two ``TX_HIST_W``-bit parts in 8 banks of 128 x 64
macros, counted as 56 macros for every column, so it saves no area between 17
and 32 bits. The first search counted both memories bit by bit, 787,124 units
per LSB for the buffer and the 256-point delay line together and 12,432 for
the history and its multipliers.

3 Per-Stage Sensitivity
=======================

3.1 Round Half Up
-----------------

The table gives the accuracy error and the purity margin in dB, as
``accuracy / purity``, with one knob moved by the stated number of LSBs against
the starting widths and every other knob 4 LSBs finer, as measured for the
first search with every transform rounding half up and the 256-point
instance halving in stages 0 to 3, in the group of the sub knob. With all
knobs 4 LSBs finer the error was 76.9 dB below the signal and the purity
margin 88.7 dB.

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
channel gain falls. The bank knob at +1 shows the same effect in the output
scale product, which then rounds ties at unity scale and adds a DC offset.

The pulse, profile and prototype widths hardly show in the error, because a
coefficient error changes the response by less than the noise at -50 dBFS.
They are held by the stopband and table limits instead. The prototype
stopband is 109.1 dB at 18 bits and 84.6 dB at 14 bits, and a table of
``w`` bits holds values down to ``20 log10(2^(w-2))`` dB below unity, 84.3 dB
at 16 bits.

3.2 Ties to Even
----------------

With ties to even in the three instances and the 256-point instance halving
as section 1 gives, the rows of the sub and hist knobs were measured again in
the same way. With all knobs 4 LSBs finer the error is 72.2 dB below the
signal and the purity margin is 91.8 dB.

=========  =============  =============  =============  =============  =============
Knob       +1             0              -1             -2             -3
=========  =============  =============  =============  =============  =============
sub        71.8 / 91.9    71.1 / 91.8    70.6 / 91.9    69.4 / 91.1    62.0 / 85.3
hist       71.5 / 87.7    69.8 / 81.5    64.6 / 75.3    57.4 / 69.3    47.2 / 63.9
=========  =============  =============  =============  =============  =============

Without the rounding offset the purity margin follows the rounding noise. The
sub knob hardly moves it, because the 256-point instance drops one halving
for every LSB that the sub-band word loses and still rounds at the history
LSB. The hist knob sets the purity through the channels in sub-bands 128 and
192. At the chosen widths the arithmetic that the package replaced was also
tried one change at a time. The table gives the result.

=======================================================  ========  ======
Arithmetic at the chosen widths                          Accuracy  Purity
=======================================================  ========  ======
Ties to even, stages 5 to 7 halve (chosen)               66.5      80.8
Round half up, stages 5 to 7 halve                       67.9      68.2
Ties to even, stages 0 to 2 halve                        60.0      80.9
=======================================================  ========  ======

With round half up the offsets of section 3.1 return, and the margin falls
12.6 dB, below the purity target. With the halving in stages 0 to 2, the
three roundings of the 256-point instance fall at the LSB of a 19-bit sample
and pass through five more stages of gain, which costs 6.5 dB of accuracy. The
receiver's instances also halve in their last stages.

3.3 Sub-Bands at Multiples of 64
--------------------------------

A channel alone in sub-band ``s`` feeds the 256-point instance one nonzero
bin, so branch ``b`` receives the sample times ``exp(2 pi j s b / 256)``.
Where ``s`` is a multiple of 64 this factor is 1, -1, ``j`` or ``-j``, which
the butterflies apply exactly. Every branch then carries the same value up to
its sign or a swap of its parts and takes the same rounding error. The error
adds up in the channel's own sub-band instead of spreading over all 256, and
because it follows the slowly changing sample it falls close to the channel
as distortion products, not as a flat floor. Sub-bands at odd multiples of
32 show the same effect more weakly (section 7). The table gives the purity of every
purity channel for three history widths at the chosen sub-band width, with
the 256-point instance halving as section 1 gives.

====================  ==============  ==============  ==============
Sub-band, bin offset  19-bit history  20-bit history  22-bit history
====================  ==============  ==============  ==============
200, 41               83.7            86.2            86.3
2, -256               86.0            86.3            86.1
1, -255               86.3            86.5            86.5
128, 0                75.6            80.8            86.8
192, 255              75.7            81.0            86.0
====================  ==============  ==============  ==============

The 19-bit history goes with halving in stages 4 to 7, the chosen 20-bit
history with stages 5 to 7 and the 22-bit history with stage 7 only. Only the two channels at multiples of 64 follow the
history width, and the other three stay near 86 dB, the level that the rest
of the chain sets. With the 19-bit history both fall below the 78 dB that the
search needs, and with the chosen 20 bits they keep the 3 dB margin.

4 Greedy Steps
==============

4.1 First Search
----------------

The table lists every step of the first search in order, with the knob
position after the step in LSBs against the starting widths, the accuracy
error and purity margin it gave, the area per LSB of the knob and the dB lost.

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

4.2 Rerun
---------

The rerun starts from the positions of the first search, with sub and hist at
+2. The table lists its steps as in section 4.1, with the area saved by each
step.

====  =========  ========  ========  ========  ==========  =======
Step  Knob       Position  Error dB  Purity    Area saved  dB lost
====  =========  ========  ========  ========  ==========  =======
1     sub        -1        67.0      86.0      15,335,424  0.39
2     hist       +1        66.6      85.2      836         0.42
3     hist       +0        66.5      80.8      836         0.14
====  =========  ========  ========  ========  ==========  =======

The first step goes from 22 to 19 bits at once, because 21 and 20 bits save
no macro, and 18 bits would save none either. Each hist step adds a halving
stage to the 256-point instance. A 19-bit history would leave 75.6 dB of
purity margin, below the 78 dB that the 3 dB margin needs, so the search
stops at 20 bits.

5 Chosen Widths
===============

The rerun ends at an error of 66.5 dB and a purity margin of 80.8 dB. The
table gives the package constants that produce the chosen LSB positions, next
to the starting widths and the widths of the first search. The chosen widths
are the package values that the Transmitter Datapath Arithmetic, section 11,
lists. ``TWIDDLE_W`` stays at the receiver's 15, where the first search would
have taken 14, because the FFT engine and its twiddle table are shared with the
receiver. Constants that the study does not move are left out.

======================  ========  ============  ========
Constant                Starting  First search  Chosen
======================  ========  ============  ========
``TX_POINT_W``          16        13            13
``TX_PULSE_W``          18        16            16
``TX_SHAPE_SHIFT``      16        11            11
``TX_MOD_W``            18        18            18
``TX_PROFILE_COEF_W``   16        16            16
``TX_PLACE_SHIFT``      14        12            12
``TX_POOL_W``           24        26            26
``TX_FFT1024_W``        26        28            28
``TX_SUB_W``            20        22            19
``TX_SUB_SHIFT``        0         0             3
``TX_FFT256_W``         24        26            24
``TX_FFT256_SHIFTS``    00001111  00001111      11100000
``TX_HIST_W``           20        22            20
``TX_HIST_SHIFT``       0         0             0
``TX_PFB_COEF_W``       18        14            14
``TX_BANK_SHIFT``       17        12            10
``TX_BANK_W``           24        27            27
``TX_SCALE_SHIFT``      12        15            15
``TX_FFT_EVEN``         0         0             1
``TWIDDLE_W``           15        14            15
======================  ========  ============  ========

The sub-band buffer and the history are given in the next table for the
widths of the first search and the chosen widths, as ``make model-tx-study``
counts them.

=====================  ============  ==========
Memory                 First search  Chosen
=====================  ============  ==========
Sub-band word          44 bits       38 bits
Macros of 2,048 x 39   384           192
Macro bits used        56%           97%
History entry          44 bits       40 bits
Macros of 128 x 64     56            56
=====================  ============  ==========

The 192 macros saved are 15,335,424 bits. The 1,024-point instance keeps its
28 bits and rounds its output by 3 bits into the sub-band word.

6 Accuracy
==========

The table gives the worst in-band error of the three accuracy channels at
each channel level, for the starting and the chosen widths, both with ties to
even and the 256-point instance halving as section 1 gives. The twin uses the
unquantized pulse and prototype.

==========  ===========  =========
Level dBFS  Starting dB  Chosen dB
==========  ===========  =========
-50         65.7         66.5
-40         70.9         67.6
-30         70.4         67.0
-20         69.4         66.9
-10         69.4         66.9
-6          69.3         67.0
==========  ===========  =========

The top-level accuracy test gives a worst error of 60.8 dB over its eight
channels, for the channel at -50 dBFS with ``OUT_SCALE`` at 0x2000, against
55 dB (``make test TEST_UNITS=tx_top_load``). With the widths of the first
search it gave 64.7 dB. The other seven channels, from -6 to -50 dBFS, reach
65.3 dB or more.

7 Spectral Purity
=================

The purity margin of a channel alone is its own power over the power in the
worst channel-wide window (twice the occupied half-band) whose near edge lies
12.5 kHz or more beyond its band edge, on either side and over the whole
output band. Powers come from a Welch spectrum with a Blackman-Harris window of
32,768 samples over frames 3 and 4 of a run of five, so that every channel has
started. The twin reaches 109.9 dB for the first purity channel, so the margin
of the fixed-point output is set by its rounding. The worst of the five
purity channels at unity gain and scale is 80.4 dB at the starting widths and
80.8 dB at the chosen widths. The rounding noise does not follow the channel
gain, so the margin falls by 1 dB for every dB that the channel gain falls,
and the targets are checked at unity gain and scale.

The 64 positions of the purity target are measured on the design by the
top-level purity test, in eight groups of eight channels at bin offsets -256,
-255, -128, -37, 0, 41, 255 and 256, with sub-bands ``32 j - k`` in group
``k``. Groups 0 to 3 run in the first of two phases and groups 4 to 7 in the
second. The output is bit-exact to the model in every phase. The table gives
the worst margins at the chosen widths (``make test TEST_UNITS=tx_top_load``).

=======================================  ========  ============================
Positions                                Worst dB  Worst position
=======================================  ========  ============================
Group 0, sub-bands 0, 64, 128 and 192    80.1      Sub-band 192, bin offset 255
Group 0, sub-bands 32, 96, 160 and 224   82.9      Sub-band 224, bin offset 256
Groups 1 to 7                            84.7      Sub-band 220, bin offset -37
=======================================  ========  ============================

The worst window of sub-band 192 lies 232 kHz from the channel. With the
widths of the first search the same test gave 76.6 dB, at sub-band 0 and bin
offset -256. The four weakest positions are the sub-bands at multiples of 64,
as section 3.3 explains.

8 Running the Study
===================

The study is the script ``dv/model/tx_wordlength_study.py``, which
``make model-tx-study`` runs. It prints the tables of sections 3.2, 3.3, 4.2,
5 and 6 and the purity figures of section 7, and writes them to a JSON file.
It evaluates on two worker processes (``--jobs``) and took about 7
minutes on a loaded machine. The tables of sections 3.1 and 4.1 are from the
first search, which the script no longer runs.
