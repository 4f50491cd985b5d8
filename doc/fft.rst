.. ============================================================================
.. fft.rst : streaming FFT engine
.. ============================================================================

=========================
FFT Engine
=========================

The FFT engine ``gdc_fft`` is a streaming radix-2^2 transform with single-path
delay feedback. It takes one complex point per clock and gives one per clock,
so transforms can follow each other with no idle clock. The same module serves
the 256-point inverse, the 1,024-point forward and the 128-point inverse
instances of the chain, and the three instances of the transmitter. Its
arithmetic is the one given in section 3 of the datapath arithmetic, bit for
bit, including the stage order, the place of the trivial rotation, the twiddle
exponents and every ``rq`` step. A parameter selects the rounding of ties
(section 1.4).

1 Structure
===========

The engine is a chain of ``L = log2(POINTS)`` butterfly stages. Stage ``s``
has span ``h = POINTS / 2^(s+1)``. A twiddle multiplier follows every odd stage
except the last, and an output requantizer and, where asked for, a reorder
memory follow the last stage.

1.1 Butterfly Stage
-------------------

A stage counts its input points. The first ``h`` points of every block of
``2h`` are written to a FIFO. Each of the next ``h`` points meets its partner
at the FIFO head. The sum ``a + b`` leaves the stage and the difference
``a - b`` goes back into the FIFO. The stored differences leave the stage on
the following clocks that carry no sum. Because a difference needs no input
point to leave, every stage drains by itself after the last block of a
transform, and a new transform can enter while it drains.

On odd stages the second operand of the last quarter of every block of ``4h``
is multiplied by ``-j`` (forward) or ``+j`` (inverse). This swaps the real and
imaginary parts and changes which part is subtracted, so it costs no adder.
The FIFO holds the differences exactly, one bit wider than the data, and the
rounding and saturation of ``rq(., S[s], W)`` are applied to sums and
differences on the way out. This keeps the feedback loop to one adder.

A FIFO of more than ``RAM_FLOP_MAX_BITS`` bits is placed in single-port RAM
through ``gdc_ram_sp``. It stores two entries per word and gives writes and
reads alternate clocks, so one push and one pop per clock are sustained. A
prefetch buffer of four words hides the read latency. Smaller FIFOs stay in
flops.

1.2 Twiddle Multiplier
----------------------

The twiddle exponent is accumulated per point (a constant step within each
quarter of a block) and addresses a generated table of ``TWIDDLE_W``-bit
values. The table is produced by ``rtl/fft/gen_twiddle_rom.py`` and holds only
the exponents that a twiddle stage can reach. The multiplier has five
pipeline steps: table look-up, partial products, the four real products, the
sums split at the rounding point, and the carry of the low part into the high
part with saturation. Each data part is cut into an upper half and an
unsigned lower half of ``W / 2`` bits (integer division), both are multiplied
by the twiddle value in one clock, and the two partial products are added in
the next. The split gives the same bits as ``rq(., TWIDDLE_W - 1, W)`` of the
exact complex product.

1.3 Output
----------

Every point is requantized to ``rq(A[i], OUT_SHIFT, W_OUT)``. With
``NATURAL_ORDER`` at 0 the points leave in position order ``i`` with the bin
``rev_L(i)`` on the index. With ``NATURAL_ORDER`` at 1 each transform is
written into one of two reorder banks at its bin address and read out in bin
order from the clock after its last write. The next transform is written into
the other bank, so each bank serves one access per clock.

1.4 Rounding
------------

With ``ROUND_EVEN`` at 0 every ``rq`` step rounds half up, as the datapath
arithmetic defines it. With ``ROUND_EVEN`` at 1 every ``rq`` step of the
engine, in the butterflies, the twiddle products and the output, rounds ties
to even instead. For ``s > 0`` this is

``rqe(v, s, w) = sat( floor((v + 2^(s-1) - 1 + v_s) / 2^s), w )``

where ``v_s`` is bit ``s`` of ``v``. A value exactly halfway between two
results goes to the even one, and every other value rounds as before. For
``s = 0`` both modes leave ``v`` unchanged.

Round half up adds a mean of a quarter LSB at every one-bit shift. In a
transform this offset is the same for every block, so it leaves a fixed tone
at the bins it reaches. Ties to even have no mean offset, which removes the
tone, at no cost in clocks or latency.

The butterfly takes ``v_1`` from the two low bits of its operands, which are
ready ahead of the carry chain, and adds it as the carry-in in place of the
constant. The twiddle multiplier adds ``2^(T-2) - 1`` in the low part. A tie
then leaves the low ``T - 1`` bits all ones, and the carry into the high part
gains one when the LSB that is kept would otherwise be odd. The output
requantizer adds the kept LSB of its input to the constant.

1.5 Stage Register
------------------

