Egress match-action pipeline
============================

This pipeline is the first feature after release 1.0. It is built into
both builds, and the README lists what of it is not yet measured or does
not yet pass.

Release 1.0 processes a packet once, before its queue. The egress pipeline
gives each packet a second match-action pass after its queue, where its
output, its time in the queue and its module's buffer use are known. A
module can use it for egress ACLs, ECN marking and egress encapsulation. It is
built from the units of the ingress pipeline and keeps their rules. A
per-module table is an overlay addressed by module and bank or a partition
described by a segment entry, the module ID is part of the key, indices
are range-checked, the header vector is zeroed for each packet, table and
stateful RAMs carry SECDED, and the pipeline takes one vector per cycle
with a constant latency and no stall.

Data flow
---------

When DWRR issues a packet on an output, the issue reserves a landing slot
of that output. The launch reads the packet's descriptor row and its first
header cell, and sends the first ``min(header_len, 256)`` bytes of the
header into the egress parser together with the egress metadata. Four
egress stages and the egress deparser follow, and the new header is
written into the reserved slot. Each output sends its landed headers in
slot order, each one followed by the packet's second header cell and its
payload, which are read from the buffer.

.. code-block:: text

   queues -> DWRR issue -> launch -> egress parser -> egress stages 0 to 3 -> egress deparser -> landing buffer -> output join -> tx ports
                              ^                                                                                         ^
                              |                                                                                         |
             descriptor RAM, buffer read port 0                                                                buffer read port 1
               (descriptor row, header cell 0)                                                           (header cell 1, payload cells)

A module whose egress enable is clear in the packet's bank passes the
egress pipeline unchanged. No table is read for it and its header lands as
it was enqueued. The enables are clear after reset, so a release 1.0
configuration image gives the output of release 1.0. Drop mode and commit
done are the exceptions, as described in `Banks, commit and drop mode`_.

The ingress pipeline, the buffer admission and the latency from the first
beat to egress enqueue do not change. The figures of release 1.0 (line
rate, the 64-byte latency to enqueue, the DWRR shares, the backpressured
module and the full reload) must hold with egress programs loaded.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - unit
     - module
     - job
   * - scheduler and launch
     - ``mns_egress``
     - queues, DWRR with a signed deficit, credits and the descriptor RAM
       as in release 1.0. Issues a packet only with a free landing slot,
       reads its descriptor row and header cell 0, samples drop mode and
       the egress enable, builds the egress window and metadata, launches
       the packet and inserts egress maintenance slots
   * - egress parser
     - ``mns_parser`` with ``EGRESS = 1`` and a second ``mns_header_cache``
     - egress parse programs (separate overlays), M0 and the egress
       metadata
   * - egress stages
     - ``N_EGRESS_STAGES`` (4) instances of ``mns_stage`` with ``EGRESS =
       1`` and ``STAGE_ID`` 0 to 3
     - the smaller egress tables, with separate overlays, partitions and
       stateful arrays
   * - egress deparser
     - ``mns_deparser`` with ``EGRESS = 1``
     - egress deparser programs (separate overlays), write-back,
       checksums, pop and push. Its output goes to the landing buffer
   * - landing buffer and output join
     - ``mns_landing``
     - the 128 landing slots, the deficit correction and credit give-back
       at landing, the payload reads and the output streams

.. list-table:: Parameters
   :header-rows: 1

   * - parameter
     - NIC
     - switch
     - meaning
   * - ``N_EGRESS_STAGES``
     - 4
     - 4
     - egress match-action stages
   * - ``LANDING_SLOTS``
     - 128
     - 128
     - slots in the landing RAM
   * - ``OUTPUT_SLOTS``
     - 128
     - 32
     - slots of each output, ``LANDING_SLOTS / N_OUTPUTS``
   * - ``EGRESS_LANDING_LATENCY``
     - 61
     - 61
     - cycles from a launch to its landing write

Packet timing
-------------

Cycle numbers below are those of one packet. ``Q`` is the cycle in which
its descriptor is on ``i_enq_valid`` of ``mns_egress``, ``I`` the cycle in
which its output issues it and ``K`` the cycle after the buffer takes its
header cell 0 read, which is its launch. The egress side is elastic up to
``K``. From ``K`` on each step has a fixed latency.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - cycle
     - event
   * - ``Q``
     - descriptor written to the queue and the descriptor RAM, with the
       cycle counter as its enqueue cycle. ``Q = L + 100`` for a packet
       launched at ingress in ``L``
   * - ``I >= Q + 2``
     - the issue reserves a landing slot of the output and charges the
       deficit the enqueued length. On the NIC build outside drop mode it
       spends a credit. The cycle counter and the module's buffer usage
       are sampled for M3 and M4
   * - ``I + 1``
     - descriptor row read (earliest)
   * - ``K - 1 >= I + 1``
     - header cell 0 read taken, with release. Drop mode and the egress
       enable are sampled
   * - ``K``
     - ``o_ahead`` carries module, bank and ``bypass``
   * - ``K + 2``
     - window, window length, sideband and metadata enter the egress
       parser
   * - ``K + 13 + 10 * s``
     - vector enters egress stage ``s``, its ``ahead_t`` three cycles
       earlier (``T_AHEAD_STAGE``)
   * - ``K + 53``
     - vector enters the egress deparser
   * - ``K + 60``
     - header or release request leaves the egress deparser, with the drop
       event of a dropped packet
   * - ``K + 61``
     - landing write. Deficit correction and credit give-back reach
       ``mns_egress``, and the bank event reaches ``mns_cfg``
   * - ``K + 62``
     - the output join may read the slot

With idle egress and a free read port, ``I = Q + 2`` and ``K = I + 2``. A
60-byte packet enqueued into idle egress must leave its last beat a
constant number of cycles after ``Q``, at most 75 on the NIC build and 76
on the switch build (13 and 14 in release 1.0, plus the launch and the
egress pipeline).

Egress header vector
--------------------

The window of a packet at egress is its header as the ingress deparser
wrote it, cut at ``min(header_len, 256)`` bytes, where ``header_len`` is
the enqueued header length (1 to 320). Window bytes at and past that
length are zero. Header cell 1, which holds header bytes 256 to 319 after
an ingress push, is not parsed and is sent unchanged after the egress
header. An egress parse program therefore sees at most the first 256 bytes
of the header, and a parsed header that crosses the window length is a
parse error, as at ingress.

