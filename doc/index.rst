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
   tenants
   formal
   synthesis
   design_review
