Fafnir-DMA
==========

Eight-channel AXI4-Stream to AXI4 write DMA with descriptor rings.

.. toctree::
   :maxdepth: 2

   spec
   interfaces
   design_review