The window length is an input of the parser and of the deparser in both
pipelines:

.. list-table::
   :header-rows: 1

   * - pipeline
     - window length
     - reason
   * - ingress
     - ``min(frame length, 256)``
     - as in release 1.0
   * - egress
     - ``min(header_len, 256)``
     - after an ingress pop or push the header no longer ends at frame
       byte 256. A window cut at the frame length would put zeros between
       a popped header and its payload, or cut a pushed one short

The parse-error limits of :doc:`parser` and the deparser rules that name
the window bytes use this length. The frame length in M0 stays the
enqueued length, which the deparser uses for the length fields of pushed
headers.

The egress parser fills M0, M2, M3 and M4. The other words start at zero.

.. list-table:: Metadata at egress
   :header-rows: 1
   :widths: 8 10 58 24

   * - word
     - bits
     - content
     - access
   * - M0
     - 13:0
     - frame length as enqueued (``enq.length``, the output length before
       the egress pass)
     - read-only
   * - M0
     - 17:16
     - output port, 0 on the NIC build
     - read-only
   * - M0
     - 29:24
     - module ID
     - read-only
   * - M0
     - other
     - zero
     - read-only
   * - M1
     - 0, 1, 4:2, 5
     - ``M1_DROP``, ``M1_POP_EN``, ``M1_POP_HDR`` and ``M1_PUSH_EN`` as at
       ingress. Bits 15:8 and the other bits are ignored. An egress
       program cannot change the output port
     - read and write
   * - M2
     - 31:0
     - bridged word, the value of M7 in the ingress vector as it entered
       the ingress deparser
     - read and write
   * - M3
     - 31:0
     - queueing delay, ``(I - Q) mod 2^32`` from the 32-bit cycle counter
     - read-only
   * - M4
     - 13:0
     - buffer usage of the module (reserved plus held cells) at the start
       of the issue cycle ``I``. Bits 31:14 are zero
     - read-only
   * - M5 to M7
     - 31:0
     - zero, free for the egress program
     - read and write

The cycle counter is zero in the first cycle after reset, counts every
cycle and wraps at 2^32. A read-only word is not written by an egress
action. An ALU instruction for M3 or M4 and a stateful return to ``dst``
19 or 20 write nothing at egress, as for M0 at ingress. M4 counts the
packet's own cells, because header cell 0 is freed only after its read in
``K - 1``.

Scheduler and issue
-------------------

Queues, lists, quanta and the decision order stay as in :doc:`egress`,
with three changes.

#. An output decides only in a cycle in which its issue FIFO has room and
   it holds a free landing slot. The decision reserves the slot, the next
   one in the output's ring.
#. The deficit is a signed 20-bit number. A packet is charged its enqueued
   length at issue. When its header lands, the deficit of its queue is
   reduced by the landed length minus the enqueued length, so a module
   that pushes bytes at egress pays for them and one that pops gets them
   back. A passed-through packet lands at its enqueued length. A dropped
   packet is given a correction of zero, because the output time it takes
   is that of its enqueued length.
#. While its module is in drop mode a queue is eligible when it holds a
   packet, with or without credit, and its issue spends no credit.

The landed length is the number of bytes the packet sends on its output:

.. code-block:: text

   landed length = egress header length + enqueued length - min(header_len, 256)

A correction lies between -255 and +64 bytes. It is added at the end of
the landing cycle ``K + 61``, and a decision uses the deficit of the start
of its cycle, so an issue and a correction on one queue in one cycle both
apply. A current queue that is not eligible keeps a negative deficit and
has a positive one set to zero. A module that pushed bytes therefore
cannot drop its debt by running empty.

Launch
------

An issued packet waits in its output's issue FIFO (4 packets) with its
issue cycle, its usage sample and whether it spent a credit. The launch
takes issued packets from the issue FIFOs round robin, at most one per
cycle over all outputs, and each output's packets in issue order. For each
packet it reads the descriptor row at the row of header cell 0 and, in
the same cycle, presents the read of header cell 0 with release on buffer
read port 0, again in each cycle until the buffer takes it. The row is
read before the cell is freed, and the fields needed later travel with the
packet to its landing slot.

In cycle ``K - 1``, in which the buffer takes the read, the packet's
treatment is decided in this order:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - condition in cycle ``K - 1``
     - treatment
   * - ``o_drop_mode`` of ``mns_cfg`` is set for the module
     - dropped as module reloading (reason 3). ``ahead_t.bypass`` is set,
       ``side.drop`` is set, and no unit reads a table for it
   * - the egress enable of the module in the packet's bank is clear
     - passed through. ``ahead_t.bypass`` and ``side.bypass`` are set
   * - otherwise
     - processed by the egress program of its module and bank

The bank is the one sampled at ingress and carried in the descriptor, not
the module's active bank in cycle ``K``. The window reaches the parser in
``K + 2`` with the bytes at and past ``min(header_len, 256)`` masked to
zero.

The launch also inserts egress maintenance slots, which carry the egress
stateful writes and the scrubber's egress stateful reads. A slot offered
on ``i_egress_maint_valid`` is taken (``o_egress_maint_ready``) at most
two cycles after the offer begins, because the launch may hold back a
header cell 0 read to make room for it. When the slot is taken in cycle
``m``, no header cell 0 read is taken in ``m + 1``, ``o_ahead`` carries
module 32 in ``m + 2``, and the slot reaches the parser with
``side.valid`` clear and ``side.maint`` set in ``m + 4``.

The buffer takes one read per cycle, shared between port 0 (the launch)
and port 1 (the output join). When both ports ask in one cycle they
alternate, and a read whose bank a writer takes is refused and presented
again, as in release 1.0. At 200 Gb/s the two ports need at most about
0.75 reads per cycle together, reached with 60-byte frames that read one
cell each (computed, not measured).

Egress parser, stages and deparser
----------------------------------

The three units run the ingress rules of :doc:`parser`, :doc:`stage` and
:doc:`deparser` with these differences:

* They take configuration records with the egress select set and ignore
  the others. Their RAM numbers have bit 7 set (see `ECC, scrubbing and
  init`_).
