=============
Jiuhua-XBAR
=============

.. toctree::
   :maxdepth: 2

   interface
   architecture
   design_review
   test_plan
   implementation
