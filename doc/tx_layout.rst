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
section 1.3, after the per-plan slot counts of the scheduler (section 1.6),
after the scheduler's registered done report (section 2.3), with the split
slopes, sums and selects of section 1.4, and of the present RTL. The last
three runs used ``SYNTH_THREADS=2``. The done report run was repeated on its
RTL with the same netlist, and its CPU time is that of the repeat.

==================================  ============  ============  ============  ============  ============  ============  ==================
Figure                              Before        After         Slot counts   Done report   Split         Present       Make target
==================================  ============  ============  ============  ============  ============  ============  ==================
Cells                               479,150       499,559       494,387       511,127       508,399       519,043       ``make synth-tx``
Registers                           113,956       119,223       117,049       117,415       118,028       118,030       ``make synth-tx``
Area (um\ :sup:`2`)                 1,507,351     1,510,282     865,253       866,629       866,541       867,475       ``make synth-tx``
Worst slack, estimate (ps)          -636          -892.5        +1            +20           +15           +20           ``make synth-tx``
Worst slack, bare netlist (ps)      -1,145.3      -1,223.8      -257.5        -257.7        -350.4        -119.2        ``make synth-tx``
Total negative slack, bare (ps)     -280,981      -206,841      -11,024       -4,993        -102,679      -474.7        ``make synth-tx``
Endpoints below 0 ps, bare          1,811         2,379         85            93            1,952         10            ``make synth-tx``
CPU time of the run (s)             not recorded  not recorded  not recorded  240           209           75            ``make synth-tx``
==================================  ============  ============  ============  ============  ============  ============  ==================

The present RTL meets the clock by the estimate with 20 ps to spare, on the
path from ``u_scheduler.u_plans.walk_list_channel`` to
``u_scheduler.u_issue.deferred_count``. The bare netlist misses the clock by
119.2 ps on the profile product of the placement unit (``u_place.product_im``,
from the read stage of its profile RAM) and by 39.6 ps on a twiddle partial
product of the 1,024-point transform (section 1.5). Neither unit has changed
since the split run. Synthesis builds every path just fast enough for the
estimate (section 1.4), so the bare slack of a path that no change touched
moves from one run to the next.

The table gives the worst bare endpoint of each instance below +200 ps in
the last three runs, with the endpoint of the present run. ``u_subband`` is
at +152.2 ps in the done report run and above +200 ps in the last two.

===============  ================  ==========  ============  ================================================================
Instance         Done report (ps)  Split (ps)  Present (ps)  Endpoint of the present run
===============  ================  ==========  ============  ================================================================
``u_place``      +5.5              -350.4      -119.2        ``product_im``, profile product
``u_fft1024``    -69.6             -73.7       -39.6         ``g_stage[3].g_twiddle.u_twiddle.upper_ri``, twiddle product
``u_fft128``     +87.0             +94.4       +13.5         ``g_stage[3].u_stage.g_flops.u_fifo.write_pointer``
``u_scheduler``  +183.1            +168.7      +35.3         ``u_marks.status_blank``
``u_modulator``  -257.7            +34.0       +70.6         ``u_shaper.gain_low_im``, gain partial product
``u_pfb``        -193.4            +91.9       +99.6         ``u_fft.g_stage[1].u_stage.g_flops.u_fifo.g_memory.memory``
``u_input``      +76.0             +22.8       above +200    none listed
===============  ================  ==========  ============  ================================================================

In the done report run the modulator's worst endpoint is
``u_shaper.u_sincos.sine_slope_3`` (8 endpoints below 0 ps), the bank's is
``g_lane[3].u_lane.recent_re`` from the lane's first flag (10 endpoints), and
the 1,024-point transform has 75 endpoints below 0 ps, on the twiddle partial
products of stages 1, 3, 5 and 7, the butterfly outputs of stages 3, 4, 5 and
9 and the RAM FIFO of stage 1. The endpoints of the 1,024-point transform
below 0 ps in the last two runs are given in section 1.5.

1.2 Units
---------

Each changed unit is synthesized at full size behind its flat-port wrapper,
with the transmitter's SDC. The transform wrapper sets ``ROUND_EVEN`` and
``PIPELINE`` as the transmitter's instances do. The table gives the runs
before and after the changes of section 1.3, and of the present RTL.

=======================  ==========================  ==========================  ==========================  ==========================
Unit                     Bare worst (ps)             Bare total (ps)             Cells                       Make target
                         before / after / present    before / after / present    before / after / present