* The parser fills the metadata above. In egress mode a packet may arrive
  with ``drop`` set (module reloading), and it passes with no walk, an
  all-zero parse record and no ECC event.
* A packet with ``bypass`` set makes no table read, raises no ECC event
  and is never dropped. The parser writes its window and an all-zero
  record to the header cache, the stages pass its vector unchanged, and
  the deparser outputs the first ``min(header_len, 256)`` window bytes
  unchanged.
* The deparser ignores the egress port field of M1 and never drops for an
  invalid egress port (reason 17). Its headers and release requests go to
  ``mns_landing``.
* The header cache of the egress parser is a second ``mns_header_cache``
  of ``HC_DEPTH`` (128) slots. It also keeps the window length, which the
  deparser reads with the window.

Stage sizes are parameters of ``mns_stage``. Their defaults are the
ingress sizes, and the segment field, range and address widths follow from
them.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - parameter or derived size
     - ingress (default)
     - egress
     - derived from
   * - ``EXACT_BUCKETS`` (buckets per way)
     - 1,024
     - 256
     -
   * - ``STASH_ENTRIES``
     - 16
     - 16
     -
   * - ``TERNARY_ENTRIES``
     - 256
     - 64
     -
   * - ``STATEFUL_DEPTH`` (words per array)
     - 32,768
     - 8,192
     -
   * - ``EGRESS``
     - 0
     - 1
     - selects the egress records, RAM numbers and read-only words
   * - exact entries
     - 8,192
     - 2,048
     - ``2 * EXACT_BUCKETS * 4``
   * - exact bucket rows
     - 2,048
     - 512
     - ``2 * EXACT_BUCKETS``
   * - action rows
     - 8,464
     - 2,128
     - exact entries + stash + ternary
   * - hash and bucket base width
     - 10
     - 8
     - ``log2(EXACT_BUCKETS)``
   * - stateful address width
     - 15
     - 13
     - ``log2(STATEFUL_DEPTH)``

An egress stage has the latency of an ingress stage (10 cycles) and the
same pipeline. Its hashes are the low 8 bits of the ingress H3 functions
with the same seeds, and the bucket is
``exact_base + (hash AND (exact_count - 1))`` computed on 9 bits. A bucket
number of 256 or more drops the packet as a partition violation. A
stateful index must be below ``sfk_range``, and ``sfk_offset + index``
below 8,192. The key, the predicate, the VLIW rows, the precedence of
exact over stash over ternary and the stateful operations are those of the
ingress stage. Under ``MNS_LAYOUT_SMALL`` each egress size is the smaller
of its egress value and the reduced ingress value. The reduced vector has
only M0 and M1, so there the egress parser fills M0 alone and the bridged
word is zero.

Landing buffer and output join
------------------------------

The landing buffer is one 1R1W RAM of 128 slots. A slot holds a header of
up to 320 bytes and the fields the output join needs, all written in the
landing cycle. The NIC output owns slots 0 to 127. On the switch build
output ``o`` owns slots ``32 * o`` to ``32 * o + 31``.

.. list-table:: Slot
   :header-rows: 1
   :widths: 28 72

   * - field
     - content
   * - header
     - egress header, byte 0 first, zero at and past its length
   * - ``header_len``
     - egress header bytes, 1 to 320
   * - ``dropped``
     - the packet was dropped in the egress pipeline
   * - ``module_id``
     - module of the packet, which is ``tdest`` on the NIC build
   * - ``enq_header_len``
     - enqueued header length, 1 to 320
   * - ``header_cell1``
     - second header cell, used when ``enq_header_len`` exceeds 256
   * - ``payload_head``, ``payload_cells``
     - first payload cell and payload cell count
   * - ``length``
     - enqueued length

A slot is reserved by the issue and belongs to its packet until the packet
has left. The slots of one output are reserved in ring order and the join
reads them in the same order. The launch keeps each output's issue order
and the egress pipeline has a constant latency, so the slots of an output
land in ring order and each module's packets leave each output in their
enqueue order. The egress pipeline does not wait on an output, because
each packet it holds already owns a slot.

For a packet that is not dropped the join sends these bytes, joined at any
byte offset into one packet:

#. the ``header_len`` bytes of the slot,
#. bytes 0 to ``enq_header_len - 257`` of header cell 1, when
   ``enq_header_len`` exceeds 256,
#. the ``length - enq_header_len`` payload bytes from the payload chain.

The join reads one slot per cycle from the landing RAM, shared round robin
between the outputs whose next slot has landed. Header cell 1 and the
payload cells are read with release on buffer read port 1, with the rules
of the release 1.0 cell reader. The transmit event and the slot free
follow the last beat. An output held by ``tready`` stops only its own
reads, and once its slots are taken its scheduler stops issuing, while the
other outputs go on.

A dropped packet keeps its slot. When the join reaches it, it reads header
cell 1 and the payload cells with release as for a sent packet and
discards the beats in the cycles in which they would have been sent, with
``tvalid`` low and without waiting for ``tready``. Its header part counts
as ``min(enq_header_len, 256)`` bytes, so the output time it takes is that
of its enqueued length, which DWRR charged. The release path gets no new
source, and one module's drops slow only that module's share.

A slot whose packet's last beat is accepted, or discarded, in cycle ``t``
is reported free in ``t + 1`` and can be reserved by a decision in
``t + 2``. A slot lives about 70 cycles for a 60-byte packet (computed,
not measured), so 128 slots let the NIC output issue one packet per cycle,
also from a single queue of 60-byte packets, and 32 slots let a switch
output issue one packet every 2.2 cycles, above the 0.19 per cycle of
64-byte frames at 50 Gb/s.

Drops, credits and counters
---------------------------

The egress pipeline drops for the reasons below, with the reason codes of
:doc:`interface`. The first reason in pipeline order names the drop, as at
ingress.

.. list-table::
   :header-rows: 1

   * - code
     - reason
     - raised by
     - counter index
   * - 3
     - module reloading (drop mode)
     - launch
     - 21
   * - 12
     - parse error
     - egress parser
     - 22
   * - 13
     - partition violation
     - egress stages
     - 23
   * - 14
     - stateful range violation
     - egress stages
     - 24
   * - 15
     - ECC double-bit error
     - egress parser, stages and deparser
     - 25
   * - 16
     - program drop (M1, or a pop to a header that was not parsed)
     - egress deparser
     - 26

