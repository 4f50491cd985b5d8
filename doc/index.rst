.. ============================================================================
.. index.rst : contents of the receiver documentation
.. ============================================================================

===========
Geelong-DDC
===========

The documentation of the receiver is split by subject. The design description
and the ports and registers come first, then the arithmetic, the units, and
the verification results.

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
