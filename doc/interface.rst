Interface
=========

Minas-RMT is delivered as two tops built from one core, ``mns_core``. The
NIC build (``mns_nic_top``) takes one 1,024-bit stream from the MAC and
sends one 1,024-bit stream to host DMA, with ``tdest`` naming the module's
queue and a credit port from host DMA. The switch build
(``mns_switch_top``) has four 256-bit receive and four 256-bit transmit
ports. Both tops have a 64-bit management stream, an AXI4-Lite slave and a
level interrupt. This page is what you see at those ports. The units and
the signals between them are described in :doc:`units`.

Clock and reset
---------------

The block has one clock, ``i_clk`` (400 MHz, 2.5 ns), and one synchronous
active-low reset, ``i_rst_n``. Every port is sampled on the rising edge of
``i_clk``.

Reset returns every control register to its reset value, empties every
queue, clears the free lists, sets every module to bank 0 with drop mode
off, and zeroes the counters and host credits. Table contents are not reset
by ``i_rst_n``. When reset is released each unit sweeps its RAMs, writing
zero data with valid check bits to every row, and the buffer refills its
free lists. The sweep is done when ``STATUS.INIT_DONE`` reads 1. Counting
the first cycle with ``i_rst_n`` high as cycle 0, ``INIT_DONE`` is set
from cycle 4,099 on both builds and at the reduced sizes, so a read whose
address is accepted in cycle 4,098 or later returns 1. The ingress VLAN
map sets it, with its 4,096 rows written one per cycle in cycles 1 to
4,096 and two register stages before ``INIT_DONE``, because the stage's
action RAM and stateful arrays sweep all of their macro tiles at once.
``o_rx_tready`` of the NIC build and ``o_mgmt_tready`` rise in cycle
4,099 and ``o_credit_tready`` in cycle 4,100. Receive port ``p`` of the
switch build is first ready in cycle ``4,099 + p``, the first cycle of
its phase (see :doc:`switch`, Phase rule).

While ``i_rst_n`` is low and until the sweep is done, ``o_rx_tready``,
``o_mgmt_tready`` and ``o_credit_tready`` are low, so no stream accepts a
transfer. The transmit streams are idle. On the AXI4-Lite port
``o_axil_awready``, ``o_axil_wready``, ``o_axil_arready``,
``o_axil_bvalid`` and ``o_axil_rvalid`` are low while ``i_rst_n`` is low,
and a response that the master had not taken when reset was asserted is
not given. The port answers from the first cycle after reset, also during
the sweep. Host credits are zero
after reset, so the host must post its receive descriptors again after
every reset of the block.

Because a reset can cut a frame or a management record in half, the
receive and management streams carry a start bit in ``tuser``. After reset
the block discards beats until one has its start bit set.

A reset also cuts the packet that each transmit stream is sending when
``i_rst_n`` goes low. The beats sent before reset stay sent, and the packet
never gets its ``tlast`` beat. ``o_tx_tvalid`` is low in every cycle with
``i_rst_n`` low, so a receiver that was not reset takes no beat during
reset. The start bit of the transmit streams (``o_tx_tuser``) is set on the
first beat of every packet and on no other beat, so the first beat after
reset always has it. If your receiver holds a packet without ``tlast`` and
then sees a beat with the start bit set, the held packet was cut by a reset
of the block and must be discarded.