With ``PIPELINE`` at 1 every butterfly stage registers the FIFO head, the
rotated operand masked by the butterfly select, and the negation of the
operand when it pops, and forms the rounded and saturated sum in the next
clock. The selects then no longer pass through the adder, whose inputs they
fan out to in the same clock otherwise. The negation is held once for each
quarter of the word. The difference still goes back into the FIFO in the
clock of the butterfly, so the FIFO, its drain and its framing rules are
unchanged, and every output point leaves one clock later. The sum takes the
``+1`` of the negation as a carry, so it needs one carry chain. A rotating
stage holds its rotation flag eight times, once for each quarter of each
part, in registers that follow the top bit of the position, and forms the
difference for the FIFO as ``head + ~operand + 1`` with those copies. A
stage whose FIFO is in RAM holds the select of the word's upper or lower
entry four times, once for each quarter of the head. Each twiddle multiplier
also holds each data part once for each twiddle part that multiplies it, and
each twiddle part once for each of its four partial products. It forms the
real high part one short, as ``a + ~b``, and adds one unit of the rounding
point to the real low part, so that the carry into the high part lies
between 0 and 3 and has no sign bit to fan out over the high part's adder.
These copies carry the ``keep`` attribute, because synthesis would otherwise
merge them.

The register costs ``4W + 12`` flops in every stage, 8 more in a rotating
stage and 4 more in a stage with its FIFO in RAM, ``2W + 6 TWIDDLE_W`` more
flops in every twiddle multiplier, and one clock of latency in every stage
(section 5). The output values are the same as with ``PIPELINE`` at 0. The
table gives the cost and the worst bare slack of the transmitter's 128-point
and 1,024-point sets, each synthesized alone behind its wrapper.

===========  ================  ================  ================  ==========================
Set          Cells             Registers         Bare worst (ps)   Make target
             off / on          off / on          off / on
===========  ================  ================  ================  ==========================
128-point    42,183 / 48,082   9,431 / 10,721    -180.9 / +49.3    ``make synth-tx_fft128``
1,024-point  66,060 / 75,462   14,362 / 16,347   -260.9 / -20.0    ``make synth-tx_fft1024``
===========  ================  ================  ================  ==========================

Both rows were measured with the quarter copies above. Without them the
128-point set had 47,851 cells, 10,681 registers and +139.5 ps, and the
1,024-point set 74,702 cells, 16,275 registers and +21.0 ps. Alone, the
1,024-point set now misses on a flop FIFO write of stage 3, while the copies
took the butterfly outputs and FIFO heads of the full transmitter above 0 ps
(Transmitter Synthesis and Layout, section 1.4).

The receiver's instances keep ``PIPELINE`` at 0. Their latencies enter the
receiver's admission constants (Channel Scheduler, section 4.4.4), the
scheduler's formal harnesses and the timing of its top-level tests. With the
register, the first bin read of a walk would come 10 clocks later and the
19 clocks that ``ADMIT_READY_CLOCKS`` adds would shrink to 9, so the
receiver's tests and proofs must be run again before it is switched on
there.

2 Parameters
============

The parameters are listed in the following table.

=================  ==============================================================
Parameter          Meaning
=================  ==============================================================
``POINTS``         Transform length, 128, 256 or 1,024
``INVERSE``        1 for the inverse direction (``d = +1``), 0 for forward
``W_IN``           Input width, sign-extended to ``W`` on entry
``W``              Internal data width
``W_OUT``          Output width
``OUT_SHIFT``      Shift of the output requantization
``SHIFTS``         Shift mask, bit ``s`` for stage ``s``
``NATURAL_ORDER``  1 for bin order out, 0 for position order with the bin index
``TAG_W``          Width of the tag carried with each transform
``ROUND_EVEN``     1 to round ties to even in every ``rq`` step, 0 (default) for
                   round half up
``PIPELINE``       1 to register the operands of every butterfly sum (section 1.5),
                   0 (default) for none
=================  ==============================================================

The receiver's chain uses three parameter sets, given in the next table, all
with ``ROUND_EVEN`` at 0. Every width and mask is taken from ``gdc_pkg``. The
transmitter's sets are given in the Transmitter Datapath Arithmetic, sections
5, 7 and 10, and all three set ``ROUND_EVEN`` to 1 and ``PIPELINE`` to 1.

===========  =========  ===========  ==============  ============  ===========  =============
Instance     INVERSE    W_IN         W, SHIFTS       W_OUT         OUT_SHIFT    NATURAL_ORDER
===========  =========  ===========  ==============  ============  ===========  =============
256-point    1          FOLD_W       FFT256_*        SUB_W         SUB_SHIFT    1
1,024-point  0          SUB_W        FFT1024_*       SPEC_W        SPEC_SHIFT   0
128-point    1          WINDOW_W     FFT128_*        MF_W          MF_SHIFT     1
===========  =========  ===========  ==============  ============  ===========  =============

3 Ports
=======

The engine has the ports in the following table. Both streams use
``gdc_stream_if``, whose ``W`` must equal ``W_IN`` on the input and ``W_OUT``
on the output, and whose ``INDEX_W`` must be at least ``L`` on the output.

