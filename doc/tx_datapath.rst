.. ============================================================================
.. tx_datapath.rst : fixed-point arithmetic of the transmit chain
.. ============================================================================

================================
Transmitter Datapath Arithmetic
================================

This section defines every fixed-point operation of the transmitter from the
symbol records to the output samples, so that the transaction model and the
RTL give the same bits. Widths, shifts and masks are named as in the package
``gdc_tx_pkg``, whose values section 11 lists. The requantization ``rq``, the
saturating negation ``neg`` and the FFT engine algorithm are those of the
receiver's Datapath Arithmetic, sections 1 and 3. The one difference is that
every ``rq`` step inside the transmitter's three transform instances rounds
ties to even (``TX_FFT_EVEN``, the ``ROUND_EVEN`` mode of the FFT Engine
section, section 1.4). Such a step is written ``rqe``. The sine and cosine
``SC(p)`` of a 24-bit phase ``p`` are the outputs of ``gdc_sincos`` as defined
in the receiver's Channel Conditioning section, section 3. The modulator's
``gdc_tx_mod_sincos`` gives the same values one clock later. ``sat(v, w)`` limits
``v`` to ``w`` signed bits without rounding.

1 Time Base
===========

The synthesis bank makes the output in PFB frames of 128 samples. PFB frames
are numbered ``P = 0, 1, 2, ...`` from the first one made after ``CTRL.RUN``
goes to 1, and PFB frame ``P`` holds output samples ``128P`` to
``128P + 127``. Output samples are numbered from the first sample of PFB frame
0, in the order in which they leave on ``m_axis``.

Frame ``n`` holds PFB frames ``512n`` to ``512n + 511`` and ``SUBBANDS`` bank
slots of ``S = TX_SLOT_PFB_FRAMES = 512 / SUBBANDS`` PFB frames each (2 in the
full build), and bank slot ``b`` of frame ``n`` starts at PFB frame
``512n + S b``. The frame number carried by jobs
and events is ``n`` modulo ``2^FRAME_NUMBER_W``.

Block ``n`` of sub-band ``s`` is 512 sub-band samples, which the bank reads one
per PFB frame, sample ``j`` at PFB frame ``512n + S rev(s) + j``. ``rev``
reverses ``log2(SUBBANDS)`` bits, as in the receiver.

The scheduler issues the jobs of block ``n`` of sub-band ``s`` at issue slot
``rev(s)`` of issue frame ``n``. The issue timeline runs ``TX_LEAD`` slots
ahead of the bank, so issue slot ``u`` of issue frame ``n`` starts with bank
slot ``u - TX_LEAD`` of frame ``n``, or with bank slot
``u + SUBBANDS - TX_LEAD`` of frame ``n - 1`` when ``u < TX_LEAD``. The issue timeline starts at the first
PFB frame after ``CTRL.RUN`` is set with issue slot ``TX_LEAD`` of issue frame
0, so the blocks of frame 0 of the sub-bands with ``rev(s) < TX_LEAD`` are
never made and read as zero.

2 Symbols and Windows
=====================

2.1 Symbol Index
----------------

Each channel numbers its blocks by a ``TX_SEQUENCE_W``-bit sequence number
``q``, and symbol ``i`` (``i = 0 .. 15``) of block ``q`` has the symbol index
``k = 16q + i``. Symbol indices are ``TX_SYMBOL_INDEX_W``-bit integers, and all
index arithmetic below is modulo ``2^TX_SYMBOL_INDEX_W``. Symbol ``k`` has its
centre at time ``k``, measured in symbol periods.

2.2 Fetched Blocks
------------------

A channel job sees the channel's window base ``qb`` and the four blocks ``qb``
to ``qb + 3`` as entries ``B[0]`` to ``B[3]``, each with a present flag. Symbol
``k`` is in the job's range when ``d = k - 16 qb`` (modulo the index width,
taken as unsigned) is below 64. Its bits are ``B[d / 16].symbols[3 (d mod 16) + 2 : 3 (d mod 16)]``.
A symbol outside the range, or in an entry whose present flag is clear, is
absent.

