.. ============================================================================
.. tx_pfb.rst : polyphase synthesis bank of the transmitter
.. ============================================================================

===========================
Synthesis Bank
===========================

The synthesis bank ``gdc_tx_pfb`` makes the transmitter's output. For every
PFB frame it takes one sample of each of the 256 sub-bands, runs them through
its own 256-point inverse transform, and forms 128 output samples as the
weighted sum of the last 24 transform outputs, following sections 1 and 10 of
the Transmitter Datapath Arithmetic. The samples pass through the output scale
and an output FIFO of ``TX_OUT_FIFO_DEPTH`` samples to ``m_axis``. The bank
also keeps the time base of the whole transmitter, because every slot and
frame is counted in the PFB frames that it makes.

1 Structure
===========

The path of one PFB frame through the bank is shown below.

.. code-block:: text

   run, FIFO level, lanes -> tick P on the timeline
   subband_in (256 samples of P) -> gdc_fft 256-point inverse -> write holds
     -> history, 8 banks x 26 slots -> 4 MAC lanes <- prototype, 4 banks
     -> requantize, scale, clip -> output FIFO -> m_axis

The bank is split into the submodules listed below.

========================  ==============================================================
Module                    Function
========================  ==============================================================
``gdc_tx_pfb``            Timeline, MAC sequencer, requantization, errors
``gdc_run_control``       Run, drain and stop sequence, shared with the receiver
``gdc_tx_pfb_history``    Transform history in eight banks, write holds, valid bits
``gdc_pfb_coef``          Prototype banks and access port of the receiver, read signed
``gdc_tx_pfb_lane``       Complex-by-real MAC lane with split products and sums
``gdc_stream_fifo``       Output FIFO with its read-ahead buffer and stream register
``gdc_fft``               256-point inverse instance (FFT Engine)
========================  ==============================================================

The transform instance has the parameters given in the next table.

=================  ===================
Parameter          Value
=================  ===================
``POINTS``         256
``INVERSE``        1
``W_IN``           ``TX_SUB_W``
``W``              ``TX_FFT256_W``
``W_OUT``          ``TX_HIST_W``
``OUT_SHIFT``      ``TX_HIST_SHIFT``
``SHIFTS``         ``TX_FFT256_SHIFTS``
``NATURAL_ORDER``  1
=================  ===================

The memories of the bank are listed below. Each goes through a RAM wrapper
with a read latency of ``RAM_READ_LATENCY`` clocks, besides the RAM of the
transform instance itself.

================  ===========================  ================  ==========================
Memory            Organization                 Wrapper           Content
================  ===========================  ================  ==========================
History           8 banks of 832 x 40          ``gdc_ram_sp``    ``V_P[b]`` as ``{im, re}``
Prototype         4 banks of 768 x 18          ``gdc_ram_sp``    Tap ``g[i]``
Output FIFO       512 x 33                     ``gdc_ram_1r1w``  ``{clip, Q, I}``
================  ===========================  ================  ==========================

2 Ports
=======

The ports of ``gdc_tx_pfb`` are listed below. The register file drives
``run``, ``out_scale`` and the two clear pulses, and counts the two pulse
outputs.

======================  =========  ================================================
Port                    Direction  Function
======================  =========  ================================================
``clk``, ``rst_n``      in         Clock and synchronous active-low reset
``run``                 in         ``CTRL.RUN``
``out_scale``           in         ``OUT_SCALE``, unsigned ``TX_SCALE_W`` bits
``timeline``            bank       PFB frame ticks (``gdc_tx_timeline_if``)
``subband_in``          sink       Sub-band samples (``TX_SUB_W``, index 8 bits)
``coef_access``         completer  ``PFB_COEF`` indirect access
``m_axis_tvalid``       out        Output sample valid
``m_axis_tready``       in         Consumer ready
``m_axis_tdata[31:0]``  out        Q in 31:16, I in 15:0
``m_axis_tuser[0]``     out        Sample clipped
``clip_pulse``          out        One clock per clipped sample
``clip_flag``           out        Sticky clip flag
``clip_clear``          in         Clears the clip flag
``underflow_pulse``     out        One clock per underflow clock
``underflow_flag``      out        Sticky underflow flag
``underflow_clear``     in         Clears the underflow flag
``event_out``           source     Clip and underflow events
======================  =========  ================================================

