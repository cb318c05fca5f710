Minas-RMT
=========

.. toctree::
   :maxdepth: 1

   interface
   registers
   units
   ingress
   buffer
   parser
   stage
   deparser
   egress
   cfg
   verification
   design_review