NIC build ports
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - port
     - dir
     - width
     - meaning
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_rx_tvalid``
     - in
     - 1
     - receive stream from the MAC, AXI4-Stream
   * - ``o_rx_tready``
     - out
     - 1
     - low only in reset and during the sweep
   * - ``i_rx_tdata``
     - in
     - 1024
     - frame bytes, byte 0 in bits 7:0
   * - ``i_rx_tkeep``
     - in
     - 128
     - contiguous from bit 0. Only the last beat of a frame may be partial
   * - ``i_rx_tlast``
     - in
     - 1
     - last beat of a frame
   * - ``i_rx_tuser``
     - in
     - 2
     - bit 0: MAC error, sampled on the last beat. Bit 1: start, set on the
       first beat of every frame
   * - ``o_tx_tvalid``
     - out
     - 1
     - transmit stream to host DMA, AXI4-Stream
   * - ``i_tx_tready``
     - in
     - 1
     - backpressure from host DMA. It stalls only the egress side
   * - ``o_tx_tdata``
     - out
     - 1024
     - packet bytes, byte 0 in bits 7:0
   * - ``o_tx_tkeep``
     - out
     - 128
     - contiguous from bit 0. Only the last beat of a packet is partial
   * - ``o_tx_tlast``
     - out
     - 1
     - last beat of a packet
   * - ``o_tx_tuser``
     - out
     - 1
     - start, set on the first beat of every packet
   * - ``o_tx_tdest``
     - out
     - 6
     - module ID, which is the host queue
   * - ``i_credit_tvalid``
     - in
     - 1
     - credit return from host DMA
   * - ``o_credit_tready``
     - out
     - 1
     - low in reset and during the sweep
   * - ``i_credit_tdata``
     - in
     - 32
     - bits 5:0 queue (module ID), bits 31:16 number of receive
       descriptors posted
   * - ``i_mgmt_tvalid``
     - in
     - 1
     - management stream, AXI4-Stream of 64-bit words
   * - ``o_mgmt_tready``
     - out
     - 1
     - low in reset, during the sweep and while the decoder waits
   * - ``i_mgmt_tdata``
     - in
     - 64
     - record words
   * - ``i_mgmt_tlast``
     - in
     - 1
     - last word of a record
   * - ``i_mgmt_tuser``
     - in
     - 1
     - start, set on the header word of every record
   * - ``i_axil_*``, ``o_axil_*``
     - 
     - 
     - AXI4-Lite slave, 16-bit address, 32-bit data (``awvalid``,
       ``awready``, ``awaddr``, ``awprot``, ``wvalid``, ``wready``,
       ``wdata``, ``wstrb``, ``bvalid``, ``bready``, ``bresp``,
       ``arvalid``, ``arready``, ``araddr``, ``arprot``, ``rvalid``,
       ``rready``, ``rdata``, ``rresp``)
   * - ``o_irq``
     - out
     - 1
     - level interrupt, ``IRQ_STATUS`` AND ``IRQ_ENABLE`` not zero

Switch build ports
------------------

The switch build has the same clock, reset, management, AXI4-Lite and
interrupt ports. Its receive ports are ``i_rx_tvalid[3:0]``,
``o_rx_tready[3:0]``, ``i_rx_tdata[4*256-1:0]``, ``i_rx_tkeep[4*32-1:0]``,
``i_rx_tlast[3:0]`` and ``i_rx_tuser[4*2-1:0]``, one 256-bit AXI4-Stream
per port with the same ``tuser`` bits as the NIC build. Its transmit ports
are ``o_tx_tvalid[3:0]``, ``i_tx_tready[3:0]``, ``o_tx_tdata[4*256-1:0]``,
``o_tx_tkeep[4*32-1:0]``, ``o_tx_tlast[3:0]``, ``o_tx_tuser[3:0]`` and
``o_tx_tdest[4*6-1:0]``, with the same start bit as the NIC build.
It has no credit port. The output port of a packet comes from M1, and a
port number of 4 or more drops the packet as an invalid egress port.

A port accepts the first beat of a frame only at a fixed phase of its slot
on the internal bus, so it may hold ``tready`` low for up to three cycles
before a frame.

Frames
------

Streams carry frames without the FCS. A frame's size is its stream length
plus 4 bytes of FCS, so a minimum-size Ethernet frame of 64 bytes arrives
as 60 bytes. Line-rate figures add 20 bytes of preamble and gap to the
size, so 64-byte frames at 200 Gb/s arrive at 297.6 Mpps.