3 Timeline and Run Control
==========================

3.1 Ticks
---------

The bank is stopped after reset. The first clock in which a stopped bank sees
``run`` at 1 restarts it: the PFB frame count ``P`` returns to 0, every
history slot becomes invalid, and the slot pointers return to slot 0. From the
next clock the bank starts PFB frame ``P`` in every clock in which all of the
following hold:

* ``run`` is 1 and the bank has not seen it fall,
* at least ``TX_PFB_FRAME_CLOCKS`` (768) clocks have passed since the
  previous tick,
* the FIFO level (section 7.2) is at most ``TX_OUT_FIFO_DEPTH - 128``,
* at most two ticked PFB frames have not finished their MAC pass
  (section 5.3), and
* the sub-band stream of the previous tick has ended with its ``last`` sample.

The spacing is counted within a run, and reset and restart clear it. The
first PFB frame of a run therefore starts in the clock after the restart
whenever the FIFO level allows it, whatever the time since the last tick
before the stop or reset.

Starting a PFB frame raises ``timeline.tick`` for one clock in the next clock,
with ``pfb_frame`` = ``P mod 512`` and ``frame`` = ``floor(P / 512) mod 256``.
Both fields hold their values until the next tick. ``timeline.running`` is 1
from the clock after the restart up to and including the clock in which
``run`` falls, and every tick comes while it is 1. A follower therefore sees a new run as a rise
of ``running`` followed by a tick with ``P`` = 0.

The spacing keeps the read position of the sub-band buffer, and every deadline
counted in PFB frames, from advancing faster than one PFB frame per MAC pass,
even when room in the FIFO appears in a burst. The last condition keeps one
sub-band stream outstanding at a time, so the sub-band buffer never has to
queue ticks.

3.2 Stop
--------

When ``run`` goes to 0 no PFB frame is started from that clock on. Every PFB
frame already ticked (at most three) still receives its sub-band stream, is
transformed, runs its MAC pass and is written to the FIFO, and the bank then
stops. The FIFO drains to the consumer independently of the stop. A ``run`` of
1 seen before the bank has stopped takes effect when it stops, with ``P`` = 0
and an empty history. With a sender that streams promptly the stop ends within
one transform (about 800 clocks) and three MAC passes after ``run`` falls.

4 Sub-Band Input and Transform
==============================

4.1 Stream
----------

After each tick the sub-band buffer sends the 256 samples of PFB frame ``P`` on
``subband_in`` in sub-band order, ``index`` 0 to 255, with ``first`` on
sub-band 0 and ``last`` on sub-band 255, with any gaps. The samples must
already carry the ``(-1)^m`` rotation of section 9 of the Transmitter Datapath
Arithmetic. The tag is not used. A sample that arrives while no stream is
expected is not taken, and the checker flags it.

The samples go straight into the transform instance, which puts out
``V_P[b]``, ``b`` = 0 to 255, in natural order as 256 consecutive points.
Its last point leaves 548 clocks after the last input sample (FFT Engine,
section 5). Transforms of consecutive PFB frames may overlap inside the
engine.

4.2 History Slots
-----------------

The history holds 26 slots of 256 entries. Transform ``V_P`` is written to
slot ``P mod 26``, and the MAC pass of PFB frame ``P`` reads the slots of
``V_P`` to ``V_(P-23)``. The two slots beyond the 24 that a pass reads take the
transforms of the next two PFB frames while the pass runs, so the transform of
the next PFB frame overlaps the MACs of the current one.

No slot that a pass reads is overwritten. ``V_F`` replaces ``V_(F-26)``, which
only the passes of PFB frames ``F - 26`` to ``F - 3`` read, and PFB frame
``F`` is ticked only after the pass of ``F - 3`` has ended. During the pass of
``P`` a transform being written is that of ``P + 1`` or ``P + 2``.

Each slot has a valid bit, cleared by reset and by the restart. A slot becomes
valid when the last bin of its transform has reached its bank, and an entry of
a slot that is not valid reads as zero at the lane input. In the pass of ``P``
a slot ``(P - t) mod 26`` with ``P - t < 0`` is one of slots ``P + 3`` to 25,
which no transform of the run has written yet, so the first 23 PFB frames of a
run see zeros for the frames before ``P`` = 0, as section 10 of the
Transmitter Datapath Arithmetic requires. Neither reset nor a restart writes
the RAM.

