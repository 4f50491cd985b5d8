.. ============================================================================
.. datapath.rst : fixed-point arithmetic of the signal chain
.. ============================================================================

=========================
Datapath Arithmetic
=========================

This section defines every fixed-point operation from the input samples to the
matched-filter output, so that the transaction model and the RTL give the same
bits. Widths, shifts and masks are named as in the package ``gdc_pkg``, which
holds their values. Channel conditioning and the symbol engine are defined in
their own sections.

1 Conventions
=============

All samples are two's complement. A complex value is a pair of integers (real,
imaginary), each of the stated width. Products and sums are exact until a
requantization step, which is written ``rq(v, s, w)``:

* For ``s > 0``, ``v`` is rounded half up to ``floor((v + 2^(s-1)) / 2^s)``.
* For ``s = 0``, ``v`` is unchanged.
* The result saturates to ``w`` bits, that is to the range ``-2^(w-1)`` to
  ``2^(w-1) - 1``.

A complex requantization applies ``rq`` to both parts. A saturating negation
``neg(v)`` of a ``w``-bit value returns ``2^(w-1) - 1`` for ``-2^(w-1)``.

2 Polyphase Fold
================

Input samples are numbered ``i = 0, 1, 2, ...`` from the first sample accepted
after ``CTRL.RUN`` goes to 1. PFB frame ``m`` holds samples ``128m`` to
``128m + 127``. The prototype ``h[j]``, ``j = 0 .. 3071``, has ``PFB_COEF_W``
bits. The fold of PFB frame ``m`` is, for each branch ``b = 0 .. 255``:

``u_m[b] = rq( sum_{t=0..11} h[b + 256t] * x[128m + 127 - b - 256t], FOLD_SHIFT, FOLD_W )``

The sum is exact (``PFB_ACC_W`` bits). A fold with any sample index below 0
is undefined, and no output depends on it, because priming (section 5) holds
off every forward job until such folds have left the sub-band buffer.

3 FFT Engine
============

One algorithm serves the three instances. For ``N = 2^L`` points with direction
``d`` (``-1`` forward, ``+1`` inverse), data width ``W``, twiddle width ``T``
(``TWIDDLE_W``) and shift mask ``S``, the engine computes the following on a
working array ``A``, loaded with the input in natural order.

For each stage ``s = 0 .. L-1``, with span ``h = N / 2^(s+1)``:

1. For every index ``i`` with bit ``h`` of ``i`` clear, take ``a = A[i]`` and
   ``b = A[i + h]``.
2. If ``s`` is odd and bit ``2h`` of ``i`` is set, replace ``b`` by
   ``b * (d * j)`` exactly (``-j`` forward, ``+j`` inverse), that is
   ``(im, -re)`` forward and ``(-im, re)`` inverse, with no saturation.
3. ``A[i] = rq(a + b, S[s], W)`` and ``A[i + h] = rq(a - b, S[s], W)``.
4. If ``s`` is odd and ``s < L - 1``, multiply every element by a twiddle. With
   block size ``Np = 4h``, position ``p = i mod Np``, ``n = p mod h`` and
   quarter ``q = p / h``, the exponent is ``e = n * k(q) * N / Np`` with
   ``k = (0, 2, 1, 3)``. The element becomes
   ``rq(A[i] * Wq(e), T - 1, W)``, where the complex product is exact.

The twiddle table holds ``Wq(e) = (round(c cos(2 pi e / N)), round(c d sin(2 pi e / N)))``
with ``c = 2^(T-1) - 1``. No value lies at a rounding tie.

After the last stage ``A[i]`` holds output bin ``k = rev_L(i)``, where
``rev_L`` reverses ``L`` bits. The 256-point and 128-point instances put out
``X[k]`` for ``k = 0 .. N-1`` in natural order. The 1,024-point instance puts
out ``A[i]`` for ``i = 0 .. N-1`` together with the bin index ``rev_L(i)``.