A frame shorter than 60 stream bytes is dropped as a runt, and one longer
than 9,212 stream bytes (9,216 bytes with the FCS) is dropped as oversize.

Management records
------------------

Configuration enters only on the management stream, as records. A record
is one header word followed by ``length`` data words, with ``tuser`` set
on the header word and ``tlast`` on the last word. Records take effect in
the order they arrive.

.. list-table:: Header word
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 63:60
     - opcode
     - 1 write, 2 commit, 3 drop mode on, 4 drop mode off, 5 sync
   * - 59:52
     - resource
     - table written, see below. Ignored by other opcodes
   * - 51:49
     - 
     - zero
   * - 48
     - egress select
     - 1: resource, stage and index name a table of the egress pipeline.
       Ignored by other opcodes
   * - 47:45
     - stage
     - match-action stage of a stage resource (0 to 3 with the egress
       select), otherwise ignored
   * - 44:39
     - module
     - module ID (0 to 32)
   * - 38
     - bank
     - bank of an overlay row
   * - 37:32
     - 
     - zero
   * - 31:16
     - index
     - row within the resource
   * - 15:5
     - 
     - zero
   * - 4:0
     - length
     - data words that follow (0 to 16)

Data word ``k`` holds row bits ``[64k+63:64k]``. Row bits beyond the data
words are zero, and data bits beyond the row width are ignored.

.. list-table:: Opcodes
   :header-rows: 1

   * - opcode
     - effect
   * - write
     - writes one whole row. A write to a stateful word is carried to its
       stage in a maintenance slot, ordered with packets
   * - commit
     - waits until every earlier write has taken effect, then flips the
       module's active bank. Every packet of the module admitted from then
       on uses the new bank in both pipelines. Commit done is posted once
       the drain has passed and the last packet on the old bank has landed
       at egress or been released by the ingress deparser, and a write of
       either pipeline to the old bank is held until then
   * - drop mode on
     - from the next packet on, the module's packets are dropped as module
       reloading at ingress, and every packet of the module is dropped at
       the egress launch, also those queued before. Later records wait
       until the module's packets in the pipeline have drained
   * - drop mode off
     - waits until no packet of the module is counted in either bank, then
       ends drop mode
   * - sync
     - waits until every earlier record has taken effect, then increments
       ``SYNC_COUNT`` and raises the sync interrupt

A record is malformed when its opcode or resource is unknown (for a write
with the egress select, a code without an egress table), its module is
above 32, its length above 16, its length is not zero for commit, drop
mode or sync, its index is at or above the resource's depth, a zero field
is not zero, its framing is wrong (a start word inside a record, or
``tlast`` not on the last word), or it has the egress select on a stage
resource with a stage above 3 (cause 11). A malformed record is discarded,
counted in ``MGMT_ERROR_COUNT``, its header word is kept in
``MGMT_ERROR_HEADER_LO`` and ``MGMT_ERROR_HEADER_HI`` with the cause in
``MGMT_ERROR_CAUSE``, and the record-error interrupt is raised. The codes
are listed in :doc:`cfg`.

A write to a module's old bank while its commit is pending, a second
commit of that module, a drop mode off while the module still has packets
counted, and a sync while any commit is pending are held, and the stream
waits behind them. A held record that waits ``BANK_HOLD_LIMIT`` cycles is
refused: it has no effect and is counted and logged like a malformed
record with cause 12 (bank busy). The exact cycle rule is given in
:doc:`cfg`.

Resources
---------