The end-of-burst symbol ``ke`` of the job is ``16 (qb + e) + 15`` for the
lowest entry ``e`` that is present and has ``end_of_burst`` set. A job with no
such entry has no ``ke``.

2.3 Channel State
-----------------

The modulator keeps for each channel a running flag, the timing ``t`` (an
unsigned ``TX_TIMING_W``-bit number with ``TX_TIMING_FRAC_W`` fraction bits),
the carrier phase ``theta`` (24 bits), the differential octant ``o`` (3 bits),
the start frame and the underrun count. A restart job starts from the reset
state, which is not running, with ``t = 0``, ``theta = 0``, ``o`` at the
initial octant of section 3.1, start frame 0 and underrun count 0. Everything
in this section happens in the job, in the order given.

2.4 Burst Start
---------------

A job of a channel that is not running checks ``B[0]``. If it is present, the
channel starts running in this job with ``t = 16 qb - 4`` (fraction 0), the
octant at its initial value and the start frame set to the job's frame, and a
burst-start event is posted. If ``B[0]`` is absent, the job makes 64 zero
samples, advances the window by 0 and leaves the state as it was, except for
``theta``, which advances in every job (section 4.4).

2.5 Samples and Due Symbols
---------------------------

A running job makes samples ``m = 0 .. 63`` at times ``t[m] = t + m r``, where
``r`` is the descriptor's ``rate_step`` (``TX_TIMING_FRAC_W`` fraction bits).
The job ends at ``tE = t + 64 r``, which is ``t`` of the channel's next job.
Symbol ``k`` is due in this job when ``t <= k < tE``, so every symbol is due in
exactly one job.

Symbol ``k`` is live when it is present, the channel is running, ``k >= 16 qb``
and, where ``ke`` exists, ``k <= ke``. A live symbol has amplitude
``a[k] = point(o[k])``, and any other symbol has ``a[k] = 0``.

A due symbol that is absent, with ``k >= 16 qb`` and ``k <= ke`` where ``ke``
exists, is an underrun. The channel's underrun count rises by one for each
(saturating at 16 bits), the global count likewise, and the job posts one
underrun event if it found any.

2.6 Burst End and Window Advance
--------------------------------

At the end of a running job that has ``ke`` with ``tE >= ke + 4``, the burst
has ended. The channel stops running and posts a burst-end event, and the
window advances by ``e + 1`` blocks, past the end-of-burst block. Later blocks
of the window stay for the next burst.

Otherwise a running job advances the window to the block that holds symbol
``floor(tE) - 3``, the oldest symbol that the next job can reach, so the
advance is ``floor((floor(tE) - 3) / 16) - qb`` blocks (0 to 3). A job of a
channel that is not running advances by 0.

3 Symbol Mapping
================

3.1 Octants
-----------

Every point is one of eight octants, octant ``o`` standing for the angle
``45 o`` degrees. The symbol bits ``v`` (3 bits, of which BPSK reads bit 0 and
the QPSK modes bits 1:0) give the octant as the table shows. For the
differential modes ``o[k] = (o[k-1] + D(v)) mod 8``, where ``o[k-1]`` is the
octant of the previous symbol.

===========  ==========================================  ===============
Mode         Octant or step ``D`` for ``v``              Initial octant
===========  ==========================================  ===============
BPSK         ``o = 4 v[0]``                              none
QPSK         ``o`` = 1, 3, 7, 5 for ``v`` = 0, 1, 2, 3   none
8PSK         ``o`` with ``o ^ (o >> 1) = v``             none
pi/4-QPSK    ``D`` = 1, 3, 7, 5 for ``v`` = 0, 1, 2, 3   0
DQPSK        ``D`` = 0, 2, 6, 4 for ``v`` = 0, 1, 2, 3   1
===========  ==========================================  ===============

