Angetenar-FHE
=============

.. toctree::
   :maxdepth: 2

   architecture
   interface
   scratchpad
   ntt
   streaming
   keyswitch
   verification
   design_review
