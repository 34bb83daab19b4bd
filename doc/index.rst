Angetenar-FHE
=============

.. toctree::
   :maxdepth: 2

   architecture
   interface
   scratchpad
   ntt
   alu
   bconv
   streaming
   keyswitch
   verification
   design_review