The egress deparser drives each egress drop event in cycle ``K + 60``,
also for a drop decided at the launch, and ``mns_cfg`` counts it in the
module's egress drop counter of the table. A packet dropped at egress is
not counted as transmitted. The transmitted packet and byte counters and
``o_tx_event`` count only packets whose last beat has left an output, with
the landed length as the byte count. On the NIC build the event follows
the last beat by one cycle. On the switch build several outputs can end a
packet in one cycle while ``o_tx_event`` carries one event, so each output
queues its events and ``mns_landing`` passes them on one per cycle, round
robin between the outputs and in order within each. An event then follows
its last beat by one cycle or more (:doc:`landing`).

On the NIC build a packet that spent a credit at issue and is dropped at
egress gives its credit back. The credit is added to its queue at the end
of the landing cycle ``K + 61``, as a return is, and saturates at 65,535.
A packet issued in drop mode spent none and gives none back.

Every admitted packet still leaves exactly once or is counted as dropped
with one reason, at ingress or at egress, and each module's packets leave
each output in enqueue order.

Banks, commit and drop mode
---------------------------

A packet uses one bank in both pipelines. Ingress samples the module's
active bank at launch as in release 1.0, the bank travels through the
header writer and the descriptor, and the launch uses it for the egress
overlay reads and segment entries. A commit therefore does not split a
packet's ingress and egress passes across banks, however long the packet
waits.

``mns_cfg`` counts, per module and bank, the packets between their ingress
launch and their exit from the egress pipeline, in 14-bit counters that
are zero after reset. A count rises at the ingress launch (``L``) and
falls at the packet's ingress release request (``L + 98``) when it is
dropped in the ingress pipeline, or at its landing write (``K + 61``).
Packets dropped by ingress or admission are not counted. A packet that has
landed reads no banked table and no longer counts. A counted packet always
holds or has reserved at least one cell, which keeps a count at or below
8,192.

A commit flips the active bank as in release 1.0. Commit done is posted in
cycle

.. code-block:: text

   D = max(F + PIPE_DRAIN, X + 2)

where ``F`` is the flip, ``PIPE_DRAIN`` is 105 and ``X`` is the cycle in
which the event that brings the old bank's count to zero is on the bank
event port of ``mns_cfg``. A module with nothing on the old bank therefore
sees commit done in ``F + 105``, as in release 1.0.

The following records are held, with the stream waiting behind them, and
each is held at most ``BANK_HOLD_LIMIT`` cycles:

* a write whose module and bank name a module's old bank while its commit
  is pending, for a resource of either pipeline,
* a second commit of a module whose first commit is pending,
* drop mode off, until both counts of the module are zero,
* a sync while a commit is pending.

A count that an event empties in cycle ``X`` is seen as zero from
``X + 2``, as for commit done. With ``w`` the first cycle in which nothing
but this hold keeps a record from being issued, the record is decided in
each cycle ``c`` from ``w`` on as follows. It leaves the hold if the
condition it waits for is seen in ``c``, and is then issued in ``c + 1``.
Otherwise it is refused if ``c - w >= BANK_HOLD_LIMIT``. Otherwise it
waits. A refused record is
discarded and logged like a malformed record with cause 12 (bank busy).
``MGMT_ERROR_COUNT`` counts it, its header word is logged and the
record-error interrupt cause is set. The next record may be issued in
``c + 1``, so one module without credit cannot stall the management stream
for the others. A refused commit does not flip, a refused drop mode off
leaves the module in drop mode, and a refused sync does not count.
Software that waits for a module's commit done, or for both of its counts
to drain, before it writes does not see the refusal. ``BANK_HOLD_LIMIT``
is read in each cycle, and a new value also applies to a record that
already waits.

Drop mode applies at both launches. From drop mode on, ingress drops the
module's new packets as in release 1.0, and the egress launch drops each
packet of the module as module reloading, including those queued before
the reload. The module's queues are eligible without credit while it is in
drop mode, and its backlog drains at its DWRR share. Later records wait
``PIPE_DRAIN`` (105) cycles after drop mode on as in release 1.0. That
also covers the egress pipeline, because a packet launched at egress
before drop mode has made its last table access within 60 cycles of its
launch. Drop mode off waits until the module has no packet counted in
either bank. No packet launched at ingress after drop mode on is counted,
so it waits exactly for the packets processed by the old ingress program,
and none of them meets the reloaded egress tables.

Management records
------------------

Egress tables are written by ordinary write records with the egress
select set. Bit 48 of the header word, which is a zero field in release
1.0, becomes the egress select, and bits 51:49 stay zero. The other
fields keep their places and meanings, so an ingress record keeps its
encoding. A release 1.0 block refuses an egress record as malformed with
cause 2. Commit and drop mode act on a module for both pipelines, and they
and sync ignore the egress select, like the resource field.

.. list-table:: Header word
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 51:49
     - zero
     - must be zero
   * - 48
     - egress select
     - 1: the resource, stage and index name an egress table
   * - 47:45
     - stage
     - egress stage 0 to 3 of an egress stage resource

With the egress select set, these resources exist. A row has the
layout of the ingress row of the same code in :doc:`rows/parser`,
:doc:`rows/stage` and :doc:`rows/deparser`, except where the last column
says otherwise.

.. list-table:: Egress resources
   :header-rows: 1
   :widths: 8 20 10 20 42

   * - code
     - resource
     - depth
     - kind
     - row
   * - 0x04
     - egress enable
     - 1
     - overlay
     - 1 bit, below. Without the egress select, code 0x04 is the ingress
       module enable
   * - 0x10
     - parser state
     - 16
     - overlay
     - as ingress
   * - 0x11
     - parser transition
     - 32
     - overlay
     - as ingress
   * - 0x20
     - key extractor
     - 1
     - overlay, per stage
     - as ingress
   * - 0x21
     - key mask
     - 1
     - overlay, per stage
     - as ingress
   * - 0x22
     - segment entry
     - 1
     - overlay, per stage
     - 109 bits, below
   * - 0x23
     - VLIW row
     - 16
     - overlay, per stage
     - as ingress. M3 and M4 are not written
   * - 0x24
     - exact bucket row
     - 512
     - partitioned, per stage
     - as ingress, index ``way * 256 + bucket``
   * - 0x25
     - stash entry
     - 16
     - partitioned, per stage
     - as ingress
   * - 0x26
     - ternary entry
     - 64
     - partitioned, per stage
     - as ingress
   * - 0x27
     - action row
     - 2,128
     - partitioned, per stage
     - as ingress. Rows 0 to 2,047 belong to the exact slots (``way *
       1024 + bucket * 4 + slot``), rows 2,048 to 2,063 to the stash and
       rows 2,064 to 2,127 to the ternary entries
   * - 0x28
     - stateful word
     - 16,384
     - partitioned, per stage
     - as ingress, index ``alu * 8192 + word``. The write travels in an
       egress maintenance slot with ``alu`` from index bit 13 and
       ``addr`` from bits 12:0
   * - 0x30
     - deparser program
     - 1
     - overlay
     - as ingress

