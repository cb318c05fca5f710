Minas-RMT
=========

.. toctree::
   :maxdepth: 1

   interface
   switch
   registers
   units
   ingress
   buffer
   parser
   stage
   deparser
   egress
   egress_pipeline
   landing
   cfg
   verification
   pnr
   design_review
