.. ============================================================================
.. tx_modulator.rst : transmit modulator unit
.. ============================================================================

=========================
Transmit Modulator
=========================

The modulator ``gdc_tx_modulator`` turns the symbols of one channel job into
the job's 128-point block for the 128-point forward transform. It maps the
symbols with Gray coding and differential encoding, shapes them with the
interpolated pulse table at the channel's symbol rate, applies the channel
gain and mixes the result with the fine-frequency NCO. The bits of every step
are those of the Transmitter Datapath Arithmetic, sections 2 to 4. The unit
takes one job at a time and sustains one job per 128 clocks on four
complex-by-real MAC lanes. The state that a channel carries from job to job
lives in the modulator context RAM, and the pulse table in its own RAM behind
an access port.

1 Structure
===========

The unit has three parts, which work on different jobs at the same time.

* The front (``gdc_tx_modulator``) takes a job, reads the channel context,
  decides the burst state, walks the symbols of the job, writes the context
  back and reports the job's end, its events and its underruns.
* The shaper (``gdc_tx_mod_shaper``) makes the 64 samples of the job on the
  four MAC lanes, applies gain and NCO, keeps the samples in a block buffer and
  puts out the 128-point block. Its sine and cosine come from
  ``gdc_tx_mod_sincos`` (section 4.1).
* The pulse table (``gdc_tx_mod_pulse``) holds ``PULSE[0..511]``, reads the
  table words for the shaper and serves the access port.

The front prepares the next job while the shaper runs the current one, and
hands the job over in the clock in which the shaper finishes. The shaper's
pipeline drains while the next job enters it, so jobs offered back to back
are accepted exactly 128 clocks apart.

The memories are listed in the table.

=================  ==============================  ============================
Memory             Organization                    Wrapper
=================  ==============================  ============================
Context            ``CHANNELS`` x 91               ``gdc_ram_sp``
Pulse table        2 banks of 32 x 144             ``gdc_ram_sp``
Block buffer       64 x 36                         ``gdc_ram_1r1w``
=================  ==============================  ============================

2 Context
=========

2.1 Layout
----------

The context of a channel is one word of 91 bits, laid out as the table shows.
Read latency is ``ram_read_latency(0)`` (3 clocks).

============  ===============  ==============================================
Bits          Field            Content
============  ===============  ==============================================
``[0]``       running          The channel is in a burst
``[39:1]``    timing           ``t``, ``TX_TIMING_W`` bits, 19 fraction bits
``[63:40]``   theta            Carrier phase for sample 0 of the next job
``[66:64]``   octant           Differential octant ``o[ceil(tE) - 1]``
``[74:67]``   start frame      Frame of the job that started the burst
``[90:75]``   underrun count   Saturating at 0xFFFF
============  ===============  ==============================================

2.2 Read, Restart and Write
---------------------------

The context is read in the clock in which the job is accepted. A job whose
descriptor has ``restart`` set reads nothing and starts from the reset state:
not running, ``t = 0``, ``theta = 0``, the octant at the initial value of its
mode, start frame 0 and underrun count 0. The whole word is written 25 clocks
after the accept, and the retire report follows in the next clock, so the next
job of the channel, which the input unit issues only after the report, reads
the new state.

Reset clears no RAM. A channel's context is defined once the channel has had a
restart job, which the scheduler issues as the first job of every enabled
channel.

3 Symbol Walk
=============

3.1 Burst State and Times
-------------------------

The front applies section 2.4 of the datapath arithmetic. A channel that is
not running starts when ``B[0]`` is present, with ``t = 16 qb - 4``. All further
times are taken relative to the window base, ``ts = t - 16 qb`` and
``te = ts + 64 r``, as signed numbers. The due symbols are those with
relative index ``ceil(ts)`` to ``ceil(te) - 1``.

3.2 Slots
---------

Slot ``s`` (``s = 0 .. 63``) holds the symbol with relative index
``d = s - 7``. For a channel that is running and a rate step of at most 0.5,
every symbol that a sample reaches lies in ``d = -7 .. 54``, so the slots
cover the job. The walk visits four slots per clock over 16 clocks and writes
for each a code of 4 bits: the live flag (section 2.5) and an octant value.

