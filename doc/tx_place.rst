.. ============================================================================
.. tx_place.rst : bin placement, accumulation pool and overlap-add buffer
.. ============================================================================

==============================================
Bin Placement and Sub-Band Overlap-Add Buffer
==============================================

The placement unit ``gdc_tx_place`` takes the channel bins of the 128-point
forward transform, weights them with the channel's profile and adds them into
one of ``TX_POOL`` = 4 spectra of 1,024 bins, following section 6 of the
transmitter datapath arithmetic. When every channel job of a sub-band block has
been added, it feeds the spectrum into the 1,024-point inverse transform
(section 7). The overlap-add buffer ``gdc_tx_subband`` takes the inverse
transform's output, adds the kept tail of the sub-band (section 8) and streams
the sub-band samples of each PFB frame to the synthesis bank, zero for every
block that was not ready in time (section 9).

1 Placement and Accumulation
============================

1.1 Structure
-------------

A bin from the forward transform is registered at the port and passes a
three-stage pair reorder (section 1.3) into the slot register. In the slot
clock the profile coefficient and the old bin are read, the first-touch mark
is read and set, and the forwarding match is formed. The product, the
requantization to ``TX_POOL_W`` bits, the odd-shift negation and the saturating
add follow in registered stages, and the sum is written back 7 clocks after the
slot (section 1.4). An inverse reader takes the spectrum of the oldest inverse
job once its jobs are all written and puts it out in natural order.

The memories of the unit are listed below. All go through ``gdc_ram_sp`` with a
read latency of ``RAM_READ_LATENCY`` = 3 clocks.

================  ===================================  ==================================
Memory            Organization                         Content
================  ===================================  ==================================
Pool banks        4 spectra x 2 banks of 512 x 48      Bin ``q`` of a spectrum in bank
                                                       ``q mod 2`` at row ``floor(q / 2)``,
                                                       as ``{im, re}``
Profiles          1,024 x 16                           ``PR[b]`` of profile ``p`` at
                                                       ``128 p + b``
================  ===================================  ==================================

The first-touch marks (4 x 1,024), the job counts and the inverse job queue
are flops. The profile RAM and its access port are the receiver's
``gdc_profile_port``, which reads back sign-extended here.

1.2 Ports
---------

The ports of ``gdc_tx_place`` are listed below.

==================  =========  =====================================================
Port                Direction  Function
==================  =========  =====================================================
``clk``, ``rst_n``  in         Clock and synchronous active-low reset
``bins_in``         sink       Channel bins (``TX_CHAN_BIN_W``, index 7 bits,
                               ``tx_chan_tag_t`` with the first bin)
``profile``         completer  ``PROFILE`` indirect access (index 10 bits, data 32 bits)
``inverse``         place      Inverse jobs and spectrum release (``gdc_tx_inverse_if``)
``spectrum_out``    source     Spectra to the inverse transform (``TX_POOL_W``, index
                               10 bits, ``tx_block_tag_t``)
==================  =========  =====================================================

``bins_in`` has no backpressure. A job must arrive as 128 bins in consecutive
clocks, bin 0 with ``first`` and the tag, bin 127 with ``last``. Jobs may follow
each other without a gap, and any number of idle clocks may separate them. Bins
that arrive after reset without a ``first`` are discarded up to the next
``first``.

1.3 Bank Phase and Pair Order
-----------------------------

Each spectrum is split into an even-bin and an odd-bin bank, each a single-port
macro. A free-running phase bit alternates every clock, and every slot uses the
bank equal to the phase of its clock. Because the read-modify-write latency is
odd, the write of a slot falls in a clock of the other phase and always meets
the bank that the read of that clock leaves free. This holds for any sequence
of jobs, spectra and gaps, so the pool never stalls.

Within a job, bin ``r`` goes to ``q = (o + d) mod 1024`` with ``d = r`` below 64
and ``r - 128`` above, so consecutive bins alternate banks. A job whose bin 0
would land on the wrong phase is taken in swapped pairs instead. The order of
slots is shown below, for a job whose first bin is registered at the port in
clock ``a``.

