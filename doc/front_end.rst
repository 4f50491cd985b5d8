.. ============================================================================
.. front_end.rst : polyphase front end and sub-band frame buffer
.. ============================================================================

===========================================
Polyphase Front End and Sub-Band Buffer
===========================================

The polyphase front end ``gdc_pfb`` turns the input stream into one fold of
256 branches per PFB frame, following section 2 of the datapath arithmetic.
The folds pass through the 256-point inverse transform into the sub-band frame
buffer ``gdc_subband_buffer``, which applies the rotation of section 4, keeps
the last 1,024 samples of every sub-band and reads them out as forward jobs on
the slot timeline of section 5.

1 Polyphase Front End
=====================

1.1 Structure
-------------

Input samples are registered at the port and enter an input FIFO of
``PFB_FIFO_DEPTH`` entries. From the FIFO they are written into the delay line
in clocks where their bank is free. When the last sample of PFB frame ``m``
has been written, the MAC sequencer runs the fold of frame ``m`` on four
complex-by-real MAC lanes. The lane sums are rounded and put out as the fold
stream in branch order. The overload detector watches the accepted samples,
and the coefficient banks take indirect accesses while the front end is
stopped.

The memories of the front end are listed below. Both go through
``gdc_ram_sp`` and have a read latency of ``RAM_READ_LATENCY`` clocks.

================  =============================  ===============================
Memory            Organization                   Content
================  =============================  ===============================
Delay line        8 banks of 400 x 32            Sample ``i`` as ``{Q, I}``
Coefficients      4 banks of 768 x 18            Prototype tap ``h[j]``
================  =============================  ===============================

1.2 Ports
---------

The ports of ``gdc_pfb`` are listed below. The register file drives ``run``,
the overload configuration and the two clear pulses.

======================  =========  =========================================
Port                    Direction  Function
======================  =========  =========================================
``clk``, ``rst_n``      in         Clock and synchronous active-low reset
``run``                 in         ``CTRL.RUN``
``overload_cfg``        in         Threshold, window and limit (``overload_cfg_t``)
``overflow_clear``      in         Clears the overflow flag and count
``overload_clear``      in         Clears the overload flag
``stopped``             out        Front end idle, coefficient access possible
``overflow_flag``       out        Sticky input overflow flag
``overflow_count``      out        Dropped samples, saturating at ``OVERFLOW_COUNT_W`` bits
``overload_flag``       out        Sticky ADC overload flag
``s_axis_*``            in, out    Input stream (``tdata`` Q in 31:16, I in 15:0)
``coef_access``         completer  ``PFB_COEF`` indirect access
``event_out``           source     Input overflow and ADC overload events
``fold_out``            source     Fold stream (``FOLD_W``, index 8 bits, ``fold_tag_t``)
======================  =========  =========================================

``s_axis_tready`` is driven by ``rst_n`` itself. It is low in exactly the
clocks in which reset is asserted and high from the first clock after. It is
never lowered outside reset, so the front end never stalls its source.

1.3 Delay Line Banking
----------------------

Sample ``i`` (counted from the first sample accepted after ``CTRL.RUN`` goes
to 1) is stored in bank ``i mod 8`` at row ``floor(i / 8) mod 400``. The line
holds ``PFB_LINE_DEPTH`` = 3,200 samples, which is 3,072 for the fold and 128
spare.

The fold of frame ``m`` is computed in 32 groups of eight branches
``b = 8g .. 8g+7``. A group takes 24 clocks, one clock of phase 0 and one of
phase 1 for each tap ``t = 0 .. 11``. In phase ``p`` lane ``l`` works on branch
``8g + 4p + l`` and reads sample ``128m + 127 - 8g - 4p - l - 256t``. Because
``127 - 4p - l`` lies in 0 .. 7, that sample is in bank ``7 - 4p - l`` at row
``(16m + 15 - g - 32t) mod 400``. The four lanes therefore share one row
address, and each lane always reads its own bank. The banks used in each
phase are shown below.

=====  ==============  ==============  ==========================
Phase  Banks read      Banks free      Lane ``l`` reads bank
=====  ==============  ==============  ==========================
0      4, 5, 6, 7      0, 1, 2, 3      ``7 - l``
1      0, 1, 2, 3      4, 5, 6, 7      ``3 - l``
=====  ==============  ==============  ==========================

