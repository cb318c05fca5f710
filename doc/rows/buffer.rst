Buffer rows
===========

The buffer owns one resource, the buffer quota (``RES_BUFFER_QUOTA``,
0x07). It has one row per module, so a record names the module in its
module field and must carry index 0. The bank and stage fields are ignored,
because quotas are not double-banked, but the bank field still decides
whether the write is held behind a pending commit of the module (see
:doc:`../cfg`, Commit, drop mode and sync). A record with another index,
or with a module number above 32, is ignored. The row is written whole and
takes effect for admission requests two cycles after it is on the
configuration bus. Bit 0 of the row is bit 0 of data word 0 of the record,
and a field occupies the bits given, least significant bit at the lower
number.

The row is 19 bits wide. Quota rows are kept in flops, carry no check bits
and return to their reset values on reset: every module may use all 8,192
cells, with alpha shift 7.

Quota row
---------

.. list-table:: Buffer quota (19 bits, index 0, one row per module)
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``cells``
     - 13:0
     - static quota. A packet is refused with ``ADMIT_QUOTA`` when the
       module's reserved plus held cells plus the request exceed it. 0
       refuses every packet of the module, and 8,192 or more never limits
   * - reserved
     - 15:14
     - write zero
   * - ``alpha_shift``
     - 18:16
     - dynamic threshold factor ``k``. A packet is refused with
       ``ADMIT_QUOTA`` when ``16 * (usage + request) > 2^k * (F - R)``,
       that is, when usage plus request exceed ``alpha`` times the
       unreserved free cells with ``alpha = 2^(k - 4)``, from 1/16
       (``k = 0``) to 8 (``k = 7``)
