Angetenar-FHE
=============

.. toctree::
   :maxdepth: 2

   architecture
   interface
   scratchpad
   ntt
   streaming
   verification
   design_review