For BPSK, QPSK and 8PSK the octant value is the symbol's octant. Descriptor
mode codes 5 to 7 map as 8PSK. For pi/4-QPSK and DQPSK it is the running sum
``P[s]`` of the octant steps of the live symbols in slots 0 to ``s``, modulo 8.
With ``c = ceil(ts) - 1`` the last symbol already due and ``oc`` its octant
from the context, the octant of the symbol in slot ``s`` is

``o = oc + P[s] - P[c + 7]`` (modulo 8)

which runs the chain of section 3.1 forward from ``c`` and backwards for the
older symbols that the pulse still reaches. The job stores
``oc + P[ceil(te) + 6] - P[c + 7]``. The absolute modes store the octant
unchanged.

3.3 Underruns, Burst End and Advance
------------------------------------

The walk counts the due symbols with ``d >= 0`` that are absent and not beyond
the end-of-burst symbol ``ke``. The burst ends when ``ke`` exists and
``floor(te) >= ke + 4``, and the advance is then ``e + 1``. A running job that
does not end advances by ``(floor(te) - 3) >> 4`` (arithmetic shift), and a
job that does not run advances by 0. A job that does not run makes 128 zeros
and changes only ``theta``.

4 MAC Schedule
==============

4.1 Term Groups
---------------

Sample ``m`` takes job clocks ``2m`` and ``2m + 1``. In the first clock lane
``l`` forms term ``j = l`` of section 4.1, and in the second term ``j = l + 4``,
so the 512 complex-by-real products of a job take exactly 128 clocks. The
timing ``t[m]`` steps by ``rate_step`` and the carrier phase by ``inc`` after
the second clock of every sample.

A term group enters stage 0 of the shaper pipeline in its job clock and moves
one stage per clock, as the table shows.

=======  ==================================================================
Stage    Work
=======  ==================================================================
0        Slot of each lane's symbol, code lookup, pulse read (first clock)
1 - 3    Pulse table read
4        Pulse entries of the lane's term, difference, fraction copy
5        Interpolation, as two partial products
6        Pulse term ``p[j]``, constellation point ``a``
7        Complex-by-real products, each as two partial products, carrier phase
         into ``gdc_tx_mod_sincos``
8        Partial-product pair sums
9        Four-lane sum
10       First-clock sum kept, sample sum in the second clock
11       Shaper requantization to ``TX_MOD_W``, gain copies
12       Gain products, as two partial products
13       Gain product sum
14       Gain requantization, sine and cosine copies
15       Mix products with sine and cosine, each as two partial products
16       Mix sums
17       Mix requantization
18       Block buffer write
=======  ==================================================================

Each product operand that feeds more than one product is held in one
register for each product that reads it. These copies carry the ``keep``
attribute, because synthesis would otherwise merge them and the merged
register misses the clock on its fan-out.

``gdc_tx_mod_sincos`` takes the phase at stage 7 and its outputs are copied
at stage 14, ``TX_SINCOS_LATENCY`` (7) clocks later. It gives the values of
the receiver's ``gdc_sincos``, one clock later, because it forms each slope
product from four registered partial products of the halves of the scaled
offset and of the table value, and joins them over two clocks. The
modulator's output timing is unchanged. Sample ``m`` is written into the
block buffer at job clock ``2m + 19``, which still leaves the read of
sample 63 three clocks after its write.

4.2 Block Output
----------------

The block buffer is read from job clock 53 on, one point per clock, so point
``v`` leaves at job clock ``57 + v``. Points 0 to 31 and 96 to 127 are zeros,
and point ``v`` from 32 to 95 is sample ``v - 32``. The read of every sample
follows its write, and the next job overwrites a sample only after it has been
read. The block is contiguous: ``valid`` is high for 128 clocks in a row,
``index`` counts 0 to 127, ``first`` marks point 0 and ``last`` point 127, and
``tag`` is the ``tx_chan_tag_t`` of the job (spectrum, bin offset, profile,
frame and channel of the descriptor).

5 Pulse Table
=============

5.1 Organization
----------------

