.. ============================================================================
.. symbol_engine.rst : symbol engine loops, context and records
.. ============================================================================

=============
Symbol Engine
=============

The symbol engine turns the conditioned sample stream of every channel into
soft symbols. It holds 16 slots, and each slot carries one channel job through
a log-domain AGC, a timing loop with a cubic Farrow interpolator and a carrier
loop. The slots share one pipeline, which visits slot ``i`` at the clocks equal
to ``i`` modulo 16. Every number below is exact, so the transaction model and
the RTL give the same records. The notation ``rq``, ``sat`` and the integer
conventions are those of the datapath arithmetic section. ``sat(v, w)`` is
saturation to ``w`` signed bits, ``>>`` is an arithmetic shift right (floor),
and ``sgn(v)`` is +1 for ``v >= 0`` and -1 otherwise.

1 Interfaces
============

The engine has the ports below.

=====================  ===============================  =======================================
Port                   Type                             Use
=====================  ===============================  =======================================
``clk``, ``rst_n``     logic                            Clock, synchronous active-low reset
``samples``            ``gdc_stream_if.sink``           Conditioned samples, ``COND_W`` bits
``symbol_context``     ``gdc_ctx_if.client``            Symbol context, ``SYM_CTX_BEATS`` beats
``status``             ``gdc_ctx_if.client``            Status memory, one beat
``credit``             ``gdc_credit_if.engine``         Slot returned to the scheduler
``records``            ``gdc_record_if.source``         One record per symbol, never stalls
``events``             ``gdc_event_if.source``          Lock-change events, one per flag change
``loop_cfg``           ``loop_cfg_t``                   Loop gains and AGC reference
=====================  ===============================  =======================================

A job arrives on ``samples`` as ``N = 64 / 2^halfbands`` samples (64, 32 or
16), with ``index`` counting 0 to ``N - 1``, ``first`` on sample 0 and
``last`` on sample ``N - 1``. The tag is a ``job_desc_t`` and is taken from
the sample with ``first`` set. Samples arrive at most one per clock and never
wait, because the scheduler issues a job only against a credit for a free
slot. The job takes the lowest-numbered free slot.

When the first sample arrives, the slot requests the channel's context, or
initializes it when the descriptor has ``restart`` set (section 3). The slot
starts its steps once the context is in place and its last sample has been
written. After its last step the slot waits four visits for the pipeline to
drain, and its held record then leaves with ``job_end``. The eight context
beats are stored in index order, followed by the status beat, and the credit is
returned with the channel number in the clock after the status beat is
accepted. Context loads are requested in the order of the jobs' first samples
and may return with gaps between beats.

2 Steps
=======

A channel advances in steps. A slot makes one step at each of its visits from
its first step to its last, with no idle visit between. Steps are numbered
per channel and continue from one job to the next. The job's last step is the
step that reads its last sample. The result of every step is a function of the
channel's state and samples only, so the interleave of jobs in the 16 slots has
no effect on any record.

Step ``j`` performs, in order:

1. Read. If ``hold`` is 0, the next sample ``x`` of the job is read, the AGC
   scales it to ``y`` (section 4) and the window shifts:
   ``(h0, h1, h2, h3) <- (h1, h2, h3, y)``. If ``hold`` is 1, nothing is read
   and the window is unchanged.
2. Timing NCO (section 5). The step gives either no interpolant (a skip) or
   one interpolant ``q``, and sets ``hold`` for the next step.
3. Interpolant. For an interpolant with ``parity`` 0, ``ymid <- q`` and
   ``parity <- 1``. For ``parity`` 1, ``q`` is the symbol's on-time
   interpolant. The Gardner detector and timing filter run (section 6), then
   ``yprev <- q``, the carrier loop derotates ``q`` and updates with its phase
   and frequency detectors (sections 7 and 8), a record is formed
   (section 10), the lock detectors update (section 9), and ``parity <- 0``.

A hold set by the job's last step carries over in the context, so the first
step of the channel's next job is then a step without a read.

The table gives the delay of each loop, in steps or symbols of the same
channel. A value computed in step ``k`` is first used in step ``k + D``.

=============  ================================  =========  ====================================
Loop           State written                     D          Used by
=============  ================================  =========  ====================================
AGC            ``G``                             1 read     Scaling of the next sample read
Timing NCO     ``eta``, ``hold``                 1 step     NCO and read of the next step
Timing filter  ``v``                             2 steps    ``W`` of the NCO
Timing filter  ``integ``, ``ymid``, ``yprev``    1 step     Next interpolant
Carrier loop   ``theta``, ``freq``               1 symbol   Derotation of the next symbol
Differential   ``zprev``, ``psiprev``            1 symbol   Detectors of the next symbol
Lock           Metrics, ``dwell`` and flags      1 symbol   Next record and gear shift
Schedule       ``acquire``                       1 symbol   Gear of the next record
=============  ================================  =========  ====================================

The timing filter output is the one loop whose delay exceeds one step. The
NCO of step ``j`` uses the ``v`` written by on-time interpolants of steps up to
``j - 2``. An update made in the last step of a job, or in the step before it,
is written into ``v`` before the context is stored, so the next job's first
step uses it.

3 Channel State and Context
===========================

The state of one channel is listed below. Complex values hold the real part in
the low half. Restart values are used instead of a context load when the
descriptor has ``restart`` set.

