.. ============================================================================
.. specification.rst : design description of the receiver
.. ============================================================================

==============================
Geelong-DDC Design Description
==============================

1 Overview
==========

Geelong-DDC is a channelizing receiver for narrowband PSK channels. It takes
51.2 Msample/s of complex baseband on an AXI4-Stream input and delivers soft
symbols for up to 2,048 channels of 6.25 to 25 kbaud as 64-bit records on an
AXI4-Stream output. It runs on one 384 MHz clock (``clk``) with one
synchronous active-low reset (``rst_n``), which gives 7.5 clocks per input
sample. Software configures it through an APB4 completer and is notified
through one level interrupt.

The signal chain is shown below.

::

   AXI4-S in -> polyphase front end -> 256-point FFT -> sub-band frame buffer
     -> 1,024-point FFT -> spectrum pool and bin selector -> 128-point IFFT
     -> channel conditioning -> symbol engine (AGC, timing, carrier)
     -> output formatter -> AXI4-S out
   APB4 <-> register file <-> scheduler and context manager

A 2x-oversampled polyphase filter bank splits the band into 256 sub-bands on
a 200 kHz raster, each at 400 ksample/s. Each active sub-band is transformed
by 1,024-point overlap-save transforms at 50% overlap, which gives bins of
390.625 Hz. Each channel takes a window of 128 bins around its centre,
multiplies it by a real zero-phase matched-filter profile, and returns to the
time domain through a 128-point inverse transform at 50 ksample/s. The
channel back end mixes out the residual frequency, decimates with up to two
half-band stages, and recovers gain, timing and carrier per channel.

The ports and registers are specified in the interface section. The exact
arithmetic of the chain is given in the datapath section and in the sections
of the units.

2 Time Structure
================

All frame timing is counted in input samples, never in clocks, so a source
whose rate differs slightly from nominal keeps every unit in step. Three time
units govern the design.

The table gives their lengths in the full build.

===========  ============================  =========================================
Unit         Length                        Meaning
===========  ============================  =========================================
PFB frame    128 input samples (960 clk)   One fold and one 256-point transform
Slot         2 PFB frames (1,920 clk)      One sub-band's turn for a forward job
Frame        512 PFB frames (1.28 ms)      512 new samples per sub-band, one
                                           overlap-save step
===========  ============================  =========================================

Sub-band frames are staggered. Sub-band ``s`` closes its frame in slot
``rev(s)``, where ``rev`` reverses the ``log2(SUBBANDS)`` bits of the sub-band
number. At most one forward job starts per slot, so the 1,024-point engine
never queues, and neighbouring sub-bands fall in distant slots. The frame
boundary is the start of slot 0. Every job carries the frame number of its
sub-band frame.

The stagger lets each sub-band live in exactly 1,024 samples of buffer. A
forward job starts at its slot, reads the oldest sample first and stays ahead
of the writes of the following PFB frames. It never waits for anything
downstream.

3 Units and Budgets
===================

The table gives each unit, its module and the budget that it meets at full
load (256 active sub-bands and 2,048 channels at the nominal input rate).

==================================  ========================  ===================================
Unit                                Module                    Budget
==================================  ========================  ===================================
Polyphase front end                 ``gdc_pfb``               3,072 MACs in 768 of 960 clocks
FFT engine (three instances)        ``gdc_fft``               One point per clock
Sub-band frame buffer               ``gdc_subband_buffer``    One read per clock during a job
Spectrum pool and bin selector      ``gdc_spectrum_select``   One bin per clock
Scheduler and context manager       ``gdc_scheduler``         One channel job per 128 clocks
Channel conditioning                ``gdc_condition``         One job per 128 clocks
Symbol engine                       ``gdc_symbol_engine``     16 interleaved slots
Output formatter and event queue    ``gdc_output``            One record per clock in and out
APB4 register file                  ``gdc_regs``
==================================  ========================  ===================================

The 1,024-point and 128-point engines each run 204.8 M points/s at full load,
which is 53% of one point per clock. The back end runs 102.4 M samples/s on
average.

4 Scheduling, Plans and Commit
==============================

4.1 Plans
---------

The scheduler holds a shadow table of channel entries, written through the
CHAN registers, and two plan buffers. A plan holds a copy of every entry, a
job list of channel numbers sorted by sub-band and stable in channel number,
and a sub-band index with the start and count of each sub-band's range in the
job list. The scheduler finds the channels of a sub-band through the index,
with no search.

4.2 Commit
----------

