.. ============================================================================
.. tx_design.rst : design description of the transmitter
.. ============================================================================

=============================
Transmitter Design
=============================

The transmitter ``gdc_tx_top`` is the receiver's chain run backwards for the
same channel plan. Symbol records enter per channel, each channel job turns
64 of its samples at 50 ksample/s into a 128-bin spectrum, the spectra of a
sub-band are added into one 1,024-bin block, and the inverse transforms of the
sub-band blocks are overlap-added and synthesized by a 256-branch polyphase
bank into 51.2 Msample/s of complex baseband. The bits of every step are
defined in the Transmitter Datapath Arithmetic section, and the ports and
registers in the Transmitter Ports and Registers section.

1 Structure
===========

The units and the order in which a job passes them are shown below.

.. code-block:: text

   s_axis -> gdc_tx_input (queues, requests) -> gdc_tx_modulator -> FFT 128 forward
          -> gdc_tx_place (pool of 4 spectra) -> FFT 1024 inverse
          -> gdc_tx_subband (overlap-add) -> gdc_tx_pfb (FFT 256 inverse, bank, FIFO) -> m_axis
   m_req <- gdc_tx_input
   APB <-> gdc_tx_regs <-> gdc_tx_scheduler (plans, issue, admission, status)

The table lists the units with their budgets at full load.

=====================  ===================================  ==============================================
Module                 Function                             Budget
=====================  ===================================  ==============================================
``gdc_tx_input``       Records, queues, requests, window    One record per clock, one job fetch per 128 clocks
``gdc_tx_modulator``   Mapping, pulse shaper, gain, NCO     One job per 128 clocks on 4 MAC lanes
``gdc_fft``            128-point forward, 1,024-point        One point per clock, 53% and 53% busy
                       inverse (top level), 256-point
                       inverse (in the bank)
``gdc_tx_place``       Profile multiply, placement, pool    One bin per clock read-modify-write, 1,024
                                                            bins per inverse job
``gdc_tx_subband``     Overlap-add, tails, bank reads       One inverse output per clock, 256 reads per
                                                            PFB frame
``gdc_tx_pfb``         Synthesis bank, output FIFO          768 of 960 clocks per PFB frame
``gdc_tx_scheduler``   Plans, commit, issue, admission,     One channel job per 128 clocks, one inverse
                       status                               job per slot
``gdc_tx_regs``        APB4 registers, events, interrupt
=====================  ===================================  ==============================================

2 Time Structure
================

All slots and frames are counted in PFB frames made by the bank (section 1 of
the datapath arithmetic). The bank starts a PFB frame whenever its output FIFO
has room for 128 more samples and its MAC lanes are free, and it announces each
one on the timeline (``gdc_tx_timeline_if``) with its number within the frame
and the frame number. The consumer therefore paces the whole transmitter
through the FIFO, and the bank runs ahead of the consumer by the FIFO level,
which changes with the consumer's timing. Deadlines are checked against the
bank's read position, never against clocks or consumed samples. A rise of
``CTRL.RUN`` reaches the sub-band buffer, the bank and the scheduler only once
the work of the previous run has drained (section 6.6 of the scheduler
chapter).

2.1 Bank Pace
-------------

The bank starts a PFB frame only when the MAC lanes are free, at least
``TX_PFB_FRAME_CLOCKS`` = 768 clocks after the previous start, and when the
output FIFO level is at most 384. The consumer must take no more than
``T / 7.485 + 8`` samples in any ``T`` clocks, which is the nominal rate 0.2%
fast with bursts of up to 8 samples. Any two ticks ``D`` PFB frames apart are
then at least ``768 D`` clocks apart and at least ``958 D - 2,935`` clocks
apart, because the consumer must take ``128 D - 384`` samples between them.
The first bound is reached only for about 20 PFB frames after a start at the
nominal rate, while the FIFO fills by 25.6 samples per PFB frame, and the
second one limits every longer span. The load check of the scheduler chapter
takes its slot and its deadlines from the second bound. A consumer that pulls
faster than this can make a block late, and the block is then dropped with an
overrun event (section 9 of the datapath arithmetic).

2.2 Lead
--------

The jobs of block ``n`` of sub-band ``s`` issue ``TX_LEAD`` slots ahead of the
bank's first read of the block. The lead is 32 PFB frames in every build with
a bank of full length, which is 16 slots in the full build and 2 slots in the
reduced build. The formal build has a lead of 2 slots.

======================  ========  =============  =========
Build                   Slots     PFB frames     Deadline
======================  ========  =============  =========
Full                    16        32             27,689
Reduced (32 sub-bands)  2         32             27,689
Formal (4 sub-bands)    2         256            2,784
======================  ========  =============  =========

The deadline is the time in clocks that the load check allows from a slot's
start to the last completed sample of its block (section 4.3 of the scheduler
chapter). The lead is set by the receiver's plans. Every plan that the
receiver's load check admits with at most 36 channels in each sub-band, from
idle or as a switch from the active plan, must be admitted here, and the
densest of them keep the channel-job engine busy for many slots. A block of
36 channels alone completes 7,400 clocks after its slot starts, and the
receiver admits 36 channels in each of five consecutive slots, whose last
block completes after 18,456 clocks. Blocks of up to 36 channels spread over
many slots let the receiver's backlog reach about four blocks, and the lead of
16 slots keeps these within the deadline with room for the retry margin and
the carried state of a switch. The random test of the scheduler chapter checks
this on bounded plans and switches near the receiver's limit.

The completed half-blocks are double-buffered. Block ``n + 1`` of a sub-band
writes the half that block ``n - 1`` occupied, and its first write comes after
the bank has finished reading block ``n - 1`` for any lead below one frame
less a slot, so the lead needs no more memory.

2.3 Latency and Plan Boundary
-----------------------------

The lead sets three figures that the host sees. The full-load plan alone
would need a lead of 4 slots, and the table compares the two.

=================================================  ============  ===========
Quantity                                           Lead of 16    Added by 12
                                                                 slots
=================================================  ============  ===========
Issue slot start to the block's first bank read    32 PFB        24 PFB
                                                   frames        frames
Same, in output samples at 51.2 Msample/s          4,096         3,072
                                                   (80 us)       (60 us)
Plan boundary before the bank's frame boundary     16 slots      12 slots
A block's request before its first sample          3 frames      60 us
leaves, 25 kbaud                                   and 80 us
=================================================  ============  ===========