===================  =======  ==========  ===========  ============================================
Field                Bits     Format      Restart      Meaning
===================  =======  ==========  ===========  ============================================
``G``                22       signed      0            AGC log gain, log2 amplitude in 2^-16
``eta``              26       unsigned    0            NCO register, 2^-24 units
``hold``             1                    0            Next step reads no sample
``parity``           1                    0            Next interpolant is on-time
``sequence``         12       unsigned    0            Sequence number of the next record
``restart_pending``  1                    1            Next record carries the restart flag
``integ``            22       signed      0            Timing filter integrator, 2^-24 units
``v``                22       signed      0            Timing filter output, 2^-24 units
``nudges``           4        unsigned    15           Timing nudges left (section 6)
``nudge_down``       1                    0            Timing nudges lower ``v``
``skip_seen``        1                    0            A skip since the previous record
``stuff_seen``       1                    0            A stuff since the previous record
``dropped``          16       unsigned    0            Records of the channel dropped at the output
``h0`` .. ``h3``     2 x 18   signed      0            Interpolator window, ``h3`` newest
``theta``            24       unsigned    0            Carrier phase, 2^-24 turn
``freq``             24       signed      0            Carrier frequency, 2^-24 turn per symbol
``ymid``             2 x 18   signed      0            Mid interpolant of the current symbol
``yprev``            2 x 18   signed      0            On-time interpolant of the previous symbol
``zprev``            2 x 18   signed      0            Derotated symbol of the previous record
``tmetric``          20       signed      0            Timing lock metric
``psiprev``          16       signed      0            Folded angle of the previous record
``lmetric``          16       signed      0            Carrier lock metric
``dwell``            6        unsigned    0            Records counted against the carrier lock flag
``tdwell``           6        unsigned    0            Records counted against the timing lock flag
``acquire``          12       unsigned    0            Schedule count (section 7)
``timing_lock``      1                    0            Timing lock flag
``carrier_lock``     1                    0            Carrier lock flag
===================  =======  ==========  ===========  ============================================

The context holds the state in ``SYM_CTX_BEATS`` (8) beats of ``CTX_BEAT_W``
(64) bits. Unlisted bits are stored as 0 and ignored on load.

====  =========================================================================================
Beat  Bits
====  =========================================================================================
0     ``G`` [21:0], ``eta`` [47:22], ``hold`` [48], ``parity`` [49], ``sequence`` [61:50],
      ``restart_pending`` [62], ``nudge_down`` [63]
1     ``integ`` [21:0], ``v`` [43:22], ``skip_seen`` [44], ``stuff_seen`` [45],
      ``dropped`` [61:46]
2     ``h0`` [35:0], ``theta`` [59:36], ``timing_lock`` [60], ``tdwell`` [2:0] at [63:61]
3     ``h1`` [35:0], ``freq`` [59:36], ``carrier_lock`` [60], ``tdwell`` [5:3] at [63:61]
4     ``h2`` [35:0], ``zprev.re`` [53:36], ``psiprev`` [7:0] at [61:54], ``nudges`` [1:0]
      at [63:62]
5     ``h3`` [35:0], ``zprev.im`` [53:36], ``psiprev`` [15:8] at [61:54], ``nudges`` [3:2]
      at [63:62]
6     ``ymid`` [35:0], ``lmetric`` [51:36], ``dwell`` [57:52], ``acquire`` [11:8] at [61:58]
7     ``yprev`` [35:0], ``tmetric`` [55:36], ``acquire`` [7:0] at [63:56]
====  =========================================================================================

4 AGC
=====

The AGC works on the log2 power of the input sample and never multiplies
inside its loop, because the output power in log2 is the input power plus
twice the log gain.

**Logarithm.** For a read sample ``x`` (``COND_W`` bits per part) the power is
``P = x.re^2 + x.im^2``, exact in 48 bits. For ``P = 0`` the logarithm is
``L = 0``. Otherwise, with ``k`` the position of the leading one of ``P``,

``L = 1024 k + (floor(P * 2^10 / 2^k) - 1024)``

which is Mitchell's approximation of ``log2 P`` in units of 2^-10 (16 bits
unsigned). The leading-one logarithm and the antilogarithm below follow the
logarithmic representation and the antilogarithm of the Hybrid Bit-Adaptive
Approximate Multiplier paper, sections 3.4.1 and 3.4.3, without its
truncation.