A write of 1 to COMMIT starts a build into the free plan buffer. The builder
walks the shadow table once to count channels per sub-band, forms the prefix
sums, and walks it again to fill the job list and copy the entries. It marks
each channel whose entry differs from the active plan, or from an all-disabled
plan when none is active, as changed. A build that passes its checks becomes
active at the first frame boundary after it completes, and an event is posted
then. While ``CTRL.RUN`` is 0 and no job is in flight, it becomes active as
soon as the build completes. A built plan that still waits for its boundary
when ``CTRL.RUN`` falls becomes active once no job is in flight, as applied at
once. A failed check rejects the commit, leaves the active plan unchanged,
records the reason and the first offending channel, and posts an event. While
a commit is pending, writes to the shadow table and to COMMIT complete with
``PSLVERR`` and have no effect. A commit is applied or rejected within three
frames while ``CTRL.RUN`` is 1.

4.3 Admission
-------------

Every field must be in range and every sub-band must lie below ``SUBBANDS``.
A plan whose fields are in range then passes the load check, which runs as
part of the build, after the count walk, on the number of enabled channels in
each sub-band. The check runs the inverse-transform job queue of the new plan
twice around the frame, in slot order, against the pool of ``SPEC_POOL``
spectra. Each spectrum claims a pool buffer a fixed time after its slot
starts, its walk starts when the spectrum is complete and the previous walk
has ended, each job takes a fixed number of clocks, and the buffer is released
when the walk ends. A claim that finds every buffer held is an overrun, and
the first overrun in check order rejects the commit with reason 5
(``REJECT_LOAD``) and the first channel of the overrunning sub-band's job
list. Every latency of the check is a package constant, set early or late of
the RTL so that a plan the check admits never overruns.

The check also runs the queue across the switch. It starts from the backlog
and held pool buffers that the active plan leaves at the end of its frames,
which the scheduler keeps from the check that admitted it, plus a retry margin
``H`` when the commit moves a channel to another sub-band. It starts idle when
no plan is active or when ``CTRL.RUN`` is 0. Two plans that each pass alone
can therefore still be rejected. For example, a plan with 32 channels in each
of slots 252 to 255 followed by a plan with 32 channels in each of slots 0 to
3, both with one channel in slot 4, would drop the forward job of slot 2 at
the switch, and the second commit is rejected.

The check admits every plan of 8 channels per sub-band, the contiguous
12.5 kHz raster (16 channels in each of 128 consecutive sub-bands) and the
6.25 kHz raster (32 channels in each of 64 consecutive sub-bands). Its exact
rule, its constants with their reasons and the engine budgets that need no
check are given in the scheduler description (Channel Scheduler and Context
Manager, section 4.4).

4.4 Epochs
----------

A plan is active from a frame number onward. Every forward job and channel job
uses the plan of its own frame number, so a job of the last slots of frame
``n - 1`` that issues after the boundary still reads the old plan. The old
plan buffer is released on the slot timeline, once the last slot of frame
``n - 1`` has passed and every spectrum of that frame has been fully read. A
slot with no forward job (inactive sub-band, priming, ``CTRL.RUN`` at 0, or a
dropped job) counts as ended. A new build can start only after the release. A
commit therefore switches every changed channel at one frame boundary, and
unchanged channels see identical entries and keep their contexts.

4.5 Restart
-----------

At activation, a restart-pending bit is set for every channel that the build
marked changed. The bit is copied into the descriptor of that channel's next
job whose frame number is at or after the activation frame, and cleared at
that issue. A late job of the old plan therefore never consumes it, and a
change restarts a channel exactly once even when its first job of the new plan
is skipped. When ``CTRL.RUN`` goes from 0 to 1, the bit is set for every
enabled channel of the active plan, because the contexts no longer match the
signal after the gap.

4.6 Job Issue and Flow Control
------------------------------

At each slot the scheduler reads the sub-band index of the plan of that frame
and starts a forward job if the sub-band has channels. When the spectrum is
complete, it walks the sub-band's job-list range and issues one channel job
per channel, with a descriptor that carries everything later stages need
(channel, frame number, spectrum buffer, bin offset, profile, fine frequency,
half-band count, rate step, modulation, restart, overload). Within a frame the
job order is slot order, then job-list order, except for a retried channel.

Streams from the sub-band buffer to the symbol engine have no backpressure
once a job starts. The scheduler issues a channel job only when it holds a
credit for a free symbol-engine slot, and never for a channel whose previous
job is still in flight. Such a channel is passed over and retried after the
rest of the sub-band's list. If no pool buffer is free when a forward job's
output needs one, the job is dropped, the sub-band's channels get no job in
that frame, and an overrun event is posted.

5 Contexts and Status
=====================

The context manager holds three memories per channel: the conditioning
context (NCO phase and half-band histories), the symbol context (AGC, timing
and carrier state, sequence number) and the status (lock bits, AGC gain in
log2, frequency error, dropped-symbol count). A job with the restart bit
initializes the contexts instead of loading them and restarts the sequence
number. Because a channel has at most one job in flight, a context is never
read before its previous write-back.