A channel job fetches its blocks when it issues, and its samples leave the
bank from the first read of its block onwards. The latency from a record's
block to the DAC is therefore the lead, plus the time from the record's
arrival to the job that fetches it, plus the output FIFO level of at most 4
PFB frames. A plan applies from issue frame ``n`` when its build and check end
before issue slot 0 of that frame, which starts with bank slot
``SUBBANDS - TX_LEAD`` of frame ``n - 1`` (bank slot 240 in the full build).
A request is posted at the end of a channel job, and at 25 kbaud the block it
asks for is first read by the channel's third job after it. Each job runs the
lead ahead of the bank, so the host is asked for every block about three
frames and 80 us before its first symbol leaves on ``m_axis``, and earlier at
lower symbol rates. The host bound of one frame in the ports and registers
section 3.3 does not change.

3 Job Flow
==========

3.1 Channel Jobs
----------------

At each issue slot the scheduler walks the job list of the sub-band whose
block starts ``TX_LEAD`` slots later, claims a spectrum of the pool for the
block before its first channel job, waiting while every spectrum is held, and
issues one channel job per channel (``gdc_tx_job_if``). A channel
has at most one job in flight, from its issue to its done report, and a
channel whose previous job is still in flight is passed over and retried after
the rest of the list. After the last channel job the scheduler issues the
block's inverse job (``gdc_tx_inverse_if``) with the number of channel jobs
issued into the spectrum.

``gdc_tx_input`` takes the job, applies a restart (section 2.3 of the ports and
registers), reads the channel's window state and the four blocks from the
window base, and hands the job with the blocks to the modulator
(``gdc_tx_fetch_if``).

``gdc_tx_modulator`` runs the job on its channel context, writes the context
back and reports the job's end to the input unit (``gdc_tx_retire_if``) with
the window advance and its part of the status, and puts out the job's
128-point block into the 128-point forward transform with the placement tag
(``tx_chan_tag_t``). The report comes only after the context is written, so a
later job of the channel loads the new state.

``gdc_tx_input`` then moves the window, posts the requests for the blocks that
enter it, and reports the job done to the scheduler (``gdc_tx_done_if``) with
the whole status word, which the scheduler stores as the channel's STATUS. The
done report clears the channel's in-flight mark.

3.2 Spectra and Inverse Jobs
----------------------------

``gdc_tx_place`` takes every 128-bin block from the forward transform and adds
it into the spectrum named by its tag. It counts the jobs accumulated into each
spectrum, and starts an inverse job once the count reaches the number that the
inverse job carries and the last bin has been written. The inverse job reads
the spectrum's 1,024 bins in natural order into the 1,024-point inverse
transform, with zeros for untouched bins, and then releases the spectrum to
the scheduler. An empty inverse job claims no spectrum and feeds zeros.
Inverse jobs start in issue order.

``gdc_tx_subband`` takes the bit-reversed output of the inverse transform and
overlap-adds it (section 8 of the datapath arithmetic), writing the completed
half-block into the half of the sub-band's double buffer that the bank is not
reading. It decides whether a block is in time against the timeline and posts
the overrun event of a late one.

3.3 Bank
--------

On each timeline tick the sub-band buffer streams the 256 sub-band samples of
that PFB frame in sub-band order into the bank's 256-point inverse transform.
The bank writes the transform output into its history and runs 128 outputs of
24 products each on four MAC lanes, into the output FIFO.

4 Memories
==========

Every memory is behind ``gdc_ram_sp`` or ``gdc_ram_1r1w``. The table gives the
memories of the full build, and the reduced build keeps them except where
noted.

==========================  ==============================  =======================================
Memory                      Organization                    Reduced build
==========================  ==============================  =======================================
Symbol queues               16,384 x 49 (channel, slot)     2,048 x 49
Window state                2,048 entries                   256 entries
Modulator contexts          2,048 entries                   256 entries
Status                      2,048 x 64                      256 x 64
Shadow table and plans      as in the receiver              as in the receiver
Accumulation pool           4 spectra, even and odd banks   same
                            of 512 x 52
Sub-band tails              256 x 512 x 38                  32 sub-bands
Completed half-blocks       256 x 2 x 512 x 38              32 sub-bands
Synthesis history           26 x 256 x 40 in 8 banks        same
Prototype                   3,072 x 14                      same
Pulse table                 512 x 16                        same
Profiles                    8 x 128 x 16                    same
Output FIFO                 512 x 33                        same
Request FIFO                512 x 32                        same
==========================  ==============================  =======================================

The sub-band tails and completed half-blocks are the largest memories. They
are built from macros of 2,048 x 39 bits, and each word holds one complex
sample of two ``TX_SUB_W``-bit parts, so the word must fit in one macro column
or the macro count doubles. The table gives the full build's buffer with the
earlier 22-bit parts and with the present 19-bit parts, as counted by
``make model-tx-study``.

=========================  ===============  ===============
Sub-band buffer            22-bit parts     19-bit parts
=========================  ===============  ===============
Word                       44 bits          38 bits
Macro columns              2                1
Tail macros                128              64
Half-block macros          256              128
Total macros               384              192
Macro bits used            56%              97%
=========================  ===============  ===============

The synthesis history takes 56 macros of 128 x 64 bits, one column for its
40-bit entries.

5 Targets
=========

The requirements give the channel plan but no transmit figures, so the
transmitter adopts the figures below from the receiver's figures for the same
plan. They are never rewritten from results.

===============  =============================================================================
Target           Figure
===============  =============================================================================
Throughput       All 2,048 channels at 25 kbaud, the host answering each request within the
                 bound of the ports and registers section 3.3 and the consumer pulling at the
                 nominal rate: no underrun, no dropped record, no overrun and no underflow over
                 four frames after fill, and every channel sends elapsed time times rate
                 symbols within one
Spectral purity  A channel alone, at 64 positions including sub-band edges and alias points:
                 the output power in any channel-wide window 12.5 kHz or more beyond its band
                 edge is at least 75 dB below its own power
Accuracy         For channel levels from -50 to -6 dBFS, the output error against the
                 double-precision model, measured in the channel's band, is at least 55 dB
                 below the signal
Loopback         The receiver, fed with the transmitter's output, locks and returns every
                 transmitted symbol of BPSK, QPSK, 8PSK, pi/4-QPSK and DQPSK channels
===============  =============================================================================

The purity figure depends on the channel level, because the rounding noise
of the transforms and the synthesis bank does not follow the channel gain. The
tests measure it at unity gain and scale, about -25 dBFS for one 25 kbaud
channel.

6 Logic Shared with the Receiver
================================

