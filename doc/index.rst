Hoheria-OFDMRX
==============

.. toctree::
   :maxdepth: 2

   interface
   architecture
   design_review
   test_plan
   model
   frontend
   fft
   search
   sched
   post_fft
   cp_corr
   sss_detect
   chan_est
   track_loop
   control
   timing
   testbench