Any other code under the egress select is malformed with cause 4, and
depths are checked as for ingress records (cause 6). Two causes are added
to those of :doc:`cfg`. When a header word fails several checks, the
lowest code is still the one logged.

.. list-table::
   :header-rows: 1
   :widths: 8 60 32

   * - code
     - rule
     - logged word
   * - 11
     - egress select set on a stage resource (0x20 to 0x28) with a stage
       above 3
     - header
   * - 12
     - a held record reached ``BANK_HOLD_LIMIT`` (bank busy)
     - header of the refused record

.. list-table:: Egress enable (1 bit, index 0, one row per module and bank)
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``enable``
     - 0
     - the module's packets of this bank run its egress program. At 0 they
       pass the egress pipeline unchanged

The enable rows are flops in ``mns_egress``, zero after reset, without
check bits and not scrubbed. A row on the configuration bus in cycle ``t``
is used by launches from ``t + 2``. Load the egress parse program before
you set the enable, because an enabled module without one drops all its
packets as parse errors. The usual way is to write the egress tables and
the enable into the inactive bank and commit.

.. list-table:: Egress segment entry (109 bits, index 0)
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
     - action index used on a miss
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

The fields are those of the ingress segment entry in the same order, each
as wide as the egress sizes need.

The configuration bus ``cfg_wr_t`` gains an ``egress`` bit (header bit
48), and a unit takes a record only when the bit matches its mode. Egress
stateful writes leave ``mns_cfg`` on a second maintenance port to
``mns_egress``, one outstanding at a time, with the error injection of a
bus write. A commit also waits until each earlier egress stateful write
has been accepted and has had ``PIPE_DRAIN`` cycles to pass the egress
stages.

Registers
---------

The new registers use offsets that are free in the release 1.0 map, and
no register moves.

.. list-table::
   :header-rows: 1
   :widths: 14 28 8 14 36

   * - offset
     - name
     - access
     - reset
     - content
   * - 0x006C
     - ``BANK_HOLD_LIMIT``
     - RW
     - 0x00001000
     - cycles a held record may wait, in 19:0
   * - 0x00A0
     - ``SCRUB_EGRESS_SELECT``
     - RW
     - 0x000F03FE
     - egress RAM classes and stages walked, below
   * - 0x0180 + 4 * ``c``
     - ``SCRUB_EGRESS_CORRECTED``
     - RO
     - 0
     - single-bit errors corrected by the scrubber in egress class ``c``
       (1 to 9), wraps at 2^32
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
     - 64-bit counters, now 27 per module

Offsets 0x0180 and 0x01C0 (class 0) are not in the map.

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

.. list-table:: New fields of existing registers
   :header-rows: 1
   :widths: 24 8 14 54

   * - register
     - bits
     - field
     - meaning
   * - ``ERR_INJECT``
     - 11
     - ``EGRESS``
     - egress select of the write to mark
   * - ``SCRUB_STATUS``
     - 23
     - ``EGRESS``
     - the row being read is in an egress RAM
   * - ``SCRUB_LAST``
     - 30
     - ``EGRESS``
     - the row is in an egress RAM
   * - ``MGMT_ERROR_CAUSE``
     - 3:0
     - cause
     - adds codes 11 and 12 of `Management records`_

Counter ``index`` of module ``m`` stays at
``0x1000 + m * 0x100 + index * 8``. Indices 0 to 20 keep their meaning,
except that the transmitted counters (2 and 3) count only packets that
left an output. Indices 21 to 26 are the egress drop counters of
`Drops, credits and counters`_, and 27 to 31 are unmapped.

ECC, scrubbing and init
-----------------------

Each egress table RAM and stateful array carries SECDED with the rules of
the ingress RAM of the same kind. The egress stash and ternary entries are
flops without check bits, as at ingress, and their action rows are
protected. ECC events name an egress RAM by the number of its ingress
counterpart with bit 7 set, as below.

.. list-table::
   :header-rows: 1

   * - ``ram``
     - RAM
     - ``row``
   * - 0x90, 0x91
     - egress parse state and transition rows
     - ``index * 128 + module * 2 + bank``
   * - 0xB0
     - egress deparser program
     - ``module * 2 + bank``
   * - ``0xC0 + 8 * s + k``
     - RAM ``k`` of egress stage ``s``, ``k`` as in :doc:`stage`
     - as in :doc:`stage`, with ``alu * 8192 + address`` for a stateful
       word

A scrub pass walks the ingress classes as in release 1.0 and then the
egress classes selected by ``SCRUB_EGRESS_SELECT``, in code order, a stage
class once for each selected egress stage from 0 to 3. ``SCRUB_ROW_LIMIT``
applies to both. ``scrub_req_t`` gains an ``egress`` bit.

.. list-table:: Egress RAM classes
   :header-rows: 1
   :widths: 8 40 12 40

   * - class
     - RAM
     - rows
     - owner of a row
   * - 1
     - egress parser program
     - 66
     - the module of the row (row / 2)
   * - 2
     - egress deparser program
     - 66
     - the module of the row (row / 2)
   * - 3, 4, 5
     - key extractor, key mask, segment entry
     - 66 each
     - the module of the row (row / 2)
   * - 6
     - VLIW row
     - 1,056
     - the module of the row (row / 32)
   * - 7
     - exact bucket row (way 1 from row 256)
     - 512
     - the egress segment entries of the stage
   * - 8
     - action row, by bucket (row bits 9:2) below 2,048, then stash and
       ternary ranges
     - 2,128
     - the egress segment entries of the stage
   * - 9
     - stateful word (index bit 13 is the ALU)
     - 16,384
     - the egress segment entries of the stage