Where a transmit unit repeats the logic of a receive unit, both tops
instantiate one parameterized module, whose defaults are the receiver's. Each
shared module has its own checker, bound into both tops. The table gives the
shared modules.

==========================  ====================================================
Module                      Logic
==========================  ====================================================
``gdc_reg_access``          APB state machine and indirect access of both
                            register files
``gdc_pfb_coef``            Prototype memory and its access port of both banks
``gdc_run_control``         Run sequence of both banks
``gdc_stream_fifo``         Request FIFO and output FIFO of the transmitter
``gdc_profile_port``        Profile memory and its access port of the bin
                            selector and the placement unit
``gdc_scheduler_shadow``    Shadow table and CHAN access
``gdc_scheduler_builder``   Plan builder and range check
``gdc_scheduler_plans``     Plan buffers
``gdc_scheduler_commit``    Commit, build start, activation and old-plan release
``gdc_scheduler_marks``     Restart and STATUS blank marks
``gdc_scheduler_events``    Commit and overrun events
==========================  ====================================================

The pairs in the next table look alike but do different work, so each keeps
its own module.

=====================================  ==========================================
Pair                                   Difference
=====================================  ==========================================
``gdc_scheduler_issue``,               The receiver walks a spectrum that is
``gdc_tx_scheduler_issue``             already complete with one list read per
                                       clock through an issue queue paced by
                                       engine credits, while the transmitter
                                       claims a pool spectrum first, reads one
                                       channel at a time, abandons the walk when
                                       RUN falls and closes each block with an
                                       inverse job.
``gdc_scheduler_admit``,               The receiver's step tests one pool claim
``gdc_tx_scheduler_admit``             and one engine in two clocks, while the
                                       transmitter's step takes eight clocks to
                                       run the channel engine, the placement,
                                       the inverse engine and the pool against a
                                       deadline. The lap carry at the end is the
                                       same text in both, but it is applied at
                                       once in the receiver and only when the
                                       plan is applied in the transmitter.
``gdc_record_fifo``,                   The record FIFO packs two records into
``gdc_stream_fifo``                    each word of a single-port RAM, passes
                                       records around the RAM while it is
                                       empty, flushes a lone half pair and
                                       drops records when full, while the
                                       stream FIFO writes one word per clock
                                       into a two-port RAM and cannot drop.
``gdc_spectrum_select``,               The receiver fills each pool buffer once
``gdc_tx_place``                       from the transform and reads windows from
                                       it, claiming the buffer at its first bin,
                                       while the transmitter adds every bin into
                                       even and odd banks by read-modify-write
                                       with forwarding, shares the banks with
                                       the inverse reader and leaves the claim
                                       to the scheduler.
=====================================  ==========================================

The receive scheduler with the commit, mark and event modules was proved
equal to the scheduler from before they were split out, at the formal size, by
``make formal-scheduler-split``.

7 Formal Proofs
===============

The transmit scheduler, the symbol input, the spectrum pool, the overlap-add
buffer and the synthesis bank's history are checked with SymbiYosys on the
formal build (``+define+GDC_FORMAL``, 4 sub-bands and 8 channels). Each proof
set has one harness in ``formal/`` and one ``.sby`` file, in the manner of
the receiver's Formal Proofs. ``make formal`` runs the sets that pass beside
the receiver's and writes one line per run to ``build/results/formal.txt``.

7.1 Time Base
-------------

The formal build scales the bank's timeline in ``gdc_tx_pkg``. Its constants
are listed in the table with those of the full build.

=========================  ======  ======  ==============================================
Constant                   Formal  Full    Use
=========================  ======  ======  ==============================================
``TX_FRAME_PFB_FRAMES``    8       512     PFB frames in a frame, ``2 * SUBBANDS`` in
                                           the formal build
``TX_SLOT_PFB_FRAMES``     2       2       PFB frames in a slot
``TX_PFB_FRAME_CLOCKS``    64      768     Fastest PFB frame of the bank
``TX_LEAD``                2       16      Issue lead in slots
``TX_CHANNEL_JOB_CLOCKS``  2       128     Issue pacing of channel jobs
``TX_INVERSE_JOB_CLOCKS``  12      1,024   Inverse job input
``DRAIN_CLOCKS``           8       8,192   Wait after the issue drains before a rise of
                                           RUN is granted, set by the scheduler harness
=========================  ======  ======  ==============================================

A slot of the formal build is 128 clocks and a frame 512 clocks at the
bank's fastest. The load check takes its slot of 128 clocks and its deadline
of 224 clocks from these values (Transmit Scheduler and Context Manager,
section 4.3.3). The properties of the scheduler set do not depend on the pace
of the bank, so its harness lets the bank tick at any spacing of at least 8
clocks. That spacing takes in the bank's 64 clocks and every slower pace. The
scripted traces tick every 8 clocks, so a slot takes 16 clocks and a frame 64,
and the walk may fall behind the bank by some slots, as it does under a slow
engine. ``DRAIN_CLOCKS`` is a parameter of ``gdc_tx_scheduler`` that keeps its
value of 8,192 in every build. The scheduler harness, which has no transform
or sub-band buffer behind the unit, sets it to 8 so that a fall and rise of
RUN fits within the depth of a run. No property of these sets depends on a
deadline.

The symbol input has no time base of its own. It keeps its full constants
in the formal build (queues of 8 blocks, fetches of 4, a patience of 256
clocks for job ends and of 8 for late drops, and the ready limits), and its
proof holds for any timing of records, jobs and job ends, so no scaling
enters it.

The placement unit, the overlap-add buffer and the synthesis bank keep their
full block sizes in the formal build (128 bins a job, 1,024 bins a spectrum,
256 branches and 24 history frames), so a spectrum is read in 1,024 clocks
and a MAC pass takes 768. Their proofs are unbounded for that reason, and
their cover traces are the only runs that follow a block to its end. The
history proof needs no scaled pass, because its invariants state the pass
position exactly.

7.2 Environment
---------------

The proof sets and their environments are listed below.

============  ================================  ==================================================
Set           Units under proof                 Environment
============  ================================  ==================================================
tx_scheduler  ``gdc_tx_scheduler`` with its     Bank stub, job ready, done reports, inverse
              shadow table, builder, plan       ready, spectrum releases, CHAN writes, COMMIT
              buffers, load check, issue and    pulses and RUN from the solver, or scripted
              status
tx_input      ``gdc_tx_input`` with its         Records, jobs, fetch ready, job ends and the
              arbiter, retire buffer, poster,   enabled channels from the solver, or scripted,
              late queue and request FIFO       with one record marked
