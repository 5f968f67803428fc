Watershed-RDC
=============

.. toctree::
   :maxdepth: 2

   interface
   spec/overview
   spec/frontend
   spec/timing
   spec/equalizer
   spec/aligner
   spec/framer
   spec/sample_buffer
   spec/detector
   spec/sova
   spec/noise_stats
   spec/registers
   design_review
   verification
   results
   mutants