**Scaling.** With the gain ``G`` of the step, ``i = G >> 16`` and
``f = G - 65536 i`` (Mitchell's antilogarithm ``2^G ~ 2^i (1 + f)``), the
mantissa is ``m = 65536 + f`` (17 bits unsigned) and the exact product is
``p = x * m`` per part. The scaled sample is

* ``y = rq(p, 16 - i, AGC_W)`` for ``i <= 16``, and
* ``y = sat(p * 2^(i - 16), AGC_W)`` for ``i > 16``.

**Update.** The error and the new gain are

``E = clamp(agc_reference - L - (G >> 5), -8192, 8191)``

``G <- sat(G + rq(32 E, agc_shift, GAIN_W), GAIN_W)``

so ``G`` moves towards a log output power of ``agc_reference`` (unsigned, log2
power in 2^-10) with a time constant of ``2^agc_shift`` samples. The clamp
limits a single sample to 0.125 in log2 amplitude (0.75 dB). After an overload
burst the gain has been pulled down by at most 0.125 per sample of the burst,
and it recovers with the same time constant. The overload flag of the job does
not change the AGC.

5 Timing NCO and Interpolator
=============================

**NCO.** With the job's ``rate_step`` (UQ1.19), the step size is
``W = 32 rate_step + v`` and the reciprocal estimate is
``R = 3 * 2^19 - 2 rate_step`` (UQ2.19), which is exact at rates 0.5 and 1.0.
Step 2 then does:

* If ``eta < W``: an interpolant is made with
  ``mu = rq((eta >> 7) * R, 19, 19)`` (UQ1.17). Then ``eta <- eta + 2^24``.
  If now ``eta < W`` the step is a stuff and ``hold <- 1``, otherwise
  ``eta <- eta - W`` and ``hold <- 0``.
* Otherwise the step is a skip: ``eta <- eta - W``, ``hold <- 0``, and no
  interpolant is made.

Note that a skip is the normal case at every second step when ``rate_step`` is
near 0.5, and that a stuff occurs only when ``W`` exceeds 1.0.

**Interpolator.** The cubic Lagrange interpolator in Farrow form works on the
window with ``a = h0``, ``b = h1``, ``c = h2``, ``d = h3`` and interpolates
between ``h1`` (``mu = 0``) and ``h2`` (``mu = 1``). Per part:

``c3 = -a + 3b - 3c + d``

``c2 = 3a - 6b + 3c``

``c1 = -2a - 3b + 6c - d``

``t2 = rq(c3 * mu, 17, 24) + c2``

``t1 = rq(t2 * mu, 17, 24) + c1``

``t0 = rq(t1 * mu, 17, 24)``

``q = sat(b + rq(10923 * t0, 16, 24), AGC_W)``

The constant 10923 is ``2^16 / 6`` rounded.

6 Gardner Detector and Timing Filter
====================================

At an on-time interpolant ``q`` the detector output is

``e = ymid.re * (q.re - yprev.re) + ymid.im * (q.im - yprev.im)``

``et = rq(e, 4, 24)``

and the proportional-integral filter computes

``integ <- sat(integ + rq(et, timing_ki_shift, 22), 22)``

``v <- sat(integ + rq(et, timing_kp_shift, 22) + n, 22)``

with ``integ`` written at once and ``v`` written with the delay of section 2.
The timing lock detector of section 9 uses the same ``q`` and the ``ymid``
read here, before ``ymid`` is replaced by the next symbol.

**Nudge.** The term ``n`` is 0 unless ``timing_lock`` is 0, ``tmetric`` is
below ``TIMING_NUDGE_LEVEL`` (-512) and ``nudges`` is not 0, all as they stand
before the record's own updates. Such a record is nudged:

* if ``nudges`` equals ``TIMING_NUDGES`` (15), ``nudge_down`` is set to 1 when
  ``integ`` before the record's update is negative and to 0 otherwise,
* ``n = -TIMING_NUDGE`` when ``nudge_down`` is 1 and ``n = TIMING_NUDGE``
  otherwise, with ``TIMING_NUDGE`` = 2^19, and
* ``nudges`` is decremented.

A restart sets ``nudges`` to 15 and ``nudge_down`` to 0. The term stays in
``v`` for the steps up to the next on-time interpolant, which moves the symbol
timing by 1/32 symbol at every rate, and the 15 nudges of a restart move it by
15/32 symbol at most, always in one direction. A negative ``tmetric`` means
that the on-time interpolants lie nearer the symbol transitions than the mid
interpolants, where the Gardner detector has its unstable zero and a small
slope, and the nudges carry the loop off that zero. Because the nudges of a
restart add up to less than half a symbol, they cannot by themselves carry a
channel past the next symbol, on noise as well, and no record is dropped or
added.

7 Carrier Loop
==============

The carrier loop works on the angle of the derotated symbol. Every modulation
is folded into one phase error by multiplying that angle by the number of
constellation points, so the phase detector, the folded frequency detector and
the carrier lock detector take no decision and need no amplitude reference.
The cross-product frequency detector (section 8), which the acquisition of
8PSK uses, works on the interpolants before derotation.

**Derotation.** The on-time interpolant is derotated by the carrier phase with
the sine and cosine of ``theta`` from the shared sine and cosine generator,
whose values ``s`` and ``c`` (``SINCOS_W`` bits each) are defined in the
channel conditioning section:

``z.re = rq(q.re * c + q.im * s, 17, AGC_W)``

``z.im = rq(q.im * c - q.re * s, 17, AGC_W)``

**Angle.** The angle ``alpha`` of ``z`` is an unsigned ``ANGLE_W`` (16) bit
value in units of 2^-16 turn, measured by a vectoring CORDIC of
``CORDIC_STEPS`` (12) steps. It starts from ``(x, y, a) = (z.re, z.im, 0)``,
or from ``(-z.re, -z.im, 32768)`` when ``z.re < 0``. Step ``i``, for ``i``
from 0 to 11, then computes from the values before the step

* ``(x + (y >> i), y - (x >> i), a + T[i])`` when ``y >= 0``, and
* ``(x - (y >> i), y + (x >> i), a - T[i])`` otherwise,

and ``alpha = a mod 65536`` after step 11. The values ``x`` and ``y`` are
exact and stay within 21 bits signed. The step angles ``T[i]``, which are
``65536 atan(2^-i) / (2 pi)`` rounded to the nearest integer, are listed below.

========  ====  ====  ====  ====  ===  ===  ===  ==  ==  ==  ==  ==
``i``     0     1     2     3     4    5    6    7   8   9   10  11
``T[i]``  8192  4836  2555  1297  651  326  163  81  41  20  10  5
========  ====  ====  ====  ====  ===  ===  ===  ==  ==  ==  ==  ==

**Folding.** Every modulation has an order ``M = 2^m`` and an angle offset
``o``, given in the table below with the soft outputs. Codes 5 to 7 run as
QPSK. With ``wrap(v)`` the value ``v mod 65536`` taken as a 16-bit signed
number (-32,768 to 32,767), the folded angle and the phase error are

``psi = wrap((alpha - o) * 2^m)``

``ep = psi >> m``

``psi`` is the angle of ``z^M`` after the constellation's own offset has been
removed, and ``ep`` is the angle from ``z`` to the nearest constellation point,
within ``-2^(15-m)`` to ``2^(15-m) - 1``.

=========  ===========  ===================  ===  ==========  ===============================
``mod``    Name         Points (degrees)     m    ``o``       Soft output
=========  ===========  ===================  ===  ==========  ===============================
0          BPSK         0, 180               1    0           ``rq(z.re, 2)``, ``rq(z.im, 2)``
1          QPSK         45 + 90 k            2    8192        ``rq(z.re, 2)``, ``rq(z.im, 2)``
2          8PSK         45 k                 3    0           ``rq(z.re, 2)``, ``rq(z.im, 2)``
3          pi/4-QPSK    45 k, alternating    2    8192, 0     ``rq(w.re, 2)``, ``rq(w.im, 2)``
4          DQPSK        45 + 90 k            2    8192        ``rq(r.re, 3)``, ``rq(r.im, 3)``
=========  ===========  ===================  ===  ==========  ===============================

Every soft output saturates to ``SOFT_W`` bits. pi/4-QPSK is folded as QPSK,
with ``o`` = 8192 for a record whose ``sequence_number`` is even and ``o`` = 0
for an odd one, which removes the 45-degree turn between successive symbols. A
loop that starts on the other parity locks 45 degrees away, on the same
constellation, and the differential outputs are unaffected.

**Gear shift.** Every record runs in a gear, chosen from the table of its
order ``m`` below by ``acquire``, the record count of the schedule, as it
stands before the record's own count. The row is the last of the order whose
first record is at most ``acquire``. After the row is chosen, with
``carrier_lock`` and ``timing_lock`` the flags as they stand before the
record's own lock updates,

``acquire <- min(acquire + 1, ACQUIRE_HELD)`` while ``carrier_lock`` is 1

``acquire <- acquire`` for 8PSK while both flags are 0 and ``acquire`` is
``ACQUIRE_WAIT`` (128)

``acquire <- (acquire + 1) mod 4096`` otherwise

where ``ACQUIRE_HELD`` = 4096 - ``REACQUIRE_COUNT`` = 3,584 and
``REACQUIRE_COUNT`` is 512. A restart sets ``acquire`` to 0.

The count therefore stops at record 3,584 of a held lock, and a channel whose
carrier lock flag then stays clear for 512 records wraps to 0 and starts the
schedule again at row 0, in every modulation. A flag that clears before
record 3,584 leaves the schedule running on its count, which wraps to 0 at
record 4,096, and a channel that never locks starts its schedule again every
4,096 records. A flag that is set again before the wrap brings the count back
to 3,584 at most, which is still the last row of every order.

An 8PSK channel whose timing lock flag is clear at record 128, after a restart
or a wrap, waits there in row 0, so rows 0 to 2 last at least 192 records after
the timing lock flag sets, and rows 1 and 2 begin 32 and 64 records after it. The count waits at that value only, and a timing lock
flag that clears at any other count does not stop the schedule.

A record runs in the tracking gear of its row while ``carrier_lock`` is 1.
While it is 0, the record runs in the settling gear of the row if ``dwell``
(section 9) is above 0, and in the acquisition gear otherwise. ``carrier_lock``
and ``dwell`` are taken as they stand before the record's own lock update.
While the flag is 0, ``dwell`` is above 0 only while the lock metric counts
towards its set level. Each gear adds its offsets to the loop settings of
section 11, so the gain shifts are

``kp = pll_kp_shift + Dp``, ``ki = pll_ki_shift + Di`` in the acquisition gear

``kp = pll_kp_shift + Sp``, ``ki = pll_ki_shift + Si`` in the settling gear

``kp = pll_kp_shift + Tp``, ``ki = pll_ki_shift + Ti`` in the tracking gear

and a shift whose sum is below 0 is 0. A gear whose integral offset is marked
none has no integral term, and a row whose ``Sp`` and ``Si`` are marked none
settles in its acquisition gear, FLL included. The FLL column names the
frequency detector of the acquisition gear's FLL term (section 8), whose shift
is ``fll_shift + Df + Dn``. The near-lock step ``Dn`` of a gear with the
folded detector is 3 for ``m`` of 1 or 2, and 2 for ``m`` of 3 while
``timing_lock`` is 1, as long as ``lmetric`` is at least
``carrier_lock_threshold >> 2``. It is 0 otherwise. ``timing_lock`` and
``lmetric`` are taken as they stand before the record's own updates. The settling and tracking
gears of the table have no FLL. The rows are listed below.

=====  ===  ============  ====  ====  =============  ====  ====  ====  ====  ====
m      Row  First record  Dp    Di    FLL detector   Df    Sp    Si    Tp    Ti
=====  ===  ============  ====  ====  =============  ====  ====  ====  ====  ====
1, 2   0    0             0     0     Folded         0     1     2     1     2
3      0    0             0     -2    Folded         -2    1     1     1     1
3      1    160           0     -2    Folded         -1    1     1     1     1
3      2    192           0     -2    Folded         0     1     1     1     1
3      3    320           1     none  Cross product  3     none  none  1     2
3      4    704           1     none  Cross product  6     none  none  1     2
3      5    1792          0     1     none           0     none  none  3     5
3      6    2240          1     2     none           0     none  none  3     5
3      7    2816          2     3     none           0     none  none  3     5
3      8    3392          3     5     none           0     none  none  3     5
=====  ===  ============  ====  ====  =============  ====  ====  ====  ====  ====

BPSK, QPSK, pi/4-QPSK and DQPSK keep one row, whose settling and tracking
gears have half the proportional and a quarter of the integral gain of the
acquisition gear. At 10 dB their folded FLL at full gain moves the loop
frequency by several degrees per symbol from record to record, while the wide
proportional term keeps the symbols on their points, so the lock metric can
reach its set level with the frequency beyond the reach of the tracking gear.
Because the set dwell runs in the tracking gear, such a frequency turns the
constellation and ends the dwell before the flag sets. The FLL takes an eighth
of its gain once the metric reaches a quarter of its set level. At half its
gain the FLL was seen to push the frequency away from the carrier against the
integral term of the partly locked phase loop, which held it 300 to 700
x 2^-16 turn per symbol off and broke the dwell again and again.

Rows 0 to 2 of 8PSK acquire it at 16 dB. Their acquisition gear has four
times the integral gain of the other orders and an FLL of four, two and one
times their gain, which steps down 32 and 64 records after a late timing lock,
because a 300 Hz offset at 6.25 kbaud folds to 138 degrees per symbol, where
the folded detector has little slope, while the FLL noise at full gain keeps
the frequency several degrees per symbol from the carrier. The near-lock step
cuts the FLL to a quarter once the metric is near, but only with timing lock,
because before it the metric can be near with the frequency 6 to 7 degrees per
symbol off. The set dwell runs in the tracking gear of these rows, a
second-order loop without FLL whose proportional gain of 1/8 cannot keep a
constellation on its points at a frequency 3 to 4 degrees per symbol off. A
wider loop (proportional gain 1/2) does, because its noise slips the phase by
one point every 15 records or so while the metric stays above the 8PSK set
level, and the mean phase error over those slips walks the integral term
away from the carrier. An 8PSK record does not count towards the set while
both flags stood clear before it (section 9), because before timing lock the
tracking gear was seen to hold the metric above the set level 14 to 18
degrees per symbol off the carrier.

A channel that has not locked by record 320 then pulls its frequency in with
the cross-product FLL and a first-order loop, and narrows its second-order
loop in four steps to the gear that holds the 8PSK carrier at 10 dB. From row
5 on the tracking gear of 8PSK is that last gear, because the carrier lock
metric of a wider loop falls below the clear level at 10 dB. In rows 3 and 4
it is the wider tracking gear of the other orders. An acquisition gear without
integral term holds the lock flag at 0 (section 9).

**Loop filter.** The second-order loop is

``freq <- wrapF(freq + i + f)``

``theta <- (theta + freq + rq(256 ep, kp, 24)) mod 2^24``

where ``i = rq(256 ep, ki, 24)``, or 0 in a gear without integral term,
``F = 2^(23 - m)``, ``wrapF(v) = ((v + F) mod 2F) - F`` keeps ``v`` from
``-F`` to ``F - 1``, the new ``freq`` is used in the phase update, and ``f`` is
the FLL term of section 8. The shifts ``kp`` and ``ki`` may take any value up
to 260, and a term whose shift is 24 or more is 0. The proportional gain is
thus ``2^-kp`` turn per turn of phase error, and the integral gain ``2^-ki``.

The wrap holds ``freq`` within half the point spacing per symbol (90 degrees
per symbol for BPSK, 45 for QPSK, DQPSK and pi/4-QPSK, 22.5 for 8PSK). A
loop whose frequency is one point spacing per symbol away from the signal
turns every symbol by exactly one point, which neither detector can see.
Within the wrapped range such a frequency does not exist, so for every offset
below the limit the loop has one stable frequency, and a loop pushed past one
end of the range comes back from the other. The limit is 22.5 degrees per
symbol for 8PSK, which is 391 Hz at 6.25 kbaud, against the 17.3 degrees of a
300 Hz offset.

8 Differential Product and FLL
==============================

**Differential product.** Every record forms the product of its derotated
symbol with the conjugate of the previous one, exactly

``w.re = rq(z.re * zprev.re + z.im * zprev.im, 13, AGC_W)``

``w.im = rq(z.im * zprev.re - z.re * zprev.im, 13, AGC_W)``

and then ``zprev <- z``. The rotated product is ``r.re = w.re - w.im`` and
``r.im = w.re + w.im`` (19 bits, no rounding). After a restart ``zprev`` is 0,
so the first record of a differential channel has ``w = r = 0`` and soft
outputs of 0.

**Differential decoding.** For pi/4-QPSK the soft outputs carry ``w``, the
phase step from the previous symbol, which lies at 45, 135, 225 or 315
degrees. For DQPSK they carry ``r``, the phase step turned by 45 degrees, so
that a step of 0 degrees reads as ``(+, +)``, 90 degrees as ``(-, +)``, 180
degrees as ``(-, -)`` and 270 degrees as ``(+, -)``. A constant phase error of
the carrier loop, including a lock on a rotated constellation, cancels in
both.

**Folded frequency detector.** The folded detector compares the folded angles
of successive records. With ``psiprev`` the folded angle of the previous
record,

``d = wrap(psi - psiprev)``

and then ``psiprev <- psi``. ``d`` is ``M`` times the phase advance of the
derotated symbol over one symbol, with the data removed by the folding. The
detector output is the triangle function of ``d``,

``g = 32768 - d`` when ``d > 16384``, ``g = -32768 - d`` when
``d < -16384``, and ``g = d`` otherwise,

``fe = g >> m``

which follows ``d`` up to a quarter turn and falls back to 0 at half a turn,
like the sine of ``d``. After a restart ``psiprev`` is 0, so the first
record's ``d`` is its own folded angle. ``psiprev`` is updated by every
record, whatever the gear.

The triangle weights a step near half a turn, which is as likely to come from
noise as from an offset, by almost nothing, where a phase step taken after a
hard decision would count it in full. The detector is unbiased and keeps its
sign for offsets up to half the point spacing per symbol, the same range as the
wrap of ``freq``.

**Cross-product detector.** The cross-product detector measures the turn of
the signal over the half symbol between the mid interpolant ``ymid`` and the
on-time interpolant ``q`` of the same record (section 6), before the carrier
loop derotates either. The mean of the product ``q * conj(ymid)`` points in the
direction of that turn for any constellation, because the data term of the two
interpolants has no mean. The product is reduced to ``AGC_W`` bits and turned
back by half the loop frequency, using the ``freq`` that stands before the
record's own update (the frequency by which ``theta`` advanced to this record):

``u.re = rq(q.re * ymid.re + q.im * ymid.im, 13, AGC_W)``

``u.im = rq(q.im * ymid.re - q.re * ymid.im, 13, AGC_W)``

``(s2, c2)`` = sine and cosine of the phase ``(freq >> 1) mod 2^24`` from the
sine and cosine generator of section 7

``fx = rq(u.im * c2 - u.re * s2, 15, AGC_W)``

The products are exact (37 bits before each rounding). At the AGC output level
``fx`` is about the remaining phase advance per symbol in 2^-16 turn, and it
keeps its sign for any remaining advance up to half a turn per symbol, so it
needs no folding and pulls in every offset within the wrap of ``freq``. Its
noise is dominated by the data term, which the product of the two interpolants
carries whatever the level. The detector is computed in every record, and its
result is used in the gears that name it.

**FLL term.** The FLL term of the frequency update is

* ``f = rq(256 fe, fll_shift + Df + Dn, 24)`` in a gear with the folded
  detector,
* ``f = rq(256 fx, fll_shift + Df + Dn, 24)`` in a gear with the cross-product
  detector, and
* ``f = 0`` in a gear without FLL, in the settling and tracking gears of the
  table, and whenever ``fll_shift`` is 0,

with the gear and the near-lock step ``Dn`` of section 7. A term whose shift is
24 or more is 0, and the shift ``fll_shift + Df + Dn`` may take any value up to
261. The term enters ``freq`` in the same update as the integral term, so its
delay is the carrier loop delay of one symbol. ``fll_shift`` of 0 switches the
FLL off in every gear.

9 Lock Detectors
================

Both detectors update once per record, after the record has taken the flags
as they stood, so the flags of record ``n`` reflect the symbols up to record
``n - 1``, and the status beat reflects every symbol of the job.

**Timing lock.** The metric compares the on-time and mid interpolants in the
L1 norm. With ``q`` and ``ymid`` of section 6,

``tm = |q.re| + |q.im| - |ymid.re| - |ymid.im|``

``tmetric <- tmetric + rq(tm - tmetric, 6, 20)``

With ``L = timing_lock_threshold``, the set level is ``L`` and the clear
level is ``Lc = L - (L >> 2)``, and the new ``tmetric`` is compared with them.

* While ``timing_lock`` is 0, a record with ``tmetric >= L`` sets it.
* While ``timing_lock`` is 1, a record with ``tmetric < Lc`` counts. A record
  that counts with ``tdwell`` = ``LOCK_DWELL - 1`` (63) clears the flag and
  sets ``tdwell`` to 0, and any other record that counts increments ``tdwell``.
* Every other record sets ``tdwell`` to 0.

The flag therefore sets on the first record at its level and clears only
after ``LOCK_DWELL`` (64) successive records below ``Lc``. A threshold of 0
holds ``timing_lock`` and ``tdwell`` at 0.

A record in which any part of ``q`` or ``ymid`` has a magnitude of
``TIMING_RANGE`` (2^14, twice the AGC output level) or more, or of
``2 * TIMING_RANGE`` or more for BPSK (``m`` of 1), updates neither
``tmetric``, ``tdwell`` nor the flag, except that a threshold of 0 still
clears the flag and ``tdwell``.
BPSK carries its power in one part, whose peaks pass 2^14 in about one record
in ten at 10 dB.
After silence the AGC gain has risen far above its settled value, and the
first records of a burst then leave the AGC several times too large. The
metric scales with the amplitude, so without the hold it can cross its set
level before the timing loop has converged and fall back once the gain has
settled, which is a false timing lock.

The dwell is on the clear side only, so the flag sets as early as a plain
threshold would. A burst after silence still drives the Gardner detector with
its held records, so the timing integrator can start several times beyond its
settled value and converge over hundreds of records. The metric then sits
near ``L`` while the timing loop converges, and its noise over the time
constant of 64 records is larger than the gap between ``L`` and ``Lc`` at the
reset threshold. Without the dwell the flag sets and then drops in such a
clean signal. QPSK channel 21 at 25 kbaud of the loopback testbench did so,
with the flag set at record 204 and held only from record 270
(``python3 dv/run_tests.py tx_loopback`` before the dwell).

**Carrier lock.** The metric is the mean of a triangle cosine of the folded
angle, which is 16,384 for a symbol on a constellation point and falls
linearly to -16,384 at the midpoint between two points:

``cl = 16384 - |psi|``

``lmetric <- lmetric + rq(cl - lmetric, LOCK_METRIC_SHIFT, 17)``

with ``LOCK_METRIC_SHIFT`` = 5, a time constant of 32 symbols. With
``L = carrier_lock_threshold``, the set level is ``Ls = L`` for ``m`` of 1 or 2
and ``Ls = L >> 1`` for ``m`` of 3, and the clear level is
``Lc = Ls - (Ls >> 2)`` for ``m`` of 1 or 2 and ``Lc = Ls >> 1`` for ``m`` of 3.
A record counts against the flag when
``lmetric >= Ls`` while ``carrier_lock`` is 0, or when ``lmetric < Lc`` while
it is 1, using the new ``lmetric``. Then

* a record that counts, with ``dwell`` = ``LOCK_DWELL - 1`` (63), inverts
  ``carrier_lock`` and sets ``dwell`` to 0,
* any other record that counts increments ``dwell``, and
* a record that does not count sets ``dwell`` to 0.

The flag therefore changes only after ``LOCK_DWELL`` (64) successive records on
the other side of its level. A threshold of 0 holds ``carrier_lock`` and
``dwell`` at 0 while ``lmetric`` still runs. A record in an acquisition gear
without integral term (section 7) never counts, so it sets ``dwell`` to 0 and
the flag stays 0. Neither does an 8PSK record while ``carrier_lock`` and
``timing_lock``, as they stand before the record, are both 0. A first-order loop with the cross-product FLL follows the
carrier closely enough to set the flag while its frequency is still too far
off for the tracking gear to hold, which then slips. ``dwell`` and
``lmetric`` also select the gear and the FLL shift of the next record
(section 7).

The metric of a held 8PSK carrier at 10 dB, about 2,500 in the narrowest gear,
lies within one RMS of the 8PSK set level, so the clear level of 8PSK is half
its set level, to keep the flag of a held carrier from clearing.

For a folded angle spread evenly over the turn the mean of ``cl`` is 0. That is
the case for noise alone, for a signal whose carrier is not yet acquired, and
for a modulation with more points than the ``mod`` setting implies: 8PSK read
as QPSK folds to 0 or 180 degrees with the data, and QPSK read as BPSK to 90 or
270 degrees, so the metric stays near 0 in each. For symbols with Gaussian
noise and no phase error, the mean of ``cl`` is about 8,800 for QPSK and 2,700
for 8PSK at Es/N0 of 10 dB, and 12,600 and 8,900 at 16 dB. The set level must
lie between 0 and these figures, and the dwell keeps the noise of the metric,
about 1,200 RMS for a spread angle, from setting the flag. Two states cannot be told apart from a correct lock by any
statistic of the symbols and are not detected. A lock on a constellation turned
by a multiple of the point spacing is the phase ambiguity of every coherent PSK
receiver and is resolved by the differential modes or by the data. A
constellation whose points are a subset of those of the setting (QPSK read as
8PSK, BPSK read as QPSK) locks, and its decisions are then correct. The false
frequency lock at one point spacing per symbol is excluded by the wrap of
section 7.

10 Records and Status
=====================

Each on-time interpolant gives one ``record_t`` with the fields below.

========================  ========================================================
Field                     Value
========================  ========================================================
``channel``               Channel of the job, zero-extended
``sequence_number``       ``sequence``, which then increments modulo 4,096
``soft_i``, ``soft_q``    Section 7
``restart``               ``restart_pending``, which is then cleared
``skip``, ``stuff``       ``skip_seen`` and ``stuff_seen``, both then cleared
``overload``              ``overload`` of the job's descriptor
``timing_lock``           ``timing_lock`` before the record's update (section 9)
``carrier_lock``          ``carrier_lock`` before the record's update (section 9)
``reserved`` fields       0
========================  ========================================================

``skip_seen`` and ``stuff_seen`` are set by the skips and stuffs of every step
after the step of the previous record, up to and including the record's own
step. The last record of a job has ``job_end`` set. Records of one channel
leave in sequence order, and the order between channels is not specified.
A record leaves at the earliest when the next record of its job has been
formed, or after the job's last step, because ``job_end`` must be known. A job
that forms no record, which needs a ``rate_step`` far below 0.5, sends no
``job_end``.

The output formatter asserts ``dropped`` in the clock of a record that found
its FIFO full. The engine then increments ``dropped`` of that channel,
saturating at 65,535. A restart clears it.

The status beat is stored at the end of every job with the fields below.

=========  ===================================================================
Bits       Field
=========  ===================================================================
[0]        Timing lock ``timing_lock``
[1]        Carrier lock ``carrier_lock``
[15:2]     0
[31:16]    AGC gain ``G >> 8``, log2 amplitude in 2^-8, signed
[47:32]    Frequency error ``freq >> 8``, 2^-16 turn per symbol, signed
[63:48]    Dropped-symbol count ``dropped``
=========  ===================================================================

11 Loop Settings
================

The reset values of ``loop_cfg_t`` are given below. They set an output level of
2^13 RMS for the AGC and the acquisition gear of BPSK and the four-point
modulations (row 0 of ``m`` 1 and 2) of the carrier loop. Every other gear adds
the offsets of its order from section 7.

==========================  ==========  ==========================================
Field                       Reset       Effect
==========================  ==========  ==========================================
``agc_reference``           0x6800      Output power 2^26 (log2 26.0)
``agc_shift``               5           Time constant 32 samples
``timing_kp_shift``         4           Proportional gain of the timing filter
``timing_ki_shift``         13          Integral gain of the timing filter
``pll_kp_shift``            2           Proportional gain 2^-2 in gear 0
``pll_ki_shift``            6           Integral gain 2^-6 in gear 0
``fll_shift``               4           FLL gain 2^-4 in gear 0, 0 switches
                                        the FLL off in every gear
``timing_lock_threshold``   0x0300      Timing lock set at ``tmetric`` 768
``carrier_lock_threshold``  0x1000      Carrier lock set at ``lmetric`` 4,096
==========================  ==========  ==========================================

The package constants used above are ``AGC_W`` (18), ``GAIN_W`` (22),
``ANGLE_W`` (16), ``CORDIC_STEPS`` (12), ``LOCK_METRIC_SHIFT`` (5),
``LOCK_DWELL`` (64), ``TIMING_RANGE`` (2^14), ``ACQUIRE_W`` (12),
``REACQUIRE_COUNT`` (512), ``ACQUIRE_WAIT`` (128), ``TIMING_NUDGE`` (2^19),
``TIMING_NUDGE_LEVEL`` (-512) and ``TIMING_NUDGES`` (15), with the gear tables
of section 7.

12 Pipeline
===========

Every visit enters one token into a shared pipeline, which reads the slot's
state at fixed clocks after the visit and writes it back later. A loop closes
when its write lands before the read of the step that must see it. The table
gives these clocks, counted from the visit of step ``k``.

================================  ======  =======  ==============================================
Path                              Read    Written  Next use
================================  ======  =======  ==============================================
AGC gain ``G``                    3       11       Step ``k + 1``, clock 19
NCO ``eta``, ``hold``             1       3        Step ``k + 1``, clocks 16 and 17
Timing filter ``v``               1       27       Step ``k + 2``, clock 33 (not step ``k + 1``)
``nudges``, ``nudge_down``        24      24       Next on-time interpolant
``integ``, ``ymid``, ``yprev``    19, 26  19, 26   Next interpolant, 16 clocks later or more
Carrier ``theta``                 19, 49  49       Next on-time interpolant, clock 51 or later
Carrier ``freq``                  19, 47  48       Next on-time interpolant, clock 51 or later
Record count ``acquire``          19      20       Next on-time interpolant
Differential ``zprev``            28      28       Next on-time interpolant
Folded angle ``psiprev``          42      42       Next on-time interpolant
Timing lock flag, ``tdwell``      19, 25  25       Next on-time interpolant
Carrier lock flag, ``dwell``      19, 47  47       Next on-time interpolant
Timing metric ``tmetric``         22      24       Next on-time interpolant
Carrier metric ``lmetric``        43, 45  45       Next on-time interpolant
================================  ======  =======  ==============================================

The sample is read from the buffer at clock 0 and arrives at clock 3. The
scaled sample enters the window at clock 6, the interpolant leaves the Farrow
interpolator at clock 19, and the derotated symbol ``z`` is ready at clock 28,
after the ``SINCOS_LATENCY`` (6) clocks of the sine and cosine generator. The
CORDIC takes the sign of ``z.re`` at clock 29 and one clock per step, so
``alpha`` is ready at clock 41, and ``psi`` and ``ep`` at clock 42. The
frequency detector gives ``d`` at clock 43 and ``fe`` at clock 44. The phase
terms are ready at clock 44 and the FLL term at clock 46, the sum of the
frequency terms at clock 47, and the frequency before the wrap at clock 48. The
carrier metric is updated at clock 45 and the flag at clock 47. The soft
symbol is ready at clock 33. Every stage holds one multiply or one add, except
the Gardner product, which takes clocks 21 and 22 as the products of the upper
ten and lower nine bits of the gap and their sum, and the phase update, which adds ``freq`` and the proportional term to ``theta`` in
one 24-bit stage as in the earlier release. The last write lands at clock 49,
so a slot waits four visits after its last step before its context is stored.

The timing flag and ``tmetric`` that decide a nudge are read at clock 19 and
compared at clock 20. ``nudges`` and ``nudge_down`` are read and written at
clock 24, the nudge term is formed at clock 26 and added to the proportional
term at clock 27.

The row of the gear schedule is chosen at clock 20 from ``acquire`` and the
order, and travels with the symbol, as do both flags and two bits that the
lock detector keeps per slot and the carrier loop reads at clock 19: whether
``dwell`` is above 0 and whether ``lmetric`` is at least a quarter of the set
level. The gain shifts of the gear are formed at
clock 42 and the FLL shift at clock 44. The cross-product detector takes ``q``
and ``ymid`` at clock 20, forms its four products at clock 21, their sums at
clock 22 and ``u`` at clock 23. A second sine and cosine generator takes
``(freq >> 1) mod 2^24`` at clock 19 and gives ``s2`` and ``c2`` at clock 25,
so the two products of ``fx`` are formed at clock 26, their difference at
clock 27 and ``fx`` at clock 28. ``fx`` is held until clock 44, where the FLL
takes the detector of its gear.

The sample buffers of the 16 slots form one array of 1,024 words of
``2 COND_W`` bits in the one-read one-write RAM wrapper, written by the stream
and read by the visits. The loop state of the slots stays in flops, one array
per field, because each field is written at its own pipeline clock. No field
array exceeds 4,096 bits.

13 Unit Testbench
=================

The testbench drives the engine with conditioned-domain jobs and models the
scheduler's credits, the context and status memories (with random gaps between
load beats and random ``store_ready``) and the output formatter's ``dropped``.
Every record is compared per channel, bit for bit and with its ``job_end``,
against the transaction model, and the last status beat of every channel is
compared at the end. The tests are listed below.