tx_place      ``gdc_tx_place`` with its pool    Channel bins and inverse jobs from the solver
              banks, profile port and           under the scheduler's pool rule, or scripted
              inverse queue
tx_subband    ``gdc_tx_subband``                Bank ticks, RUN and inverse transform blocks
                                                from the solver under the issue timeline
tx_pfb        ``gdc_tx_pfb`` with its history,  Sub-band samples, RUN and consumer ready from
              run control, coefficient port,    the solver, and a stand-in for the 256-point
              lanes and output FIFO             transform
============  ================================  ==================================================

In the scheduler set a done report names a channel whose job has been taken
and comes within 64 clocks of it. A spectrum is released once, after its
inverse job has been taken. CHAN writes are made one at a time and never meet
a COMMIT. They set ``ENABLE``, ``MOD`` (0 to 7), ``SUBBAND`` (0 to 7), the two
low bits of ``FINE_FREQ`` and a ``RATE_STEP`` of 0, the lowest, the highest or
the lowest plus one, so that a commit can fail each range check. STATUS reads
and the event output are tied off. The runs over every trace bound the other
answers as well. Job ready comes within 8 clocks of a job, inverse ready within
16 clocks of an inverse job, and a spectrum is released within 16 clocks of
its inverse job being taken, so that the backlog of slots stays within the
harness's reference queue of 8 slots. These runs also cut the load check out
of the model. Its answer, admit or reject, is left to the solver and comes in
the second clock of the builder's wait, in place of the 67 clocks of its
steps, so that a commit is applied about 67 clocks sooner. No property reads
the load check, and the scripted scenario keeps it.

The scheduler script writes channel 0 into the sub-band of issue slot 3 and
channel 1 into that of slot 0, both with the lowest rate step, and commits
with RUN at 0, so the plan is applied at once. The second commit moves channel
0 to the sub-band of slot 0 and changes the ``FINE_FREQ`` bits of channel 1.
RUN is set with that commit, so that its load check runs on a moving timeline
and it is applied at a plan boundary. RUN is cleared for one clock when the
moved channel takes its first job of the new plan, and the unit grants the
next rise once the issue has drained, which restarts every enabled channel.
In the scripted runs the bank ticks every 8 clocks, ready is held high, every
done report comes 24 clocks after its job and every spectrum is released 8
clocks after its inverse job is taken, so channel 0 is still in flight from
slot 3 when the walk of slot 0 reaches it. The timed run keeps the script's
registers and ticks and leaves job ready, done reports, inverse ready and
releases free within their limits.

In the input set the enabled channels may change in any clock, which takes
in every plan boundary. Records go to any channel number with any generation
and sequence number. Jobs go to channels 0 and 1, or to channels 0 to 3 in
the ``prove_four`` task, one per channel from its offer to its done report
(section 3.1). These channels stand for any channels with jobs, because the
unit keeps channels apart only by their address. A job end comes only for a job that has
been fetched and has not ended, and moves the window by at most 4 blocks
(Transmitter Datapath Arithmetic, section 2.6). Fetch ready and request
ready are free. The symbols are cut down to a tag in bit 0,
which only the marked record carries, so a fetched block with the tag can
only be the marked one.

The input's cover script enables channels 0 and 1 and offers a job of each at
clocks 12 and 13. Channel 0 gets blocks 0 and 1 (the mark), a duplicate of
block 1 and records that are dropped for each other reason. Blocks 2 and 3 of
channel 0 and block 0 of channel 1 arrive after their jobs' fetches, and the
two job ends, which move the windows by 4 blocks and 1 block, come in
consecutive clocks. Block 4 of channel 0 is then flushed by a restarting job,
and a record of the old generation follows that job's fetch.

In the pool set a channel job's 128 bins come on consecutive clocks with any
gap between jobs, at any bin offset and frame parity. A job may start only
into a spectrum that is free, which it then claims, into one that is still
filling, or into one whose inverse job has been offered and still owes jobs,
which is the scheduler's rule for its pool. An inverse job is offered for a
filling spectrum with the number of jobs of its block, which may exceed the
jobs started so far, and is held until the unit takes it. Empty inverse jobs
come at any time. Profile accesses are tied off. The script gives spectrum 0
two jobs and spectrum 1 one, offers each inverse job once its block has
started, gives spectrum 0 a second block while spectrum 1 is read, and ends
with an empty inverse job.

In the half-block set the bank stub ticks only once the previous PFB frame's
256 samples have left the unit, and enters and leaves its running state a
clock after RUN, as the bank's run control does. A block is 1,024 samples in
pairs j and j + 512 on consecutive clocks, with any gap between pairs and
with the empty flag free. The harness assumes three rules. Per sub-band the
blocks come in frame order and none before its issue slot has started,
``TX_LEAD`` slots ahead of its first read (Transmit Scheduler and Context
Manager, sections 5.1, 6.1 and 6.5). Every sample of a block comes within 64
frames of its issue slot. An admitted plan keeps this by its deadline
(section 6.1), and a late block keeps it when its inverse job starts within
that bound, since the transform then ends it within the 8,192 clocks that
the drain allows (section 6.6). RUN rises only when no block is on its way
in and the bank has taken its last PFB frame (section 6.6). The 64-frame
bound keeps every position that the unit compares within half the wrap of
its 11-bit position. In the history
set the transform stand-in gives one output transform in natural order for
each input transform, at any time after its last input point and with any
gaps, in input order, with up to four waiting. The harness drives the
stand-in's output pacing through a hierarchical assignment from a free input,
because the front end ties an undriven variable to x and folds it away. The
history script sets RUN at reset, clears it at the first tick and sets it
again once the bank has stopped.

Each harness asserts reset in the first clock itself rather than assuming it
on an input, so that the engine folds it into constants, and the scripted
runs leave no input free. The history harness holds reset for two clocks,
because the stand-in's output registers have no reset of their own. Memories
start with any content in every run, and the three datapath sets read only
addresses, valid bits and tags, so the solver drops the memories' contents
and the arithmetic from the model. The history set also clears the keep
attributes of the bank's lanes before synthesis for the same reason.

7.3 Properties
--------------

The properties are immediate assertions in the harnesses and concurrent
assertions in the bound checkers, which run in every unit and top-level test
that binds them. The scheduler set binds its checker too, so the concurrent
assertions of ``gdc_tx_scheduler_checker`` are checked in its runs beside the
harness. They are written as one expression each, with ``$past`` in place of
an implication, because the formal front end takes no implication. The table
maps each property onto both.