Every bank is free in one clock of two, so the FIFO head is written within
two clocks even while the lanes run, and a FIFO of four entries absorbs the
input at any rate up to one sample per two clocks. Outside a fold a sample is
written in the clock after it leaves the input register.

No sample that a fold still reads is overwritten. Writing sample
``s = 128w + k`` (frame ``w``, ``k`` < 128) replaces sample ``s - 3,200``,
which is ``128(w - 25) + k``. The oldest sample of fold ``f`` is
``128(f - 23)``, so the write harms fold ``f`` only when ``w >= f + 2``. The
front end holds back every write with ``w >= f + 2``, where ``f`` is the fold
that is running or waiting. At the nominal rate this never happens, because
frame ``f + 2`` begins 128 samples (at least 896 clocks) after fold ``f``
starts, and a fold issues for 768 clocks. A held-back sample waits in the
FIFO, and a faster source ends in dropped samples (section 1.7), never in
a corrupted fold.

1.4 MAC Schedule and Budget
---------------------------

Coefficient ``h[j]`` is stored in bank ``j mod 4`` at row ``floor(j / 4)``. In
the clock above, lane ``l`` needs ``h[8g + 4p + l + 256t]``, which is in bank
``l`` at row ``64t + 2g + p``, so the coefficient banks share one address too.

A fold issues one read of every bank in each of 768 consecutive clocks
(``PFB_MAC_BUDGET``), which is 3,072 MACs on four lanes. A lane registers its
operands, forms the two products ``I * h`` and ``Q * h``
(``IN_W + PFB_COEF_W`` bits) in the next stage, and accumulates in the stage
after that. The lane holds the sums of its phase-0 and phase-1 branches in two
registers that swap every clock, so one adder serves both and each branch
closes its loop in two clocks. The sums are exact in ``PFB_ACC_W`` bits.

At the end of each group the eight sums are captured, and the next eight clocks
put them out through a two-stage rounder that forms
``rq(sum, FOLD_SHIFT, FOLD_W)``. The timing of a fold is given below, in
clocks at the nominal input rate.

========================================================  ======
Quantity                                                  Clocks
========================================================  ======
Issue of one fold (checked by the checker and the test)   768
Last sample of frame ``m`` on the port to branch 0        37
Last sample of frame ``m`` on the port to branch 255      788
PFB frame at the nominal rate                             960
========================================================  ======

1.5 Fold Stream
---------------

Every fold is put out as 256 points with ``index`` = branch 0 to 255 in order,
``first`` with branch 0 and ``last`` with branch 255. Points come in bursts of
eight consecutive clocks, one burst per 24 clocks, so the stream has idle
clocks. The tag is ``fold_tag_t`` on every point. ``pfb_frame`` is ``m`` modulo
512, ``run_start`` is 1 for ``m`` = 0 only, and ``overload`` is the frame's
overload bit (section 1.8).

1.6 Run Control and Priming
---------------------------

The front end is stopped after reset. While stopped it discards every input
sample and takes coefficient accesses. The first clock in which a stopped
front end sees ``run`` at 1 restarts it, which clears the sample count, the
PFB frame number ``m``, the delay-line position and the overload windows. A
sample is accepted when ``run`` is 1 in the clock in which it is on the port,
from that first clock on.

A fold is put out for every PFB frame from ``m`` = 0. Folds 0 to 22 read delay
line entries that hold no sample of the run. Their values are undefined, and
the sub-band buffer holds every forward job back until they have left it. The
RAM is not cleared for this.

When ``run`` goes to 0, input is discarded from the next clock, and the
samples of an incomplete PFB frame are dropped without a fold. A fold that is
running or waiting is completed and put out, and the front end then stops.
This takes at most one fold (about 800 clocks at the nominal rate) and never
depends on further input. A ``run`` of 1 seen before the front end has stopped
takes effect when it stops. The sequence of stopped, running and draining
states is the module ``gdc_run_control``, which the transmitter's synthesis
bank also instantiates.

1.7 Input Overflow
------------------