4.3 History Banking
-------------------

Bin ``b`` of a slot is stored in bank ``b mod 8`` at row
``32 slot + floor(b / 8)``. The MAC schedule of section 5 reads banks 0 to 3
in phase 0 and banks 4 to 7 in phase 1, so each bank is free in one clock of
two. Every bin coming out of the transform is placed in its bank's write hold
and written in the first clock in which the bank is free, at most one clock
later. The next bin for the same bank comes eight clocks later, so one hold per
bank is enough. The slot turns valid two clocks after its last bin is held.

5 MAC Schedule
==============

5.1 Order
---------

The 128 outputs are formed in 16 groups of eight, ``r`` = ``8g`` to
``8g + 7``. A group takes 48 clocks, one clock of phase 0 and one of phase 1
for each tap ``t`` = 0 to 23. In phase ``p`` lane ``l`` works on output
``r = 8g + 4p + l`` and needs ``g[r + 128t]`` and
``V_(P-t)[(r + 128t) mod 256]``. The history bin is ``r + 128 (t mod 2)``, so
it lies in bank ``4p + l`` at row ``16 (t mod 2) + g`` of the slot of
``P - t``. The prototype tap lies in bank ``l`` at row ``32t + 2g + p``
(section 8). The four lanes share one history address and one prototype
address, and each lane reads its own bank. The banks used in each phase are
shown below.

=====  ================  =================  ==========================
Phase  History banks     History banks      Lane ``l`` reads history
       read              free for writes    bank
=====  ================  =================  ==========================
0      0, 1, 2, 3        4, 5, 6, 7         ``l``
1      4, 5, 6, 7        0, 1, 2, 3         ``4 + l``
=====  ================  =================  ==========================

5.2 Lanes
---------

A lane registers its operands, forms the products of the real and imaginary
history parts with the tap (``TX_HIST_W + TX_PFB_COEF_W`` bits) as two partial
products of the tap with the upper and lower halves of the part, joins them in
the next stage, and accumulates in the stage after that. The tap is held once
for each of the four partial products, the valid flag once for each of the
two products and the first flag once for each half of each sum, in registers
with the ``keep`` attribute, so that synthesis does not merge the copies into
one register of large fan-out. It holds the sums of its phase-0 and phase-1
outputs in two registers that swap every clock, so one adder serves both
outputs and each closes its loop every second clock. The sums are exact in
``TX_BANK_ACC_W`` bits. The adder is split into a lower and an upper half with
no carry between them. The newest sum keeps the carry of its lower half, which
is added into the upper half as the sum moves to the older register and where
the newest sum is read, so the sums read out are the same in every clock. At
the end of a group the eight sums are captured, and the next eight clocks put
them out in the order ``r`` = ``8g`` to ``8g + 7``.

5.3 Budget
----------

A pass issues one read of four history banks and of all four prototype banks
in each of 768 consecutive clocks, which is the 3,072 products of one PFB
frame on four lanes. A pass starts once the transform of its PFB frame is
valid in the history and the previous pass has issued its last read, with no
idle clock between passes. The pass of PFB frame ``P`` ends when it has issued
its last read, and this is the point that the tick rule of section 3.1 counts.

6 Requantization and Clipping
=============================

Each output passes a six-stage pipeline that forms

``w = rq(acc, TX_BANK_SHIFT, TX_BANK_W)`` and
``out = rq(w * SCALE, TX_SCALE_SHIFT, TX_OUT_W)``

for both parts. The stages are the selection of the sum, the rounding add, the
saturation to ``TX_BANK_W`` bits, the products of ``SCALE`` with the upper
and lower halves of each part, the second rounding add, which also joins the
two products, and the saturation to ``TX_OUT_W`` bits. The scale is held in
four kept registers, one for each product, to cut the fan-out of each. A
sample is clipped
when any of its four saturations changes its value, and the clip bit is
stored with it in the FIFO and put out on ``m_axis_tuser[0]``.

``SCALE`` is the value of ``out_scale`` in the clock in which the bank starts
the PFB frame, one clock before its tick on the timeline, so a change of
``OUT_SCALE`` takes effect at the next PFB frame that the bank starts. The
scales of up to four started PFB frames are kept in a table of registers and
follow the samples of their frame through the pipeline.

