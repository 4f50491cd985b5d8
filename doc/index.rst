.. ============================================================================
.. index.rst : contents of the receiver documentation
.. ============================================================================

===========
Geelong-DDC
===========

Geelong-DDC is a channelizing receiver that delivers the soft symbols of up to
2,048 narrowband PSK channels from one wideband complex input. Its documents
are listed below.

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
