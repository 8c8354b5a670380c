Fafnir-DMA
==========

Eight-channel AXI4-Stream to AXI4 write DMA with descriptor rings. Release 1.0.0.

.. toctree::
   :maxdepth: 2

   spec
   interfaces
   registers
   programming
   integration
   design_review
   mutants
   changelog