7 Output FIFO and Flow Control
==============================

7.1 FIFO
--------

Samples are written into a RAM of ``TX_OUT_FIFO_DEPTH`` = 512 words through
``gdc_ram_1r1w``, which takes one write and one read per clock. The RAM is
read ahead into a buffer of eight samples in flops, from which the stream
register is loaded whenever it is empty or taken. A sample written into an
empty FIFO is offered on ``m_axis`` 6 clocks later, and from then on the FIFO
puts out one sample per clock while it holds samples.

``m_axis_tvalid`` is the stream register gated with ``rst_n``, so it is low in
every clock in which reset is asserted, and no transfer is offered before the
first clock after reset. ``m_axis_tdata`` and ``m_axis_tuser`` hold their
values while ``m_axis_tvalid`` is high and ``m_axis_tready`` is low. Reset
empties the FIFO.

7.2 Level and Room
------------------

The FIFO level counts the samples of every ticked PFB frame from its tick,
whether or not they have been written yet, and each sample taken on
``m_axis`` lowers it by one. A tick needs a level of at most 384, so the 128
samples of every ticked PFB frame always fit and the FIFO never overflows.
The consumer thus paces the bank through the level. With a consumer at the
nominal rate of one sample per 7.5 clocks the bank stays up to four PFB frames
ahead of it.

7.3 Underflow
-------------

A clock is an underflow clock when ``m_axis_tready`` is high, the FIFO holds
no sample (none written and not yet taken, wherever it is in the FIFO), the
bank is running with ``run`` at 1, and the last sample of PFB frame 0 of the
run has been written to the FIFO. A sample on its way from the RAM to the
stream register is held, so the 6-clock path of section 7.1 causes no
underflow. Every underflow clock gives one clock of ``underflow_pulse`` and
sets ``underflow_flag``.

8 Coefficient Access
====================

Tap ``i`` of the prototype is stored in bank ``i mod 4`` at row
``floor(i / 4)``. ``coef_access`` takes ``index`` 0 to 3,071 and the tap in
the low ``TX_PFB_COEF_W`` bits of ``wdata``. A read returns the tap in bits
17:0 of ``rdata``, sign-extended to 32 bits. Accesses are answered as below.
``done`` is a one-clock pulse, and a request is taken again only one clock
after its ``done``.

=====================================  =========================================
Condition                              Answer
=====================================  =========================================
``run`` is 1                           ``done`` with ``error`` in the next clock, no effect
``index`` 3,072 or more                ``done`` with ``error`` in the next clock, no effect
``run`` is 0, bank not stopped         Waits until the bank has stopped
Write while stopped                    ``done`` in the next clock
Read while stopped                     ``done`` four clocks after the request
=====================================  =========================================

A request in the first clock after reset finds the bank stopped and is served.
Reset does not clear the prototype.

9 Errors and Events
===================

``clip_pulse`` is high for one clock for every clipped sample, in the clock
after it is written to the FIFO. ``clip_flag`` is set by a clipped sample and
cleared by ``clip_clear``, and a clipped sample in the clock of the clear
wins, so the flag stays set. ``underflow_flag`` and ``underflow_clear`` behave
in the same way for underflow clocks.

An event is posted on ``event_out`` when a flag rises, with the kind given
below and info 0. The event leaves 2 clocks after the clipped sample is
written or the underflow clock. When both flags rise in the same clock the
clip event goes first and the underflow event follows one clock later, so at
most one event leaves per clock.

==============  ==========================
Flag            Event kind
==============  ==========================
Clip            ``TX_EVENT_CLIP`` (8)
Underflow       ``TX_EVENT_UNDERFLOW`` (9)
==============  ==========================

10 Timing
=========

The timing of the bank is given below, in clocks. The latencies assume that
the sub-band stream starts in the clock after the tick and has no gaps, and
that the MAC lanes are free when the transform is complete. With a later or
slower stream every latency from the tick grows by the delay of the stream's
last sample.

=========================================================  ======
Quantity                                                   Clocks
=========================================================  ======
MAC pass of one PFB frame                                  768
Shortest PFB frame, tick to tick                           768
Tick to the first sample written to the FIFO (measured)    869
Last sub-band sample to the first sample written           613
First to last sample of a PFB frame written                727
First sample written to first offered on ``m_axis``        6
PFB frame at the nominal consumer rate                     960
=========================================================  ======