The codes are Gray codes, so neighbouring points differ in one bit.

For the differential modes the chain runs through every symbol from the
burst start. A symbol that is not live keeps the octant (``D = 0``). The
channel state keeps the octant of the last symbol that was due in the job,
``o[ceil(tE) - 1]``, and the next job continues the chain from it. Symbols
that a job reads beyond its due range are mapped from its own blocks and are
mapped again by the job in which they are due. Symbols that it reads before its
due range are chained back from the stored octant as
``o[k-1] = (o[k] - D(v)) mod 8``, with ``v`` and the liveness of symbol ``k``
as this job sees them (``D = 0`` for a symbol that is not live).

3.2 Points
----------

``point(o) = (round(A cos(45 o deg)), round(A sin(45 o deg)))`` with
``A = 2^(TX_POINT_W-1) - 1 = 4095``, so each part is one of 0, 2896, -2896,
4095 or -4095.

4 Modulator
===========

4.1 Pulse Terms
---------------

The pulse table ``PULSE[i]``, ``i = 0 .. 511``, holds signed ``TX_PULSE_W``-bit
values of the pulse at ``i / 64 - 4`` symbols, and ``PULSE[512]`` reads as 0.
For sample ``m`` let ``K = floor(t[m])`` and ``F`` be the 19 fraction bits of
``t[m]``. The phase is ``h = F >> 13`` and the interpolation fraction
``f = (F >> 1) mod 2^12``. For ``j = 0 .. 7`` the term uses symbol
``k = K + 4 - j`` and the table index ``i = 64 j + h``:

``p[j] = PULSE[i] + floor( ((PULSE[i+1] - PULSE[i]) * f + 2^11) / 2^12 )``

``p[j]`` lies between ``PULSE[i]`` and ``PULSE[i+1]``, so it fits in
``TX_PULSE_W`` bits.

4.2 Shaper
----------

``s[m] = rq( sum_{j=0..7} a[K + 4 - j] * p[j], TX_SHAPE_SHIFT, TX_MOD_W )``

The complex-by-real sum is exact.

4.3 Gain
--------

``g[m] = rq( s[m] * G, TX_GAIN_SHIFT, TX_MOD_W )`` where ``G`` is the unsigned
``TX_GAIN_W``-bit gain of the descriptor, so ``2^TX_GAIN_SHIFT`` is unity.

4.4 Carrier NCO
---------------

The increment is ``inc = (sext24(fine_freq) << FINE_FREQ_SHIFT) mod 2^24``, as
in the receiver, and sample ``m`` uses ``p[m] = (theta + m inc) mod 2^24``.
``FINE_FREQ_SHIFT`` is 2, so ``FINE_FREQ`` steps by 50,000 / 2^22 Hz and spans
about plus or minus 390 Hz. The channel is mixed by
``exp(+j 2 pi p[m] / 2^24)``, so a positive ``fine_freq`` moves it up, and the
same channel entry in the receiver brings it back to DC. With
``(sn, cn) = SC(p[m])``:

``x[m].re = rq( g[m].re * cn - g[m].im * sn, TX_MIX_SHIFT, TX_MOD_W )``

``x[m].im = rq( g[m].im * cn + g[m].re * sn, TX_MIX_SHIFT, TX_MOD_W )``

At the end of every job, running or not, ``theta`` becomes
``(theta + 64 inc) mod 2^24``.

4.5 Job Block
-------------

A job puts out the 128-point block ``u[v] = x[v - TX_JOB_FIRST]`` for
``v = 32 .. 95`` and ``u[v] = 0`` elsewhere. A job of a channel that is not
running puts out 128 zeros.

5 Channel Spectrum
==================