=======================  ==========================  ==========================  ==========================  ==========================
Modulator                -174.8 / +218.3 / +162.0    -1,765 / 0 / 0              60,781 / 64,149 / 65,592    ``make synth-tx_modulator``
Bank with its transform  -47.9 / +55.0 / +116.8      -263 / 0 / 0                76,030 / 78,238 / 78,698    ``make synth-tx_pfb``
1,024-point transform    -260.9 / +21.0 / -20.0      -17,842 / 0 / -639          66,060 / 74,702 / 75,462    ``make synth-tx_fft1024``
128-point transform      -180.9 / +139.5 / +49.3     -2,268 / 0 / 0              42,183 / 47,851 / 48,082    ``make synth-tx_fft128``
=======================  ==========================  ==========================  ==========================  ==========================

Every unit run meets the clock by the estimate, with 68 ps to spare in the
present modulator, 143 ps in the present bank, 87 ps in the present
1,024-point transform and 245 ps in the present 128-point transform. The
present 1,024-point transform alone misses on the bare netlist by 20.0 ps, on
a write of the flop FIFO of stage 3 from a copy of the rotation flag.
``make synth-units`` was not run again, because nothing that the synthesis
of these four units reads has changed since the present column was measured.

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
                                         forms each product as the products of the tap with
                                         the upper and lower halves of the sample, joins
                                         them a clock later, and holds the tap once for
                                         each of the four partial products. Every sample
                                         reaches the output FIFO one clock later.
Bank output scale ``scaled_re`` and      The products of ``SCALE`` with the upper and lower
``scaled_im``                            halves of the sample are registered apart, and the
                                         second rounding add joins them. The scale is held
                                         once for each of the four products.
Butterflies and twiddle products of the  ``PIPELINE`` of the FFT engine (FFT Engine,
three transforms                         section 1.5), one clock more per stage. A rotating
                                         stage holds its rotation flag four times, the sum
                                         takes the negation as a carry, and the twiddle's
                                         carry into its high part has no sign bit.
=======================================  ===================================================

The copies carry the ``keep`` attribute, because synthesis otherwise merges
equal registers and the merged register misses the clock on its fan-out.

1.4 Split Slopes, Sums and Selects
----------------------------------

Synthesis spends the slack of every path on area at this clock. It builds
each path just fast enough for the estimate, with cells of the smallest size
and ripple adders, and the estimate counts on layout to size and buffer
them. A stage therefore keeps a margin on the bare netlist only where its
carry chains are short and its operands drive few inputs even when it is
built at least area. The paths that missed in the done report run were
changed as the table shows. No value at any unit's ports changes in any
clock.

=======================================  ===================================================
Path                                     Change
=======================================  ===================================================
Slope products of the shaper's sine and  The modulator has its own sine and cosine unit
cosine (``u_sincos.sine_slope_3``,       (``gdc_tx_mod_sincos``). Each slope is formed from
``cosine_slope_3``)                      four registered partial products of the halves of
                                         the scaled offset and of the table value, two pair
                                         sums and the rounding sum, one clock more than
                                         the receiver's ``gdc_sincos``. The shaper takes
                                         the carrier phase one stage earlier, so sine and
                                         cosine still meet the level at stage 15.
Bank lane accumulation (``recent_re``,   The sum is split into two halves with no carry
``recent_im``)                           between them. The lower half's carry is kept with
                                         the newest sum and added into the upper half as
                                         the sum moves to the older register, and where the
                                         newest sum is read. The first flag is held once
                                         for each half of each sum.
Butterfly outputs and FIFO heads of the  With ``PIPELINE`` the negation and the rotation
transforms                               flag are held once for each quarter of a part,
                                         and a RAM FIFO holds its half select once for each
                                         quarter of the head (FFT Engine, section 1.5).
=======================================  ===================================================

A split of each slope into two partial products with the halves of the
table value alone, at the receiver's latency, still missed by 281.4 ps in a
full-size run, because each partial product kept a final carry chain of
about 40 bits. With the split slopes and sums alone the full-size run had no
modulator endpoint below +147.2 ps, the bank's worst endpoint lay at -12.2 ps
on a twiddle partial product of its 256-point transform, and the 1,024-point
transform missed by 160.6 ps on a FIFO head of stage 5 and by 139.5 ps on the
RAM FIFO of stage 1, both from a select of large fan-out. The copies of the
last row of the table took those paths above 0 ps. In that run the placement
unit already missed by 303.0 ps, on the pool sum of its read-modify-write,
whose forwarding select drives every bit of the sum.

1.5 Open Misses
---------------