Ticks are 768 clocks apart while the consumer keeps room in the FIFO and every
sub-band stream ends within 766 clocks of its tick (measured with a consumer
that is always ready). The pass of a PFB frame starts 552 clocks after the
last sample of its stream, or when the pass before it ends if that is later.

11 Assertions
=============

The checker ``gdc_tx_pfb_checker`` is bound into the bank and holds the
properties listed below.

=====================  ===============================================================
Group                  Properties
=====================  ===============================================================
Timeline               Tick numbers count from 0 at each restart, a tick comes only
                       while running, at least 768 clocks after the one before,
                       with room in the FIFO, with no stream outstanding and with
                       at most two PFB frames open. A stopped
                       bank has no open PFB frame and no pass issuing.
Sub-band stream        No sample outside an expected stream, index 0 to 255 in order
                       with ``first`` and ``last`` in place.
History                A transform written during a pass lands one or two slots
                       ahead of the newest slot that the pass reads. A bin never
                       finds its bank's hold full and blocked. A pass starts only
                       with its transform valid. Every pass issues for exactly 768
                       clocks.
Output                 ``m_axis_tvalid`` low in reset. Data held while stalled. No
                       write into a full FIFO RAM, no overflow of the read-ahead
                       buffer, held samples never above the level and the level
                       never above 512.
Errors                 Events of kinds 8 and 9 only, with info 0. A rising flag
                       posts its event. No underflow without ``run``.
Coefficient access     ``done`` answers a request and accesses are served only while
                       stopped.
=====================  ===============================================================

The shared modules carry their own checkers. ``gdc_pfb_coef_checker`` holds
that a request while running or out of range is refused in the next clock and
that a read answers ``RAM_READ_LATENCY + 1`` clocks after service.
``gdc_run_control_checker`` holds the run, drain and stop sequence, and
``gdc_stream_fifo_checker`` holds that every sample taken in and not yet given
out is in exactly one stage of the output FIFO.

12 Verification
===============

The unit testbench ``dv/tx_pfb`` compares the samples on ``m_axis`` bit for
bit, with the clip bit, against the transaction model's synthesis bank, and
counts the ticks, samples, pulses and events. Every test checks the tick
numbers and the 768-clock spacing of ticks. The sub-band sender starts each
stream up to 24 clocks after its tick with idle clocks in between, and the
consumer pulls at the nominal rate unless the test says otherwise. The tests
are listed below.

======================  ==================================================================
Test                    Stimulus and check
======================  ==================================================================
``bank_random``         Random sub-band samples with one full-range PFB frame and a
                        random full-range prototype. 44 PFB frames bit-exact, clip
                        pulses equal to the model's clipped samples, no underflow
``bank_tone``           Tone in sub-band 5 through the lowpass prototype, as above
``clip_scale``          Largest output scale. Clipped samples, flag, one event, a clear
                        while stopped and one while clipping, each giving a new event
``scale_change``        Output scale raised into clipping right after the tick of PFB
                        frame 19. Frames 0 to 19 at unity and 20 on at the new scale,
                        bit-exact
``consumer_jitter``     Consumer with random stalls of up to 60 clocks and a sender with
                        half of its clocks idle. Bit-exact and no underflow
``underflow_fast``      Consumer always ready. No underflow before PFB frame 0 is out,
                        then flag and one event. A clear while a paced consumer lets
                        the FIFO fill, a second event once the fast consumer returns,
                        none after RUN falls, and every sample bit-exact
``run_restart``         Four runs, one after a drain, one after RUN low for one clock in
                        mid-run, with a different data set, each bit-exact from PFB
                        frame 0 (history cleared) and the ticks counted from 0
``coef_refused``        Index 3,072 refused, sign extension of a read, accesses refused
                        in the first clock of RUN and while running, an access after RUN
                        falls served only when the bank has stopped
``reset_traffic``       Reset in mid-frame, ``m_axis_tvalid`` low in reset, a read in
                        the first clock after it, then a bit-exact run from PFB frame 0
``long_run``            520 PFB frames across the 512 boundary of ``pfb_frame``, consumer
                        always ready, every PFB frame 768 clocks once settled
======================  ==================================================================
