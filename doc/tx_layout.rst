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
Cells                               470,578       477,594       ``make synth-tx``
Registers                           111,593       111,787       ``make synth-tx``
Area (um\ :sup:`2`)                 1,505,973     1,506,309     ``make synth-tx``
Worst slack, estimate (ps)          +16.9         +48.4         ``make synth-tx``
Worst slack, bare netlist (ps)      -278.4        -249.7        ``make synth-tx``
Total negative slack, bare (ps)     -91,518       -87,241       ``make synth-tx``
Endpoints below 0 ps, bare          1,102         1,085         ``make synth-tx``
==================================  ============  ============  ==================

The macros take 1,437,067 um\ :sup:`2` of the area after the changes. The
sub-band buffer alone holds 384 macros of 2,048 x 39 bits
(1,287,881 um\ :sup:`2`), because each of its 44-bit words spans two macro
columns.

1.2 Worst Paths
---------------

By the estimate of ``make synth-tx``, the latest path before the changes runs
from the profile RAM's read register to ``u_place.product_im`` (+16.9 ps).
After them it runs from ``u_pfb.g_lane[0].u_lane.product_first`` to
``u_pfb.g_lane[1].u_lane.recent_re``, the accumulation of a bank MAC lane
(+48.4 ps).

The table gives the worst bare endpoint of each instance below +200 ps, as
``make synth-tx`` reports it. Instances not listed have no endpoint below
+200 ps.

===============  ===========  ==========  ================================================
Instance         Before (ps)  After (ps)  Endpoint after
===============  ===========  ==========  ================================================
``u_pfb``        -268.8       -249.7      ``u_fft.g_stage[7].u_stage.out_re``, butterfly
``u_fft1024``    -278.4       -249.0      ``g_stage[1].g_twiddle.u_twiddle.lower_rr``
``u_modulator``  -193.1       -235.8      ``u_shaper.lane_interp``, interpolation product
``u_fft128``     -136.2       -152.8      ``g_stage[3].u_stage.out_im``, butterfly
``u_place``      -104.6       -112.9      ``product_re``, profile product
``u_input``      above +200   +15.1       ``done_status``
``u_regs``       +131.3       +171.1      ``counter``, from ``paddr``
===============  ===========  ==========  ================================================

1.3 Changes
-----------

The paths below were pipelined. No change moves a sample in time, so the
latencies of both units stay as their chapters give them, and both unit
testbenches pass bit-exact.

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
Bank output scale ``scaled_re`` and      The products with the upper and lower halves of
``scaled_im``                            ``SCALE`` are registered apart, and the second
                                         rounding add joins them.
=======================================  ===================================================

The table gives the slack of each path before and after the changes.

=============================  =========================  ==========  ==================
Path                           Before (ps)                After (ps)  Make target
=============================  =========================  ==========  ==================
Modulator end times            -5.2 by the estimate, at   above +200  ``make synth-tx``
                               the earlier word lengths   bare
Shaper lane products, bare     -40.8                      above 0     ``make synth-tx``
Bank output scale, bare        -247.9                     -177.1      ``make synth-tx``
=============================  =========================  ==========  ==================

The end times were the latest path by the estimate in a run of
``make synth-tx`` before the word lengths of the transmitter package last
changed. At the present word lengths, neither text of the modulator has an
end-time endpoint below +200 ps on the bare netlist.

1.4 Open Misses
---------------

The bare netlist misses the clock in five instances. Synthesis spends the
slack of every path on area at this clock. It builds each path just fast
enough for the estimate, with small cells and ripple adders, so the latest
path by the estimate lands within a few picoseconds of the clock whatever its
depth, and the bare slack of a path moves from one run to the next. In the
run after the changes, for example, ``u_input`` fell from above +200 ps to
+15.1 ps with its own text unchanged, and the modulator's interpolation
product fell from above 0 ps to -235.8 ps while its shaper products rose
above 0 ps. The same run of
``make synth-tx`` estimates that a build for speed would leave about 675 ps
of the period spare, which points to the trade of time for area and not to
the depth of the logic. Further pipeline registers were therefore not added
for the bare figure.

The misses in ``u_fft128``, ``u_fft1024`` and the transform of ``u_pfb`` lie
in the receiver's FFT engine, which the transmitter instantiates unchanged.
The receiver's own full-size synthesis shows the same kind of miss there
(Synthesis and Layout, section 5). The bare figure is not met. The estimate
is met with 48.4 ps to spare.

2 Layout
========

2.1 Units
---------

The transmitter is laid out in its reduced build (32 sub-bands, 256
channels) by ``make pnr``, unit by unit behind flat-port wrappers, with the
layout settings of the receiver (Synthesis and Layout, section 2) and the
constraints of ``syn/gdc_tx_top.sdc``. Every input and output has a maximum
delay of 1,040 ps and a minimum delay of 50 ps, except ``rst_n`` with a
maximum of 600 ps. A unit passes on the sign-off checks of the receiver:
every net routed, no router DRC or antenna violation, no negative setup or
hold slack at WC or BC, and a routed netlist that the equivalence checker
proves equal to the RTL of the unit.

The transmitter's 128-point and 1,024-point FFT instances differ from the
receiver's in direction and in word lengths, so each is laid out as a unit of
its own (``tx_fft128``, ``tx_fft1024``). The 256-point instance lies inside
the synthesis bank and is laid out with ``tx_pfb``. The units are listed
below with their wrappers.

