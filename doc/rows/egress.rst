Egress rows
===========

Egress owns one resource, the DWRR quantum (``RES_DWRR_QUANTUM``, 0x08).
It has one row per output and module. The record's index is the output (0
on the NIC build, 0 to 3 on the switch build) and its module field is the
queue. The bank, the stage and the error-injection bits are ignored,
because the quanta are flops without check bits and are not banked. A
record with an index at or above the number of outputs, or with a module
above 32, is ignored. Bit 0 of the row is bit 0 of data word 0 of the
record.

A quantum that is on the configuration bus in cycle ``t`` is used by the
decisions from cycle ``t+2`` on. Reset sets every quantum to
2,048 bytes, and no init sweep is needed.

.. list-table:: DWRR quantum (16 bits, index = output, module = queue)
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``quantum``
     - 15:0
     - bytes added to the queue's deficit at each visit, 0 to 65,535. A
       quantum of zero means the queue is never served