=============  ==========================  =====================================
Order          Bins in slot order          Slot of bin ``r``
=============  ==========================  =====================================
Natural        0, 1, 2, 3, ..., 127        ``a + r + 2``
Swapped        1, 0, 3, 2, ..., 127, 126   ``a + r + 1`` (odd ``r``),
                                           ``a + r + 3`` (even ``r``)
=============  ==========================  =====================================

Both orders occupy slots ``a + 2`` to ``a + 129``, so a following job never
overlaps. A job is swapped when bit 0 of its ``bin_offset`` differs from the
phase in clock ``a``.

1.4 Read-Modify-Write Pipeline
------------------------------

The stages of a bin are listed below, counted from its slot ``S``.

=========  ==================================================================
Clock      Work
=========  ==================================================================
``S``      Pool and profile read, mark read and set, forwarding match
``S + 3``  Read data, product ``X * PR`` registered (40 bits)
``S + 4``  ``rq(product, TX_PLACE_SHIFT, TX_POOL_W)``
``S + 5``  ``neg`` for odd ``bin_offset`` in odd frames
``S + 6``  Old value selected, ``sat(old + c, TX_POOL_W)`` registered
``S + 7``  Sum written into bank ``q mod 2``
=========  ==================================================================

A read in clock ``S`` sees every write before ``S``. The slots of the same bank
whose writes are still to come are ``S - 2``, ``S - 4`` and ``S - 6``, and two
back-to-back jobs into one spectrum whose windows meet can touch one bin in
any of them. The slot stage compares its bin and spectrum with those three
slots, and the add stage takes the old value from the newest matching sum
instead of the RAM. Without a match it takes the RAM data if the bin's mark is
set and 0 if not.

1.5 First-Touch Marks
---------------------

Every bin of every spectrum has a mark flop. The slot reads the mark of its
bin and sets it. An untouched bin therefore takes ``c`` alone, and the inverse
reader puts out 0 for it, so no spectrum is ever cleared in RAM. All 1,024
marks of a spectrum are cleared in one clock when the spectrum is released, so
the first channel job after a claim by the scheduler finds its marks clear.
Reset clears every mark.

1.6 Job Counts and Inverse Jobs
-------------------------------

Each spectrum has a count of the channel jobs whose last bin has been written.
An inverse job is taken into a queue of 4 descriptors, and ``ready`` is low
only while the queue is full. Inverse jobs run in the order in which they
arrive. The oldest one starts when the reader is idle and either it is empty or
the count of its spectrum has reached its ``jobs``. The reader then puts out
bins 0 to 1,023 of the spectrum in natural order, one per clock, with
``first`` on bin 0 and ``last`` on bin 1,023, and the tag from the descriptor.
An empty job puts out 1,024 zeros and reads no spectrum.

In the clock after bin 1,023 of a job that is not empty leaves,
``release_valid`` pulses with the spectrum. The marks and the count of that
spectrum are cleared at the same clock edge. An empty job releases nothing.

1.7 Profile Access
------------------

An access waits for a clock without a slot, since placement reads take the
profile RAM first. A write is done in that clock. A read returns the
coefficient sign-extended to 32 bits, ``RAM_READ_LATENCY`` clocks later. Only
bits 15:0 of the written data are stored. An index of 1,024 or more completes
with ``error``. An access waits at most for a run of back-to-back jobs to end.
A job that reads while a profile is being written may use old and new
coefficients of it.

1.8 Timing
----------

The latencies of the unit are listed below. They are measured from the clock
in which a bin is on ``bins_in``.

======================================================================  ======
Quantity                                                                Clocks
======================================================================  ======
Last bin of a job to its last write                                     10
Last bin of the last job of a spectrum to bin 0 of its inverse job      16
Inverse job, bin 0 to bin 1,023                                         1,023
Idle clocks between back-to-back inverse jobs                           1
======================================================================  ======

2 Sub-Band Overlap-Add Buffer
=============================

2.1 Structure
-------------