===========  =========  ======================================================
Port         Direction  Description
===========  =========  ======================================================
``clk``      input      Clock
``rst_n``    input      Synchronous reset, active low
``in``       sink       Input points in natural order, ``valid`` marks a point
``out``      source     Output points, ``index`` is the bin number
===========  =========  ======================================================

The stream fields are used as the next table shows.

========  =========================================  =========================================
Field     Input                                      Output
========  =========================================  =========================================
valid     One point per clock at most, gaps allowed  One point per clock at most
re, im    Point ``x[n]``                             Bin value, ``W_OUT`` bits
index     Not used                                   Bin number ``k``
first     Marks point 0, restarts the framing        Marks the first point out
last      Must mark point ``POINTS - 1`` (checked)   Marks the last point out
tag       Sampled with ``first``                     Tag of the transform, on every point
========  =========================================  =========================================

4 Stream Rules
==============

A transform is exactly ``POINTS`` valid input points, starting with the point
marked ``first``. The input may pause for any number of clocks inside a
transform or between transforms. Transforms may follow each other with no
gap, and a transform may start while the previous one is still leaving the
engine.

Every counter of the engine restarts on ``first``, so a framing error spoils
only the transform it falls in. A transform cut short by the next ``first``
is dropped with its tag and never puts out its last point (the 1,024-point
instance may already have put out part of it). Points that follow a complete
transform without ``first`` are discarded. The checker flags both cases.

No input point is taken while ``rst_n`` is low. Reset abandons every
transform in flight and empties every FIFO, and the engine relies on no RAM
content written before a reset.

The output has no backpressure. Back-to-back transforms with gap-free input
leave at one point per clock with no gap. The natural-order instances put out
each transform as ``POINTS`` consecutive points even when the input has gaps.
The 1,024-point instance passes input gaps on to its output.

5 Latency and Flushing
======================

The engine never waits for further input to finish a transform. The last
output point of a transform leaves exactly ``LATENCY`` clocks after its last
input point, whatever the gaps in the input and whether or not another
transform follows. With ``T = (L - 1) / 2`` twiddle multipliers (integer
division),

``LATENCY = POINTS + L + 5T + 1``, plus ``POINTS + RAM_READ_LATENCY + 1`` when
``NATURAL_ORDER`` is 1, plus ``L`` when ``PIPELINE`` is 1.

The latencies of the three instances are given in the following table. The
last column holds the clocks from the first input point of a transform to its
last output point when the input has no gaps, which is
``POINTS - 1 + LATENCY``.

===========  ==============================  =====================================
Instance     Last input to last output       First input to last output, no gaps
===========  ==============================  =====================================
256-point    540                             795
1,024-point  1,055                           2,078
128-point    283                             410
===========  ==============================  =====================================

A spectrum that the 1,024-point instance writes at the bin index is
therefore complete 2,078 clocks after its forward job starts, when the job
reads one sample per clock. The transmitter's instances, with ``PIPELINE`` at
1, take 290 (128-point), 548 (256-point) and 1,065 (1,024-point) clocks from
the last input to the last output.

The tag queue holds ``2^ceil(log2(LATENCY / POINTS + 2))`` tags, which covers
one transform being taken in and every transform still inside the engine.

6 Memory Use
============

The memories of each instance are listed in the next table. A FIFO entry is
``2(W + 1)`` bits. Flop totals include the FIFO head registers but not the
pipeline registers.

===========  ==============================================  ===================================
Instance     RAM through ``gdc_ram_sp``                      Flops in delay lines
===========  ==============================================  ===================================
256-point    Stage 0 FIFO 64 x 88; reorder 2 x 256 x 38      134 entries of 44 bits
1,024-point  Stage 0 to 2 FIFOs 256, 128 and 64 x 104        134 entries of 52 bits
128-point    Reorder 2 x 128 x 48                            134 entries of 58 bits
===========  ==============================================  ===================================

Each RAM FIFO adds a prefetch of four words, a head word and a write pair in
flops.

7 Assertions
============

The bound checkers hold the concurrent assertions listed in the following
table. They are bound by ``rtl/fft/gdc_fft_bind.sv``.

============================  ==================================================================
Checker                       Property
============================  ==================================================================
``gdc_fft_checker``           No point is taken in reset. Input first and last mark points 0
                              and ``POINTS - 1``. Each output transform has ``POINTS`` points
                              framed by first and last, the index follows bin or position
                              order, and the last point leaves exactly ``LATENCY`` clocks after
                              the last input. The tag queue never overflows.
``gdc_fft_stage_checker``     A butterfly finds its partner at the FIFO head with no difference
                              of the previous block still waiting, and a due difference never
                              waits for the FIFO.
``gdc_fft_fifo_checker``      No overflow and no pop from an empty FIFO.
``gdc_fft_ram_fifo_checker``  No write pair is lost, the RAM never overflows, and no pop finds
                              the FIFO empty.
``gdc_fft_reorder_checker``   A bank is never read and written in one clock, and the read-out
                              of a transform ends before that of the next one starts.
============================  ==================================================================
