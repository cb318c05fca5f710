Registers
=========

The AXI4-Lite slave has a 16-bit byte address and 32-bit data. Registers
are 32 bits wide and word aligned, and the two low address bits are
ignored. Writes honour ``wstrb`` byte by byte. The port takes one read and
one write at a time, and a read returns its data three cycles after its
address is accepted when ``rready`` is high. It answers from the first
cycle after reset, also during the init sweep.

A read or write of an offset that is not in this map gets ``SLVERR``, and
a read of it returns zero. Writes to read-only registers, counters
included, are ignored and get ``OKAY``. No read has a side effect except
the counter low words, which latch the high word.

The C header ``sw/mns_regs.h`` gives every offset and field below with the
prefix ``MNS_``.

Access types:

* RO: read only.
* RW: read and write.
* W1C: a bit is set by hardware and cleared by writing 1 to it. A hardware
  event in the cycle of the clear leaves the bit set.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 10 24 8 14 44

   * - offset
     - name
     - access
     - reset
     - content
   * - 0x0000
     - ``ID``
     - RO
     - 0x4D4E5352
     - "MNSR"
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - major version in 31:16, minor in 15:0
   * - 0x0008
     - ``CONTROL``
     - RW
     - 0
     - see below
   * - 0x000C
     - ``STATUS``
     - RO
     - 0
     - see below
   * - 0x0010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt causes, see below
   * - 0x0014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x0018
     - ``COMMIT_DONE_LO``
     - W1C
     - 0
     - bit ``m``: a commit of module ``m`` (0 to 31) has completed
   * - 0x001C
     - ``COMMIT_DONE_HI``
     - W1C
     - 0
     - bit 0: a commit of module 32 has completed
   * - 0x0020
     - ``ECC_DOUBLE_LO``
     - W1C
     - 0
     - bit ``m``: a double-bit error was reported for module ``m`` (0 to 31)
   * - 0x0024
     - ``ECC_DOUBLE_HI``
     - W1C
     - 0
     - bit 0: a double-bit error was reported for module 32
   * - 0x0028
     - ``ECC_CORRECTED``
     - RO
     - 0
     - corrected single-bit errors, wraps at 2^32
   * - 0x002C
     - ``ECC_LOG``
     - RO
     - 0
     - last double-bit error, see below
   * - 0x0030
     - ``ERR_INJECT``
     - RW
     - 0
     - error injection, see below
   * - 0x0034
     - ``MGMT_ERROR_COUNT``
     - RO
     - 0
     - malformed records, wraps at 2^32
   * - 0x0038
     - ``MGMT_ERROR_HEADER_LO``
     - RO
     - 0
     - bits 31:0 of the last logged word
   * - 0x003C
     - ``MGMT_ERROR_HEADER_HI``
     - RO
     - 0
     - bits 63:32 of the last logged word
   * - 0x0040
     - ``MGMT_ERROR_CAUSE``
     - RO
     - 0
     - cause of the last malformed record in 3:0, codes in :doc:`cfg`
   * - 0x0044
     - ``SYNC_COUNT``
     - RO
     - 0
     - sync records completed, wraps at 2^32
   * - 0x0048
     - ``BUFFER_FREE``
     - RO
     - input
     - free cells not covered by a reservation, in 13:0
   * - 0x004C
     - ``BUFFER_RESERVED``
     - RO
     - input
     - reserved cells not yet taken, in 13:0
   * - 0x0050
     - ``BUFFER_HELD``
     - RO
     - input
     - cells taken and not yet freed, in 13:0
   * - 0x0054
     - ``ACTIVE_BANK_LO``
     - RO
     - 0
     - bit ``m``: active bank of module ``m`` (0 to 31)
   * - 0x0058
     - ``ACTIVE_BANK_HI``
     - RO
     - 0
     - bit 0: active bank of module 32
   * - 0x005C
     - ``DROP_MODE_LO``
     - RO
     - 0
     - bit ``m``: module ``m`` (0 to 31) is in drop mode
   * - 0x0060
     - ``DROP_MODE_HI``
     - RO
     - 0
     - bit 0: module 32 is in drop mode
   * - 0x0064
     - ``COMMIT_PENDING_LO``
     - RO
     - 0
     - bit ``m``: a commit of module ``m`` (0 to 31) waits for commit done
   * - 0x0068
     - ``COMMIT_PENDING_HI``
     - RO
     - 0
     - bit 0: a commit of module 32 waits for commit done
   * - 0x006C
     - ``BANK_HOLD_LIMIT``
     - RW
     - 0x00001000
     - cycles a held record may wait before it is refused, in 19:0. The
       controller reads it in every cycle, so a new value also applies to
       a record that already waits
   * - 0x0080
     - ``SCRUB_CONTROL``
     - RW
     - 0
     - scrubber enable, see below
   * - 0x0084
     - ``SCRUB_INTERVAL``
     - RW
     - 0x00000040
     - cycles from one scrub read to the next in 15:0, values below 16 act
       as 16
   * - 0x0088
     - ``SCRUB_SELECT``
     - RW
     - 0x00FF03FF
     - RAM classes and stages walked, see below
   * - 0x008C
     - ``SCRUB_ROW_LIMIT``
     - RW
     - 0x0000FFFF
     - last row walked in each RAM, in 15:0
   * - 0x0090
     - ``SCRUB_STATUS``
     - RO
     - 0
     - see below
   * - 0x0094
     - ``SCRUB_PASS_COUNT``
     - RO
     - 0
     - completed passes, wraps at 2^32
   * - 0x0098
     - ``SCRUB_PASS_CYCLES``
     - RO
     - 0
     - length of the last completed pass in cycles, saturates at 2^32 - 1
   * - 0x009C
     - ``SCRUB_LAST``
     - RO
     - 0
     - location of the last error found by the scrubber, see below
   * - 0x00A0
     - ``SCRUB_EGRESS_SELECT``
     - RW
     - 0x000F03FE
     - egress RAM classes and egress stages walked, see below
   * - 0x0100 + 4 * ``c``
     - ``SCRUB_CORRECTED``
     - RO
     - 0
     - single-bit errors found and corrected by the scrubber in RAM class
       ``c`` (0 to 9), wraps at 2^32
   * - 0x0140 + 4 * ``c``
     - ``SCRUB_UNCORRECTABLE``
     - RO
     - 0
     - double-bit errors found by the scrubber in RAM class ``c`` (0 to 9),
       wraps at 2^32
   * - 0x0180 + 4 * ``c``
     - ``SCRUB_EGRESS_CORRECTED``
     - RO
     - 0
     - single-bit errors found and corrected by the scrubber in egress
       class ``c`` (1 to 9), wraps at 2^32
   * - 0x01C0 + 4 * ``c``
     - ``SCRUB_EGRESS_UNCORRECTABLE``
     - RO
     - 0
     - double-bit errors found by the scrubber in egress class ``c`` (1 to
       9), wraps at 2^32
   * - 0x1000 to 0x30D7
     - counters
     - RO
     - 0
     - 64-bit counters, see below

