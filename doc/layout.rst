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
The reduced receiver synthesizes to about 340,000 cells, which is past the
40,000 cells of one layout run, so each unit is laid out alone behind its
flat-port synthesis wrapper. Every unit takes the same layout settings and the
same SDC, and the RAM wrappers map every array over 4,096 bits onto the
platform's fakeram and fakeregfile macros.

The constraints give every input and output a maximum delay of 1,040 ps and a
minimum delay of 50 ps. Setup is timed with a clock uncertainty of 50 ps and
hold with 20 ps, and the layout over-fixes hold by a further 30 ps. Both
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
``fft256``     47,762   6       8,617     +334.6    +54.8    +1173.4   +9.9     0    proved
``fft1024``    61,346   8       11,216    +285.4    +58.8    +1149.6   +15.7    0    proved
``fft128``     55,558   2       8,314     +224.3    +61.1    +1078.4   +18.6    0    proved
``pfb``        20,185   28      12,179    +373.8    +55.4    +424.1    +16.4    0    failed
``subband``    17,023   16      55,286    +671.4    +53.8    +1134.8   +16.6    0    proved
``spectrum``   14,067   36      14,063    +75.5     +46.2    +291.2    +16.7    0    proved
``condition``  46,074   0       6,359     +270.9    +61.7    +982.2    +17.9    0    proved
``scheduler``  95,165   19      73,796    +31.0     +37.5    +270.2    +12.6    0    proved
``symbol``     102,132  8       15,902    +101.2    +44.5    +869.0    +15.0    0    proved
``output``     30,764   4       16,832    +97.4     +55.2    +294.7    +11.3    0    proved
``regs``       2,638    0       285       +309.5    +29.9    +390.1    +22.1    0    proved
=============  =======  ======  ========  ========  =======  ========  =======  ===  ===========

Slacks are in picoseconds. Every unit reached GDS with every net routed, no
antenna violation and no global route overflow. The equivalence of the
polyphase front end ended with no answer (exit 2): 424 registers around the
tile select of its coefficient RAM found no partner. The RAM wrapper reads
its tile stage with a row index that can pass the last row there, which the
RTL defines as X, and the check requires the netlist to agree for every value
of an X. A run made by hand, in which an X of the RTL may take any value, proves
the same netlist equal, so the failure follows from the X alone. The scheduler and the symbol
engine are the largest units, at about 100,000 cells each with their hold
buffers. The scheduler keeps its worst hold slack at +12.6 ps (BC) with the
banked contexts.

5 Full-Size Synthesis
=====================

``make synth`` synthesizes the full-size receiver (256 sub-bands, 2,048
channels) at the slow corner. Two figures are given. The estimate includes
the wires, the clock tree and the buffers that layout adds, and is the figure
to compare with a layout. The bare figure times the netlist with ideal clocks
and unbuffered nets, so a net with a large fan-out shows there as far
negative. The table gives the results.

=====================================  ====================================  ==========================
Figure                                 Result                                Make target
=====================================  ====================================  ==========================
Cells, registers                       448,828, 102,069                      ``make synth``
Area                                   803,832 um\ :sup:`2`                  ``make synth``
Worst slack, estimate                  +56 ps                                ``make synth``
Worst slack, bare netlist              -739.6 ps (sub-band buffer address)   ``make synth``
Scheduler worst slack, bare netlist    -71.4 ps (issue deferral marks)       ``make synth``
Scheduler alone, bare netlist          +57.7 ps (estimate +46 ps)            ``make synth-scheduler``
=====================================  ====================================  ==========================

Each context memory of the scheduler is split into banks of two macro rows,
each with request registers of its own (Channel Scheduler and Context Manager,
section 8.1), so no context address or data net drives more than four macros,
and no context endpoint is among the endpoints below 200 ps of ``make synth``.
Before the split the context address multiplexer drove 52 macros and showed
-1,914 ps on the bare netlist. The sub-band buffer address still shows -739.6
ps on the bare netlist and meets the clock only by the estimate.

6 Gate-Level Test
=================

``make gate`` synthesizes the reduced ``gdc_top`` and runs the top-level
test ``reset_x`` on the netlist in the four-state simulator, with the
platform's cell models, the testbench's macro models and no timing. Every
register starts at X. The test resets the design with unknown data inputs,
reads ``ID`` in the first clock after reset, reads the reset values of the
registers and runs 3,000 clocks of input, and it fails when
``s_axis_tready``, ``m_axis_tvalid``, ``pready``, ``pslverr`` or ``irq`` is
unknown in any clock after reset. It passes on the netlist of 339,631 cells.
A copy of the netlist in which the ``irq`` register loses its reset fails the
test at the first clocks after reset, which shows that the check can fail.

The other top-level tests run about two million clocks each and were not run
on the netlist because of their length.
