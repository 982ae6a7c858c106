=======================
Semnan last-level cache
=======================

.. toctree::
   :maxdepth: 2

   interface
   microarchitecture
   protocol_models
   design_review