The inverse transform runs with ``NATURAL_ORDER`` = 0, so sample ``j`` and its
partner ``j + 512`` arrive in consecutive clocks. The buffer reads the kept tail
at ``j``, writes the completed sample ``z[j]`` 4 clocks later, and writes the
new tail ``y[j + 512]`` at ``j`` in the clock after the read. The tail and the
completed half-blocks are in separate macros, so the tail's read and write
share one port in alternate clocks, and the completed macro takes one write per
two input clocks and the bank's reads in the clocks between.

The memories are listed below. Both go through ``gdc_ram_sp``. ``SUBBANDS`` is
256 in the full build and 32 in the reduced build.

=====================  ==========================================  =======================
Memory                 Organization                                Address
=====================  ==========================================  =======================
Tails                  ``SUBBANDS`` x 512 x 40                     ``{s, j}``
Completed half-blocks  ``SUBBANDS`` x 2 x 512 x 40                 ``{s, n mod 2, j}``
=====================  ==========================================  =======================

The tail-valid bits, the ready flags and the read FIFO of 8 entries are flops.

2.2 Ports
---------

The ports of ``gdc_tx_subband`` are listed below.

==================  =========  ===========================================================
Port                Direction  Function
==================  =========  ===========================================================
``clk``, ``rst_n``  in         Clock and synchronous active-low reset
``run``             in         ``CTRL.RUN``
``block_in``        sink       Inverse transform output (``TX_SUB_W``, index 10 bits,
                               ``tx_block_tag_t``)
``timeline``        follower   Bank ticks, ``pfb_frame``, ``frame`` and ``running``
``samples_out``     source     Sub-band samples to the bank (``TX_SUB_W``, index 8 bits)
``overrun_event``   source     Sub-band overrun events
``overrun_pulse``   out        One clock per dropped block, for the global count
==================  =========  ===========================================================

2.3 Double Buffer and Ready Flags
---------------------------------

Block ``n`` of sub-band ``s`` is written into half ``n mod 2``. The bank reads
it from PFB frame ``512 n + TX_SLOT_PFB_FRAMES * rev(s)`` for 512 PFB frames,
while block ``n + 1`` is written into the other half. The issue lead is shorter
than a frame less a slot, so the two never share a half.

Each half of each sub-band has a ready flag and keeps bit 1 of the block's
frame. The flag is cleared when the first sample of a block for that half
arrives, set when the block's last completed sample is written in time
(section 2.4), and cleared when the bank starts reading the sub-band's next
block. A sample is read from the completed macro only when the flag of its
half is set and the kept frame bit matches, and as 0 otherwise, so a half that
gets no new block reads as zero and a block written a frame early is never
read as the block before it.

The tail-valid bit of the sub-band is captured when a block's first sample
arrives, and ``z[j] = sat(y[j] + T[j], TX_SUB_W)`` is formed only if it is set.
When the block ends, the bit is set if the block was in time and not empty,
and cleared otherwise, so an empty job sends its valid tail alone and leaves
the tail invalid. A block of the same sub-band can arrive right behind it
(inverse jobs that pass the transform back to back after an overrun) and
begin before that end. The end then also sets or clears the bit carried with
every sample of the later block already in the pipeline and with its block
in progress.

2.4 Late Blocks
---------------

A block is in time when its last completed sample (``j`` = 511) is written
before the timeline tick of its first PFB frame. A tick in the same clock
counts as earlier. The comparison uses ``FRAME_NUMBER_W + 9`` bits of PFB frame
number, so it holds for blocks up to half that range ahead or behind. Until
the first tick after reset or after ``run`` rises, every block is in time.

A late block leaves its ready flag clear, so the bank reads zeros for all of
it, whatever its writes leave in its half. The tail becomes
invalid, ``overrun_pulse`` is high for one clock and an event is posted, with
the fields below.

==========  ========================================
Field       Value
==========  ========================================
kind        ``TX_EVENT_SUBBAND_OVERRUN`` (7)
info 7:0    Sub-band
info 15:8   Frame number of the block
info 27:16  0
==========  ========================================

A block for which no inverse job arrives reads as zero and posts no event.

2.5 Bank Stream
---------------