===================================  ===================================  ===============================
Property                             Harness assertions                   Concurrent assertions
===================================  ===================================  ===============================
Every slot's block gets one job per  ``a_job_enabled``,                   ``a_one_job_per_frame``,
enabled channel, in list order,      ``a_job_contiguous``,                ``a_list_order``,
then its inverse job                 ``a_job_once``, ``a_list_order``,    ``a_retry_after_rest``,
                                     ``a_list_order_retry``,              ``a_inverse_count``,
                                     ``a_inverse_of_block``,              ``a_inverse_full_block``,
                                     ``a_block_in_order``,                ``a_inverse_empty``
                                     ``a_block_complete``,                (``gdc_tx_scheduler_checker``)
                                     ``a_inverse_empty``
No channel has two jobs in flight    ``a_one_in_flight``, ``a_inv_*``     ``a_no_two_in_flight``,
                                                                          ``a_done_of_in_flight``
Each plan's count of queued slots    ``a_inv_slot_queue``                 ``a_queued_plan``
equals its slots in the slot queue
A commit changes every affected      ``a_activation_boundary``,           ``a_activation_boundary``,
channel at one plan boundary, and a  ``a_job_fields``,                    ``a_epoch_of_job``,
moved channel gets one job in every  ``a_frame_after_last``,              ``a_active_plan_only``,
frame                                ``a_frame_no_gap``,                  ``a_frame_in_turn``,
                                     ``a_restart_exact``,                 ``a_restart_*``
                                     ``a_rise_plan_released``
Every accepted record's block is     ``a_mark_decided``,                  ``a_record_decided``,
fetched while it is in the window,   ``a_mark_drop_counted``,             ``a_drop_counted``,
or dropped and counted with its      ``a_mark_drop_reason``,              ``a_record_in_window``,
reason, leaves the queue exactly     ``a_mark_in_range``,                 ``a_absent_zero``,
once, by a job end after a fetch     ``a_mark_fetched``, ``a_tag_held``,  ``a_cleared_only_by_job_end``,
that presented it, by a restart or   ``a_absent_zero``,                   ``a_unfetched_counted``,
as a late drop, and is never         ``a_mark_consumed``,                 ``a_late_drop_owed``,
fetched after it has left            ``a_fetch_held``, ``a_late_owed``,   ``a_late_drop_posted``,
                                     ``a_drops_reported``, ``a_inv_*``    ``a_fetch_seen``,
                                                                          ``a_done_drops``
                                                                          (``gdc_tx_input_checker``)
No spectrum in the pool is           ``a_pool_write_owned``,              ``a_pool_write_owned``,
overwritten before its inverse job   ``a_pool_read_complete``,            ``a_pool_start_free``,
has read it                          ``a_pool_read_owned``,               ``a_pool_read_owned``,
                                     ``a_pool_release_read``,             ``a_pool_release_read``,
                                     ``a_pool_one_pick``,                 ``a_inverse_owns_spectrum``,
                                     ``a_pool_banks_apart``,              ``a_read_write_banks``,
                                                                          ``a_one_pick``
                                                                          (``gdc_tx_place_checker``)
                                     ``a_pool_reader_alone``,
                                     ``a_inv_*``, ``a_pool_claim_free``
                                     (tx_scheduler)
No completed half-block is read      ``a_half_read_after_write``,         ``a_read_after_write``,
before it is written or written      ``a_half_read_whole``,               ``a_write_after_read``
while it is still being read         ``a_half_write_after_read``,         (``gdc_tx_subband_checker``)
                                     ``a_half_in_time``, ``a_inv_*``
The bank's history reads only        ``a_history_valid_whole``,           ``a_frame_written``,
valid frames                         ``a_history_valid_age``,             ``a_write_clear_of_reads``,
                                     ``a_history_number``,                ``a_hold_free``,
                                     ``a_history_slot_range``,            ``a_read_slot``,
                                     ``a_history_start_whole``,           ``a_read_valid_age``
                                     ``a_history_write_clear``,           (``gdc_tx_pfb_checker``)
                                     ``a_history_hold_free``,
                                     ``a_inv_*``
===================================  ===================================  ===============================

The scheduler harness keeps its own shadow table, the committed, active and
previous plans and the issue timeline, and queues each issue slot until its
block is closed by an inverse job. A slot is taken as settled three clocks
after its tick, when an activation at it has been seen, and a settled slot
whose plan has no channel in its sub-band is dropped from the queue. A block
may pass a lower channel of its list only if that channel has been in flight
since the previous block closed. The restart reference follows the restart
rule (Transmit Scheduler and Context Manager, section 7).

At a rise of RUN the reference drops the previous plan, because the bank
numbers its frames from 0 again, and ``a_rise_plan_released`` checks that the
unit has released that plan in its drain.

The ``a_inv_*`` assertions tie the unit's in-flight marks to the jobs that the
harness holds in flight and to the descriptor waiting on ``job``, and state
that the walk loads only a channel that it found free. They make
``a_one_in_flight`` and the checker's ``a_no_two_in_flight`` and
``a_done_of_in_flight`` inductive. ``a_inv_slot_queue`` states that the slot
queue holds ``slot_count`` entries from its head to its tail. The checker
counts each queue entry at its own place for ``a_queued_plan``, so that a push
or a pop changes one term of the count.

For the pool rule the harness also states that every spectrum the unit holds
has exactly one owner (the walk that claimed it, an entry of the inverse
queue, the offered inverse job or the placement unit reading it), and that no
job has used the walk's spectrum before its block's first job is taken
(``a_pool_owner``, ``a_pool_used``, ``a_pool_job``, ``a_pool_block``,
``a_pool_entry``, ``a_inverse_queue``). These are checked in the bounded runs.
They do not yet make ``a_pool_claim_free`` inductive (section 7.6).

The input harness follows each job of channels 0 and 1 through its phases
(offered, held in the job register, updated, fetched, ending, ended) and
keeps every written block of those channels until a job end passes it or a
restart empties the queue. A job sees the blocks held at its update. A passed
block that its job did not see is owed one late drop, and every drop event
without a dropped record behind it must pay one. The drop counts follow
every record drop and late block and saturate as the unit's do. The marked
record is followed from its transfer to its update, through every fetch that
covers it, to the job end, restart or late drop by which it leaves.