A STATUS read returns the values stored at the end of the channel's latest
completed job. It returns zero for a channel that is disabled, and for a
changed channel from the activation of its new entry until its first job
under that entry has stored status, so that firmware never sees the lock of an
old configuration.

6 Memories
==========

Every array over 4,096 bits goes through the RAM wrapper ``gdc_ram_sp`` (or
``gdc_ram_1r1w`` where a register-file macro fits). For synthesis the wrapper
tiles the array onto the ASAP7 fakeram macros, which have one port and no
write mask. A macro output passes only through a register before the tile
multiplexer, and a wrapper has a read latency of ``RAM_READ_LATENCY`` (3)
clocks.

A tiling of more than ``RAM_GROUP_MACROS`` (8) macros is built with the
``DISTRIBUTED`` parameter of ``gdc_ram_sp``. The macro rows are then split
into groups of at most 8 macros, the address, write data and enables are
registered into a copy of their own for each group, and the read multiplexer
becomes a registered tree of one 8-way stage per group and one across the
groups. This adds ``RAM_DISTRIBUTION_STAGES`` (2) clocks, and the user takes
its latency from ``ram_read_latency(DISTRIBUTED)`` in ``gdc_pkg``. The
behavioural model of the wrapper, used in simulation and formal proofs, has
the same latency as the tiling for the same parameters, and a unit testbench
compares both against a reference at that latency with the macro models of
the testbench.

The table lists the large memories of the full build and the macros that one
wrapper instance tiles there. Only the sub-band buffer banks tile more than 8
macros, so they alone are distributed.

=====================================  ==========================  ===========================  ==================
Memory                                 Full build                  Reduced build                Macros, full build
=====================================  ==========================  ===========================  ==================
PFB delay line and coefficients        3,200 x 32, 3,072 x 14      same                         2 and 3 per bank
Sub-band buffer                        256 x 1,024 x 36            32 sub-bands                 64 per bank
Spectrum pool                          4 x 1,024 x 46              same                         8 per buffer
Profiles                               8 x 128 x 13                same                         4
Plans, job lists, shadow table         2,048 entries each          256 entries                  2 at most
Contexts and status                    2,048 channels              256 channels                 4 per bank
Symbol-engine sample buffers           16 x 64 x 48                same                         8
Record FIFO                            4,096 x 64                  same                         4
FFT delay FIFOs and reorder banks      1,024-point first stage     same                         4 at most
=====================================  ==========================  ===========================  ==================

7 Reset and Run Control
=======================

Reset clears all control state but no RAM content, and nothing relies on RAM
content written before the reset. After reset there is no active plan, both
plan buffers are free, ``CTRL.RUN`` is 0, the shadow table reads as all
channels disabled, STATUS reads as zero, and the front end accepts and
discards input. No port accepts a transfer while the logic behind it is in
reset: ``s_axis_tready`` and ``pready`` are low and ``m_axis_tvalid`` is low.

When ``CTRL.RUN`` goes from 1 to 0, the front end stops taking samples at
once. A fold that has started completes, and the samples of the unfinished PFB
frame are discarded, so the stop never waits on the input. Jobs already issued
complete, including every channel job of their spectra, and no new forward job
starts. When it goes from 0 to 1, the front end primes. No forward job is
issued until the delay line (24 PFB frames) and then every sub-band buffer
(1,024 PFB frames) hold valid samples. The sub-band buffer is written for every
sub-band in every PFB frame, active or not, so a sub-band that becomes active
later is already primed.

8 Builds
========

Three parameterizations are built from the same RTL, selected by a define.

=========  ============  ==========  ==========  ==================================
Build      Define        Sub-bands   Channels    Use
=========  ============  ==========  ==========  ==================================
Full       (none)        256         2,048       Simulation, ``make synth``
Reduced    GDC_REDUCED   32          256         ``make pnr``
Formal     GDC_FORMAL    4           8           Proofs, with a scaled time base
=========  ============  ==========  ==========  ==================================