The present full-size run misses the clock on the bare netlist in two
instances, on 10 endpoints. The placement unit misses by up to 119.2 ps on
four bits of its profile product, from the read stage of its profile RAM. The 1,024-point transform misses by up to 39.6 ps on six twiddle
partial products. The table gives the endpoints below 0 ps of the split run
and of the present run. In the split run the writes of stage 4 start at the
valid output of the twiddle multiplier before it, which enables 32 entries
of 58 bits.

=================================================  =========  ==========  =========  ============
Endpoints                                          Split      Split       Present    Present
                                                   count      worst (ps)  count      worst (ps)
=================================================  =========  ==========  =========  ============
Profile product of the placement unit              14         -350.4      4          -119.2
Flop FIFO writes of stage 4                        1,856      -73.7       0          none
FIFO head and flop FIFO writes of stage 3          65         -51.9       0          none
Twiddle partial products of stages 1, 3, 5, 7      7          -34.5       6          -39.6
Butterfly outputs of stage 3                       10         -4.3        0          none
=================================================  =========  ==========  =========  ============

The placement unit, the FIFO writes and the twiddle partial products were
not changed, and the FIFO writes have no endpoint below 0 ps in the present
run. The FIFO writes would need copies of the FIFO's write enable,
and the twiddle partial products a further split, which would add a clock to
every twiddle multiplier and change the latencies of the transmitter's three
transforms.

1.6 Scheduler Slot Counts
-------------------------

The scheduler released a plan buffer when no queued slot used it, and it
counted the queued slots of each buffer by a sum over the whole slot queue
from ``slot_head``. That sum formed the path of section 1.1. The job issue
now keeps the count of each buffer in a register, raised by a push and
lowered by a pop of that buffer and cleared with the queue, so every value
of ``plan_busy`` is unchanged in every clock. The checker asserts that the
counts equal the sum over the queue (``a_queued_plan``).

The scheduler synthesized alone at full size behind its wrapper meets the
clock by the estimate with 7.2 ps to spare, and its bare netlist misses it by
98.3 ps. Both worst paths run from the ``done_channel`` port to
``u_issue.flight_count``, because the wrapper gives the port an input delay
of 1,040 ps (``make synth-tx_scheduler``, on the text before the done
register of section 2.3). In the top level the done report comes from a
register, and the scheduler has no endpoint below +200 ps.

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

The table gives the result of ``make pnr-UNIT`` for each unit: the standard
cells after routing, the macros, the area of cells and macros, the density
of the core, the worst setup and hold slack at each corner, the total
negative slack over both corners, the router DRC violations and the
equivalence of the routed netlist with the RTL. ``make equiv-UNIT`` reruns
the equivalence alone.

================  =======  ======  ========  =======  ========  =======  ========  =======  ======  ===  ===========  ==========================
Unit              Cells    Macros  Area um2  Density  Setup WC  Hold WC  Setup BC  Hold BC  TNS     DRC  Equivalence  Make target
================  =======  ======  ========  =======  ========  =======  ========  =======  ======  ===  ===========  ==========================
``tx_regs``       18,618   0       2,390     0.52     +265.2    +81.6    +726.6    +29.8    0       0    proved       ``make pnr-tx_regs``
``tx_input``      20,551   8       10,502    0.48     +550.8    +72.5    +734.9    +22.7    0       0    proved       ``make pnr-tx_input``
``tx_place``      51,644   36      18,492    0.49     +412.2    +69.8    +667.5    +22.1    0       0    proved       ``make pnr-tx_place``
``tx_scheduler``  78,549   9       39,457    0.47     +473.4    +59.6    +1,051.5  +14.9    0       0    proved       ``make pnr-tx_scheduler``
``tx_subband``    26,630   24      83,203    0.46     +310.5    +66.5    +950.0    +19.6    0       0    proved       ``make pnr-tx_subband``
``tx_modulator``  91,255   3       12,728    0.53     +599.0    +56.9    +1,119.9  +19.9    0       0    proved       ``make pnr-tx_modulator``
``tx_fft128``     59,097   2       8,452     0.50     +727.3    +82.8    +1,163.8  +26.3    0       0    proved       ``make pnr-tx_fft128``
``tx_pfb``        112,872  78      41,510    0.48     +251.6    +54.8    +599.2    +13.8    0       0    proved       ``make pnr-tx_pfb``
``tx_fft1024``    92,628   8       14,871    0.49     +526.1    +77.3    +1,104.7  +25.0    0       0    proved       ``make pnr-tx_fft1024``
================  =======  ======  ========  =======  ========  =======  ========  =======  ======  ===  ===========  ==========================

