Parser rows
===========

The parser owns two overlay resources, the parse state (``RES_PARSE_STATE``,
0x10) and the parse transition (``RES_PARSE_TRANS``, 0x11). Together they
form one module's parse program for one bank, so a record names the module
(0 to 32) and the bank, and its index selects the state (0 to 15) or the
transition (0 to 31). A record with an index at or above the depth, or a
module above 32, is ignored. Every record writes one whole row. Bit 0 of the
row is bit 0 of data word 0 of the record, and a field occupies the bits
given, least significant bit at the lower number. Data bits past the row
width are ignored. A record with the egress select set writes the same
rows of the egress parser's programs, and the ingress parser ignores it.

A row that has never been written holds zero after the init sweep. A zero
state row is a header of length 0 with no lookahead and no extraction, and a
zero transition row never matches.

Parse state (resource 0x10)
---------------------------

.. list-table:: Parse state (164 bits, index = state 0 to 15)
   :header-rows: 1
   :widths: 22 10 68

   * - field
     - bits
     - meaning
   * - ``lookahead_enable``
     - 0
     - 1 reads the 16-bit lookahead. At 0 the lookahead is zero and is not
       range checked
   * - ``lookahead_offset``
     - 8:1
     - byte offset of the lookahead from the header start. Header byte
       ``lookahead_offset`` is the most significant byte
   * - ``len_field``
     - 9
     - 0: the header length is ``len_add``. 1: the length is taken from
       a header byte as below
   * - ``len_offset``
     - 17:10
     - byte offset of the length byte from the header start
   * - ``len_mask``
     - 25:18
     - AND mask applied to the length byte
   * - ``len_shr``
     - 28:26
     - right shift of the masked byte (0 to 7)
   * - ``len_shl``
     - 31:29
     - left shift (scale) of the shifted value (0 to 7)
   * - ``len_add``
     - 40:32
     - bytes added to the length (0 to 511)
   * - ``kind``
     - 43:41
     - header kind recorded for the deparser (``header_kind_t``: 0 other,
       1 IPv4, 2 IPv6, 3 TCP, 4 UDP). Values 5 to 7 are reserved
   * - ``extract[e].enable``
     - 44 + 15e
     - extraction ``e`` (0 to 7) is used
   * - ``extract[e].container``
     - 50+15e : 45+15e
     - destination container, 0 to 15 for H0 to H15, 16 to 31 for W0 to
       W15, 32 to 39 for D0 to D7. A number of 40 or more is ignored
   * - ``extract[e].offset``
     - 58+15e : 51+15e
     - byte offset of the container's first byte from the header start

The header length is

``length = len_add + (((byte[len_offset] AND len_mask) >> len_shr) << len_shl)``

when ``len_field`` is 1. The usual headers are set as follows.

.. list-table::
   :header-rows: 1

   * - header
     - ``len_offset``
     - ``len_mask``
     - ``len_shr``
     - ``len_shl``
     - ``len_add``
   * - IPv4 (IHL x 4)
     - 0
     - 0x0F
     - 0
     - 2
     - 0
   * - TCP (data offset x 4)
     - 12
     - 0xF0
     - 4
     - 2
     - 0
   * - IPv6 extension ((length + 1) x 8)
     - 1
     - 0xFF
     - 0
     - 3
     - 8
   * - Geneve (option length x 4 + 8)
     - 0
     - 0x3F
     - 0
     - 2
     - 8

Parse transition (resource 0x11)
--------------------------------

.. list-table:: Parse transition (46 bits, index = transition 0 to 31)
   :header-rows: 1
   :widths: 22 10 68

   * - field
     - bits
     - meaning
   * - ``valid``
     - 0
     - the transition takes part in matching
   * - ``state_value``
     - 4:1
     - current state to match
   * - ``state_mask``
     - 8:5
     - 1 compares the state bit, 0 ignores it
   * - ``lookahead_value``
     - 24:9
     - lookahead to match
   * - ``lookahead_mask``
     - 40:25
     - 1 compares the lookahead bit, 0 ignores it
   * - ``accept``
     - 41
     - 1 ends the walk after the current header
   * - ``next_state``
     - 45:42
     - state of the next header when ``accept`` is 0

A transition matches when ``valid`` is 1, ``(state XOR state_value) AND
state_mask`` is zero and ``(lookahead XOR lookahead_value) AND
lookahead_mask`` is zero. The lowest-numbered matching transition is taken.
