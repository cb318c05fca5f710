Configuration controller rows
=============================

The configuration controller owns no resource on the configuration bus.
Its counters, flags and logs are reached through the registers of
:doc:`../registers`. This page gives how a write record becomes a row, which
is the same for every resource.

Bus write
---------

A write record to any resource except ``RES_STATEFUL`` drives one
``cfg_wr_t`` on ``o_cfg`` for one cycle. Egress tables are written on the
same bus, and a unit takes a row only when ``egress`` matches its own mode.

.. list-table:: ``cfg_wr_t`` from a write record
   :header-rows: 1

   * - field
     - bits of ``cfg_wr_t``
     - value
   * - ``egress``
     - 1
     - header bit 48, the egress select
   * - ``valid``
     - 1
     - 1 for exactly one cycle per record
   * - ``res``
     - 8
     - header bits 59:52
   * - ``stage``
     - 3
     - header bits 47:45, 0 to 3 for an egress stage resource
   * - ``module_id``
     - 6
     - header bits 44:39
   * - ``bank``
     - 1
     - header bit 38
   * - ``index``
     - 16
     - header bits 31:16, below the resource's depth
   * - ``inject_single``
     - 1
     - error injection armed for this resource, stage and egress select,
       single-bit
   * - ``inject_double``
     - 1
     - error injection armed for this resource, stage and egress select,
       double-bit
   * - ``data``
     - 1,024
     - data word ``k`` in bits ``64k+63:64k`` for ``k`` below the record
       length, zero above

Row bit ``i`` of a resource is ``data[i]``. A row wider than the record's
data words is zero in its upper bits, and data bits at or above the row
width are ignored by the owning unit. The row layouts are in the rows page
of each unit.

Stateful word
-------------

A write to ``RES_STATEFUL`` (index 0 to 65,535) becomes one maintenance
slot, ``maint_t`` on ``o_maint``, instead of a bus write. With the egress
select set (index 0 to 16,383) it becomes a slot on ``o_egress_maint`` for
``mns_egress``, which inserts it among the egress launches.

.. list-table:: ``maint_t`` from a stateful write
   :header-rows: 1

   * - field
     - bits of ``maint_t``
     - value
   * - ``op``
     - 2
     - ``MAINT_WRITE``
   * - ``stage``
     - 3
     - header bits 47:45
   * - ``alu``
     - 1
     - index bit 15, or bit 13 for an egress write
   * - ``addr``
     - 15
     - index bits 14:0, or bits 12:0 with zero above them for an egress
       write
   * - ``data``
     - 32
     - bits 31:0 of data word 0, zero when the record has no data word
   * - ``inject_single``
     - 1
     - as for a bus write
   * - ``inject_double``
     - 1
     - as for a bus write

The module and bank fields of a stateful write do not reach the stage.
They only decide whether the write is held while a commit of that module
is pending, as described in :doc:`../cfg`.

The scrubber sends its stateful reads on the same two ports, as ``maint_t``
with ``op`` set to ``MAINT_SCRUB``, the stage and the word, and a waiting
scrub slot gives way to a stateful write of its own pipeline.