A sample that arrives while the front end runs and finds the input FIFO full
is dropped. It sets ``overflow_flag`` and increments ``overflow_count``, which
saturates at 65,535. An event of kind ``EVENT_INPUT_OVERFLOW`` is posted when
the flag rises, with the count at that moment in info bits 15:0.
``overflow_clear`` clears the flag and the count, and a drop in the same clock
wins over the clear. Dropped samples are not numbered, so the fold sees the
accepted samples only.

1.8 Overload Detection
----------------------

The detector applies the rule of the design description, section 9.1, to the
accepted samples. It registers the compare of each sample against
``threshold`` and ``-threshold``, counts hits and positions of the current
window, and keeps the overload bits of the last ``OVERLOAD_SLOTS`` (4) PFB
frames, indexed by the frame number modulo 4. The bit of a frame is cleared by
its first sample and read by its fold. The configuration values are taken as
static while the front end runs.

The front end also counts overloaded windows (``OVERLOAD_COUNT_W`` bits,
saturating, cleared only by reset) for the information field of the event.
``overload_flag`` is the sticky flag of section 9.1, cleared by
``overload_clear``. An event of kind ``EVENT_ADC_OVERLOAD`` is posted when the
flag rises.

Both events leave through one event port. A drop and a hit come from different
input clocks, and both paths have the same depth, so the two events never
meet.

1.9 Coefficient Access
----------------------

``coef_access`` takes ``index`` 0 to 3,071 and the coefficient in the low
``PFB_COEF_W`` bits of ``wdata``. A read returns the coefficient in the low
``PFB_COEF_W`` bits of ``rdata`` with the upper bits 0. Accesses are answered
as below. ``done`` is a one-clock pulse, and a request is taken again only one
clock after its ``done``.

=====================================  =========================================
Condition                              Answer
=====================================  =========================================
``run`` is 1                           ``done`` with ``error`` in the next clock, no effect
``index`` 3,072 or more                ``done`` with ``error`` in the next clock, no effect
``run`` is 0, front end not stopped    Waits until the front end has stopped
Write while stopped                    ``done`` in the next clock
Read while stopped                     ``done`` four clocks after the request
=====================================  =========================================

2 Sub-Band Frame Buffer
=======================

2.1 Structure
-------------

The buffer takes the 256-point transform output in natural order (``index`` =
sub-band ``k``, tag ``fold_tag_t``), negates both parts of odd sub-bands in odd
PFB frames with the saturating ``neg``, and writes every sub-band below
``SUBBANDS`` in every PFB frame. Sub-bands at or above ``SUBBANDS`` (reduced
build) are dropped. A slot timer follows the PFB frames and offers one forward
job per slot to the scheduler. A job that is issued reads 1,024 samples of one
sub-band at one sample per clock while the writes go on.

2.2 Ports
---------

The ports of ``gdc_subband_buffer`` are listed below.

======================  =========  =========================================
Port                    Direction  Function
======================  =========  =========================================
``clk``, ``rst_n``      in         Clock and synchronous active-low reset
``run``                 in         ``CTRL.RUN``
``subband_in``          sink       Transform output (``SUB_W``, index 8 bits, ``fold_tag_t``)
``slot``                timer      Slot starts, issue and done (``gdc_slot_if``)
``job_out``             source     Job stream (``SUB_W``, index 10 bits, ``fwd_tag_t``)
======================  =========  =========================================

2.3 Storage and Banking
-----------------------

Each sub-band is a ring of ``SUB_DEPTH`` = 1,024 samples. A ring slot counter
advances with the ``last`` point of every PFB frame, and frame ``m`` is
written at ring slot ``m mod 1024`` of every sub-band. The ring is split over
two single-port banks of ``SUBBANDS * 512`` words of ``2 * SUB_W`` bits (real
part low). Sample ``(k, slot)`` is in bank ``slot[0] xor k[0]`` at word
``{k, slot[9:1]}``.

A job reads consecutive ring slots of one sub-band, so it alternates between
the banks and leaves each bank free every second clock. The writes of one PFB
frame come in sub-band order and alternate between the banks as well. Each
bank has a write queue of ``SUB_QUEUE_DEPTH`` = 2 entries that writes in
every clock in which the job does not read that bank. Writes to one bank
arrive at most every second clock, except across a frame boundary
(``k`` = 255 to ``k`` = 0 of the next frame), and two entries cover that case.