.. list-table::
   :header-rows: 1

   * - code
     - resource
     - depth
     - kind
     - layout
   * - 0x01
     - VLAN map
     - 4,096
     - global
     - :doc:`rows/ingress`
   * - 0x02
     - VNI map
     - 64
     - global
     - :doc:`rows/ingress`
   * - 0x03
     - port default module
     - 4
     - global
     - :doc:`rows/ingress`
   * - 0x04
     - module enable
     - 1
     - per module
     - :doc:`rows/ingress`
   * - 0x05
     - reserved UDP port
     - 1
     - global
     - :doc:`rows/ingress`
   * - 0x06
     - policer parameters
     - 1
     - per module
     - :doc:`rows/ingress`
   * - 0x07
     - buffer quota and alpha
     - 1
     - per module
     - :doc:`rows/buffer`
   * - 0x08
     - DWRR quantum
     - 4 (output)
     - per module
     - :doc:`rows/egress`
   * - 0x10
     - parser state
     - 16
     - overlay
     - :doc:`rows/parser`
   * - 0x11
     - parser transition
     - 32
     - overlay
     - :doc:`rows/parser`
   * - 0x20
     - key extractor
     - 1
     - overlay, per stage
     - :doc:`rows/stage`
   * - 0x21
     - key mask
     - 1
     - overlay, per stage
     - :doc:`rows/stage`
   * - 0x22
     - segment entry
     - 1
     - overlay, per stage
     - :doc:`rows/stage`
   * - 0x23
     - VLIW row
     - 16
     - overlay, per stage
     - :doc:`rows/stage`
   * - 0x24
     - exact bucket row
     - 2,048
     - partitioned, per stage
     - :doc:`rows/stage`
   * - 0x25
     - stash entry
     - 16
     - partitioned, per stage
     - :doc:`rows/stage`
   * - 0x26
     - ternary entry
     - 256
     - partitioned, per stage
     - :doc:`rows/stage`
   * - 0x27
     - action row
     - 8,464
     - partitioned, per stage
     - :doc:`rows/stage`
   * - 0x28
     - stateful word
     - 65,536
     - partitioned, per stage
     - :doc:`rows/stage`
   * - 0x30
     - deparser program
     - 1
     - overlay
     - :doc:`rows/deparser`

With the egress select set, these resources exist. Each has the row layout
of the ingress resource of the same code, except the egress enable and the
egress segment entry, which are given in :doc:`egress_pipeline`. Any other
code is malformed with cause 4.

.. list-table:: Egress resources
   :header-rows: 1

   * - code
     - resource
     - depth
     - kind
   * - 0x04
     - egress enable
     - 1
     - overlay
   * - 0x10
     - parser state
     - 16
     - overlay
   * - 0x11
     - parser transition
     - 32
     - overlay
   * - 0x20
     - key extractor
     - 1
     - overlay, per egress stage
   * - 0x21
     - key mask
     - 1
     - overlay, per egress stage
   * - 0x22
     - segment entry
     - 1
     - overlay, per egress stage
   * - 0x23
     - VLIW row
     - 16
     - overlay, per egress stage
   * - 0x24
     - exact bucket row, ``way * 256 + bucket``
     - 512
     - partitioned, per egress stage
   * - 0x25
     - stash entry
     - 16
     - partitioned, per egress stage
   * - 0x26
     - ternary entry
     - 64
     - partitioned, per egress stage
   * - 0x27
     - action row
     - 2,128
     - partitioned, per egress stage
   * - 0x28
     - stateful word, ``alu * 8192 + word``
     - 16,384
     - partitioned, per egress stage
   * - 0x30
     - deparser program
     - 1
     - overlay

An overlay row is addressed by module and bank, and a packet reads the
row of its own module and of the bank sampled when it was admitted. A
partitioned table is addressed by its absolute index, and the module's
segment entry gives the part that its packets may use. Global and
per-module rows have no bank, so a write to them takes effect for the next
packet. Such a write is still held behind its module's pending commit when
its bank field names the old bank (:doc:`cfg`, Commit, drop mode and sync).

Configuration image
-------------------

The configuration image is the management stream written to a text file,
and both the testbench and the reference model read it. Each line holds
one 64-bit word as 16 hexadecimal digits. A header word is preceded by
``S``, a data word by ``D``, and the last word of a record is followed by
``L``. Everything after ``#`` is a comment, and blank lines are ignored.

