.. ============================================================================
.. layout.rst : synthesis and layout results of the receiver
.. ============================================================================

======================
Synthesis and Layout
======================

1 Design
========

The receiver is synthesized at full size and laid out in its reduced build
(32 sub-bands, 256 channels) on ASAP7, with one clock of 384 MHz (2,604 ps).
The reduced receiver synthesizes to far more than the 40,000 cells of one
layout run (section 6), so each unit is laid out alone behind its flat-port
synthesis wrapper. Every unit takes the same layout settings and the
same SDC, and the RAM wrappers map every array over 4,096 bits onto the
platform's fakeram and fakeregfile macros.

The constraints give every input and output a maximum delay of 1,040 ps and a
minimum delay of 50 ps. Setup is timed with a clock uncertainty of 50 ps and
hold with 20 ps, and the layout over-fixes hold by a further 30 ps (20 ps in the scheduler). Both
corners of the platform are timed after routing: WC (slow, SS libraries) and
BC (fast, FF libraries).

2 Sign-off Checks
=================

A unit passes ``make pnr`` when all of the checks below hold. A missing
report, a missing section of a report or a line that cannot be parsed fails
the unit, as a failed check does.

* Every net is routed with no router DRC violation, no antenna violation and
  no global route overflow.
* The worst setup slack and the worst hold slack are not negative at WC or
  at BC, and no setup or hold violation is counted.
* The routed netlist is proved equal to the RTL of the unit by the
  equivalence checker, with every macro compared at its pins.

The equivalence checker lets the registers of the netlist move, merge and
copy, and it proves that every power-up state of the routed netlist behaves as
some power-up state of the RTL. The proof takes the inner stages of synthesis
as hints, and nothing in the hints is believed.

3 Register-File Pin Access
==========================

The register-file macros of the symbol engine leave M4 free for 0.1 um inside
their pin edge, and their power pins reach to within 0.024 um of the signal
pins. A via that the router drops from M5 onto a signal pin then breaks the
corner spacing to the power pin. The layout blocks V4 over the pin column of
every register-file macro after macro placement, so that each pin is reached
along its M4 track from outside the macro, as on the RAM macros.

4 Results
=========

The table gives the result of ``make pnr`` for each unit: the standard cells
after routing (with the hold buffers and the tie, tap and clock cells), the
macros, the area of cells and macros, the worst setup and hold slack at each
corner, the router DRC violations and the equivalence of the routed netlist
with the RTL. ``make pnr-UNIT`` reruns one unit and ``make equiv-UNIT`` its
equivalence.

=============  =======  ======  ========  ========  =======  ========  =======  ===  ===========
Unit           Cells    Macros  Area um2  Setup WC  Hold WC  Setup BC  Hold BC  DRC  Equivalence
=============  =======  ======  ========  ========  =======  ========  =======  ===  ===========
``fft256``     56,405   6       9,442     +696.1    +76.4    +1192.3   +26.1    0    proved
``fft1024``    69,137   8       12,045    +633.0    +73.8    +1144.4   +25.9    0    proved
``fft128``     60,580   2       8,905     +316.3    +79.1    +1081.7   +24.2    0    proved
``pfb``        23,009   28      12,333    +219.8    +60.5    +657.2    +24.0    0    proved
``subband``    15,334   16      55,332    +784.5    +78.6    +1186.4   +24.2    0    proved
``spectrum``   17,829   36      14,266    +404.0    +67.5    +678.4    +25.5    0    proved
``condition``  49,932   0       6,684     +295.4    +74.6    +1002.7   +24.3    0    proved
``scheduler``  100,189  19      74,542    +3.1      +36.9    +254.2    +10.3    0    proved
``symbol``     123,091  8       18,354    +132.6    +55.4    +886.3    +26.0    0    proved
``output``     31,802   4       16,903    +48.7     +64.6    +271.2    +14.6    0    proved
``regs``       3,168    0       346       +547.4    +54.0    +842.8    +29.9    0    proved
=============  =======  ======  ========  ========  =======  ========  =======  ===  ===========