A full-size bank tiles 64 macros, so each bank is a distributed
``gdc_ram_sp`` (design description, section 6). Its requests are
registered into eight group copies before they reach the macros, and its read
latency is ``ram_read_latency(1)`` = 5 clocks in every build. Reads and
writes pass the same request registers, so their order at the macros is the
order in which the bank takes them.

2.4 Slot Timeline
-----------------

The timeline is counted in PFB frames, never in clocks. When the ``last``
point of PFB frame ``P - 1`` arrives, PFB frame ``P`` begins and the timer
evaluates the counters listed below. A slot starts at ``P`` when its position
in the frame is a multiple of ``SLOT_PFB_FRAMES``, and only while ``run`` is
1.

==================  =======================================  ==========================
Counter             Value at PFB frame ``P``                 Source
==================  =======================================  ==========================
Frame position      ``(P - F0) mod 512``                     ``pfb_frame`` of the tag
Slot ``r``          position / ``SLOT_PFB_FRAMES``           Frame position
Sub-band            ``rev(r)`` on ``log2(SUBBANDS)`` bits    Slot
Frame number ``n``  ``floor((P - F0) / 512)`` mod 256        Counter, -3 at ``P`` = 1
Primed              ``P >= F0``                              Counter of PFB frames
==================  =======================================  ==========================

``F0`` is ``FIRST_PRIMED_PFB_FRAME`` = 1,048. The frame counter and the prime
counter restart with the frame whose tag has ``run_start`` set, so the slot
timeline of every run follows the run's own PFB frame numbers. Slot starts go
out during priming with ``primed`` at 0, and the scheduler must not issue them.

The start pulse carries slot, sub-band, frame number and primed for one clock.
The scheduler answers with ``issue`` in the next clock. The job then begins in
the clock after ``issue``, so it reads its first sample 2 clocks after the
start and its first point leaves 9 clocks after the ``last`` point of PFB
frame ``P - 1`` (measured).

2.5 Forward Jobs
----------------

The job of sub-band ``s`` at PFB frame ``P`` reads ring slots ``P - 1,024`` to
``P - 1`` of ``s``, which hold ``z_s[P - 1024]`` to ``z_s[P - 1]``, oldest
first, one per clock. Its stream carries ``index`` 0 to 1,023 (sample order,
``first`` and ``last`` at the ends) and ``fwd_tag_t`` with sub-band, frame
number and overload. ``done`` is pulsed with the last point.

The overload bit of the job covers PFB frames ``P - 1,047`` to ``P - 1``, as
the design description, section 9.1, requires. It is formed from a saturating
count of the PFB frames since the last overloaded one, which a run start sets
to its limit, and no history is stored.

No sample that a job still needs is overwritten. Sample ``z_s[P + j]`` goes to
the ring slot of ``z_s[P - 1,024 + j]``, which the job reads in its clock
``j``, at most ``j + 3`` clocks after the ``last`` point of PFB frame
``P - 1``. PFB frames reach the buffer at least 768 clocks apart, because each
fold issues for 768 clocks, so ``z_s[P + j]`` arrives no earlier than
``768 j`` clocks after that ``last`` point and always after the read. Even
with frames back to back (a faster source than the chain allows), the write of
``z_0[P]`` meets the read of its slot in the same bank in the same clock, and
the read goes first because a queued write waits while its bank is read. The
write of ``z_s[P - 1]`` is queued before the job starts and reaches its bank
long before the job reads it in clock 1,023. A job never waits for anything
downstream, and a new issue arrives only after the previous job has ended,
because a slot is at least two PFB frames long.

2.6 Priming and Run Stop
------------------------

No slot starts with ``primed`` at 1 before PFB frame ``F0`` of the run, when
the delay line (24 PFB frames) and every ring (1,024 PFB frames) hold valid
samples. When ``run`` goes to 0, no further slot starts, a job in progress
completes, and the PFB frames still arriving are written. The rings are
written for every sub-band in every PFB frame whether or not it is active, so
a sub-band that becomes active later is already primed.

2.7 Scaled Time Base
--------------------