Egress units report on ECC sources numbered after the ingress ones, so in
a cycle with reports from both an ingress report is the one kept in
``ECC_LOG``. The owner search reads the egress segment entries of the same
egress stage in the order of release 1.0. Egress stateful words are
scrubbed through egress maintenance slots, and their results arrive within
``SCRUB_STATEFUL_WAIT`` (112) cycles. A stateful configuration write has
priority over a scrub slot on the egress maintenance port, as on the
ingress one. Error injection marks an egress write when
``ERR_INJECT.EGRESS`` is set and resource and stage match.

After reset each egress unit sweeps its RAMs as the ingress unit of the
same kind does. An egress stage takes as long as an ingress stage (1,056
cycles, set by its VLIW RAM), so the block's sweep does not grow. The landing RAM, the egress header cache and the
descriptor RAM hold no configuration, a slot is written before it is
read, and like the ingress header cache and queue RAMs they carry no check
bits, are not scrubbed and need no sweep.

Ports
-----

The new types and fields are these.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - type
     - change
   * - ``ahead_t``
     - adds ``bypass``, which tells a unit to read no overlay for the
       packet
   * - ``hv_side_t``
     - adds ``bypass`` and ``egress_desc`` (``egress_desc_t``). Both are zero
       at ingress. At egress ``desc.length`` is the enqueued length and
       ``desc.payload_head`` and ``desc.payload_cells`` are the payload
   * - ``egress_desc_t``
     - ``out_port`` (``port_t``), ``slot`` (7 bits), ``header_len``
       (enqueued, 9 bits), ``header_cell1`` (``cell_t``),
       ``credit_spent``
   * - ``egress_meta_t``
     - ``bridged`` (32 bits), ``delay`` (32 bits), ``usage``
       (``cell_count_t``)
   * - ``enq_t``
     - adds ``bank`` and ``bridged`` (32 bits)
   * - ``bank_ev_t``
     - ``valid``, ``module_id``, ``bank``
   * - ``land_ev_t``
     - ``valid``, ``out_port`` (``port_t``), ``module_id``, ``correction``
       (signed 10 bits, landed minus enqueued length), ``credit``
   * - ``cfg_wr_t``, ``scrub_req_t``
     - add ``egress``

The descriptor RAM row of ``mns_egress`` adds the 32-bit enqueue cycle
and the bridged word. The bank travels in the queue entry instead, so that
``o_ahead`` in ``K`` does not wait on the descriptor RAM. The ingress deparser drives the bridged word
on a new port, and the header writer copies it and the sideband's bank
into ``enq_t``.

.. list-table:: ``mns_egress``
   :header-rows: 1
   :widths: 30 22 48

   * - port
     - type
     - meaning
   * - ``i_clk``, ``i_rst_n``, ``i_init_done``, ``o_init_done``
     - ``logic``
     - as in release 1.0
   * - ``i_cfg``
     - ``cfg_wr_t``
     - DWRR quanta, and egress enable rows with ``egress`` set
   * - ``i_enq_valid``, ``i_enq``
     - ``logic``, ``enq_t``
     - descriptor from the header writer, never refused
   * - ``i_credit_*``, ``o_credit_ready``
     -
     - as in release 1.0
   * - ``i_drop_mode``
     - ``logic [32:0]``
     - drop mode of each module, from ``mns_cfg``
   * - ``o_read_valid``, ``o_read_cell``, ``o_read_release``,
       ``o_read_module``, ``i_read_ready``
     - 
     - buffer read port 0, header cell 0 only, always with release
   * - ``i_read_data_valid``, ``i_read_data``
     - ``logic``, ``logic [2047:0]``
     - header cell 0, two cycles after the taken read
   * - ``i_module_usage``
     - ``cell_count_t [32:0]``
     - buffer usage of every module, sampled at issue
   * - ``i_egress_maint_valid``, ``i_egress_maint``,
       ``o_egress_maint_ready``
     - ``logic``, ``maint_t``, ``logic``
     - egress maintenance slot from ``mns_cfg``
   * - ``o_ahead``
     - ``ahead_t``
     - to the egress parser, in ``K``
   * - ``o_window``, ``o_window_len``
     - ``logic [2047:0]``, ``logic [8:0]``
     - egress window and its length, in ``K + 2``
   * - ``o_side``, ``o_meta``
     - ``hv_side_t``, ``egress_meta_t``
     - sideband and metadata, in ``K + 2``
   * - ``i_land``
     - ``land_ev_t``
     - deficit correction and credit give-back, from ``mns_landing``
   * - ``i_slot_free``
     - ``logic [N_OUTPUTS-1:0]``
     - one slot of the output is free again

The payload reads, the transmit streams and ``o_tx_event`` of release 1.0
move to ``mns_landing``.

.. list-table:: ``mns_landing``
   :header-rows: 1
   :widths: 30 22 48

   * - port
     - type
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - ``logic``
     - clock and synchronous reset, active low
   * - ``i_header_valid``, ``i_header_release``
     - ``logic``
     - a header or a dropped packet from the egress deparser, in ``K +
       60``
   * - ``i_header_data``, ``i_header_len``
     - ``logic [2559:0]``, ``logic [8:0]``
     - egress header and its length
   * - ``i_header_side``
     - ``hv_side_t``
     - module, bank, ``desc`` and ``egress_desc``
   * - ``o_land``
     - ``land_ev_t``
     - to ``mns_egress``, in ``K + 61``
   * - ``o_slot_free``
     - ``logic [N_OUTPUTS-1:0]``
     - a slot of the output is free, the cycle after its last beat
   * - ``o_bank_leave``
     - ``bank_ev_t``
     - to ``mns_cfg``, in ``K + 61``
   * - ``o_read_*``, ``i_read_*``
     -
     - buffer read port 1, header cell 1 and payload cells with release,
       with ``i_read_next``
   * - ``o_tx_*``, ``i_tx_tready``
     -
     - the output streams of :doc:`egress`
   * - ``o_tx_event``
     - ``count_ev_t``
     - one per packet that left, one cycle after its last beat
   * - ``o_init_done``
     - ``logic``
     - high from the second cycle after reset