Slacks are in picoseconds. Every unit reached GDS with every net routed, no
antenna violation and no global route overflow, and every routed netlist was
proved equal to its RTL. The symbol engine and the scheduler are the largest
units, at about 120,000 and 100,000 cells with their hold buffers. The
scheduler is laid out with a hold margin of 20 ps, because the hold chains on
its input ports are long with its clock insertion delay of about 490 ps, and a
larger margin breaks setup on ``slot_start``. It has the least setup slack
(+3.1 ps at WC) and the least hold slack (+10.3 ps at BC). The setup path
runs from the ``run`` input through the twelve hold buffers of that port and
two gates to the ``slot_issue`` output, so it is a port-to-port path of the
wrapper, timed against both external delays. The hold path runs from a write
data register of the conditioning context (``u_cond_context``) to one of its
macros.

Every unit but ``subband``, ``condition`` and ``output`` was laid out on the
present RTL, ``symbol`` last at commit 40b8d53. Those three were not laid out again, because nothing that their
synthesis reads has changed since their rows were measured, so every row of
the table holds for the present RTL.

The scheduler is placed at a density of 0.50 against 0.60 for the other
units. Its hold repair inserted about 22,000 buffers when the density was
chosen, and at 0.60 the repair ran short of room beside the input ports, so
the path from ``sym_store_valid`` to ``u_sym_context.store_base_valid`` missed
hold at BC by 13.4 ps (a second routing seed gave the same). On the present
RTL the repair inserts 26,691 hold buffers at 0.50 (``make pnr-scheduler``).

5 Full-Size Synthesis
=====================

``make synth`` synthesizes the full-size receiver (256 sub-bands, 2,048
channels) at the slow corner. Two figures are given. The estimate includes
the wires, the clock tree and the buffers that layout adds, and is the figure
to compare with a layout. The bare figure times the netlist with ideal clocks
and unbuffered nets, so a net with a large fan-out shows there as far
negative. The table gives the results of the present RTL (commit 40b8d53).

=====================================  ==========================================  ===============
Figure                                 Result                                      Make target
=====================================  ==========================================  ===============
Cells, registers                       479,229, 108,263                            ``make synth``
Area                                   808,557.6 um\ :sup:`2`                      ``make synth``
Worst slack, estimate                  +20 ps (product of the carrier loop)        ``make synth``
Worst slack, bare netlist              -357.1 ps (product of the carrier loop),    ``make synth``
                                       not met
Total negative slack, bare netlist     -94,144.7 ps                                ``make synth``
Endpoints below 0 ps, bare netlist     1,006                                       ``make synth``
Sub-band buffer worst slack, bare      above +200 ps (no endpoint listed)          ``make synth``
CPU time of the run                    195 s                                       ``make synth``
=====================================  ==========================================  ===============

The estimate path and the bare path both run from
``u_symbol.u_carrier.carry_at[28]`` to ``u_symbol.u_carrier.im_re_29``, a
product of the carrier loop whose operand select is a field of the token
line, which drives every product of that stage. Synthesis spends the
slack of every path on area at this clock, so the estimate of the latest
path lands within a few picoseconds of the clock whatever its depth, and the
latest path moves from one run to the next.

Each sub-band buffer bank tiles 64 macros and is distributed (design
description, section 6). Its requests are registered into eight group
copies, each loaded only for its own group so that synthesis keeps them
apart, and no request register drives more than 8 macros. Before this the
bank address net drove all 64 macros and showed -575.8 ps on the bare
netlist. Each context memory of the scheduler is split into banks of two
macro rows with request registers of their own (Channel Scheduler and
Context Manager, section 8.1), so no context net drives more than four
macros.

The bare netlist misses the clock in seven instances. The table gives the
worst bare slack of each instance below 0 ps. Each is a product or a
butterfly sum in a datapath, where an operand or a valid register drives tens
of unbuffered loads. Each meets the clock by the estimate and in the layout
of its reduced unit (section 4). They were not changed, so the bare figure is
not met. The scheduler has no endpoint below 0 ps in this run.