In a reduced build a channel may use sub-bands 0 to ``SUBBANDS - 1`` only. The
front end and its 256-point transform are the same in every build. The formal
build scales its time base down (a slot of 30 clocks, engine latencies and job
lengths in the full build's ratios) and takes priming as done.

9 Overload and Output Errors
============================

9.1 ADC Overload
----------------

The front end marks every PFB frame with an overload bit. Frame ``m`` of a run
holds the accepted input samples ``128 m`` to ``128 m + 127``, counted from
the first sample accepted after ``CTRL.RUN`` goes to 1. A sample is a hit when
it carries ``s_axis_tuser`` or when its I or Q part is at or above
``OVERLOAD_THRESHOLD`` or at or below ``-OVERLOAD_THRESHOLD``. Accepted
samples are counted in consecutive windows of ``OVERLOAD_WINDOW`` samples from
the first sample of the run (a window of 0 counts 65,536). The sample at which
the number of hits in its window reaches ``OVERLOAD_LIMIT`` and every later
sample of that window are overloaded samples. A limit of 0 makes every sample
overloaded. PFB frame ``m`` is overloaded when any of its samples is
overloaded.

A forward job that starts at PFB frame ``P`` (the frame at which its slot
starts, as given in the Polyphase Front End and Sub-Band Buffer section,
section 2.4) transforms the folds of PFB frames ``P - 1,024`` to ``P - 1``.
Each fold takes the 24 PFB frames of input that end with its own frame, so
the job depends on the input of PFB frames ``P - 1,047`` to ``P - 1``. The job
is overloaded when any of these 1,047 frames is overloaded. Frames before the
start of the run count as not overloaded.

Every channel job issued from the job's spectrum carries the job's overload
bit in its descriptor, and every record of the channel job carries it in the
record field ``overload``. A record of a job whose flag is 0 therefore
depends on no overloaded input sample through the filter bank and the
channelizer. Its channel may still see the burst through the half-band
histories of the previous job and through the loop state. The flag changes
nothing else, and the AGC and the loops never see it.

The front end keeps a sticky overload flag, which every overloaded sample sets.
When the flag goes from 0 to 1, an ADC-overload event (kind 5) is posted. Its
information field holds the number of windows that have become overloaded
since reset, up to and including the window of the sample that set the flag,
saturating at 65,535. ``IRQ_STATUS.ADC_OVERLOAD`` reads the flag, and a write
of 1 to it clears the flag. When an overloaded sample and the clear meet in
the same clock, the sample wins and no new event is posted. A clear inside an
overloaded window is therefore followed by a new event at the next accepted
sample of that window. A sample that is dropped at the input FIFO is not
counted in any window.

9.2 AGC Recovery
----------------

The AGC gain ``G`` (symbol engine section 4) follows the log power ``L`` of
its input samples through a first-order loop, and ``L`` does not depend on
``G``. Two runs of one channel that differ only by an overload burst therefore
differ in ``G`` by an error ``e`` (log2 amplitude) that the loop removes on its
own. With ``s = agc_shift`` each read sample reduces ``|e|`` by the factor
``1 - 2^-s`` while ``|e|`` is below 4, and by ``8,191 * 2^(5 - s)`` units of
2^-16 (just under 0.125 at the reset value 5) while the clamp of the error
holds, apart from a rounding error of at most ``2^(5 - s) + 1`` units of 2^-16
per sample.

The deficit ``D`` that a burst leaves is bounded in two ways. Each sample read
during the burst lowers ``G`` by at most ``2^(2 - s)``. A full-scale input
gives ``L`` at most 48,128, so ``G`` never falls below
``G_min = 32 (agc_reference - 48,128) - 16`` in units of 2^-16, which is
-10.5 in log2 amplitude at the reset reference. ``D`` is at most the gain
before the burst minus ``G_min``.

The count starts at the first sample of the first job of the channel whose
overload flag is 0 after the burst. The first ``B`` samples of that job may
still carry the burst through the half-band histories, with ``B`` of 0, 11 and
16 for 0, 1 and 2 half-band stages. From then on, ``G`` is within 1/8 in log2
amplitude (0.75 dB, 32 units of the STATUS field ``AGC_GAIN``) of its value in
the same run without the burst after at most

``N = B + ceil(2^(s - 2) max(0, D - 4)) + ceil(ln(8 min(D, 4)) / -ln(1 - 2^-s)) + max(2, 2^(s - 2))``

read samples. The bound holds for ``agc_shift`` from 1 to 8 and a channel
input of constant envelope, such as a tone, on which the AGC has settled
before the burst, with ``D`` of 1/8 or more. The last term covers the
rounding, the clamp step that falls just short of ``2^(2 - s)`` and the
ripple of Mitchell's logarithm on a tone.

A channel with ``rate_step`` ``r`` reads ``2 / r`` samples per symbol, so the
bound in symbols is ``ceil(N r / 2) + 1``. The table gives ``N`` at the reset
``agc_shift`` of 5.

================  =========  ===================  ===========================
Deficit ``D``     ``B``      ``N`` (samples)      Symbols at ``r`` = 1.0
================  =========  ===================  ===========================
1                 0          74                   38
4                 0          118                  60
12.5              0          186                  94
12.5              11         197                  100
12.5              16         202                  102
================  =========  ===================  ===========================

A top-level test compares ``AGC_GAIN`` in the STATUS of every job that ends at
least ``N`` samples after the count starts with its value before the burst,
for a tone in the channel.

9.3 Record Drops
----------------

The output never stalls the symbol engine. When the record FIFO is full, whole
records are dropped, counted per channel and globally, and reported by one
event per channel job, by the rule of the interface section, section 3.1.
