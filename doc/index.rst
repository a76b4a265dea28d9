Bethel-RS
=========

Bethel-RS is a Reed-Solomon encoder and soft-decision decoder subsystem over
GF(2^8) for IHP SG13G2.

.. toctree::
   :maxdepth: 2

   interface
   architecture
   design_review
   test_plan