.. code-block:: text

   # enable module 3
   S 1040018000000001
   D 0000000000000001 L

Stateful operations
-------------------

Each stage has two stateful ALUs, and each ALU owns an array of 32,768
words of 32 bits. A packet's action names for each ALU an operation, a
32-bit operand and, optionally, a 32-bit word of the vector (W0 to W15 or
M1 to M7) that receives the returned value. The word a packet updates is
``sfk_offset + index``, where the index is the vector word named by the
module's segment entry (see :doc:`stage` and :doc:`rows/stage`). In the
table, ``old`` is the word before the packet and all comparisons are
unsigned.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - ``op``
     - operation
     - word after the packet
   * - 1
     - add
     - ``old + operand``, modulo 2\ :sup:`32`
   * - 2
     - saturating add
     - ``old + operand``, or ``0xFFFFFFFF`` when the sum does not fit 32
       bits. A word at ``0xFFFFFFFF`` stays there
   * - 3
     - min
     - the smaller of ``old`` and ``operand``
   * - 4
     - max
     - the larger of ``old`` and ``operand``
   * - 5
     - conditional write
     - ``operand`` when the packet's predicate is true, otherwise ``old``
   * - 6, 7
     - read
     - ``old``

The predicate of a conditional write is the predicate bit of the
packet's key in the same stage: the comparison selected by ``pred_op`` in
the key extractor row of the packet's module and bank, evaluated on the
vector as it arrives in the stage and taken before the key mask. A module whose key mask clears
bit 224, or whose key extractor row is zero, therefore still gets its
predicate (false for ``pred_op`` 0). The operand is the same value for a
true and a false predicate. It comes from the vector as it arrives in the
stage, from the action data or from an immediate.

The returned value is ``old``, or the word after the packet when the
instruction sets ``return_new``. For a conditional write with a false
predicate and for a read, both are ``old``. With ``dst_en`` set it is
written to the word named by ``dst`` after the container ALUs, so it
replaces an ALU result for the same word, and ALU 1 replaces ALU 0. A
``dst`` of 16 (M0) or 24 to 31 writes nothing. A returned value in W0 to
W15 counts as a written container, so the deparser writes it into the
packet when the container was also extracted.

Stateful results equal those of sequential execution in launch order,
which on the NIC build is the order in which frames end on the receive
stream. A packet sees every update of the packets launched before it,
also when they update the same word in consecutive cycles. A packet that
is dropped, by any unit before or in the stage, updates no word. Stateful
words are not reset by ``i_rst_n`` and are zero after the init sweep. No
register reads them. You read a word by sending a packet whose action
reads it into a container that the deparser writes back.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - requests
     - outcome
   * - a configuration write and a lookup of the same row in the same cycle
     - the lookup reads the old row. Every lookup table is 1R1W, so a
       write never takes a lookup cycle
   * - a match entry and its action row
     - software writes the action row before the match entry that points
       to it, and removes them in the reverse order. A lookup then never
       finds an entry whose action row is not yet written
   * - a stateful configuration write and a packet's update of the same
       word
     - the write travels in a maintenance slot between packets, so it is
       ordered with them. Packets ahead of it update the word before the
       write, and packets behind it see the written value
   * - two packets updating the same stateful word, also in consecutive
       cycles
     - the later packet sees the word as the earlier one left it, as in
       sequential execution in launch order (see `Stateful operations`_)
   * - a commit and in-flight packets of the module
     - a packet uses the bank sampled at admission to its last stage, so
       packets admitted before the flip finish on the old bank and those
       admitted after it use the new one. Writes to the old bank wait for
       commit done
   * - a scrubber correction and a configuration write of the same row
     - the correction is written back only if the row has not been written
       since the scrubber read it, also in the cycle of the read, so the
       configuration write wins
   * - a scrub slot and a packet update or a stateful configuration write
       of the same word
     - the scrub slot is ordered with them in the pipeline, and its
       write-back goes through the forwarding window. A packet or a write
       ahead of the slot is seen by its read. An update behind it, also in
       the next cycle, reads the corrected word from the window, and
       the scrub write-back never replaces a newer value
   * - a scrub read and a packet lookup of the same RAM
     - the packet reads in its own cycle, and the scrub read waits for a
       cycle in which no packet reads the RAM
   * - the buffer's writers and the reader on one bank
     - the writers take different banks in the same cycle and write in
       that cycle. A read of a bank taken by a writer is retried in the
       next cycle
   * - an admission request and a change of the buffer counts in the same
       cycle
     - the request sees the counts of the start of the cycle, and the
       change counts from the next (see `Buffer admission`_)
   * - a credit return and a scheduling decision on the same queue
     - the decision uses the credit count of the start of the cycle, and
       the return is added in the same cycle. A queue with zero credits is
       not scheduled in the cycle its first credit arrives