Offsets 0x0180 and 0x01C0 (egress class 0) are not in the map. Unused bits
read as zero. The buffer registers show the buffer's outputs one cycle late
and have no reset value of their own.

Fields
------

.. list-table:: ``CONTROL``
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - ``MGMT_PAUSE``
     - holds ``tready`` of the management stream low. Words already
       accepted are still applied

.. list-table:: ``STATUS``
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - ``INIT_DONE``
     - every unit has finished its init sweep
   * - 1
     - ``BUSY``
     - a record is being received or waits, or an issued record has not
       yet taken effect (bus settle, maintenance slot of either pipeline
       and its drain, pending commit including its wait for the old bank's
       packets, drop-mode drain). It is 0 when everything accepted so far
       has taken effect

.. list-table:: ``IRQ_STATUS`` and ``IRQ_ENABLE``
   :header-rows: 1

   * - bits
     - field
     - set by
   * - 0
     - ``COMMIT_DONE``
     - commit done of any module
   * - 1
     - ``ECC_DOUBLE``
     - a double-bit error report
   * - 2
     - ``ECC_CORRECTED``
     - a single-bit error report
   * - 3
     - ``MGMT_ERROR``
     - a malformed or refused management record
   * - 4
     - ``SYNC``
     - a completed sync record
   * - 5
     - ``SCRUB_PASS``
     - the end of a scrub pass

.. list-table:: ``ECC_LOG``
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 15:0
     - ``ROW``
     - row of the RAM
   * - 23:16
     - ``RAM``
     - RAM identifier of the reporting unit. Bit 7 is set for an egress
       RAM (0x90, 0x91, 0xB0 and ``0xC0 + 8 * s + k`` for egress stage
       ``s``)
   * - 29:24
     - ``MODULE``
     - module of the packet
   * - 30
     - ``MODULE_VALID``
     - the report named a module
   * - 31
     - ``VALID``
     - a double-bit error has been logged since reset

.. list-table:: ``ERR_INJECT``
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 7:0
     - ``RES``
     - resource code of the write to mark
   * - 10:8
     - ``STAGE``
     - stage field of the write to mark
   * - 11
     - ``EGRESS``
     - egress select of the write to mark
   * - 16
     - ``SINGLE``
     - flip bit 0 of the stored code word (``inject_single``)
   * - 17
     - ``DOUBLE``
     - flip bits 0 and 1 of the stored code word (``inject_double``), takes precedence
   * - 31
     - ``ARM``
     - written 1 to arm. Hardware clears it when a write record with
       matching resource, stage and egress select has been marked

