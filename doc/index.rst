Angetenar-FHE
=============

.. toctree::
   :maxdepth: 2

   architecture
   interface
   scratchpad
   ntt
   automorphism
   alu
   bconv
   streaming
   keyswitch
   verification
   formal
   design_review