====================  ============================================================
Test                  Case
====================  ============================================================
single_channel        One 25 kbaud channel over 24 jobs
mixed_rates           Six channels at 6.25, 12.5 and 25 kbaud with 0, 1 and 2
                      half-bands, +/-200 ppm and +/-300 Hz
all_slots             32 channels at Es/N0 of 10 dB, every slot busy at once
restarts              Restart jobs in the middle of three channels' streams
skip_stuff            Rate steps 0.15% off nominal, so that skips and stuffs occur
overload_drop         Overload descriptors and dropped records with stalled stores
reset_traffic         Reset with most slots busy and a job half written, then a
                      job in the first clock after the reset
modulations           One channel of every modulation at +/-200 ppm and +/-300 Hz,
                      Es/N0 of 10 to 20 dB, 256 to 384 symbols each
lock_flags            QPSK and 8PSK at 10 and 16 dB with a restart part way, and
                      one channel of noise alone
lock_settings         FLL off and lock thresholds away from their reset values
fll_fast              FLL at its largest gain (``fll_shift`` 1)
carrier_edges         Zero input, carrier offsets beyond the frequency wrap for
                      8PSK, QPSK and BPSK, a signal that stops after lock, and
                      pi/4-QPSK
gear_limits           Acquisition shifts of 22 to 24 and tracking shifts of 24,
                      whose terms are 0
wide_shifts           Gain shifts of 255 and a carrier threshold of 1, whose
                      8PSK set level is 0
zero_shifts           Every gain shift at 0, with inputs from 2^6 to 2^22 RMS
acquisition_gears     8PSK through every acquisition gear at 10 and 12 dB, past
                      the wrap of ``acquire`` and a restart after it, 8PSK
                      locked in the first gear, and QPSK noise past the wrap
acquisition_settings  8PSK at 10 dB through every gear with ``pll_kp_shift`` 3,
                      ``pll_ki_shift`` 7 and ``fll_shift`` 2
acquisition_no_fll    8PSK at 10 dB through every gear with ``fll_shift`` 0
====================  ============================================================

Lock time and bit error rate are not measured by these tests.

