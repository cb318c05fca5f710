Egress rows
===========

Egress owns two resources, the DWRR quantum and the egress enable. Both
are flops without check bits, so the error-injection bits are ignored and
no init sweep is needed. Bit 0 of a row is bit 0 of data word 0 of the
record.

DWRR quantum
------------

The quantum (``RES_DWRR_QUANTUM``, 0x08, egress select clear) has one row
per output and module. The record's index is the output (0 on the NIC
build, 0 to 3 on the switch build) and its module field is the queue. The
bank and the stage are ignored, because the quanta are not banked, but
the bank field still decides whether the write is held behind a pending
commit of the module (see :doc:`../cfg`, Commit, drop mode and sync). A
record with an index at or above the number of outputs, or with a module
above 32, is ignored, and so is code 0x08 with the egress select set.

A quantum that is on the configuration bus in cycle ``t`` is used by the
decisions from cycle ``t+2`` on. Reset sets every quantum to 2,048 bytes.

.. list-table:: DWRR quantum (16 bits, index = output, module = queue)
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``quantum``
     - 15:0
     - bytes added to the queue's deficit at each visit, 0 to 65,535. A
       quantum of zero means the queue is never served

Egress enable
-------------

The egress enable (code 0x04 with the egress select set) has one row per
module and bank, index 0. Code 0x04 without the egress select is the
ingress module enable, which egress ignores. A record with a nonzero index
or a module above 32 is ignored. The stage is ignored.

A row on the configuration bus in cycle ``t`` is used by launches from
cycle ``t+2`` on. Reset clears every enable, so a release 1.0
configuration image passes every packet through the egress pipeline
unchanged. Load the egress parse program of a module before you set its
enable, because an enabled module without one drops all its packets as
parse errors. The usual way is to write the egress tables and the enable
into the inactive bank and commit.

.. list-table:: Egress enable (1 bit, index 0, module and bank of the record)
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``enable``
     - 0
     - the module's packets of this bank run its egress program. At 0
       they pass the egress pipeline unchanged
