Ingress rows
============

Ingress owns six resources of the configuration bus. Every write replaces a
whole row. Bit 0 of a row is bit 0 of the record's first data word. Ingress
resources are not double-banked, so the ``bank`` and ``stage`` fields of a
record are ignored, except that the module and bank fields still decide
whether the write is held behind a pending commit (see :doc:`../cfg`,
Commit, drop mode and sync). A write whose row index is out of range is
ignored.

A row whose ``module_id`` is above 32 is stored with ``valid`` cleared, so it
never classifies a frame.

VLAN map (``RES_VLAN_MAP``)
---------------------------

4,096 rows of 7 bits, indexed by ``index`` (the outer VLAN ID). The rows are
held in a RAM with SECDED check bits, so ``inject_single`` and
``inject_double`` apply to this resource.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``valid``
     - 0
     - the row classifies tagged frames with this VID
   * - ``module_id``
     - 6:1
     - module of the frame

VNI map (``RES_VNI_MAP``)
-------------------------

64 rows of 32 bits, indexed by ``index`` (entry 0 to 63). Every valid entry
is compared with the frame's VNI, and the lowest matching entry wins.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``valid``
     - 0
     - the entry takes part in the match
   * - ``module_id``
     - 6:1
     - module of the frame
   * - reserved
     - 7
     - write zero
   * - ``vni``
     - 31:8
     - VXLAN or Geneve VNI

Port default (``RES_PORT_DEFAULT``)
-----------------------------------

One row of 7 bits per port, indexed by ``index`` (the ingress port, 0 on the
NIC build, 0 to 3 on the switch build). The layout is that of the VLAN map.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``valid``
     - 0
     - frames that neither map classifies go to ``module_id``
   * - ``module_id``
     - 6:1
     - default module of the port

Module enable (``RES_MODULE_ENABLE``)
-------------------------------------

One row of 1 bit per module, selected by the record's ``module_id`` (0 to
32). ``index`` is ignored.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``enable``
     - 0
     - frames of the module are accepted. After reset every module is
       disabled

Reserved port (``RES_RESERVED_PORT``)
-------------------------------------

A single row of 24 bits. ``index`` is ignored.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``enable``
     - 0
     - drop data frames whose outer UDP destination port equals ``port``
   * - reserved
     - 7:1
     - write zero
   * - ``port``
     - 23:8
     - reserved UDP port

Policer (``RES_POLICER``)
-------------------------

One row of 128 bits per module, selected by the record's ``module_id`` (0 to
32). ``index`` is ignored. The packet bucket fills the first data word and
the byte bucket the second, each with the layout below. A write refills both
buckets to their burst size.

.. list-table::
   :header-rows: 1

   * - field
     - bits (packet bucket, byte bucket)
     - meaning
   * - ``enable``
     - 0, 64
     - the bucket can drop frames of the module
   * - reserved
     - 7:1, 71:65
     - write zero
   * - ``rate``
     - 31:8, 95:72
     - tokens added per cycle, unsigned with 16 fraction bits (packets or
       bytes per cycle times 65,536)
   * - ``burst``
     - 55:32, 119:96
     - bucket size in whole tokens (packets or bytes)
   * - reserved
     - 63:56, 127:120
     - write zero
