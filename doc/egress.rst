Egress
======

``mns_egress`` keeps one queue per module on every output, chooses the
next packet of each output by deficit weighted round robin (DWRR), reads
the packet's cells from the buffer and streams its bytes on the output.
The NIC build has one 1,024-bit output towards host DMA with a credit per
host receive descriptor. The switch build has four 256-bit outputs and no
credits. The quantum rows are given in :doc:`rows/egress`.

.. list-table:: Parameters
   :header-rows: 1

   * - parameter
     - NIC
     - switch
     - meaning
   * - ``N_OUTPUTS``
     - 1
     - 4
     - output streams, each with 33 queues
   * - ``OUT_BYTES``
     - 128
     - 32
     - bytes per output beat

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - type
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - ``logic``
     - clock and synchronous reset, active low
   * - ``i_init_done``
     - ``logic``
     - the whole block has finished its init sweep
   * - ``i_cfg``
     - ``cfg_wr_t``
     - configuration bus
   * - ``i_enq_valid``
     - ``logic``
     - one descriptor from the header writer, never refused
   * - ``i_enq``
     - ``enq_t``
     - the descriptor (see :doc:`units`). ``port`` selects the output and
       is ignored on the NIC build
   * - ``o_read_valid``, ``o_read_cell``
     - ``logic``, ``cell_t``
     - one cell read
   * - ``o_read_release``, ``o_read_module``
     - ``logic``, ``module_id_t``
     - free the cell after the read, charged to the module. Every read
       releases its cell
   * - ``i_read_ready``
     - ``logic``
     - the read was taken. When low the same read is presented again
   * - ``i_read_data_valid``, ``i_read_data``, ``i_read_next``
     - ``logic``, ``logic [2047:0]``, ``cell_t``
     - the cell and its payload link, ``BUFFER_READ_LATENCY`` (2) cycles
       after a taken read
   * - ``o_tx_tvalid``, ``i_tx_tready``, ``o_tx_tlast``
     - ``logic [N_OUTPUTS-1:0]``
     - transmit streams, AXI4-Stream
   * - ``o_tx_tdata``
     - ``logic [N_OUTPUTS*OUT_BYTES*8-1:0]``
     - output ``o`` at bits ``[o*OUT_BYTES*8 +: OUT_BYTES*8]``, byte 0 of
       the beat in the low bits. Bytes beyond ``tkeep`` are zero
   * - ``o_tx_tkeep``
     - ``logic [N_OUTPUTS*OUT_BYTES-1:0]``
     - contiguous from bit 0. Only the last beat of a packet is partial
   * - ``o_tx_tdest``
     - ``logic [N_OUTPUTS*6-1:0]``
     - module ID of the packet, constant over its beats
   * - ``i_credit_valid``, ``o_credit_ready``
     - ``logic``
     - credit return from host DMA
   * - ``i_credit_queue``, ``i_credit_count``
     - ``module_id_t``, ``logic [15:0]``
     - queue and number of receive descriptors posted
   * - ``o_tx_event``
     - ``count_ev_t``
     - one event per packet, ``bytes`` is its output length
   * - ``o_init_done``
     - ``logic``
     - high from the second cycle after reset

Queues
------

A registered descriptor is split in two. The first header cell and the
output length go into the queue, and the rest (second header cell, header
length, payload head and payload cell count) is written to the descriptor
RAM at the row of the first header cell. That cell belongs to exactly one
queued packet, so the row is free until the reader takes the packet.

Each queue is kept as two linked lists, and enqueue and dequeue alternate
between them, so packet ``k`` of a queue goes to list ``k mod 2``. A list
holds its first two entries in prefetch slots (flops) and the rest in a
next-pointer RAM indexed by cell. When a list is dequeued, the successor of
its last prefetched entry is read from the RAM in the next cycle and lands
in the freed slot one cycle later. A list is dequeued at most every second
cycle, so its head is always in a slot when its turn comes, and one queue
can be served in every cycle. Each output has its own next-pointer RAM and
makes at most one dequeue, and therefore one RAM read, per cycle. The
enqueue writes the link behind the list's tail in the same cycle, and an
entry goes straight into a free slot when the list has no entries in the
RAM.

A descriptor presented in cycle ``t`` can be scheduled from cycle ``t+2``.
On the NIC build a 60-byte packet enqueued into idle egress leaves its last
beat 13 cycles after ``i_enq_valid``, and 14 on the switch build.

Scheduling
----------

Each output makes at most one decision per cycle. A queue is eligible when
it holds a packet and, on the NIC build, has at least one credit. The
scheduler keeps a current queue (0 after reset) and a deficit per queue
(0 after reset). Lengths are output lengths in bytes (``i_enq.length``).
In each cycle in which the output's issue FIFO (4 packets) has room, the
decision is made as follows:

#. If the current queue is eligible and its deficit is at least the length
   of its head packet, the head packet is sent and its length is taken
   from the deficit.
#. Otherwise, if the current queue is not eligible, its deficit is set to
   zero. The next eligible queue is searched in the order current + 1,
   current + 2, and so on up to 32, then 0 and upwards, with the current
   queue itself last. If there is one, it becomes the current queue and its
   quantum is added to its deficit. If the sum is at least the length of
   its head packet, that packet is sent in the same cycle and its length
   is taken from the deficit.

A cycle in which the issue FIFO is full changes nothing. An eligible queue
that is passed over keeps its deficit. A queue can only lose eligibility
while it is the current one (by sending its last packet or spending its
last credit), so every deficit other than the current queue's belongs to
an eligible queue. The deficit holds 18 bits, which covers the largest
quantum plus the longest packet.