The 128-point forward instance (``TX_FFT128_W``, ``TX_FFT128_SHIFTS``, input
``TX_MOD_W``, output ``TX_CHAN_BIN_W`` with ``TX_CHAN_BIN_SHIFT``, ties to
even) transforms ``u`` and puts out ``X[r]``, ``r = 0 .. 127``, in natural
order. Bin ``r`` stands for the relative offset ``d = r`` for ``r < 64`` and
``d = r - 128`` above.

6 Placement and Accumulation
============================

A channel job with bin offset ``o`` (signed), profile ``pr`` and frame ``n``
adds, for ``r = 0 .. 127``,

``c[r] = rq( X[r] * PR[d + 64], TX_PLACE_SHIFT, TX_POOL_W )``

into bin ``q = (o + d) mod 1024`` of its spectrum. ``PR[b]`` is bin ``b`` of
profile ``pr``, signed with ``TX_PROFILE_COEF_W`` bits, bin 64 the centre.
``2^14`` is unity, because the pool keeps ``14 - TX_PLACE_SHIFT`` = 2 bits
below the LSB of the channel bins. When ``o`` is odd and ``n`` is odd, ``c[r]`` is
negated with ``neg``. A bin that no earlier job of the spectrum has touched
takes ``c[r]``, and a touched bin becomes ``sat(S[q] + c[r], TX_POOL_W)``. The
jobs of one spectrum are added in their issue order, which is the order of the
sub-band's job list with retried channels after the rest, and the order
matters only where a sum saturates.

7 Inverse Transform
===================

The inverse job of block ``n`` of sub-band ``s`` feeds ``S[q]``, ``q = 0 .. 1023``,
in natural order into the 1,024-point inverse instance (``TX_FFT1024_W``,
``TX_FFT1024_SHIFTS``, input ``TX_POOL_W``, output ``TX_SUB_W`` with
``TX_SUB_SHIFT``, ties to even), with 0 for a bin that no job touched. An
empty inverse job (a sub-band with no channel job in the block) feeds 1,024
zeros. The engine puts out ``A[i]`` for ``i = 0 .. 1023`` with index
``rev_10(i)``, and the block is
``y[rev_10(i)] = rqe(A[i], TX_SUB_SHIFT, TX_SUB_W)``.

8 Overlap-Add
=============

Each sub-band keeps a tail of 512 samples and a tail-valid bit, which reset and
``CTRL.RUN`` going to 1 clear. Block ``n`` of an inverse job that is in time
(section 9) is, for ``j = 0 .. 511``,

``z[j] = sat(y[j] + T[j], TX_SUB_W)`` if the tail is valid, and ``z[j] = y[j]``
if it is not,

and the tail becomes ``T[j] = y[512 + j]``, valid after a job that is not
empty and invalid after an empty one. Because an empty job's ``y`` is zero,
it sends the valid tail alone (a flush). The scheduler issues an empty job for
a sub-band that had channel jobs in the previous frame and has none in this
one, so a sub-band whose last channel leaves sends its tail.

9 Sub-Band Samples and Dropped Blocks
=====================================

Block ``n`` of sub-band ``s`` is ready when its inverse job has written all 512
samples before the bank's first read of it, at PFB frame ``512n + S rev(s)``.
The bank reads sample ``j`` of a ready block as ``z[j]``, and every sample of a
block that is not ready as 0.

An inverse job that has not written its last sample by that first read is
late. Its block is dropped: the bank reads zeros for it, the job changes no
completed sample that the bank reads, the tail becomes invalid, and a
sub-band overrun event is posted with the sub-band and frame. A block for which
no inverse job was issued also reads as zero, with no event.

The sample of sub-band ``s`` for PFB frame ``P`` is the sample read as above,
negated with ``neg`` when ``s`` and ``P`` are both odd. Sub-band ``s`` is
centred on ``+s * 200 kHz`` for ``s < 128`` and on ``(s - 256) * 200 kHz``
above. A reduced build has ``SUBBANDS`` sub-bands, and the bank reads zero for
sub-bands ``SUBBANDS`` to 255.