Slacks are in picoseconds. Every unit in the table reached GDS with every net
routed, no antenna violation and no global route overflow, and passes every
sign-off check. The register file was laid out again on the present RTL. The
other eight units were not laid out again, because nothing that their
synthesis reads has changed since their rows were measured, so every row of
the table holds for the present RTL. The scheduler first passed at its third
attempt (section 2.3). The symbol input's row was measured after its window
state gained the late bits and its late queue, and the overlap-add buffer's
after a block's end began to set the tail-valid bit of a later block of its
sub-band already in the pipeline. The rows of the modulator, the bank and
the two transforms were measured after the changes of section 1.4, each at
its first attempt.

The least setup slacks at WC lie on port paths in the modulator (``fetch_valid`` to the
block buffer) and the bank (``coef_index`` to a prototype RAM), on the twiddle
table read of stage 1 in the 128-point transform, and on a butterfly output
of stage 9 in the 1,024-point transform. The least hold slack at BC,
+13.8 ps in the bank, lies on the history's write data into a macro. The
overlap-add buffer was laid out again with its 19-bit words, which halved its
macros. Its earlier row, with 22-bit samples, had 59,732 cells, 48 macros and
+24.8 ps of setup slack at WC. The modulator, the bank and the transforms
were laid out after their products were split and their butterflies
registered (section 1.3), and the transform units with the ``ROUND_EVEN`` and
``PIPELINE`` settings of their instances. Before the changes of section 1.4
the modulator had +558.0 ps of setup at WC and +23.4 ps of hold at BC, the
bank +98.8 ps and +14.4 ps, the 1,024-point transform +516.6 ps and
+23.3 ps, and the 128-point transform +761.5 ps and +25.6 ps.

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
change, from the synthesis step of ``make pnr-tx_scheduler``.

=========================================  ==========  =============
Figure                                     Before      After
=========================================  ==========  =============
Estimate, ``done_channel`` to the count    +265.8 ps   +304.1 ps
Bare netlist, worst count endpoint         +110.1 ps   above +200 ps
Estimate, worst path of the unit           +41.7 ps    +72.9 ps
=========================================  ==========  =============

The estimate counts no hold buffer, so it does not show the 630 ps of the
hold chain. The second layout attempt, on the changed RTL, still misses
setup at WC by 61.05 ps (TNS -126.8 ps) on the same path from
``done_channel[2]`` to ``u_issue.flight_count[1][8]``, with hold met (+54.3 ps
at WC, +17.3 ps at BC), BC setup at +809.1 ps, no DRC violation and the
routed netlist proved equal to the RTL (``make pnr-tx_scheduler``). The
select took about 7 ps off the path, because the hold chain and the lookup
that follows the port make up most of it.

For the third attempt the job issue registers the done report's valid and
channel at the port and looks up the job's plan from that register, so the
in-flight counts take the report one clock later. The in-flight mark still
clears in the clock of the report, so the walk and its retry passes see no
change and the load check keeps its constants. Only the release of a plan
buffer and the idle state that the RUN grant waits for come one clock later
(Transmit Scheduler and Context Manager, section 6.2). The change removes
the port from every path to the counts. The table gives the figures of the
third attempt beside those of the second.

=========================================  ==============  ==============
Figure                                     Second attempt  Third attempt
=========================================  ==============  ==============
Estimate, worst path of the unit           +72.9 ps        +278.7 ps
Bare netlist, worst path of the unit       not recorded    +556.1 ps
Setup at WC, worst path                    -61.05 ps       +296.34 ps
Setup TNS at WC                            -126.8 ps       0
Hold at WC                                 +54.3 ps        +33.61 ps
Setup at BC                                +809.1 ps       +979.13 ps
Hold at BC                                 +17.3 ps        +22.27 ps
Cells after routing                        86,237          85,336
Router DRC violations                      0               0
Equivalence with the RTL                   proved          proved
=========================================  ==============  ==============

All figures come from ``make pnr-tx_scheduler``, the first two rows from its
synthesis step. In the third attempt the worst setup path at WC runs from
the input port ``inverse_ready`` to ``u_issue.inverse_count``, and the
estimate's worst path from ``u_plans.walk_list_channel`` to
``u_issue.deferred_count``.

The scheduler's row in section 2.2 comes from a later run of ``make
pnr-tx_scheduler``, made after the drain before a rise of RUN became the
parameter ``DRAIN_CLOCKS`` with the same default, which passed at its first
attempt. Its synthesis step met the estimate with 20 ps to spare.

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

The reduced transmitter synthesizes to 369,186 cells (88,510 registers) on
the present RTL. ``registers`` passes on this netlist after 85,152 clocks
with no error, so every control output was known in every clock after reset
(``make gate``).