The quantum defaults to 2,048 bytes after reset. A quantum smaller than a
packet costs the queue one decision cycle per visit until the deficit has
grown enough, and a quantum of zero means the queue is never served.

Shares
~~~~~~

DWRR divides an output only among the queues that are eligible, so a
queue's share is defined over the steady part of a run, in which every
queue being measured holds a packet and has a credit from start to end.
Its share is the bytes it delivers on the output in that part, counted beat
by beat, divided by the bytes that all the measured queues deliver. When
the output is the bottleneck, each queue's share is its quantum divided by
the sum of their quanta. A queue's delivered bytes can differ from that by
up to its quantum plus the longest packet at either end of the part, which
is the deficit it carries across the boundary.

A queue that is not eligible for the whole run (for example one that never
receives a credit) takes no share and moves no other queue's share.

Credits
-------

Credits exist on the NIC build only. Each queue has a 16-bit credit count,
zero after reset, so the host must post its receive descriptors again after
every reset. ``o_credit_ready`` is low in reset and follows
``i_init_done`` one cycle later. A return accepted in cycle ``t`` is added
at the end of cycle ``t``. A decision in cycle ``t`` uses the count of the
start of the cycle, so a queue with no credit is not scheduled in the cycle
its first credit arrives, and a return and a spend on the same queue in
the same cycle both apply. A queue number above 32 is accepted and ignored,
and the count saturates at 65,535.

On the switch build ``o_credit_ready`` is held low and every queue counts
as having credit.

Cell reader
-----------

The cell reader takes the scheduled packets of every output round robin,
one per cycle, reads the descriptor row and places the packet in the
output's packet FIFO (4 packets). The transmit event is raised here, one
cycle after the descriptor read.

Each output works on one packet at a time. It reads header cell 0, header
cell 1 when the header is longer than 256 bytes, and then the payload
cells. The first payload cell is the descriptor's payload head, and each
further cell is the ``i_read_next`` that came back with the cell before it.
One cell read is made per cycle, shared round robin between the outputs
that have one ready. A refused read (``i_read_ready`` low) is made again
in the next cycle. The byte counts follow from the descriptor.

.. list-table::
   :header-rows: 1

   * - cell
     - valid bytes
   * - header cell 0
     - ``min(header_len, 256)``
   * - header cell 1
     - ``header_len - 256``
   * - payload cell ``k`` of ``n``
     - 256, and for the last one ``P - 256 * (n - 1)`` with
       ``P = length - header_len``

An output reads a cell only when its return buffer (8 cells on the NIC, 4
on the switch) has a place for it, counting the reads still in flight, so
the data coming back is never refused. A stalled output stops its own
reads, its packet FIFO and its scheduler, and the other outputs go on.

Every returned cell is registered with its byte count and output in the
cycle it arrives, and the output stream takes it one cycle later. The output
streams keep their cells in macros, and ``i_read_data`` comes from a port, so
the register keeps the port off the macro pins (see :doc:`pnr`, Ports and
macros). The link ``i_read_next`` is not delayed.

Header cells of consecutive packets are read back to back. A payload cell
waits for the link of the previous one, so one packet's payload is read at
one cell every three cycles (85 bytes per cycle), which is above the 62.3
bytes per cycle that 200 Gb/s needs for 9,216-byte frames.

Output stream
-------------

The output cuts each cell into ``OUT_BYTES`` chunks, masks the bytes past
the cell's valid count and packs the chunks into beats. A chunk is shifted
by the number of bytes already waiting, the full part goes out and the rest
waits for the next chunk, so header and payload join at any byte offset.
The last chunk of a packet ends a beat with ``tlast``, and when it
overflows one beat a second beat follows in the next cycle. A 60-byte
packet is one beat on the NIC build, and a single queue of 60-byte packets
leaves at one packet per cycle.

Reset and initialization
------------------------

Reset empties every queue, drops the packets in the reader and the output
streams, returns every quantum to 2,048 bytes and clears the credits. The
queue RAMs hold no configuration and every row is written before it is
read, so egress has no init sweep and carries no check bits on them.
``o_init_done`` rises in the second cycle after reset. A read that was in
flight at reset is discarded, because the buffer is reset with egress.

Verification
------------

The tests in ``dv/egress`` drive egress from a behavioural buffer that
answers reads two cycles later and refuses a share of them at random. They
compare every output byte, the order in each queue, every release and the
transmit events with ``dv/egress/egress_model.py``, a model of this page.
Both builds run every test.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``mixed_traffic``
     - 500 packets from all 33 modules on every output, 25% refused reads
   * - ``long_packets``
     - headers of 1 to 320 bytes with up to 35 payload cells
   * - ``backpressure``
     - random ``tready``, and on the switch build one output blocked while
       the others drain
   * - ``dwrr_weights``
     - 3,000 packets with weights 1:2:4:8 on one output, the order packet
       by packet against the model, and every share within 3%
   * - ``dwrr_refill``
     - a queue that empties and a queue that runs out of credit, refilled
       with the scheduler frozen, in the model's order
   * - ``single_queue_rate``
     - one queue of 60-byte packets at one packet per cycle, backlogged and
       streaming, and a constant idle latency
   * - ``credits``
     - no packet without credit after reset, spending, an unknown queue,
       one return per cycle meeting one decision per cycle, and a queue
       without credit that does not hold up another
   * - ``reset_mid_traffic``
     - reset with packets in flight, a credit return in the first cycle
       after reset held until ``i_init_done``, and traffic afterwards

Every test ends with a cell audit. Each cell of a sent packet was read and
released exactly once, and no cell is left held.