10 Synthesis Bank
=================

The bank feeds the 256 sub-band samples of PFB frame ``P`` in sub-band order
into the 256-point inverse instance (``TX_FFT256_W``, ``TX_FFT256_SHIFTS``,
input ``TX_SUB_W``, output ``TX_HIST_W`` with ``TX_HIST_SHIFT``, ties to
even), which puts out ``V_P[b]``, ``b = 0 .. 255``, in natural order. The
history keeps ``V`` of the last 24 PFB frames, each with a valid bit that reset
and ``CTRL.RUN`` going to 1 clear, and an entry that is not valid reads as
zero.

With the prototype ``g[i]``, ``i = 0 .. 3071``, signed ``TX_PFB_COEF_W`` bits,
output sample ``128P + r``, ``r = 0 .. 127``, is

``acc = sum_{t=0..23} g[r + 128 t] * V_{P-t}[(r + 128 t) mod 256]`` (exact)

``w = rq(acc, TX_BANK_SHIFT, TX_BANK_W)``

``out = rq(w * SCALE, TX_SCALE_SHIFT, TX_OUT_W)``

where ``SCALE`` is the unsigned ``OUT_SCALE`` register. ``w`` keeps
``TX_SCALE_SHIFT - 12`` = 3 bits below the output LSB, so ``2^12`` (0x1000) is
unity. The sample is clipped when either requantization saturates
(either part), and ``m_axis_tuser[0]`` is then 1.

11 Word Lengths
===============

The package values are listed below. They are the widths chosen by the
transmitter's word-length study.

=======================  =============  =========================================
Name                     Value          Use
=======================  =============  =========================================
``TX_POINT_W``           13             Constellation point parts
``TX_PULSE_W``           16             Pulse table values
``TX_SHAPE_SHIFT``       11             Shaper sum to ``TX_MOD_W``
``TX_MOD_W``             18             Modulator samples
``TX_GAIN_W``            16             Channel gain, unity ``2^14``
``TX_GAIN_SHIFT``        14             Gain product
``TX_MIX_SHIFT``         17             NCO mix
``TX_FFT128_W``          24             128-point forward engine width
``TX_FFT128_SHIFTS``     0000000        Stage 0 is the rightmost bit
``TX_CHAN_BIN_W``        24             Channel bins
``TX_CHAN_BIN_SHIFT``    0              Channel bin output shift
``TX_PROFILE_COEF_W``    16             Profile coefficients, unity ``2^14``
``TX_PLACE_SHIFT``       12             Profile product
``TX_POOL_W``            26             Accumulated bins
``TX_FFT1024_W``         28             1,024-point inverse engine width
``TX_FFT1024_SHIFTS``    0001111111     Stages 0 to 6 halve
``TX_SUB_W``             19             Sub-band samples and tails
``TX_SUB_SHIFT``         3              Sub-band output shift
``TX_FFT256_W``          24             256-point inverse engine width
``TX_FFT256_SHIFTS``     11100000       Stages 5 to 7 halve
``TX_HIST_W``            20             Synthesis history
``TX_HIST_SHIFT``        0              History output shift
``TX_PFB_COEF_W``        14             Prototype coefficients
``TX_BANK_SHIFT``        10             Bank sum to ``TX_BANK_W``
``TX_BANK_W``            27             Bank output before the scale
``TX_SCALE_W``           16             ``OUT_SCALE``, unity ``2^12``
``TX_SCALE_SHIFT``       15             Scale product
``TX_OUT_W``             16             Output sample parts
``TX_FFT_EVEN``          1              Transform instances round ties to even
=======================  =============  =========================================

The FFT instances keep the receiver's twiddle width ``TWIDDLE_W`` = 15, where
the study would have taken 14, because the engine and its twiddle table are
shared with the receiver. The extra bit only lowers the error.