.. list-table:: Added ports of the other units
   :header-rows: 1
   :widths: 18 34 48

   * - unit
     - port
     - meaning
   * - ``mns_parser``
     - ``i_window_len`` (9 bits)
     - window length, with the window
   * - ``mns_parser``
     - ``i_meta`` (``egress_meta_t``)
     - metadata for M2 to M4, used only with ``EGRESS``
   * - ``mns_parser``
     - ``o_hc_wr_window_len``
     - window length into the header cache
   * - ``mns_header_cache``
     - ``i_wr_window_len``, ``o_rd_window_len``
     - window length kept beside the window
   * - ``mns_deparser``
     - ``i_hc_window_len``
     - window length, with ``i_hc_window``
   * - ``mns_deparser``
     - ``o_header_bridged`` (32 bits)
     - M7 of the vector as it arrived, with ``o_header_valid``. Zero at
       egress
   * - ``mns_ingress``
     - ``o_window_len``
     - ``min(frame length, 256)``, with ``o_window``
   * - ``mns_buffer``
     - ``i_read_*[1:0]``, ``o_read_ready[1:0]``,
       ``o_read_data_valid[1:0]``
     - two read ports (0 launch, 1 join), one read taken per cycle.
       ``o_read_data`` and ``o_read_next`` are shared
   * - ``mns_buffer``
     - ``o_module_usage`` (``cell_count_t [32:0]``)
     - each module's reserved plus held cells, registered, so it shows the
       counts of the start of the cycle
   * - ``mns_buffer``
     - ``i_header_bridged``
     - copied to ``o_enq.bridged``. ``o_enq.bank`` is
       ``i_header_side.bank``
   * - ``mns_cfg``
     - ``i_bank_enter``, ``i_bank_leave_ingress``,
       ``i_bank_leave_egress`` (``bank_ev_t``)
     - count events. ``mns_core`` forms the first from the ingress launch
       and the second from the ingress deparser's release requests
   * - ``mns_cfg``
     - ``i_drop_event_egress`` (``drop_ev_t``)
     - egress drops (reasons 3 and 12 to 16)
   * - ``mns_cfg``
     - ``o_egress_maint_valid``, ``o_egress_maint``,
       ``i_egress_maint_ready``
     - egress maintenance slots

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - requests
     - outcome
   * - issued packets of two outputs waiting for the launch
     - the launch order between outputs is free, and the reference model
       takes it from the block. Within an output it is the issue order
   * - a launch read and a join read in one cycle
     - one is taken and the other retried. The order is free and changes
       no byte or count
   * - an issue charge and a landing correction on one deficit
     - both apply in the cycle. A decision uses the deficit of the start
       of its cycle
   * - a credit return, a credit give-back and a spend on one queue
     - all apply in the cycle, saturating at 65,535. A decision uses the
       count of the start of its cycle
   * - a slot freed and a decision of its output
     - the decision uses the free slots of the start of its cycle, so a
       slot freed in ``t + 1`` is reserved from ``t + 2``
   * - two egress packets updating one egress stateful word, also in
       consecutive cycles
     - the later one sees the word as the earlier one left it, as in
       sequential execution in egress launch order
   * - an egress stateful configuration write or scrub and an egress
       packet's update of the same word
     - ordered by the maintenance slot's place among the egress launches,
       with the rules of :doc:`interface` for the ingress arrays
   * - a configuration write and an egress lookup of the same row
     - as at ingress, with the read cycles of :doc:`stage` counted from the
       vector's arrival in the egress stage
   * - an egress enable write and a launch of the module
     - a row on the bus in cycle ``t`` is used by launches from ``t + 2``
   * - a commit and packets of the module in a queue or in either
       pipeline
     - each packet uses the bank sampled at its ingress launch in both
       pipelines. Commit done follows the last old-bank packet's landing
       or ingress release
   * - commit done and the hold limit of a waiting record in one cycle
     - the record leaves the hold when what it waits for is seen in that
       cycle, so commit done in cycle ``w + BANK_HOLD_LIMIT`` releases it
       and commit done in ``w + BANK_HOLD_LIMIT + 1`` comes too late
   * - drop mode on and an egress launch of the module in one cycle
     - the launch in cycle ``K`` is dropped when ``o_drop_mode`` is set
       in cycle ``K - 1``, in which its read is taken
   * - a count rise and a count fall of one module and bank in one cycle
     - both apply
   * - a join read with release and a full release queue
     - the read is refused and retried, as in release 1.0

Reset
-----

Reset empties the landing buffer, the issue FIFOs and the egress pipeline,
clears the egress enables, the bank counts, the deficits and the cycle
counter, returns ``BANK_HOLD_LIMIT`` to 4,096 and ``SCRUB_EGRESS_SELECT``
to its reset value, and drops a pending egress maintenance slot. A read in
flight is discarded, because the buffer is reset with egress. The egress
table RAMs and stateful arrays are swept like the ingress ones, and no
stream accepts a transfer until the sweep is done.

Verification
------------

The reference model runs the egress pass when a packet is launched at
egress. DWRR order between modules is not predicted. The testbench
therefore observes each launch between ``mns_egress`` and the egress
parser (the cycle ``K`` of ``o_ahead``, the output and module in
``o_side`` and the metadata in ``o_meta``) and gives the model that order.
Within a queue the launch order is the enqueue order, so the ``n``-th
launch of a module on an output is that queue's ``n``-th packet. The model
also takes M3 and M4 from the observed metadata, because the issue cycle
and the buffer frees are not visible at the ports. It checks that M3 lies
between 2 and ``K - Q - 2`` for its predicted ``Q``, and that M4 lies
within the range of the module's usage that the model keeps. From this the
model predicts everything else:

* the bank of each packet, the drop at launch and the pass-through,
* each egress result (lookups and actions), with egress stateful results
  equal to sequential execution in egress launch order,
* the output bytes, each output's packets in its launch order, and the
  landed length of each packet,
* each egress drop with its reason and counter, the transmitted counters
  and the credits given back,
* commit done, the held and refused records, and the cell audit.

The feature's tests must cover the cases of the design review of this
pipeline and the following:

* frames of 257 to 1,500 bytes with an ingress pop or push, through
  pass-through and editing egress programs, every byte checked,