================  ========================  ==========================================
Unit              Wrapper                   Contents
================  ========================  ==========================================
``tx_regs``       ``gdc_syn_tx_regs``       Register file and event queue
``tx_input``      ``gdc_syn_tx_input``      Symbol queues, request FIFO, retire buffer
``tx_scheduler``  ``gdc_syn_tx_scheduler``  Shadow table, plans, issue and status
``tx_place``      ``gdc_syn_tx_place``      Profile product, placement and pool
``tx_subband``    ``gdc_syn_tx_subband``    Overlap-add buffer
``tx_modulator``  ``gdc_syn_tx_modulator``  Mapper, pulse shaper, gain and mix
``tx_pfb``        ``gdc_syn_tx_pfb``        256-point FFT, history and bank
``tx_fft128``     ``gdc_syn_tx_fft``        128-point forward FFT
``tx_fft1024``    ``gdc_syn_tx_fft``        1,024-point inverse FFT
================  ========================  ==========================================

The symbol input holds two 2,048 x 39 macros of 166.6 um height beside about
8,000 cells, so a square core at the utilization of 45 % is too short for
them. Its core is drawn twice as high as it is wide.

2.2 Results
-----------

The table gives the result of ``make pnr`` for each unit that has been laid
out: the standard cells after routing, the macros, the area of cells and
macros, the density of the core, the worst setup and hold slack at each
corner, the total negative slack over both corners, the router DRC
violations and the equivalence of the routed netlist with the RTL. ``make
pnr-UNIT`` reruns one unit and ``make equiv-UNIT`` its equivalence.

================  ======  ======  ========  =======  ========  =======  ========  =======  ======  ===  ===============
Unit              Cells   Macros  Area um2  Density  Setup WC  Hold WC  Setup BC  Hold BC  TNS     DRC  Equivalence
================  ======  ======  ========  =======  ========  =======  ========  =======  ======  ===  ===============
``tx_regs``       18,323  0       2,366     0.51     +328.9    +70.3    +732.3    +29.6    0       0    proved
``tx_input``      19,983  8       10,420    0.48     +632.8    +71.2    +781.8    +20.3    0       0    proved
``tx_place``      51,644  36      18,492    0.49     +412.2    +69.8    +667.5    +22.1    0       0    proved
``tx_scheduler``  86,318  9       40,050    0.48     -68.1     +52.6    +809.5    +16.9    -202.9  0    proved
``tx_subband``    59,732  48      165,735   0.46     +24.8     +70.8    +837.3    +20.2    0       0    proved
================  ======  ======  ========  =======  ========  =======  ========  =======  ======  ===  ===============

Slacks are in picoseconds. Every unit in the table reached GDS with every net
routed, no antenna violation and no global route overflow. The register file,
the symbol input, the placement unit and the overlap-add buffer pass every
sign-off check. The least setup slack of the overlap-add buffer lies on the
port path from ``timeline_running`` to ``u_subband.ready``. Its word width
may still change, and its figures are then to be measured again. The
scheduler misses setup at WC on six endpoints (section 2.3), and its row is
the first of its two attempts.

The other units have no result yet. The modulator and the synthesis bank
wait for the pipelined products of their full-size synthesis, so the figures
of a layout of their present text would not stand. The run of ``tx_fft128`` was
stopped in detailed placement to free its place for the second scheduler
attempt, and ``tx_fft1024`` has not been run.

2.3 Scheduler Port Path
-----------------------

In the first layout of ``tx_scheduler`` the six endpoints below 0 ps at WC
are bits of ``u_issue.flight_count``, reached from the input port
``done_channel``. The worst path (-68.1 ps) runs from ``done_channel[2]``
through a chain of 16 hold buffers on the port (630 ps at WC), the lookup
of ``flight_plan[done.channel]`` and then the adder of the count. The hold
chain is long because the scheduler's clock tree is deep and the port's
minimum delay is 50 ps, as in the receiver's scheduler (Synthesis and
Layout, section 4).

The count is now formed twice ahead of the lookup, as the count with the
issue added and as that value less one, and the done lookup selects between
them, so the adder (about 520 ps at WC in the failing path) lies off the
port path. No value changes in any clock. The routed netlist of the first
attempt, made from the earlier text, was proved equal to the changed RTL by
the equivalence step of ``make pnr-tx_scheduler``.

The table gives the synthesis figures of the path before and after the
change, from the synthesis step of ``make pnr-tx_scheduler``. The second
layout attempt had not ended when these results were written.

=========================================  ==========  =============
Figure                                     Before      After
=========================================  ==========  =============
Estimate, ``done_channel`` to the count    +265.8 ps   +304.1 ps
Bare netlist, worst count endpoint         +110.1 ps   above +200 ps
Estimate, worst path of the unit           +41.7 ps    +72.9 ps
=========================================  ==========  =============

The estimate counts no hold buffer, so it does not show the 630 ps of the
hold chain, and the gain that the layout will see is not known until the
second attempt ends.

3 Gate-Level Test
=================

``make gate`` synthesizes the reduced ``gdc_tx_top`` after the receiver and
runs the top-level test ``registers`` on its netlist in the four-state
simulator, with the platform's cell models, the testbench's macro models and
no timing. Every register starts at X. The test needs no vectors. It reads
the reset value of every register, checks the read-only and read-write bits,
the index registers, the interrupts and the event queue, refuses a prototype
write while ``CTRL.RUN`` is set, and runs the output with no plan until the
consumer underflows. The testbench asserts in every clock after reset that
``s_axis_tready``, ``m_req_tvalid``, ``m_axis_tvalid``, ``pready``,
``pslverr`` and ``irq`` are known, so a pass also shows that the transmitter
leaves reset from X with every control output known.

The reduced transmitter synthesizes to 352,566 cells (83,544 registers), from
the scheduler text before the change of section 2.3. ``registers``
passes on this netlist after 85,144 clocks with no error, so every control
output was known in every clock after reset.
