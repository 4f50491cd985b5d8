.. ============================================================================
.. spectrum_select.rst : spectrum buffer and bin selector
.. ============================================================================

================================
Spectrum Buffer and Bin Selector
================================

``gdc_spectrum_select`` holds the spectra of the 1,024-point forward
transform in a pool of ``SPEC_POOL`` buffers and serves channel jobs from
them. For each job it reads the 128 bins around the channel, multiplies them
by the channel profile, applies the odd-shift correction and streams the
windowed bins into the 128-point inverse transform at one bin per clock. The
arithmetic is that of the datapath arithmetic section (section 7, window,
profile and inverse transform).

1 Spectrum Pool
===============

1.1 Writing a Spectrum
----------------------

The pool has four buffers of ``SPEC_BINS`` complex bins, each a single-port
RAM of ``2 * SPEC_W`` bits (real part in the low half). The forward transform
writes its 1,024 outputs in bit-reversed position order, and each output is
written at its bin index, so the buffer also serves as the reorder memory of
that transform. The outputs of one forward job run from ``first`` to ``last``
and may have idle clocks between them, but two jobs never interleave.

A buffer is claimed by the first output of a forward job. The lowest-numbered
free buffer is taken. On the last output the buffer becomes complete and
``complete`` is pulsed with the buffer number and the sub-band, frame number
and overload bit of the job tag.

1.2 Buffer States
-----------------

Every buffer is in one of the states listed in the table.

=======  ============================================  =============================
State    Entered                                       Left
=======  ============================================  =============================
free     reset, or release after the last channel job  first output of a forward job
filling  first output of a forward job                 last output of that job
held     last output, with ``complete``                release
=======  ============================================  =============================

A held buffer is released when the window of the channel job whose descriptor
has ``last_of_spectrum`` set has been read, and ``release_valid`` is pulsed
with the buffer number. The buffer can be claimed again on the next clock.

1.3 Dropped Forward Jobs
------------------------

If no buffer is free at the first output of a forward job, the whole job is
dropped. ``overrun`` is pulsed once with the sub-band of the job, and no
``complete`` follows. The scheduler posts the event. The admission check
keeps this from happening under an admitted plan.

2 Channel Jobs
==============

2.1 Descriptors
---------------

Channel jobs arrive as ``job_desc_t`` descriptors on a valid and ready
handshake. The unit holds one descriptor beside the job whose window is being
read, so ``ready`` is high whenever that spare place is empty. The source must
hold ``valid`` and the descriptor stable until ``ready``. A descriptor may name
only a held buffer.

2.2 Window Stream
-----------------

A job reads bin ``(bin_offset + d) mod 1024`` for inputs ``r = 0 .. 127``,
with ``d = r`` below 64 and ``d = r - 128`` above, one bin per clock. The
window therefore wraps past bin 0 and past bin 1,023 with no special case.
Profile coefficient ``P_p[d + 64]`` is read in the same clock. The windowed
bins leave on the window stream with ``index = r``, ``first`` on ``r = 0``,
``last`` on ``r = 127`` and the descriptor as tag.

The 128 bins of a job leave on consecutive clocks. The first bin leaves 8
clocks after the clock in which the descriptor is accepted, when the unit is
idle. When the next descriptor has been accepted before the current window
ends, its bin 0 follows bin 127 of the current job on the next clock, so jobs
run back to back with no idle clock. A profile access that is waiting when a
window ends delays the next job by exactly one clock (section 3).

3 Profile Memory
================

The profile memory holds ``PROFILES`` profiles of ``PROFILE_BINS``
coefficients of ``PROFILE_COEF_W`` bits, in one single-port RAM. The RAM
and its access port are the module ``gdc_profile_port``, which the
transmitter's placement unit also instantiates. Register access
``PROFILE[p].BIN[b]`` reaches it at index ``p * 128 + b``. The outcome of each
access is given in the table.

===================  ===========================================================================
Access               Outcome
===================  ===========================================================================
write, index < 1024  low ``PROFILE_COEF_W`` bits of ``wdata`` stored, ``done`` on the next clock
read, index < 1024   coefficient in the low ``PROFILE_COEF_W`` bits of ``rdata``, zero above,
                     ``done`` 4 clocks after service
index >= 1024        ``done`` with ``error`` on the next clock, no effect
===================  ===========================================================================

Window reads have priority. An access is served in the first clock in which no
window is being read. When an access is waiting at the end of a window, the
next job is held for one clock and the access is served in that clock, so a
run of back-to-back jobs loses one clock per access. A read therefore
completes (``done`` high) at most ``PROFILE_BINS + RAM_READ_LATENCY + 2`` =
133 clocks after ``req`` rises. A profile written while a job that uses it is
being read gives that job a mix of old and new coefficients, so firmware
loads profiles before it enables the channels that use them.

4 Ports
=======

The unit has the ports listed in the table.

==================  ===================  ============================================================================
Port                Interface            Use
==================  ===================  ============================================================================
``clk``, ``rst_n``  signals              clock and synchronous active-low reset
``spectrum_in``     ``gdc_stream_if``    forward transform output (``SPEC_W``, 10-bit bin index, ``fwd_tag_t``), sink
``pool``            ``gdc_spectrum_if``  complete, overrun and release to the scheduler
``job_in``          ``gdc_job_if``       channel job descriptors, sink
``profile``         ``gdc_access_if``    profile memory access, completer
``window``          ``gdc_stream_if``    windowed bins (``WINDOW_W``, 7-bit index, ``job_desc_t``), source
==================  ===================  ============================================================================

The pool events have the timing given in the table, in clocks after the input
event at the ports of the unit.

=================  ================================================  ======
Event              Input event                                       Clocks
=================  ================================================  ======
``complete``       last output of the forward job                    2
``overrun``        first output of a dropped forward job             2
``release_valid``  bin 127 of the last job leaves the window stream  -5
=================  ================================================  ======

5 Reset
=======

Reset frees every buffer, empties the descriptor place and ends any window or
profile access in progress. While ``rst_n`` is low, ``ready`` and ``done`` are
low and the forward transform output is ignored. RAM contents are kept but not
relied upon, because a spectrum is read only after it has been written since
the reset, and profiles must be loaded again.
