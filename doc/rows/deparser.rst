Deparser rows
=============

The deparser owns one resource, the deparser program (``RES_DEPARSE``,
0x30). It is an overlay with one row per module and bank, so a record
names the module and bank and must carry index 0. A record with another
index, or with a module number above 32, is ignored. The row is written
whole. Bit 0 of the row is bit 0 of data word 0 of the record, and a field
occupies the bits given, least significant bit at the lower number. A
record with the egress select set writes the same row of the egress
deparser's programs, and the ingress deparser ignores it.

The row is 637 bits wide and is stored with 11 SECDED check bits. The
init sweep leaves every row zero, which pushes nothing.

Program row
-----------

.. list-table:: Deparser program (637 bits, index 0)
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``template_bytes``
     - 511:0
     - template byte ``i`` at bits ``8*i+7:8*i``. Byte 0 is the first byte
       of the pushed header
   * - ``push_len``
     - 518:512
     - bytes pushed when M1 asks for a push, 0 to 64. A larger value
       pushes 64 bytes
   * - ``ipv4_enable``
     - 519
     - the template holds an IPv4 header whose total length and checksum
       are filled in
   * - ``ipv4_offset``
     - 525:520
     - byte offset of that IPv4 header in the template, at most 44
   * - ``udp_enable``
     - 526
     - the template holds a UDP header whose length is filled in
   * - ``udp_offset``
     - 532:527
     - byte offset of that UDP header in the template, at most 56
   * - ``field[f].enable``
     - 533 + 13f
     - overlay field ``f`` (0 to 7) is used
   * - ``field[f].source``
     - 539 + 13f : 534 + 13f
     - container laid over the template, numbered 0 to 39 (H0 to H15,
       W0 to W15, D0 to D7). A number above 39 disables the field
   * - ``field[f].offset``
     - 545 + 13f : 540 + 13f
     - template byte that receives the container's first byte

Template construction
---------------------

The pushed header is built in this order, and a later step overwrites an
earlier one where they meet:

#. The template bytes.
#. The overlay fields in order 0 to 7. A field writes every byte of its
   container (2, 4 or 8 bytes, most significant byte first) starting at
   its offset, and bytes that fall past byte 63 are dropped. A field is
   applied only when its container was extracted or written for the
   packet.
#. The IPv4 total length, when ``ipv4_enable`` is set, at
   ``ipv4_offset + 2``: the new frame length minus ``ipv4_offset``.
#. The UDP length, when ``udp_enable`` is set, at ``udp_offset + 4``: the
   new frame length minus ``udp_offset``.
#. The IPv4 header checksum, when ``ipv4_enable`` is set, at
   ``ipv4_offset + 10``. It covers the 20 bytes from ``ipv4_offset`` with
   the checksum field taken as zero, so the template must carry an IHL of
   5.

The new frame length is the frame length of the descriptor minus the
popped bytes plus the pushed bytes, and a length field is written modulo
2^16. A two-byte length or checksum field that would not fit below byte 64
is not written. The pushed UDP checksum is taken from the template and
overlay as it stands, and should be zero.