Entry ``i = 64 j + h`` sits in bank ``h mod 2``, word ``h >> 1``, bits
``18j + 17 : 18j``. A sample with phase ``h`` reads both banks in its first
clock, one for ``h`` and one for ``h + 1``, and gets ``PULSE[64 j + h]`` and
``PULSE[64 j + h + 1]`` for all eight terms. For ``h = 63`` the upper entry of
term ``j`` is ``PULSE[64 (j + 1)]`` from word 0 of the even bank, and that of
term 7 is 0. The job leaves every second clock free on both banks.

5.2 Access
----------

The access port (``gdc_access_if``, index 9 bits, data 32 bits) reads and
writes single entries at any time. An access reads the word in a free clock,
and a write then replaces the entry and writes the word back in the next free
clock. A read returns the entry sign-extended to 32 bits. ``error`` is always
0. ``done`` is asserted for one clock, 5 to 6 clocks after ``req`` rises for a
read and 6 to 8 clocks for a write. A new request is taken from the second
clock after ``done``. A job that reads the table while a write is under way sees the old or
the new entry.

6 Retire Report and Events
==========================

The retire report (``gdc_tx_retire_if``) is valid for one clock after the
context write and carries the channel, the advance, and the running flag,
underrun count and start frame of the new state. In the same clock
``underrun_valid`` is high when the job found underruns, with their number on
``underrun_symbols``.

The events follow on the next clocks, one per clock, in the order burst start,
underrun and burst end, each at most once per job. Bits not listed are 0.

====  ===========  ==============================================
Kind  Event        Information
====  ===========  ==============================================
1     Burst start  10:0 channel, 23:16 frame of the job
4     Underrun     10:0 channel
5     Burst end    10:0 channel, 23:16 frame of the job
====  ===========  ==============================================

7 Timing
========

The table gives the clocks from the clock in which a job is accepted, for a
job that finds the shaper free. A job accepted while the shaper runs the
previous job waits for it, at most 101 clocks, and its block then follows the
previous block directly.

======================================  ========
Event                                   Clock
======================================  ========
Context read                            0
Context write                           25
``retire.valid``, ``underrun_valid``    26
Events                                  27 to 29
``fetch.ready`` again                   27
First point of the block                84
Last point of the block                 211
======================================  ========

Jobs offered back to back are accepted 128 clocks apart, and their first
points then lie 185 clocks after the accept.

8 Ports
=======

The unit has the ports listed in the table.

======================  ===============================  ===========================================
Port                    Interface                        Use
======================  ===============================  ===========================================
``clk``, ``rst_n``      signals                          Clock and synchronous active-low reset
``fetch``               ``gdc_tx_fetch_if.sink``         Job with window base and four blocks
``out``                 ``gdc_stream_if.source``         Job block (``TX_MOD_W``, 7-bit index,
                                                         ``tx_chan_tag_t`` tag)
``retire``              ``gdc_tx_retire_if.source``      Job end
``pulse``               ``gdc_access_if.completer``      Pulse table access (9-bit index)
``event_out``           ``gdc_event_if.source``          Burst start, underrun, burst end
``underrun_valid``      output, 1 bit                    Job with underruns
``underrun_symbols``    output, 7 bits                   Underruns of the job
======================  ===============================  ===========================================

``fetch.ready`` is high only while the front is idle. The stream, the retire
report and the events have no backpressure.

During reset the unit accepts no job and drives no point, report or event. A
job in the unit when reset is asserted is lost, and its context may or may not
have been written, so the scheduler restarts such a channel. The context RAM
and the pulse table keep their contents through reset.

9 Readings of the Arithmetic
============================

The following points are not stated in the datapath arithmetic, and the unit
implements them as given here, in agreement with the transaction model.

* The octants of the symbols older than ``c`` that the pulse still reaches are
  found by running the chain backwards from ``oc`` over the live symbols of
  the job's own blocks. This matches the octants sent when those symbols were
  due only because a block that was absent for a due symbol never enters the
  queue later.
* The absolute modes leave the stored octant unchanged.
* The burst-end event carries the frame of the job in which the burst ends.
* Symbols outside slots 0 to 63 read as absent. Under the admitted rate steps
  (0.125 to 0.5) and a window base moved by the retire reports, no sample
  reaches them.
