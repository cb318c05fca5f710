Match-action stage rows
=======================

Every row below is written whole by one record on the configuration bus.
Bit 0 of a row is bit 0 of data word 0 of the record, and a field occupies
the bits given, least significant bit at the lower number. Reserved bits
must be written as zero. The stage takes only records whose ``stage``
field equals its own number and whose ``egress`` bit (header bit 48)
equals its mode.

The layouts and row numbers below are those of the ingress stages. An
egress stage (``egress`` set, ``stage`` 0 to 3) has smaller tables. Its
rows keep the ingress layouts except the segment entry, and its row
numbers follow its sizes, as `Egress stages`_ gives.

Key
---

The lookup key is built from the vector at the packet's arrival in the
stage. Its 225 bits are laid out as follows, and the module ID is appended
above them, so every lookup compares 231 bits.

.. list-table:: Lookup key (231 bits)
   :header-rows: 1

   * - bits
     - content
   * - 15:0
     - 16-bit container chosen by ``h0_sel``
   * - 31:16
     - 16-bit container chosen by ``h1_sel``
   * - 63:32
     - 32-bit word chosen by ``w0_sel``
   * - 95:64
     - 32-bit word chosen by ``w1_sel``
   * - 159:96
     - 64-bit container chosen by ``d0_sel``
   * - 223:160
     - 64-bit container chosen by ``d1_sel``
   * - 224
     - predicate bit
   * - 230:225
     - module ID of the packet, never masked

Bits 224:0 are ANDed with the module's key mask before the module ID is
appended.

Word numbers
~~~~~~~~~~~~

The predicate operands and the stateful address containers name a word of
the vector by a 6-bit number. A word narrower than 64 bits is
zero-extended.

.. list-table::
   :header-rows: 1

   * - number
     - word
   * - 0 to 15
     - H0 to H15
   * - 16 to 31
     - W0 to W15
   * - 32 to 39
     - D0 to D7
   * - 40 to 47
     - M0 to M7
   * - 48 to 63
     - zero

Key extractor (resource 0x20)
-----------------------------

One row per module and bank, 104 bits. The record's index must be zero.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``h0_sel``
     - 3:0
     - H container for key bits 15:0
   * - ``h1_sel``
     - 7:4
     - H container for key bits 31:16
   * - ``w0_sel``
     - 12:8
     - 32-bit source for key bits 63:32. 0 to 15 select W0 to W15, 16 to
       23 select M0 to M7, and 24 to 31 give zero
   * - ``w1_sel``
     - 17:13
     - 32-bit source for key bits 95:64, numbered like ``w0_sel``
   * - ``d0_sel``
     - 20:18
     - D container for key bits 159:96
   * - ``d1_sel``
     - 23:21
     - D container for key bits 223:160
   * - ``pred_op``
     - 26:24
     - predicate, unsigned on 64 bits: 0 false, 1 A == B, 2 A != B, 3 A <
       B, 4 A >= B, 5 A > B, 6 A <= B, 7 true
   * - ``pred_a``
     - 32:27
     - word number of operand A
   * - ``pred_b``
     - 38:33
     - word number of operand B
   * - ``pred_b_const``
     - 39
     - 1: operand B is ``pred_const`` instead of a word
   * - ``pred_const``
     - 103:40
     - constant operand B

Key mask (resource 0x21)
------------------------

One row per module and bank, 225 bits. The record's index must be zero.
Bit ``i`` set keeps key bit ``i``, and a clear bit forces it to zero in
every lookup of the module.

Segment entry (resource 0x22)
-----------------------------

One row per module and bank, 125 bits. The record's index must be zero.
Each field is as wide as the table sizes need, which at the ingress sizes
gives the layout below. Ranges are a base and a count. An index ``i``
lies in a range when ``base <= i < base + count``, so a count of zero
gives the module nothing.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``exact_base``
     - 9:0
     - first bucket of the module in both ways
   * - ``exact_count``
     - 20:10
     - buckets, a power of two up to 1,024. Zero means no exact table
   * - ``stash_base``
     - 24:21
     - first stash entry
   * - ``stash_count``
     - 29:25
     - stash entries (0 to 16)
   * - ``ternary_base``
     - 37:30
     - first ternary entry
   * - ``ternary_count``
     - 46:38
     - ternary entries (0 to 256)
   * - ``default_action``
     - 50:47
     - action index used on a miss, with all-zero action data
   * - ``sf0_offset``
     - 65:51
     - first word of stateful array 0
   * - ``sf0_range``
     - 81:66
     - words of array 0 (0 to 32,768)
   * - ``sf0_container``
     - 87:82
     - word number of the container holding the array 0 index
   * - ``sf1_offset``
     - 102:88
     - first word of stateful array 1
   * - ``sf1_range``
     - 118:103
     - words of array 1
   * - ``sf1_container``
     - 124:119
     - word number of the container holding the array 1 index