.. list-table:: ``SCRUB_CONTROL``
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - ``ENABLE``
     - runs the scrubber. Setting it starts a pass at the first row of
       the walk. Clearing it ends the walk once the row being read has
       completed, and the pass is not counted

.. list-table:: ``SCRUB_SELECT``
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 9:0
     - ``CLASS``
     - bit ``c`` walks RAM class ``c`` (codes in :doc:`interface`)
   * - 23:16
     - ``STAGE``
     - bit ``s`` walks the stage classes (3 to 9) of stage ``s``

.. list-table:: ``SCRUB_STATUS``
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - ``ACTIVE``
     - a pass is in progress
   * - 1
     - ``OWNER``
     - the owner of an error row is being looked up
   * - 19:16
     - ``CLASS``
     - RAM class of the row being read
   * - 22:20
     - ``STAGE``
     - stage of the row being read
   * - 23
     - ``EGRESS``
     - the row being read is in an egress RAM

.. list-table:: ``SCRUB_EGRESS_SELECT``
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 9:1
     - ``CLASS``
     - bit ``c`` walks egress RAM class ``c``
   * - 19:16
     - ``STAGE``
     - bit ``s`` walks the stage classes (3 to 9) of egress stage ``s``

.. list-table:: ``SCRUB_LAST``
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 15:0
     - ``ROW``
     - row of the RAM, or the stateful word index (bit 15 is the ALU, bit
       13 in an egress stage)
   * - 19:16
     - ``CLASS``
     - RAM class
   * - 22:20
     - ``STAGE``
     - stage, zero for a class outside the stages
   * - 28:23
     - ``MODULE``
     - module that owns the row
   * - 29
     - ``DOUBLE``
     - 1 for a double-bit error, 0 for a corrected single-bit error
   * - 30
     - ``EGRESS``
     - the row is in an egress RAM
   * - 31
     - ``VALID``
     - the scrubber has found an error since reset

Counters
--------

Counter ``index`` of module ``m`` is at::

   0x1000 + m * 0x100 + index * 8

with the low word at that address and the high word 4 bytes above it.
Module 32 ends at 0x30D7. Indices 27 to 31 of each module are unmapped.

.. list-table::
   :header-rows: 1

   * - index
     - counter
   * - 0
     - received packets
   * - 1
     - received bytes
   * - 2
     - transmitted packets
   * - 3
     - transmitted bytes
   * - 3 + ``r``
     - packets dropped with reason ``r`` (1 to 17, see :doc:`interface`)
   * - 21
     - packets dropped at the egress launch as module reloading (reason 3)
   * - 10 + ``r``
     - packets dropped in the egress pipeline with reason ``r`` (12 to 16)

Counters are 64 bits wide and wrap at 2^64. Reading the low word returns
bits 31:0 and latches bits 63:32. A read of any high-word address returns
the latched value, so you read a counter low word first and high word
second. The latch is shared by all counters and is zero after reset.

A read includes every event presented to ``mns_cfg`` at least 3 cycles
before its address is accepted. At the ports of the block, the counting
unit's own latency adds to this, so you wait a few cycles after traffic
stops before you read final values.

Reduced sizes
-------------

The build with ``MNS_LAYOUT_SMALL`` defined (see :doc:`pnr`, Blocks and
sizes) keeps every offset, field and access type above. It has three
modules, tenants 0 and 1 and the operator module 2, and only the ranges
that hold one bit or one counter block per module change.

.. list-table::
   :header-rows: 1

   * - registers
     - full size
     - reduced sizes
   * - ``COMMIT_DONE_LO``, ``ECC_DOUBLE_LO``, ``ACTIVE_BANK_LO``,
       ``DROP_MODE_LO``, ``COMMIT_PENDING_LO``
     - bit ``m`` for module ``m`` (0 to 31)
     - bit ``m`` for module ``m`` (0 to 2), bits 31:3 read as zero
   * - ``COMMIT_DONE_HI``, ``ECC_DOUBLE_HI``, ``ACTIVE_BANK_HI``,
       ``DROP_MODE_HI``, ``COMMIT_PENDING_HI``
     - bit 0 for module 32
     - read as zero, and a write of 1 clears nothing
   * - counters
     - modules 0 to 32, 0x1000 to 0x30D7
     - modules 0 to 2, 0x1000 to 0x12D7

At the reduced sizes a counter offset of module 3 or above (0x1300 to
0x30D7) is unmapped and gets ``SLVERR``. The scrubber walks the rows that
the reduced RAMs hold, so ``SCRUB_LAST`` and the row limit name rows within
them (6 overlay rows, 96 VLIW rows, 512 bucket rows, 1,030 action rows and
1,024 words of each stateful array). The egress RAMs hold the same rows at
the reduced sizes. The header ``sw/mns_regs.h`` gives the full-size map.