In the formal build (``TIME_SCALED``) the timer counts clocks instead of PFB
frames. A slot starts every ``SLOT_CLOCKS`` clocks while ``run`` is 1, the slot
number steps by one in slot order, the frame number steps at slot 0, and
``primed`` is always 1. An issued job puts out ``FWD_JOB_CLOCKS`` points of
zero data and pulses ``done`` with the last, with the same handshake as the
full build. The sample banks and write queues are left out.

3 Assertions
============

The checkers ``gdc_pfb_checker`` and ``gdc_subband_checker`` are bound into
the two units and hold the properties listed below. The shared modules
``gdc_run_control`` and ``gdc_pfb_coef`` carry their own checkers, which also
check the run sequence and the coefficient access port of the transmitter.

=======================  ====================================================
Unit                     Properties
=======================  ====================================================
``gdc_pfb``              ``tready`` high out of reset and low in reset. No
                         push to a full FIFO and no pop from an empty one. No
                         delay-line write to a bank the lanes read, and none
                         that overwrites a sample of a running or waiting fold.
                         No coefficient access while a fold issues. Every fold
                         issues for exactly ``PFB_MAC_BUDGET`` clocks. Access
                         ``done`` is a pulse that answers a request, and a
                         write succeeds only while stopped. The fold stream
                         runs 0 to 255 with ``first`` and ``last`` in place.
``gdc_subband_buffer``   Input in order 0 to 255 with ``first`` and ``last``.
                         Start is a pulse and only while running. Issue only
                         in the clock after a primed start and while no job
                         runs, and it starts the job. One ``done`` per job,
                         with the last point. No write to a full queue. No
                         write into a ring slot of the running job's sub-band
                         that the job has not yet read. Job stream gapless and
                         in order.
=======================  ====================================================

4 Verification
==============

The unit testbenches compare against the transaction model. ``dv/pfb`` runs
the full build. ``dv/subband`` runs the full build, ``dv/subband_reduced`` the
same tests in the reduced build, and ``dv/subband_formal`` the scaled slot
timer of the formal build. The tests are listed below.

======================  ==================================================================
Test                    Stimulus and check
======================  ==================================================================
``fold_random``         Random samples and full-range coefficients at 7 or 8 clocks per
                        sample. Folds 23 to 39 bit-exact, tags, MAC issue of 768 clocks
``fold_tone``           Tone at -6 dBFS with a windowed-sinc prototype, as above
``overflow_burst``      Burst of 400 back-to-back samples during a fold. Flag, count,
                        one event, clear, and a bit-exact run after a restart
``overload``            Tone peaks and ``tuser`` hits against a reference detector in the
                        testbench. Overload bit of every fold, flag, event, window count,
                        and a clear in the clock of an overloaded sample, which is lost
``run_restart``         Stop inside PFB frame 7 gives folds 0 to 6 only, input while
                        stopped is ignored, and a restart is bit-exact from frame 0
``coef_refused``        Write and read refused while running, with no effect on the folds,
                        index 3,072 refused, read back and rewrite while stopped
``long_run``            1,044 PFB frames, across two wraps of the 9-bit frame number.
                        Tags of every fold, ``run_start`` on fold 0 only
``reset_traffic``       Reset during a fold with input arriving. ``tready`` low in reset,
                        an access in the first clock after it, no output without RUN,
                        then a bit-exact run (front end). Reset during a job, no job or
                        start afterwards without RUN, then priming and exact jobs
                        (sub-band buffer)
``forward_jobs``        Random sub-band samples (with the most negative code in odd
                        frames), stub scheduler issuing nine sub-bands. Every slot start,
                        job contents bit-exact, overload at both edges of a job's 1,047
                        PFB frames of input, start delay at most one PFB frame
``stream_gaps``         As above with idle clocks in the input and varying frame spacing
``min_spacing``         As above at the shortest frame spacing that the slot allows
``run_stop``            Stop during the fourth job, which completes, no start while
                        stopped, and priming again after a restart
``scaled_slots``        Formal build. A start every ``SLOT_CLOCKS`` clocks in slot order,
                        frame number, jobs of ``FWD_JOB_CLOCKS`` points, no start after
                        RUN falls
======================  ==================================================================