Drop reasons
------------

.. list-table::
   :header-rows: 1

   * - code
     - reason
     - raised by
   * - 1
     - unclassified (counted against module 32)
     - ingress
   * - 2
     - module disabled
     - ingress
   * - 3
     - module reloading (drop mode)
     - ingress
   * - 4
     - reserved UDP port on a data port
     - ingress
   * - 5
     - MAC error, or a frame cut by a new start beat
     - ingress
   * - 6
     - runt (under 60 stream bytes)
     - ingress
   * - 7
     - oversize (over 9,212 stream bytes)
     - ingress
   * - 8
     - packet-rate policer
     - ingress
   * - 9
     - bit-rate policer
     - ingress
   * - 10
     - buffer quota
     - buffer admission
   * - 11
     - buffer full
     - buffer admission
   * - 12
     - parse error
     - parser
   * - 13
     - partition violation
     - stages
   * - 14
     - stateful range violation
     - stages
   * - 15
     - ECC double-bit error
     - parser, stages, deparser
   * - 16
     - program drop (M1)
     - deparser
   * - 17
     - invalid egress port (switch build)
     - deparser

The ingress checks run at the end of a frame in the order of the table,
and the first failure names the reason. A frame is counted as received by
the module it is classified to, or by module 32 when it is unclassified.

Buffer admission
----------------

The buffer holds 8,192 cells of 256 bytes in four banks of 2,048 cells.
Every packet reserves at admission all the cells it can need, so a packet
that is admitted is never dropped for lack of space later. The quota row
of a module (resource 7) sets its static quota in cells and its alpha
shift ``k``. After reset every module has a quota of 8,192 cells and
``k = 7``.

A frame of at most 256 stream bytes asks for ``r = ceil((L + 64) / 256)``
cells when none of drop reasons 1 to 9 applies. A longer frame asks for
``r = 37`` at its second beat when none of drop reasons 1 to 4 applies,
and the rest are checked at its end. With ``A`` the cycle in which a beat
is accepted on the receive stream, a short request is made in cycle ``A +
3`` of the last beat and a long request in cycle ``A + 2`` of the second
beat. On the
switch build ``A`` is the cycle in which the NIC port would have accepted
the word, one cycle before the port stage hands it to ingress. The switch
build makes one request per cycle, so a long request that falls in the
cycle of a short request of another port is made in the next cycle, after
the short one.

The request is answered from the counts of its own cycle, which reflect
the events of earlier cycles only. ``R`` is the number of cells reserved
and not yet taken, ``H`` the cells taken and not yet freed, ``F = 8,192 -
H`` the free cells, ``f`` the free count of each bank and ``usage`` the
module's reserved plus held cells. The answer is the first that applies:

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - answer
     - condition
     - drop reason
   * - buffer full
     - ``R + r > 4 * min(f)``
     - 11
   * - quota
     - the module is above 32, ``usage + r`` exceeds the static quota, or
       ``16 * (usage + r) > 2^k * (F - R)`` (the dynamic threshold, alpha
       ``2^(k - 4)`` from 1/16 to 8)
     - 10
   * - admitted
     - otherwise. The ``r`` cells are reserved and charged to the module
     -

