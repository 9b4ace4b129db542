Units
=====

Each unit has a page with its operation, ports, latency, word lengths and
the tests that cover it. The units are listed in the order in which a
sample meets them.

.. toctree::
   :maxdepth: 1

   common
   ingress
   sync
   fft
   symbuf
   chest
   mmse
   backend
   chan_update
   framer
   control
