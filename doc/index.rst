Siamang-DSP reference manual
============================

.. toctree::
   :maxdepth: 2

   programming_model
   isa
   memory
   exceptions
   sysregs
   debug
   interface
   microarchitecture
   ordering_model
   verification
   design_review
   known_issues