The input's ``a_inv_*`` assertions tie the window word that the next update
will find (the word being written, else the RAM word, else the reset state of
a channel never written) to the harness's held blocks, drop count,
generation and job phase. The ``late`` bits must be the blocks written since
the job's update within its four fetched slots. Each phase is tied to exactly
one place in the unit (the offer, the job register, the fetch register, the
retire buffer or the state pipeline, and the done report), and the late
queue's entries, a push on its way and a drop event in flight add up to the
late drops that each channel still owes. The tag of every held queue slot
must be set exactly for the mark. A job runs a fixed schedule of 14 clocks
from the clock the arbiter starts it, so its age fixes the arbiter's job
slots, the job's stages in the state pipeline, the queue reads, the returns
and the tags of the blocks read so far. With these invariants the input
properties are proved by k-induction at depth 8. Without the schedule
invariants the induction step failed at depth 12 and passed at depth 16.

The pool harness keeps the scheduler's view of each spectrum (free, filling,
queued for its inverse job, read) with the jobs started, owed and declared
for its block. A spectrum's bins still on their way to their write are taken
from the unit's input register, pair reorder and accumulation pipeline. Its
``a_inv_*`` assertions state, for each spectrum and state, which of the
offer, the inverse queue, the reader and the release register hold it, that
the queue entries carry the job count of their block, that the unit's
accumulated jobs and the last bins in flight add up to the jobs started, and
that the input register, the bank phase and the swap of a job follow the
bins sent. With them the pool properties are proved by k-induction at depth
12, which spans the input register, the pair reorder and the accumulation
pipeline. At depth 8 the induction step fails.

The placement checker keeps the same ownership in simulation. A spectrum
belongs to its inverse job from the job's start to its release, no bin may
be added to it in that time, and it is released only after its 1,024 reads.
A bin still on its way when the inverse job starts is written after the
start, so the checker's ``a_pool_write_owned`` stands in for
``a_pool_read_complete``.

The half-block harness keeps, for each half, the block written in time and
lets it go one PFB frame after the walk has begun the next block, so that no
kept frame number falls behind the wrap. It expects the walk to read a half
exactly when it holds the block of the walk's frame, and it keeps the tail
that the next block of each sub-band adds. Its ``a_inv_*`` assertions tie
the unit to the stub and to this reference in five groups:

* The input register and the block in progress follow the samples sent, and
  a block that began less than seven clocks ago has sent at most one sample
  a clock.
* Every sample in the input register, the three overlap-add stages and the
  completed write belongs to the current block or to the one before it, and
  the samples of one block stand in index order. The bank has reached each
  sample's issue slot and has passed it by less than 64 frames plus one PFB
  frame for every clock since the sample was sent. A sample whose block is
  no longer its sub-band's last is late, and the half it goes to holds no
  written block.
* The ready flags equal the written halves that the walk has not let go.
  A written half holds a block of its own parity, at most one frame behind
  its sub-band's last block, issued and not yet passed by the bank.
* The tail-valid bits equal the kept tails, which a block that ends in time
  and is not empty sets, and which a late block, an empty block (a flush)
  and a restart clear.
* The walk, the pick register, the read pipeline and the FIFO hold
  consecutive branches of the current PFB frame, none of them is busy when
  the bank ticks, and a pending read names a written half of the walk's
  block.

With them the half-block properties are proved by k-induction at depth 2,
in which every invariant holds one step before the step checked. Without the
lag bound on the samples on their way in, a block that the induction starts
in the pipeline can end in time against a wrapped position, and the step
fails on ``a_inv_written``.

The history harness numbers the transforms and the MAC passes from the rise
of RUN and expects tap t of pass k to read transform k - t, and a tap older
than the rise to read as zero. It keeps a state for each slot (none since
the rise, filling, full) and the number of the transform in it. A slot is
full once its last bin has been taken and no hold keeps a bin of it, and
``a_history_hold_free`` states that no hold is loaded over a bin that it
still keeps, so a full slot has all 256 bins in its banks. Its ``a_inv_*``
assertions are listed in the next table. Each one is proved like the
properties.

=========================  ==================================================
Invariant group            States
=========================  ==================================================
``a_inv_open``,            The open frame count is the pass in progress plus
``a_inv_stopped``,         the transforms ready, landing or in the stand-in
``a_inv_made``             plus the stream open, and it is zero when the
                           bank has stopped. The transforms made less the
                           passes started equal those ahead of the passes.
``a_inv_fft_*``,           The stand-in's output index, first and last marks
``a_inv_landing_*``,       follow its point counter, the last bin of a
``a_inv_reset``            transform and its two landing clocks are apart,
                           and the point is cleared in reset.
``a_inv_slot_range``,      Every slot pointer is below 26, the write slot is
``a_inv_write_slot``,      the next base slot plus the transforms ahead, the
``a_inv_last_slot``,       landing slot is the one before the write slot,
``a_inv_base_*``           and the next base slot is the pass count until
                           the history wraps.
``a_inv_issue``,           In a pass the read slot is the base slot less the
``a_inv_idle``             tap, and the tap is below 24. Between passes the
                           tap, group and phase are zero.
``a_inv_hold_*``           A hold loaded in the clock before belongs to the
                           bank of the bin before the present one, an older
                           hold is written now, and a hold keeps a bin of the
                           write slot or of the landing slot.
``a_inv_filling``,         The slot being written is filling, a filling slot
``a_inv_partial``,         is the write slot or the landing slot, and no hold
``a_inv_none``,            keeps a bin of a slot that is empty or full.
``a_inv_full``,
``a_inv_state``
``a_inv_valid``,           Slot s is valid exactly when s is below the passes
``a_inv_begun``            started plus the transforms written and not yet
                           passed, and has a state exactly when s is below
                           the transforms begun.
``a_inv_number*``          Each slot holds the transform after that of the
                           slot before it, except across the write position,
                           the landing and filling slots hold the newest
                           numbers, and the base slot holds the pass's own.
=========================  ==================================================

The invariants are proved with the properties in two tasks (section 7.4).
The concurrent twins in the bank checker assert the read slot of each tap,
that its valid bit matches its age since the rise of RUN
(``a_read_valid_age``), and the write and hold timing, in every test that
binds the checker.

7.4 Runs and Results
--------------------

The runs of ``make formal`` are listed below by target, with their depth in
clocks from reset and the CPU time of the run and of its cover task, as the
targets recorded them in ``build/timing/formal.tsv`` on the shared machine.
The depth of an unbounded proof is that of its induction.

