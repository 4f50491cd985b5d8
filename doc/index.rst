.. ============================================================================
.. index.rst : contents of the receiver documentation
.. ============================================================================

===========
Geelong-DDC
===========

Geelong-DDC is a channelizing receiver that delivers the soft symbols of up to
2,048 narrowband PSK channels from one wideband complex input, with a companion
transmitter that synthesizes the same channel plan. The receiver's documents
are listed first and the transmitter's after them.

.. toctree::
   :maxdepth: 1

   specification
   interface
   datapath
   wordlength
   front_end
   fft
   spectrum_select
   scheduler
   condition
   symbol_engine
   loops
   test_plan
   coverage
   formal
   layout
   design_review
   tx_design
   tx_interface
   tx_datapath
   tx_wordlength
   tx_input
   tx_modulator
   tx_place
   tx_pfb
   tx_scheduler
   tx_regs
   tx_layout
