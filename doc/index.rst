Megrez-FEC
==========

.. toctree::
   :maxdepth: 2

   architecture
   interface
   datapath
   verification
   tdi
   design_review
   known_issues