================================  ========  =====  ==============================  ========
Target                            Engine    Depth  Result                          CPU
================================  ========  =====  ==============================  ========
``formal-tx_scheduler-flight``    smtbmc    8      ``a_one_in_flight``, the        15 s
                                  bitwuzla         checker's
                                                   ``a_no_two_in_flight`` and
                                                   ``a_done_of_in_flight`` and
                                                   ``a_inv_*`` proved, unbounded
``formal-tx_scheduler-checker``   smtbmc    2      Ten checker assertions on       15 s
                                  bitwuzla         pacing, pool claims,
                                                   activation, held handshakes
                                                   and retries, and
                                                   ``a_inv_slot_queue``, proved
                                                   unbounded
``formal-tx_scheduler-scenario``  abc bmc3  424    No failure along the scripted   35 s and
                                                   trace with the checker bound,   85 s
                                                   covers met by clock 420
``formal-tx_input-prove``         smtbmc    8      Input properties and            97 s and
                                  yices            ``a_inv_*`` proved unbounded,   12 s
                                                   covers met by clock 85 of 90
``formal-tx_place-prove``         smtbmc    12     Pool properties and             26 s and
                                  yices            ``a_inv_*`` proved unbounded,   32 s
                                                   covers met by clock 1,301 of
                                                   1,320
``formal-tx_subband-prove``       smtbmc    2      Half-block properties and       40 s and
                                  bitwuzla         ``a_inv_*`` proved unbounded,   18 s
                                                   covers met by clock 6,276 of
                                                   6,290
``formal-tx_subband-tail``        abc bmc3  4,460  No failure along the scripted   14 s
                                                   trace of a block right behind
                                                   a late block
``formal-tx_pfb-prove``           smtbmc    2      History properties and          16 s and
                                  bitwuzla         ``a_inv_*`` proved unbounded,   60 s
                                                   covers met by clock 2,603 of
                                                   2,800
``formal-tx_pfb-prove_numbers``   smtbmc    2      ``a_inv_number*`` and           34 s
                                  bitwuzla         ``a_history_number`` proved
                                                   unbounded
================================  ========  =====  ==============================  ========

The fourteen processes take about 500 s of CPU time together, above the
transmitter's share of about 400 s in the CI's budget. The half-block proof
took 91 s of elapsed time on the loaded machine. Its set has a task
``pdr``, which runs abc pdr on the same harness outside ``make formal``. It
proved 36 of the 97 assertions and had no result on the others when its
time-out of 1,500 s of elapsed time stopped it, so the target uses
k-induction.

The two history tasks each assume the other's assertions one clock late
(``chformal -delay 1`` before ``-assert2assume``), so an assertion that fails first at some clock
would fail in its own task with every assumption met. Together they prove
every history assertion over every trace. The split is needed because a
single induction over every assertion gave no result after five minutes
with yices and after a minute with bitwuzla or boolector, while each task
takes less than a minute. With abc pdr the whole set, without the split,
had proved 77 of its 256 assertions when it was stopped after 15 minutes.
``make formal-deep`` runs the history set's wrap script, which keeps RUN
set (``formal-tx_pfb-wrap``). abc bmc3 finds no failure of any history
assertion along its 20,600 clocks in 30 s of CPU time, and its cover task
meets a read across the wrap of the history at clock 20,492 in 403 s, most
of which is spent writing the trace.

``make formal-deep`` runs the input proof once more with jobs to channels 0
to 3 (``formal-tx_input-prove_four``). It proves the same properties and
invariants by k-induction at depth 8, and its cover task meets every cover by
clock 85 of 90, as in ``make formal``. It takes 384 s and 15 s of CPU time,
too much for every merge.

One further target runs the same way outside ``make formal`` and fails. It
checks the scheduler over every trace of its register script with a limit of
7,200 s of CPU time (``FORMAL_LONG_TIMEOUT``), because its depth takes far
longer than the CI can give, and it has not reached its depth. It is listed
with the transmitter's known issues.

=============================  ========  =====  =====================================
Target                         Engine    Depth  Result
=============================  ========  =====  =====================================
``formal-tx_scheduler-timed``  abc bmc3  228    No failure over every trace to clock
                                                166 in 2,756 s of CPU time, where
                                                it was stopped, covers met by
                                                clock 225 in the cut model
=============================  ========  =====  =====================================

7.5 Covers
----------

Every cover is a cover statement in its harness and a bit of a sticky
register. The cover task of a run drives the script of its set and asserts
that not every cover has been met (``a_reach_covers``), as in the receiver's
Formal Proofs, section 5. The covers and the clock at which the scripted
trace meets each are listed below.

===========================  ==================  ======  ================================================
Cover                        Run                 Clock   Event
===========================  ==================  ======  ================================================
``c_restart_taken``          tx_scheduler        171     A job carries a restart, the first after the
                                                         rise of RUN
``c_second_boundary``        tx_scheduler        235     The second plan boundary with a plan active
``c_moved_applied``          tx_scheduler        299     A commit that moves a channel between
                                                         sub-bands is applied at a plan boundary
``c_retried``                tx_scheduler        333     A channel passed over while in flight is
                                                         retried after a higher channel of its block
``c_moved_paid``             tx_scheduler        333     The moved channel gets its job of the new plan
``c_run_restart``            tx_scheduler        420     A job carries the restart of a rise of RUN
                                                         that followed a fall
``c_mark_fetched``           tx_input            31      The marked block leaves in a fetch
``c_mark_passed``            tx_input            61      A job end moves the window past it
``c_late_posted``            tx_input            63      The drop event of a block written after its job
                                                         was fetched and passed by the job end
``c_late_queue_two``         tx_input            63      The late queue holds drops of two job ends
``c_restart_flush``          tx_input            69      A restart empties a queue that holds blocks
``c_second_job``             tx_input            79      The second job of a channel is fetched
``c_restart_fetch``          tx_input            79      That job restarts the channel
``c_generation_drop``        tx_input            85      A record of the old generation is dropped
``c_pool_read_beside_fill``  tx_place            270     One spectrum is read while another is added to
``c_pool_reused``            tx_place            1,298   A job claims a spectrum that has been read and
                                                         released
``c_pool_empty_taken``       tx_place            1,301   The unit takes an empty inverse job
``c_half_read_through``      tx_subband          3,902   The walk reads the last sample of a written
                                                         block
``c_half_tail_added``        tx_subband          4,135   A block that adds a kept tail ends in time
``c_half_read_wrapped``      tx_subband          4,168   The walk reads a block in the frame after its
                                                         first read