For odd ``L`` (128 points) the last stage is a plain radix-2 stage. Inputs
are sign-extended to ``W`` bits. Every output is requantized by the engine to
``rq(A[i], OUT_SHIFT, W_OUT)`` before it leaves.

The table lists the instances.

=============  =========  =========  ==============  ===============  ==========  ==========
Instance       Direction  Width W    Shift mask      Input            W_OUT       OUT_SHIFT
=============  =========  =========  ==============  ===============  ==========  ==========
256-point      inverse    FFT256_W   FFT256_SHIFTS   fold ``u_m``     SUB_W       SUB_SHIFT
1,024-point    forward    FFT1024_W  FFT1024_SHIFTS  sub-band window  SPEC_W      SPEC_SHIFT
128-point      inverse    FFT128_W   FFT128_SHIFTS   windowed bins    MF_W        MF_SHIFT
=============  =========  =========  ==============  ===============  ==========  ==========

Bit ``s`` of a shift mask belongs to stage ``s``.

4 Sub-Band Samples
==================

The 256-point transform of fold ``u_m`` gives ``Y_m[k]``. The sample of
sub-band ``k`` for PFB frame ``m`` is

``z_k[m] = Y_m[k]`` (already requantized to ``SUB_W`` by the engine) for even
``k``, and for odd ``k`` the same value negated with ``neg`` (both parts) when
``m`` is odd.

Sub-band ``k`` is centred on ``+k * 200 kHz`` for ``k < 128`` and on
``(k - 256) * 200 kHz`` above, because the 256-point instance is inverse.

5 Frames and Forward Jobs
=========================

Priming ends at PFB frame ``F0 = 1048``, the first frame at which every
sub-band buffer holds 1,024 samples of valid folds (24 frames of delay line,
then 1,024 frames of sub-band samples). Frame ``n = 0, 1, ...`` starts at PFB
frame ``F0 + 512n``. Slot ``r`` of frame ``n`` starts at PFB frame
``P = F0 + 512n + r * SLOT_PFB_FRAMES``. Sub-band ``s`` has its forward job in
slot ``r = rev(s)``, with ``rev`` on ``log2(SUBBANDS)`` bits, and the job reads
``z_s[P - 1024]`` to ``z_s[P - 1]``, oldest first.

The frame number carried by the job is ``n`` modulo ``2^FRAME_NUMBER_W``.

6 Spectrum
==========

The 1,024-point forward transform of the job's samples gives ``A[i]``, and
bin ``q = rev_10(i)`` of the spectrum is ``S[q] = rq(A[i], SPEC_SHIFT, SPEC_W)``,
as put out by the engine.

7 Window, Profile and Inverse Transform
========================================

A channel with bin offset ``o`` (signed, ``BIN_OFFSET_W`` bits) and profile
``p`` takes 128 bins around bin ``o``. For inverse-transform input index
``r = 0 .. 127``, the relative offset is ``d = r`` for ``r < 64`` and
``d = r - 128`` above, and

``X[r] = rq( S[(o + d) mod 1024] * P_p[d + 64], WINDOW_SHIFT, WINDOW_W )``

where ``P_p[b]`` is bin ``b`` of profile ``p``, signed with ``PROFILE_COEF_W``
bits (bin 64 is the centre). When ``o`` is odd and the frame number ``n`` is
odd, every ``X[r]`` is negated with ``neg``. The windowed bins enter the
128-point inverse instance in order ``r = 0 .. 127``.

8 Matched-Filter Output
=======================

The 128-point inverse transform puts out ``y[t] = rq(A[rev_7(t)], MF_SHIFT, MF_W)``
in natural order, all 128 of them, into the conditioning unit. The
matched-filter output of the job is ``y[t]`` for
``t = MF_FIRST .. MF_FIRST + MF_SAMPLES - 1``, in that order. This is the
observation point for the selectivity and accuracy targets. Successive jobs of
a channel give a continuous stream at 50 ksample/s.