* the 1:2:4:8 share run with egress pushes and pops of different sizes per
  module, each share of delivered bytes within 3%,
* the buffer at its limit with long packets queued behind a full landing
  buffer, every byte and owner checked, with an assertion that no
  descriptor row is read after its header cell 0 is freed,
* drop mode on a module with a large backlog while the others run at line
  rate, their delivered bytes and latency within 1% and the cell audit
  clean,
* a commit with the module's packets queued without credit, each packet
  on one bank in both pipelines, commit done after the last one lands, a
  write to the old bank refused past the hold limit while other modules'
  records pass, and a full reload with a backlog queued,
* a release 1.0 configuration image with every egress enable clear and
  no drop mode, whose output bytes, drops and counters equal those of
  release 1.0,
* a single queue of 60-byte packets at one packet per cycle on the NIC
  build, and the constant idle latency,
* an egress stateful word updated in consecutive cycles with an egress
  configuration write and a scrub slot interleaved,
* reset in mid-traffic with packets in each part of the egress path.

Changes to the release 1.0 pages
--------------------------------

The feature changes the pages of release 1.0 as follows. A change that a
page does not yet carry is listed in the README's known issues.

:doc:`index`
   Lists this page after :doc:`egress` (already done, because the page
   itself says that the pipeline is not built).

:doc:`interface`
   The introduction describes the two passes. Reset adds the egress
   enables, bank counts, landing buffer and ``BANK_HOLD_LIMIT``. The
   header word gains the egress select in bit 48, with bits 51:49 zero.
   The opcode table says that commit done waits for the old bank's count,
   that held records are refused after ``BANK_HOLD_LIMIT`` cycles, that
   drop mode on also drops at the egress launch and that drop mode off
   waits for the module's packets. The malformed-record list gains causes
   11 and 12. The resources section gains the egress select and the egress
   resource table of this page. Stateful operations add the egress arrays
   of 8,192 words with sequential execution in egress launch order. Where
   requests meet takes the rows of this page, and its commit row says that
   the bank sampled at ingress is used in both pipelines. Drop reasons add
   the egress raisers and counters. Buffer admission says that header cell
   0 is freed at the egress launch and that the cells of a packet dropped
   at egress are freed no later than 4 cycles after the cycle in which its
   last beat would have left had it been sent, still behind up to 1,200
   cycles of release walks. ECC and scrubbing add the egress classes.

:doc:`registers`
   The map adds ``BANK_HOLD_LIMIT``, ``SCRUB_EGRESS_SELECT``,
   ``SCRUB_EGRESS_CORRECTED`` and ``SCRUB_EGRESS_UNCORRECTABLE``, and the
   counters end at 0x30D7. The fields of ``ERR_INJECT``, ``SCRUB_STATUS``
   and ``SCRUB_LAST`` gain their ``EGRESS`` bits, ``ECC_LOG.RAM`` the
   egress RAM numbers, ``STATUS.BUSY`` the count waits, and the counter
   table indices 21 to 26. Transmitted counters count only packets that
   left. ``VERSION`` names the release that contains the feature.

:doc:`units`
   Header path timing continues with the egress timing of this page. The
   boundaries gain the window length, the bridged word, the bank in
   ``enq_t``, the two buffer read ports, the module usage, the launch and
   landing signals, the egress maintenance port, the bank events and the
   ``egress`` bits of ``cfg_wr_t`` and ``scrub_req_t``. The egress cell
   reader section is split into read port 0 (launch) and read port 1
   (join). The deparser's release events of the egress pipeline and the
   transmit event of ``mns_landing`` join the event list.

:doc:`egress`
   The unit keeps queues, DWRR and credits and gains the launch. The
   descriptor RAM row holds the enqueue cycle and bridged word, and the
   queue entry the bank.
   Scheduling adds the landing slot condition, the signed 20-bit deficit,
   its correction at landing, the rule for a negative deficit and the
   eligibility in drop mode. Credits add the give-back and the drop-mode
   issue that spends none. The cell reader, output stream and transmit
   event move to ``mns_landing``, and the idle latency of a 60-byte packet
   becomes the figure of this page. Its tests change with the ports.

:doc:`buffer`
   The reader has two request ports and alternates between them, and the
   buffer shows each module's usage to egress and passes the bridged word
   and the bank into ``enq_t``.

:doc:`parser`
   The limit of the parse-error rules is the window length input. The unit
   gains the ``EGRESS`` parameter, the metadata input and the egress M0,
   accepts a dropped packet at entry in egress mode (the assertion
   ``a_no_drop_at_entry`` applies at ingress only), handles ``bypass``,
   uses RAM numbers 0x90 and 0x91 at egress, and stores the window length
   in the header cache.

:doc:`stage`
   Table sizes are parameters with derived widths, and the bucket check,
   stateful limit, RAM numbers, init sweep length and ECC rows follow
   them. The stage handles ``bypass`` and does not write M3 and M4 at
   egress.

:doc:`deparser`
   The header is built from the window length input. The unit gains the
   ``EGRESS`` parameter (no egress port, no reason 17, output to
   ``mns_landing``, RAM number 0xB0), ``bypass`` and the bridged word
   output.

:doc:`cfg`
   The page adds the header word, causes 11 and 12, the egress maintenance
   port, the bank counts and the counted commit done, the hold limit and
   its refusals (old-bank write, second commit, drop mode off, sync), drop
   mode at both launches, the egress drop counter RAM of 198 rows (27
   counters per module, 891 in all), the egress scrub classes and the
   egress bit of error injection. The timing table replaces
   "commit done in ``F + 105``" by the formula of this page.

:doc:`rows/stage`, :doc:`rows/egress`, :doc:`rows/cfg`
   These pages add the egress segment entry, the egress numbering of
   bucket, action and stateful rows, the egress enable row, and the
   ``egress`` bit of ``cfg_wr_t`` with the egress stateful maintenance
   slot.

:doc:`switch`
   Each output owns 32 landing slots, and the transmit ports are driven by
   ``mns_landing``.

:doc:`verification`
   The reference model gains the egress pass, takes the launch order from
   the block and keeps 27 counters per module, and the test plan gains the
   tests above.

:doc:`design_review`
   The review of this pipeline adds its faults with their covering tests,
   numbered on from the last row of the page.