``c_half_late``              tx_subband          5,159   A block ends late and is dropped
``c_half_dropped``           tx_subband          5,159   The late block clears a kept tail
``c_half_reused``            tx_subband          5,221   A block begins in a half whose block has been
                                                         read
``c_half_flushed``           tx_subband          6,247   An empty block ends in time and sends the kept
                                                         tail alone
``c_half_restart``           tx_subband          6,276   RUN rises again while halves hold written
                                                         blocks
``c_history_zero_tap``       tx_pfb              524     The first pass after reset reads the taps
                                                         older than the rise of RUN as zero
``c_history_rerun``          tx_pfb              1,313   RUN is set again over valid slots, once the
                                                         bank has drained and stopped
``c_history_rerun_zero``     tx_pfb              1,835   A tap reads as zero in the first pass after
                                                         RUN is set again
``c_history_older_read``     tx_pfb              2,603   A tap reads an older valid transform
``c_history_wrap``           tx_pfb wrap         20,492  A tap reads a valid slot across the wrap
                                                         of the history
===========================  ==================  ======  ================================================

The first commit of the scheduler script is applied at clock 125 with RUN at
0. The second is requested with the rise of RUN at clock 134 and applied at
the third plan boundary, at clock 299, because its build ends just after the
second. RUN falls for one clock at clock 334, and the unit grants its rise at
clock 368, once the issue has drained. In the cut model of the timed run the
same covers are met at clocks 104 (restart), 103 (the move, at the first
boundary), 138 (retry and the moved channel's job), 209 (second boundary) and
225 (restart after RUN falls and rises). The history script ticks one PFB frame before RUN is cleared,
so the history does not wrap within its trace, which takes 26 passes. The
wrap script meets only the covers that need no second rise of RUN, which are
the wrap, the zero tap and the older read.

The half-block script sends sub-band 0 frame 0 and sub-band 2 frame 0
before the first tick. Sub-band 0 frame 1 starts at its issue slot and ends
in time. Sub-band 2 frame 1 follows it and ends late. An empty sub-band 0
frame 2 starts at its issue slot, in the half of frame 0, and ends in time,
and RUN then falls for one clock once the bank has taken its PFB frame. The
bank's PFB frames take 264 clocks, so the script needs 16 of them, and the
cover task is the longest of the transmitter's runs. The wrap of the 11-bit
bank position comes only after 2,048 PFB frames and is reached by the
unbounded proof alone.

7.6 Limits
----------

That no channel has two jobs in flight, ten of the scheduler checker's
assertions, the input properties, the pool properties, the half-block
properties and the history properties are proved unbounded over every trace
of their sets' environments. The scheduler's block, order, frame, boundary,
restart and pool-claim properties, with the rest of its checker, are checked
in ``make formal`` along the scripted trace only. Over every job, done and
release timing of the register script they are checked by the timed run,
which reaches clock 166. That takes in the first restarts, the move at the
first plan boundary, the retry and the moved channel's first job of the new
plan in the cut model, but not the second boundary or the restart after RUN
falls and rises, which its covers meet by clocks 209 and 225.
The scripted runs reach every cover above. Two more tasks of the scheduler's ``.sby`` file stay outside
the make targets. ``driven`` frees the ticks of the timed run as well, and
``free`` leaves the whole environment free. Neither has been run to its depth.

An unbounded proof of the scheduler's block and frame properties was not
reached. The timed run takes about 9 s a clock near clock 90, 25 s near clock
105 and a minute or more past clock 145. Runs without the checker, or with
the harness's block assertions apart from the others, were as slow up to
clock 115. Merging equivalent registers before the unrolling cuts the time by
about two thirds, and narrower response limits or a job ready held high do
not change it. On the
model of the earlier script, with the load check in place, ``abc pdr`` gave
no result in 6 minutes. ``a_queued_plan`` holds along the scripted trace and
in the timed run, but its induction step, a comparison of two counts over the
32 entries of the slot queue, gave no answer within one to four minutes from
yices or bitwuzla at depths 2 and 8.

The input proof of ``make formal`` gives jobs to two channels, so the retire
buffer never holds more than two job ends. The proof with jobs to four
channels fills the buffer, but no proof sends a job end into a full buffer,
which the scheduler's job rate rules out and ``a_retire_room`` checks in
simulation. The proof reads only the tag bit of each block. The other
48 bits pass through the same queue word and the same zeroing of absent
blocks, which the checker's ``a_absent_zero`` checks on the whole word in
simulation. That a late drop is posted within 512 clocks
(``a_late_drop_posted``) is a bound on progress and is checked in simulation
only.

The pool proof covers the placement unit under the scheduler's pool rule.
That the scheduler gives a block only a spectrum that no earlier block still
holds (``a_pool_claim_free``) is checked along the scheduler's scripted trace
and by the timed run to clock 166, and that a walk claims only a spectrum the
unit does not hold (``a_claim_free``) is proved unbounded. The ownership
assertions of section 7.3 do not yet make ``a_pool_claim_free`` inductive. A
state that the induction starts in can have a walk whose count of issued jobs
has wrapped past the length of its list, and bounding it needs invariants on
the plan buffers' index entries, which are not written. The half-block proof holds under the three rules of its environment
(section 7.2), of which the scheduler's side is not proved.

The history proof stands on the transform stand-in, which gives each input
transform one output transform in natural order, and on the MAC control.
It reads no sample or coefficient, so the datapath of the lanes and of the
output is outside it. Its cover trace holds one PFB frame before RUN is
cleared, so no slot that was valid before RUN is set again is read as zero
after it within the trace, and the wrap of the history is met only by the
wrap script of ``make formal-deep``.

The half-block harness lets a block of a sub-band follow the previous one in
the next clock, as the inverse transform can (FFT Engine, section 4). Such a
block begins before the block ahead of it has ended, so the end of that
block also sets or clears the tail-valid bit carried by the later block's
samples. The ``tail`` task of the set asserts that a block adds a kept tail
only while the last block of its sub-band ended in time and was not empty
(``a_tail_kept``). Its script sends sub-band 0 frame 0 before the first
tick, frame 1 from PFB frame 9, after its deadline, and frame 2 in the clock
after frame 1's last sample, and the assertion holds along all 4,460 clocks
(``make formal-tx_subband-tail``). The same assertion failed at step 4,436
before the end updated the later block's bit, when frame 2's first sample
added the dropped block's tail.
Along the cover script, where frame 1 of sub-band 0 adds its tail in time
and the late block is not followed at once, the same assertion and every
other assertion of the set hold for all 6,290 clocks.