===============  ========
Instance         Slack ps
===============  ========
``u_symbol``     -357.1
``u_condition``  -317.2
``u_fft128``     -237.3
``u_pfb``        -185.3
``u_fft256``     -134.8
``u_fft1024``    -111.6
``u_spectrum``   -104.6
===============  ========

The Gardner product takes two clocks, the products of the upper ten and
lower nine bits of the gap and then their sum (Symbol Engine section,
Pipeline). The loop's delay allows it with no change to the model, because
the timing filter output is written at clock 27 and first read by the NCO at
clock 33, as before.

``make synth-symbol`` synthesizes the symbol engine alone at full size,
behind its wrapper and with the same SDC. The table gives the results of the
present RTL (commit 599b220, whose RTL is that of 40b8d53).

=====================================  ==========================================  ====================
Figure                                 Result                                      Make target
=====================================  ==========================================  ====================
Cells, registers                       91,843, 18,743                              ``make synth-symbol``
Area                                   15,845 um\ :sup:`2`                         ``make synth-symbol``
Worst slack, estimate                  +12 ps (AGC product,                        ``make synth-symbol``
                                       ``u_timing.slot_3`` to
                                       ``u_agc.product_im_1``)
Worst slack, bare netlist              -134.4 ps (Farrow product,                  ``make synth-symbol``
                                       ``u_farrow_re.mu_line`` to
                                       ``u_farrow_im.product_9``), not met
Total negative slack, bare netlist     -4,912.0 ps                                 ``make synth-symbol``
Gardner term, bare netlist             +33.0 ps (``u_timing.term_im_22`` to        ``make synth-symbol``
                                       ``u_timing.detector_23``)
=====================================  ==========================================  ====================

The Gardner term does not limit the unit. Its first clock shows +163.5 ps on
the bare netlist (``u_timing.middle_20`` to ``u_timing.upper_im_21``). The
same mid-interpolant register also drives the products of the cross-product
frequency detector in the carrier loop, whose worst bare slack is -13.6 ps
(``u_carrier.on_mid_im_im_21``). The worst bare paths are the Farrow
products, which the estimate meets.

6 Gate-Level Test
=================

``make gate`` synthesizes the reduced ``gdc_top`` and runs the top-level
tests ``reset_x`` and ``registers`` on the netlist in the four-state
simulator, with the platform's cell models, the testbench's macro models and
no timing. Every register starts at X.

``reset_x`` resets the design with unknown data inputs, reads ``ID`` in the
first clock after reset, reads the reset values of the registers and runs
3,000 clocks of input, and it fails when ``s_axis_tready``,
``m_axis_tvalid``, ``pready``, ``pslverr`` or ``irq`` is unknown in any
clock after reset. A copy of the netlist in which the ``irq`` register loses
its reset fails the test at the first clocks after reset, which shows that
the check can fail.

``registers`` is the functional test. It loads the prototype and the
profiles, refuses unmapped, unaligned and read-only accesses and partial
strobes with ``PSLVERR``, checks index ranges and wrap, rejects four commits
with the reason and channel of the model, applies one, raises, masks and
clears the commit and event interrupts, overflows the event queue with 65
events, and refuses a prototype write once ``CTRL.RUN`` is set and input
flows. Its channel numbers are scaled to the 256 channels of the reduced
build.

The reduced receiver synthesizes to 362,992 cells (82,465 registers) on the
present RTL (commit 40b8d53). The table gives the results of ``make gate`` on this netlist.

=============  ======  ======  =============
Test           Clocks  Result  Make target
=============  ======  ======  =============
``reset_x``    3,034   passed  ``make gate``
``registers``  87,819  passed  ``make gate``
=============  ======  ======  =============

The wall times of this run were not recorded. The other top-level tests need
the priming of 1,048 PFB frames, about a million clocks, before their first
record, more than ten times the length of ``registers``, so they were not
run on the netlist.
