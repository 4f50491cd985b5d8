.. ============================================================================
.. tx_layout.rst : synthesis and layout results of the transmitter
.. ============================================================================

==================================
Transmitter Synthesis and Layout
==================================

The transmitter ``gdc_tx_top`` is synthesized at full size (2,048 channels,
256 sub-bands) at the slow corner of ASAP7 (SS, RVT) with one clock of
384 MHz (2,604 ps). Setup is timed with a clock uncertainty of 50 ps. Every
port has a maximum delay of 1,040 ps, except ``rst_n`` with 600 ps, and the
RAM wrappers map every array over 4,096 bits onto the platform's fakeram and
fakeregfile macros, as in the receiver.

1 Synthesis
===========

1.1 Results
-----------

``make synth-tx`` synthesizes the transmitter with the receiver's synthesis
flow. Two slacks are reported, as for the receiver. The estimate includes the
wires, the clock tree and the buffering and sizing that layout adds, and is
the figure to compare with a layout. The bare figure times the netlist as
synthesized, with ideal clocks and unbuffered nets.

The table gives the figures of the RTL before and after the changes of
section 1.3. Both runs read the same text of every other unit.

==================================  ============  ============  ==================
Figure                              Before        After         Make target
==================================  ============  ============  ==================
Cells                               479,150       499,559       ``make synth-tx``
Registers                           113,956       119,223       ``make synth-tx``
Area (um\ :sup:`2`)                 1,507,351     1,510,282     ``make synth-tx``
Worst slack, estimate (ps)          -636          -892.5        ``make synth-tx``
Worst slack, bare netlist (ps)      -1,145.3      -1,223.8      ``make synth-tx``
Total negative slack, bare (ps)     -280,981      -206,841      ``make synth-tx``
Endpoints below 0 ps, bare          1,811         2,379         ``make synth-tx``
==================================  ============  ============  ==================

Both runs miss the clock by the estimate on the same path of the scheduler,
from the issue unit's ``slot_head`` to ``old_valid``, which no change of
section 1.3 touches. The last run that met the clock (477,594 cells, +48.4 ps
by the estimate) was made before the scheduler took its present issue lead
and plan handling.
Where one path misses the clock by far, synthesis no longer aims at the
clock for the rest of the design but at the period in reach, and builds
every other path for that period. The figures of the other instances then
move with that period, as the table below shows, and the effect of the
changes is measured on each unit alone (section 1.2).

The table gives the worst bare endpoint of each instance below +200 ps in
both runs. ``u_input`` is at +34.1 ps before and +25.2 ps after, and
``u_regs`` has no endpoint below +200 ps.

===============  ===========  ==========  ==================================================
Instance         Before (ps)  After (ps)  Endpoint after
===============  ===========  ==========  ==================================================
``u_scheduler``  -1,145.3     -1,223.8    ``old_valid``, from ``u_issue.slot_head``
``u_pfb``        -474.4       -454.4      ``g_lane[0].u_lane.recent_im``, accumulation
``u_modulator``  -384.5       -349.3      ``u_shaper.u_sincos.sine_slope_3``
``u_place``      -184.4       -344.1      ``product_im``, profile product
``u_fft1024``    -440.7       -278.7      ``g_stage[5].u_stage``, FIFO write-back
``u_fft128``     -501.9       -245.5      ``g_stage[3].g_twiddle.u_twiddle.out_re``
===============  ===========  ==========  ==================================================

1.2 Units
---------

Each changed unit is synthesized at full size behind its flat-port wrapper,
with the transmitter's SDC, before and after the changes of section 1.3.
Every unit run meets the clock by the estimate, so synthesis aims at the
clock in each of them.

=======================  ================  ================  ================  ==========================
Unit                     Bare worst (ps)   Bare total (ps)   Cells             Make target
                         before / after    before / after    before / after
=======================  ================  ================  ================  ==========================
Modulator                -174.8 / +218.3   -1,765 / 0        60,781 / 64,149   ``make synth-tx_modulator``
Bank with its transform  -47.9 / -13.8     -263 / -13.8      76,030 / 83,486   ``make synth-tx_pfb``
1,024-point transform    -260.9 / -112.1   -17,842 / -2,812  66,060 / 74,608   ``make synth-tx_fft1024``
128-point transform      -180.9 / +7.3     -2,268 / 0        42,183 / 47,424   ``make synth-tx_fft128``
=======================  ================  ================  ================  ==========================

After the changes the modulator's worst bare endpoint lies in the receiver's
``gdc_sincos``, the bank's in one partial product of a MAC lane, and the
1,024-point transform's on the difference that a butterfly of stage 7 writes
back into its FIFO, which the stage register does not cover.

1.3 Changes
-----------

The paths below were pipelined or given copies of their operands. Every
change keeps each sample bit-exact. The latencies that change are given with
each unit.

=======================================  ===================================================
Path                                     Change
=======================================  ===================================================
Modulator front end, state register to   The job end times (``relative_start``,
``end_timing`` and ``relative_end``      ``end_timing``, ``relative_end``) load on every
                                         clock. Their inputs hold from the load state to
                                         the final state, so the state decode is no longer
                                         their enable.
Shaper lane products ``product_re`` and  Each complex-by-real product is registered as two
``product_im``                           partial products, one for each half of the point,
                                         and the pair sums of the next stage join them.
Shaper interpolation ``lane_interp``     Two partial products with the halves of the
                                         fraction, joined in the pulse term sum. Each lane
                                         reads its own copy of the fraction.
Shaper gain and mix products             Two partial products each, with the halves of the
                                         gain and of sine and cosine. The gain halves are
                                         joined in a stage of their own, which the block
                                         buffer absorbs, so the modulator's output timing
                                         is unchanged. Gain, level, sine and cosine are
                                         held once for each product that reads them.
Bank MAC lanes                           The transmitter's own lane (``gdc_tx_pfb_lane``)
                                         forms each product as two partial products and
                                         joins them a clock later, and holds the tap and
                                         its flags once for each product. Every sample
                                         reaches the output FIFO one clock later.
Bank output scale ``scaled_re`` and      The products with the upper and lower halves of
``scaled_im``                            ``SCALE`` are registered apart, and the second
                                         rounding add joins them. The scale is held once
                                         for each part.
Butterflies and twiddle products of the  ``PIPELINE`` of the FFT engine (FFT Engine,
three transforms                         section 1.5), one clock more per stage.
=======================================  ===================================================

The copies carry the ``keep`` attribute, because synthesis otherwise merges
equal registers and the merged register misses the clock on its fan-out.

1.4 Open Misses
---------------

Synthesis spends the slack of every path on area at this clock. It builds
each path just fast enough for the estimate, with small cells and ripple
adders, so the bare slack of a path moves from one run to the next and a
net of large fan-out, which layout buffers, shows as a bare miss. The
changes of section 1.3 therefore cut the fan-out of the operands as well as
the depth of the products. In the unit runs the modulator and the 128-point
transform meet the clock on the bare netlist, the bank misses it by 13.8 ps
and the 1,024-point transform by 112.1 ps.

The full-size run is held back by the scheduler path of section 1.1, which
misses the clock by 892.5 ps by the estimate and 1,223.8 ps on the bare
netlist. Until that path is pipelined, ``make synth-tx`` does not time the
other units at the clock.