Each tick while ``running`` is 1 starts a walk over branches 0 to 255. For
branch ``s`` below ``SUBBANDS`` the walk finds the block ``n`` and sample ``j``
of the PFB frame and reads the completed sample when the block is ready. A read
waits for a clock without a completed write and for room in the FIFO, counting
reads in flight. Branches at or above ``SUBBANDS`` and blocks that are not
ready need no read and put out 0. The sample is negated with ``neg`` when ``s``
and the PFB frame ``P = 512 frame + pfb_frame`` are both odd.

The samples leave the FIFO as soon as it holds one, with ``index`` = branch,
``first`` on branch 0 and ``last`` on branch 255, so the stream can have idle
clocks. The timing is listed below, measured from the clock of the tick.

==================================================================  ======
Quantity                                                            Clocks
==================================================================  ======
Tick to branch 0                                                    7
Tick to branch 255 without an inverse job writing                   262
Tick to branch 255, all branches ready, inverse job writing (max)   519
Bound checked by the checker                                        600
==================================================================  ======

The next tick must come after branch 255 has left.

2.6 Timing
----------

Measured from bin 0 of an inverse job on ``spectrum_out``, the block is ready
as listed below. The inverse transform takes 1,065 clocks from its last input
to its last output.

=============================================================  ======
Quantity                                                       Clocks
=============================================================  ======
Bin 0 of the inverse job to the last inverse output            2,088
Last inverse output to the last completed write                4
Bin 0 of the inverse job to the ready flag                     2,093
=============================================================  ======

2.7 Run Control and Reset
-------------------------

Reset and ``run`` going from 0 to 1 clear every tail-valid bit and ready flag
and forget the timeline position. No RAM is cleared. A block whose input is
cut by reset is dropped without an event.

3 Assertions
============

The bound checkers hold the properties listed below.

====================================  ==============================================================
Property                              Meaning
====================================  ==============================================================
``a_bins_contiguous``                 A job's bins arrive in consecutive clocks in order
``a_slot_on_phase``                   Every slot uses the bank of its phase
``a_read_write_banks``                A read and a write never meet one bank
``a_inverse_owns_spectrum``           No job adds into a spectrum that an inverse job reads
``a_inverse_held``                    An inverse job is held until taken
``a_out_contiguous``                  An inverse job's bins leave in consecutive clocks
``a_profile_*``                       Access handshake
``a_pair_follows``                    Sample ``j + 512`` follows sample ``j``
``a_read_after_write``                No completed half-block is read before its inverse job has
                                      written it, and the half read holds the block the bank expects
``a_write_after_read``                No block begins in a half before the bank has read the last
                                      sample of the block written there
``a_in_time_before_tick``             A block that ends before the first tick after reset or after
                                      ``run`` rises is in time
``a_stream_done_before_tick``         A tick never finds the previous stream unfinished
``a_stream_within_bound``             Branch 255 leaves within 600 clocks of the tick
====================================  ==============================================================

4 Verification
==============

The unit testbench runs both units with a 1,024-point inverse ``gdc_fft``
between them. It acts as the scheduler (claims, inverse jobs, releases) and as
the bank (ticks at 620 to 700 clocks), and checks every inverse input and every
sub-band sample of every PFB frame against the transaction model, whose
results are also compared with a second reference written from the datapath
arithmetic. The tests are listed below.

=================  ==============================================================================
Test               Content
=================  ==============================================================================
``placement``      Odd and even offsets and frames, wrap past bin 0 and bin 1,023, all profiles,
                   gaps between jobs, an empty job
``forwarding``     Back-to-back jobs into one spectrum whose windows meet at distances 2, 4 and 6
``saturation``     Extreme profiles and bins, repeated offsets, sums and tails that saturate
``overlap_add``    Blocks in three frames, a flush by an empty job, silence after it
``late_block``     Two blocks issued after their first read, overrun events, no tail after them
``late_behind``    A block that enters the inverse transform right behind a late block of its
                   own sub-band, before that block has ended, and adds no tail
``run_restart``    Tails and ready flags left before ``run`` rises never reach the output
``reset_mid_job``  Reset during channel and inverse jobs, a block of deadline 0 that ends with
                   ``run`` still low, then a clean run
``random_load``    Every sub-band with random jobs at one inverse job per slot, profile reads
                   during traffic
=================  ==============================================================================