A refused request reserves nothing, and the frame is counted as dropped
with its reason by the module it was classified to. A module's usage never
exceeds its static quota. ``BUFFER_FREE``, ``BUFFER_RESERVED`` and
``BUFFER_HELD`` show ``F - R``, ``R`` and ``H``.

A granted reservation counts from the cycle after the request. When a long
frame ends, its reservation is cut to its payload cells plus two. Header
cells are taken 99 cycles after the launch of a frame (104 cycles after
``A`` of its last beat) and the rest of its reservation is returned in the
same cycle. A long frame dropped at its end returns its reservation at
once, and a packet dropped in the pipeline returns its header reservation
when its header would have been written. These changes come at fixed
cycles after port events. Two things do not.

* The cells of a packet are freed after egress has read them, and the
  reads are not visible at the ports. A packet that leaves has its cells
  freed no earlier than the cycle in which its descriptor is enqueued
  (one cycle after its header cells are taken) or, on the NIC build, the
  cycle after the credit return that covers it, whichever is later, and
  no later than 4 cycles after its last transmit beat. The cells of a
  packet dropped after admission are freed one per cycle from 5 cycles
  after its end or release request. Both kinds of free can wait behind the release of other dropped
  packets, up to 1,200 cycles.
* The free count of each bank depends on the bank that each write took,
  and a tie between banks is broken against the bank egress reads in that
  cycle. While no cell has been freed since the buffer was last empty, the
  banks follow from the writes alone (:doc:`buffer`, "Writers and bank
  choice"). After that the smallest bank is only known to lie between
  ``max(0, 2,048 - H)`` and ``floor(F / 4)``.

The answer to one request is therefore fixed by the ports except where a
condition of the table changes its value inside these ranges: when the
request meets a free whose cycle lies in its window, or when ``R + r``
lies between ``4 * max(0, 2,048 - H)`` and ``4 * floor(F / 4)`` after a
release. There the frame can be admitted or dropped with the reason of the
condition that may hold, and the specification leaves the choice to the
block. The buffer is never full while ``R + r <= 4 * (2,048 - H)``, which
with a few hundred cells reserved holds below about 1,950 held cells.

The choice made for one frame changes the counts seen by the requests
after it. You learn it when the frame leaves, when a later frame of the
same module leaves without it on the same output (each module's packets
leave each output in arrival order), or at the end from the drop
counters. Until then the frame's
module has a usage between the value without the frame and that with it,
capped at the module's static quota.

ECC and scrubbing
-----------------

Every table RAM and both stateful arrays of every stage carry SECDED
check bits. A read that finds a single-bit error uses the corrected row
and counts it. A packet whose read finds a double-bit error is dropped
with reason 15, and the module of the packet is flagged in
``ECC_DOUBLE``. The rows are listed in the table below by RAM class. The
stash and ternary entries are held in flops without check bits, so they
are not protected and not scrubbed. Their action rows are in the action
RAM and are.

The scrubber reads every protected row in turn while ``SCRUB_CONTROL.ENABLE``
is set. A pass walks the classes in code order, a stage class once for
each stage from 0 to 7, and the rows of each RAM from row 0 upward. You
can narrow the walk to some classes and stages with ``SCRUB_SELECT`` and to
the rows from 0 to ``SCRUB_ROW_LIMIT`` of every RAM. A pass then reads

.. code-block:: text

   sum over the selected classes and stages of min(rows, SCRUB_ROW_LIMIT + 1)

rows, with the two stateful arrays of a stage counted as two RAMs of
32,768 words (ALU 0 first). At the end of a pass ``SCRUB_PASS_COUNT``
increments, ``SCRUB_PASS_CYCLES`` takes the pass length, the
``SCRUB_PASS`` interrupt cause is set, and the next pass starts.

.. list-table::
   :header-rows: 1
   :widths: 8 22 14 12 44

   * - class
     - RAM
     - unit
     - rows
     - owner of a row
   * - 0
     - VLAN map
     - ingress
     - 4,096
     - module 32
   * - 1
     - parser program (16 state and 32 transition entries of a module and
       bank)
     - parser
     - 66
     - the module of the row (row / 2)
   * - 2
     - deparser program
     - deparser
     - 66
     - the module of the row (row / 2)
   * - 3
     - key extractor
     - each stage
     - 66
     - the module of the row (row / 2)
   * - 4
     - key mask
     - each stage
     - 66
     - the module of the row (row / 2)
   * - 5
     - segment entry
     - each stage
     - 66
     - the module of the row (row / 2)
   * - 6
     - VLIW row
     - each stage
     - 1,056
     - the module of the row (row / 32)
   * - 7
     - exact bucket row (way 1 from row 1,024)
     - each stage
     - 2,048
     - the segment entries of the stage, see below
   * - 8
     - action row
     - each stage
     - 8,464
     - the segment entries of the stage, see below
   * - 9
     - stateful word (index bit 15 is the ALU)
     - each stage
     - 65,536
     - the segment entries of the stage, see below

Rows are numbered as the configuration resources number them. A row of a
partitioned class (7 to 9) belongs to the lowest-numbered module that has
a segment entry in the same stage, in either bank, whose range holds it:

* a bucket row ``b`` of either way: ``exact_base <= b < exact_base + exact_count``.
* an action row below 8,192 by its bucket (row bits 11:2) as above, the
  stash rows 8,192 to 8,207 by ``stash_base`` and ``stash_count``, and the
  ternary rows from 8,208 by ``ternary_base`` and ``ternary_count``.
* a word ``w`` of ALU ``a``: ``offset_a <= w < offset_a + range_a``.

A row that no entry holds belongs to module 32. A segment entry that
itself reads with a double-bit error is left out of the search. The
search reads the entries through the scrubber, so an entry with a
single-bit error is corrected and counted as in the table below. An entry
with a double-bit error is counted only when the walk reads it as a row
of class 5.

The scrubber reads a lookup-table row only in a cycle in which no packet
reads that RAM, so it never delays a packet or changes its latency, and
it writes a corrected row back only in a cycle with no configuration
write to that RAM. It reaches a stateful word through a maintenance slot,
inserted by ingress into a cycle in which no packet launches, like a
stateful configuration write. A stateful configuration write waiting for
the maintenance port always goes first. Each row read by the scrubber has
one of three outcomes:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - row read
     - effect
   * - clean
     - none
   * - single-bit error
     - the corrected row is written back, and ``SCRUB_CORRECTED`` of the
       class, ``ECC_CORRECTED`` and the ``ECC_CORRECTED`` interrupt cause
       count it. ``SCRUB_LAST`` takes its location
   * - double-bit error
     - the row is left as it is. ``SCRUB_UNCORRECTABLE`` of the class
       counts it, the owner's ``ECC_DOUBLE`` flag and the ``ECC_DOUBLE``
       interrupt cause are set, and ``SCRUB_LAST`` takes its location
       with the owner

A row with a double-bit error stays in error until it is written, so
every later pass counts and flags it again, and every packet that reads
it is dropped. A stateful word that the forwarding window supersedes (a
packet or a configuration write updated it after the scrub slot read it)
is not an error and is not written back.

Registers
---------

The AXI4-Lite register map, with the counters and interrupt causes, is
given in :doc:`registers`. It includes ``BANK_HOLD_LIMIT``, the egress
scrub registers and the egress drop counters, and the counters end at
0x30D7. The C header ``sw/mns_regs.h`` carries the same offsets and fields.