VLIW row (resource 0x23)
------------------------

Sixteen rows per module and bank, 880 bits. The record's index is the
action index (0 to 15). A row holds 47 ALU instructions of 18 bits and two
stateful instructions of 17 bits.

.. list-table::
   :header-rows: 1

   * - bits
     - instruction
   * - 18i+17 : 18i
     - ALU writing H\ *i*, for i = 0 to 15
   * - 288+18i+17 : 288+18i
     - ALU writing W\ *i*, for i = 0 to 15
   * - 576+18i+17 : 576+18i
     - ALU writing D\ *i*, for i = 0 to 7
   * - 720+18(i-1)+17 : 720+18(i-1)
     - ALU writing M\ *i*, for i = 1 to 7 (M0 has no ALU)
   * - 862:846
     - stateful ALU 0
   * - 879:863
     - stateful ALU 1

.. list-table:: ALU instruction (18 bits)
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``op``
     - 3:0
     - 0 no write, 1 set (A), 2 add (A + B), 3 subtract (A - B), 4 and, 5
       or, 6 xor, 7 shift left (A << B), 8 shift right (A >> B). Codes 9
       to 15 do not write
   * - ``a``
     - 10:4
     - operand A
   * - ``b``
     - 17:11
     - operand B

Results wrap to the container width. A shift by the width or more gives
zero, and shifts are logical.

.. list-table:: Operand (7 bits)
   :header-rows: 1

   * - bits 6:5
     - source
   * - ``1x``
     - immediate, bits 5:0 zero-extended
   * - ``01``
     - slice ``n`` (bits 4:0) of the action data, the container's width
       wide: bits ``[w*n+w-1 : w*n]`` for width ``w``. H has slices 0 to
       7, W and M have 0 to 3, D has 0 and 1. A higher slice gives zero
   * - ``00``
     - container ``n`` (bits 4:0) of the ALU's own width. For H, 0 to 15
       are H0 to H15. For W and M, 0 to 15 are W0 to W15 and 16 to 23 are
       M0 to M7. For D, 0 to 7 are D0 to D7. A higher number gives zero

.. list-table:: Stateful instruction (17 bits)
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``op``
     - 2:0
     - 0 leaves the stateful ALU unused. Any other value uses it: 1 add, 2
       saturating add, 3 min, 4 max, 5 conditional write, 6 and 7 read
   * - ``operand``
     - 9:3
     - operand, encoded like a 32-bit ALU operand
   * - ``dst_en``
     - 10
     - write the returned value to a 32-bit word
   * - ``dst``
     - 15:11
     - that word, 0 to 15 for W0 to W15 and 17 to 23 for M1 to M7. Other
       values write nothing
   * - ``return_new``
     - 16
     - return the new value instead of the old one

Exact bucket row (resource 0x24)
--------------------------------

2,048 rows of 928 bits. The index is ``way * 1024 + bucket``. A row holds
four slots, slot ``s`` at bits ``[232s+231 : 232s]``.

.. list-table:: Slot (232 bits, also a stash entry)
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``valid``
     - 0
     - slot in use
   * - ``key``
     - 225:1
     - masked 225-bit key
   * - ``module_id``
     - 231:226
     - module that owns the entry

A slot hits when it is valid and bits 231:1 equal the 231-bit lookup key.

Stash entry (resource 0x25)
---------------------------

Sixteen rows of 232 bits, index 0 to 15, laid out as a slot.

Ternary entry (resource 0x26)
-----------------------------

256 rows of 457 bits, index 0 to 255.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``valid``
     - 0
     - entry in use
   * - ``key``
     - 225:1
     - value compared
   * - ``module_id``
     - 231:226
     - module that owns the entry, always compared
   * - ``mask``
     - 456:232
     - bit ``i`` set compares key bit ``i``

An entry hits when it is valid, its module ID equals the packet's, and
``(lookup_key XOR key) AND mask`` is zero over the 225 key bits.

Action row (resource 0x27)
--------------------------

8,464 rows of 132 bits. Rows 0 to 8,191 belong to the exact slots (way
``w``, bucket ``b``, slot ``s`` at ``w * 4096 + b * 4 + s``), rows 8,192 to
8,207 to the stash entries and rows 8,208 to 8,463 to the ternary entries.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``data``
     - 127:0
     - action data
   * - ``index``
     - 131:128
     - action index, selects the module's VLIW row

Stateful word (resource 0x28)
-----------------------------

