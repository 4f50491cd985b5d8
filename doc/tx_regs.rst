.. ============================================================================
.. tx_regs.rst : structure and timing of the transmit register file
.. ============================================================================

=========================
Transmitter Register File
=========================

The register file ``gdc_tx_regs`` is the APB4 completer of the transmitter. It
holds the direct registers, the five counters, the interrupt status and the
event queue, and it reaches the tables of the other units through one
indirect access port each. It has the structure of the receiver's register
file, and its registers, fields and access rules are those of the Transmitter
Ports and Registers section.

1 Structure
===========

1.1 Transfer State
------------------

A transfer is decoded in its setup clock from ``paddr``, ``pwrite``, ``pwdata``
and ``pstrb``. A write to a direct register takes effect at the end of that
clock, and the response is held in registers, from which ``prdata``,
``pready`` and ``pslverr`` are decoded. ``pready`` is also gated by ``rst_n``,
which keeps it low in reset. The state machine, the unit requests and the
status snapshot sit in ``gdc_reg_access``, which the receiver's register file
also instantiates, and the decode, direct registers, counters and interrupts
stay in ``gdc_tx_regs``. The state machine has three states.

===========  ==================================================================
State        Function
===========  ==================================================================
IDLE         Waits for ``psel``, decodes the transfer and performs a direct
             write
WAIT         Holds the request of an indirect access until the unit answers
RESPOND      Drives ``pready`` until the access phase ends
===========  ==================================================================

A transfer is taken from IDLE whether or not ``penable`` is already high, so a
transfer whose setup phase lies in reset is served in the first clock after
it. A refused transfer goes from IDLE to RESPOND and changes no register.

1.2 Indirect Access
-------------------

Each table is reached through a ``gdc_access_if`` port. The request holds its
index, write flag and data until the unit answers with ``done``, and an answer
with ``error`` ends the transfer with ``pslverr``. The ports and their indices
are listed below.

==============  ===============  ===========================  =================
Port            Unit             Index                        Index step
==============  ===============  ===========================  =================
``chan``        Scheduler        channel * 4 + word           None
``status``      Scheduler        channel * 2 + word           None
``profile``     Placement        profile * 128 + bin          Wraps at 1,024
``coef``        Synthesis bank   Tap                          Wraps at 3,072
``pulse``       Modulator        Entry                        Wraps at 512
==============  ===============  ===========================  =================

Table writes pass the field bits of ``pwdata`` only, and table reads are
sign-extended from the field width in the register file, whatever the unit
returns above it. The index register advances when the unit's answer carries
no error.

The event queue is the receiver's ``gdc_event_queue`` with five sources, in
the order input, modulator, scheduler, sub-band buffer and bank. It sits inside
the register file behind its own access port, with index 0 for
``EVENT_DATA`` and index 1 for ``EVENT_STATUS``.

1.3 Status Snapshot
-------------------

A read of ``STATUS_DATA0`` fetches word 0 and then word 1 of the channel, and
the request drops for one clock between the fetches. When the scheduler
reports a job of the selected channel done, or a pending commit ends, between
the start of the first fetch and the end of the second, both words are fetched
again. The scheduler writes the status one clock after the done report, so a
report of the clock before also counts. Word 1 is kept as ``STATUS_DATA1``.

1.4 Interrupts and Counters
---------------------------

A status bit is set one clock after an event of its kind is posted by any
source. ``CLIP`` and ``UNDERFLOW`` follow the bank's sticky flags, and a write
of 1 sends a one-clock clear to the bank in the clock after the write, in
which the bit still shows the flag as it was. In the clock after that, in which
the first read after the write can start, each bit shows the bank's flag as it
stands, the flag that the bank holds after the clear. A clip or an underflow in
the clock of the clear keeps the flag, so the bit stays 1 and ``irq`` does not
fall (Transmitter Ports and Registers, section 12), and otherwise it reads 0
until the bank's flag rises again. ``irq`` is registered from the status and
enable bits.

The counters add their step in one 33-bit sum and hold at 0xFFFF_FFFF on a
carry. ``UNDERRUN_COUNT`` adds the number of symbols that the modulator
reports with each job, and the other counters add one per pulse. A clearing
write loads the step of its own clock.

2 Timing
========

The table gives the wait states of a transfer. ``L`` is the number of clocks
that the unit holds its answer off after the first clock of the request, and
``L0`` and ``L1`` are those of the two fetches of a status read.

====================================  ===============================
Transfer                              Wait states
====================================  ===============================
Direct register                       0
Refused transfer                      0
``EVENT_DATA``, ``EVENT_STATUS``      2
``CHAN_DATA0..2``                     2 + L
``PROFILE_DATA``, ``PULSE_DATA``      2 + L
``PFB_COEF_DATA``                     2 + L
``STATUS_DATA0``                      5 + L0 + L1
Setup phase in reset                  1 more than the above
====================================  ===============================

A ``STATUS_DATA0`` read that fetches again takes 6 + L0 + L1 more clocks for
each further pair.

The longest path of the register file is the address decode into the direct
write enables and the read multiplexer, a 16-bit compare and a 32-bit
multiplexer of about 27 inputs. The counter sums are 32-bit adds with a
saturating select.