Stateful words are not written on the configuration bus, and the stage
ignores records of this resource. A record with index ``k * 32768 + a``
and one data word (bits 31:0) writes word ``a`` of array ``k``. It reaches
the stage as a maintenance slot with ``maint.alu`` = ``k``, ``maint.addr``
= ``a`` and ``maint.data`` = bits 31:0.

Egress stages
-------------

An egress stage has 256 buckets in each way, 16 stash entries, 64 ternary
entries and 8,192 words in each stateful array. Its key extractor, key
mask, VLIW rows, bucket rows, stash entries, ternary entries and action
rows have the ingress layouts. The VLIW row is the same, but its
instructions for M3 and M4 and a stateful return to ``dst`` 19 or 20
write nothing.

.. list-table:: Egress rows
   :header-rows: 1

   * - resource
     - rows
     - index
   * - segment entry (0x22)
     - one per module and bank
     - 0, with the layout below
   * - exact bucket row (0x24)
     - 512
     - ``way * 256 + bucket``
   * - stash entry (0x25)
     - 16
     - 0 to 15
   * - ternary entry (0x26)
     - 64
     - 0 to 63
   * - action row (0x27)
     - 2,128
     - exact slots at ``way * 1024 + bucket * 4 + slot`` (0 to 2,047),
       stash entries at 2,048 to 2,063, ternary entries at 2,064 to 2,127
   * - stateful word (0x28)
     - 16,384
     - ``alu * 8192 + word``

The segment entry has the fields of the ingress entry in the same order,
each as wide as the egress sizes need.

.. list-table:: Egress segment entry (109 bits)
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``exact_base``
     - 7:0
     - first bucket of the module in both ways
   * - ``exact_count``
     - 16:8
     - buckets, a power of two up to 256. Zero means no exact table
   * - ``stash_base``
     - 20:17
     - first stash entry
   * - ``stash_count``
     - 25:21
     - stash entries (0 to 16)
   * - ``ternary_base``
     - 31:26
     - first ternary entry
   * - ``ternary_count``
     - 38:32
     - ternary entries (0 to 64)
   * - ``default_action``
     - 42:39
     - action index used on a miss, with all-zero action data
   * - ``sf0_offset``
     - 55:43
     - first word of stateful array 0
   * - ``sf0_range``
     - 69:56
     - words of array 0 (0 to 8,192)
   * - ``sf0_container``
     - 75:70
     - word number of the container holding the array 0 index
   * - ``sf1_offset``
     - 88:76
     - first word of stateful array 1
   * - ``sf1_range``
     - 102:89
     - words of array 1
   * - ``sf1_container``
     - 108:103
     - word number of the container holding the array 1 index

The bucket of way ``w`` is ``exact_base + (hash_w AND (exact_count -
1))`` on 9 bits, with ``hash_w`` the low 8 bits of the ingress H3 function
of the way. A bucket of 256 or more drops the packet as a partition
violation. A stateful index must be below ``sfk_range`` and
``sfk_offset + index`` below 8,192.

An egress stateful word is written by a record with the egress select and
index ``alu * 8192 + word``. It reaches the egress stage as an egress
maintenance slot with ``maint.alu`` from index bit 13 and ``maint.addr``
from bits 12:0.

Under ``MNS_LAYOUT_SMALL`` each egress size is the smaller of its egress
value and the reduced ingress size, and the segment fields follow those
sizes. The stateful rows keep the numbering ``alu * 8192 + word``. Each
stateful array then has 1,024 words, so its offset is 10 bits and its
range 11 bits, and ``sfk_offset + index`` must be below 1,024. The egress
segment entry is 83 bits at these sizes.

.. list-table:: Egress segment entry under ``MNS_LAYOUT_SMALL`` (83 bits)
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``exact_base``
     - 7:0
     - first bucket of the module in both ways
   * - ``exact_count``
     - 16:8
     - buckets, a power of two up to 256
   * - ``stash_base``
     - 17
     - first stash entry
   * - ``stash_count``
     - 19:18
     - stash entries (0 to 2)
   * - ``ternary_base``
     - 21:20
     - first ternary entry
   * - ``ternary_count``
     - 24:22
     - ternary entries (0 to 4)
   * - ``default_action``
     - 28:25
     - action index used on a miss
   * - ``sf0_offset``
     - 38:29
     - first word of stateful array 0
   * - ``sf0_range``
     - 49:39
     - words of array 0 (0 to 1,024)
   * - ``sf0_container``
     - 55:50
     - word number of the container holding the array 0 index
   * - ``sf1_offset``
     - 65:56
     - first word of stateful array 1
   * - ``sf1_range``
     - 76:66
     - words of array 1
   * - ``sf1_container``
     - 82:77
     - word number of the container holding the array 1 index
