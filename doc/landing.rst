Landing buffer and output join
==============================

``mns_landing`` holds each header that leaves the egress deparser until its
output sends it, joins the header with the rest of the packet from the
buffer and drives the output streams. It takes over the cell reader, the
output streams and the transmit event of release 1.0 egress
(:doc:`egress`), and it tells ``mns_egress`` and ``mns_cfg`` when a packet
has landed. The pipeline around it is described in :doc:`egress_pipeline`.

.. list-table:: Parameters
   :header-rows: 1

   * - parameter
     - NIC
     - switch
     - meaning
   * - ``N_OUTPUTS``
     - 1
     - 4
     - output streams
   * - ``OUT_BYTES``
     - 128
     - 32
     - bytes per output beat
   * - ``OUTPUT_SLOTS``
     - 128
     - 32
     - landing slots of each output, ``LANDING_SLOTS / N_OUTPUTS``

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 26 44

   * - port
     - type
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - ``logic``
     - clock and synchronous reset, active low
   * - ``i_header_valid``, ``i_header_release``
     - ``logic``
     - a header, or with ``i_header_release`` a dropped packet, from the
       egress deparser in ``K + 60``
   * - ``i_header_data``
     - ``logic [2559:0]``
     - egress header, byte 0 in bits 7:0
   * - ``i_header_len``
     - ``logic [8:0]``
     - egress header bytes, 1 to 320. Ignored for a dropped packet
   * - ``i_header_side``
     - ``hv_side_t``
     - ``module_id``, ``bank``, ``desc`` and ``egress_desc`` are used
   * - ``o_land``
     - ``land_ev_t``
     - deficit correction and credit give-back to ``mns_egress``, in
       ``K + 61``
   * - ``o_slot_free``
     - ``logic [N_OUTPUTS-1:0]``
     - one slot of the output is free, the cycle after its last beat
   * - ``o_bank_leave``
     - ``bank_ev_t``
     - module and bank of every landed packet to ``mns_cfg``, in ``K + 61``
   * - ``o_read_valid``, ``o_read_cell``
     - ``logic``, ``cell_t``
     - one cell read on buffer read port 1
   * - ``o_read_release``, ``o_read_module``
     - ``logic``, ``module_id_t``
     - free the cell after the read, charged to the module. Every read
       releases its cell
   * - ``i_read_ready``
     - ``logic``
     - the read was taken. When low the read is presented again
   * - ``i_read_data_valid``, ``i_read_data``, ``i_read_next``
     - ``logic``, ``logic [2047:0]``, ``cell_t``
     - the cell and its payload link, two cycles after a taken read
   * - ``o_tx_tvalid``, ``i_tx_tready``, ``o_tx_tlast``
     - ``logic [N_OUTPUTS-1:0]``
     - transmit streams, AXI4-Stream. ``o_tx_tvalid`` is low while
       ``i_rst_n`` is low
   * - ``o_tx_tuser``
     - ``logic [N_OUTPUTS-1:0]``
     - start, set on the first beat of every packet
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
   * - ``o_tx_event``
     - ``count_ev_t``
     - one event per packet that left, with its landed length
   * - ``o_init_done``
     - ``logic``
     - high from the second cycle after reset

Slots
-----

The landing RAM is one 1R1W RAM of 128 slots behind ``mns_ram_1r1w``,
without check bits and not scrubbed. A packet lands in slot
``i_header_side.egress_desc.slot``, which the issue in ``mns_egress``
reserved. Output ``o`` owns slots ``OUTPUT_SLOTS * o`` to
``OUTPUT_SLOTS * o + OUTPUT_SLOTS - 1`` and reserves them in ring order, so
the NIC output owns every slot and switch output ``o`` owns slots ``32 * o``
to ``32 * o + 31``. A slot is written in the landing cycle and read once by
the join.

.. list-table:: Slot row
   :header-rows: 1
   :widths: 24 14 62

   * - field
     - bits
     - source
   * - ``header``
     - 2,560
     - ``i_header_data``
   * - ``header_len``
     - 9
     - ``i_header_len``
   * - ``dropped``
     - 1
     - ``i_header_release``
   * - ``module_id``
     - 6
     - ``side.module_id``
   * - ``enq_header_len``
     - 9
     - ``side.egress_desc.header_len``
   * - ``header_cell1``
     - 13
     - ``side.egress_desc.header_cell1``
   * - ``payload_head``, ``payload_cells``
     - 13, 6
     - ``side.desc``
   * - ``length``
     - 14
     - ``side.desc.length``, the enqueued length
   * - ``landed_len``
     - 14
     - bytes the packet sends, below

A flop per slot marks it landed from the landing write until the join reads
it. A landing into a slot that is still marked is an assertion failure.

Landing
-------

The deparser outputs are registered in ``K + 60``, so no input reaches the
RAM pins without a flop, and the slot is written in ``K + 61``. In the same
cycle ``o_land`` and ``o_bank_leave`` carry the packet's events. Every
landed packet, dropped or not, raises both.

.. code-block:: text

   landed_len = header_len + length - min(enq_header_len, 256)
   correction = header_len - min(enq_header_len, 256)    (0 for a dropped packet)

The correction lies between -255 and +64. ``o_land.credit`` is set for a
dropped packet whose ``egress_desc.credit_spent`` is set.
``o_land.out_port`` is ``egress_desc.out_port``.

Output join
-----------

Each output keeps a ring pointer to its next slot. In each cycle the join
reads one slot from the landing RAM for one output, round robin among the
outputs whose next slot is marked landed and whose output stream has room
for another header. A slot that lands in ``K + 61`` can be read from
``K + 62``. An output also waits in a cycle in which a buffer cell of its
own arrives at its stream in the next cycle, because the header and the
cell share the stream's write port.

The slot read splits the packet into pieces, which the output sends in
this order and joins at any byte offset:

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - piece
     - from
     - bytes
   * - header
     - landing RAM
     - ``header_len``, or ``min(enq_header_len, 256)`` for a dropped packet
   * - header cell 1
     - buffer
     - ``enq_header_len - 256``, only when ``enq_header_len`` exceeds 256
   * - payload cell ``k`` of ``n``
     - buffer
     - 256, and for the last one ``P - 256 * (n - 1)`` with
       ``P = length - enq_header_len``

A packet with buffer cells is handed to the cell reader, which keeps a FIFO
of such packets per output and the read rules of release 1.0. It reads
header cell 1 and then follows the payload chain from ``payload_head``,
each further cell being the ``i_read_next`` of the one before. One read is
made per cycle, shared round robin between the outputs, and a refused read
is made again. Every read releases its cell and is charged to the packet's
module. An output reads only while its stream has room for the cell,
counting the reads in flight (8 cells on the NIC, 4 on the switch). A
returned cell is registered before it reaches the stream, because the
stream stores its pieces in a RAM macro. A payload cell waits for the link
of the previous one, so one packet's payload is read at one cell every
three cycles at most.

Each output stream keeps its headers and cells in two regions of one RAM
(16 entries of 2,560 bits on the NIC, 8 on the switch), each region with
its own tag FIFO, and takes a header and then the cells of its packet. It
cuts each piece into ``OUT_BYTES`` chunks, shifts each chunk behind the
bytes already waiting and packs the chunks into beats, as in release 1.0.
The last chunk of a packet ends a beat with ``tlast``, and the first beat
pushed after a ``tlast`` beat or after reset has the start bit. Both bits
are stored with the beat in the output's two-beat FIFO. An output held by
``tready`` stops its own stream, its reads and its slot reads, and the other
outputs go on.

A dropped packet goes through the same steps. Its beats are discarded at
the head of the output, one per cycle without waiting for ``tready``, and
``tvalid`` stays low for them. Its cells are therefore read and released,
and it holds the output for the time of its enqueued length, which DWRR
charged.

Packet end
----------

A packet ends in the cycle ``t`` in which its last beat is accepted or
discarded. ``o_slot_free`` of its output is set in ``t + 1``, so
``mns_egress`` can reserve the slot from ``t + 2``. For a packet that left,
``o_tx_event`` carries its module and landed length in ``t + 1``.

On the switch build several outputs can end a packet in one cycle, while
``o_tx_event`` carries one event. The join then queues the events of each
output (16 deep) and sends them one per cycle, round robin between the
outputs and in order within each, so an event can follow its last beat by
more than one cycle. An output with 16 packets between their slot read and their
transmit event reads no further slot until an event has left, so a queue
cannot overflow. The limit was not reached in the tests, which had at most
6 such packets on an output. The NIC build has one output and sends
every event in ``t + 1``.

Timing
------

.. list-table:: A 60-byte packet into an idle output
   :header-rows: 1
   :widths: 22 78

   * - cycle
     - event
   * - ``K + 60``
     - header on the deparser outputs
   * - ``K + 61``
     - slot written, ``o_land`` and ``o_bank_leave``
   * - ``K + 62``
     - landing RAM read by the join
   * - ``K + 63``
     - header written into the output's stream
   * - ``K + 64``
     - header read from the stream's RAM
   * - ``K + 65``
     - chunks cut
   * - ``K + 66``
     - beat formed
   * - ``K + 67``
     - last beat on the NIC build, ``K + 68`` on the switch build

With ``K = Q + 4`` the last beat leaves at ``Q + 71`` on the NIC build and
``Q + 72`` on the switch build, within the 75 and 76 cycles of
:doc:`egress_pipeline`.

Size
----

The flow's synthesis at the reduced sizes (``make pnr DESIGN=mns_landing
FLIST=... PARAMS=... PNR_SMALL=1 PNR_TARGET=synth``, with a file list of
``common.f`` and ``landing.f``) gives the figures below. The slack is that
of ``syn/unit_timing.tcl`` (the buffering and slow-corner timing step of
``make unit-timing``) run by hand with OpenROAD on the netlist of that
synthesis, before placement and at the reduced sizes, so it is an early
figure and not a sign-off. Both shapes are above the 40,000 cells of one
layout block, so a layout takes the unit by submodule.

.. list-table::
   :header-rows: 1

   * - shape
     - cells
     - flops
     - macro tiles
     - worst setup slack
   * - NIC (1 output of 128 bytes)
     - 62,862
     - 9,988
     - 42 of 128x64 (landing RAM) and 56 of 32x46 (stream)
     - +1,372.5 ps
   * - switch (4 outputs of 32 bytes)
     - 106,693
     - 12,865
     - 42 of 128x64 and 224 of 32x46
     - +1,212.0 ps

Reset and initialization
------------------------

Reset clears every landed mark, ring pointer, stream and event queue, and
drops the packets in the cell reader. A read in flight is discarded,
because the buffer is reset with egress. The landing RAM and the stream
RAMs hold no configuration and every entry is written before it is read, so
the unit has no init sweep. ``o_init_done`` rises in the second cycle after
reset. A header on the deparser outputs in the first cycle after reset
lands.

A packet that an output is sending when reset is asserted is cut without
its ``tlast`` beat. ``o_tx_tvalid`` is gated with ``i_rst_n``, and the next
beat of the output after reset has the start bit, which is what a receiver
that was not reset needs to discard the cut packet (:doc:`interface`,
Clock and reset).

Verification
------------

The tests in ``dv/landing`` drive the deparser side as the egress pipeline
would, reserving each output's slots in ring order and reusing a slot as
soon as it is freed, and answer reads from a behavioural buffer that
answers two cycles later and refuses a share of them at random. They
compare every output byte, the order of each output, every ``o_land``,
``o_bank_leave``, ``o_slot_free`` and ``o_tx_event`` and every cell read
with ``dv/landing/landing_model.py``, a model of this page. Both builds run
every test under ``make test`` (``pytest dv/landing``).

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - what it checks
   * - ``headers_and_payloads``
     - egress headers of 1 to 320 bytes after enqueued headers of 1 to 320
       bytes, with and without header cell 1 and payload, 314 packets
   * - ``dropped_packets``
     - 40% drops, drops with ``tready`` low on every output, and a drop
       between two sent packets
   * - ``drop_output_time``
     - a dropped packet frees its slot as late as the same packet sent
   * - ``event_burst``
     - every output ending packets at once after a stall, no event lost
   * - ``ring_order``
     - each output's order over 400 packets, and a slot landed before the
       one ahead of it
   * - ``backpressure``
     - random ``tready``, and on the switch build one output blocked while
       the others drain
   * - ``land_events``
     - corrections of -255, -70, 0, +44 and +64 bytes and the credit of a
       drop
   * - ``slot_free_timing``
     - 384 frees in the cycle after the last beat, and the latency of a
       lone packet
   * - ``full_output``
     - every slot of every output landed with ``tready`` low, then drained
   * - ``single_queue_rate``
     - 60-byte packets at the beat rate, and frames of 257, 300 and 600
       bytes
   * - ``chained_payload_rate``
     - a 35-cell payload read every third cycle
   * - ``reset_mid_traffic``
     - reset with packets in flight, a landing in the first cycle after
       reset, then traffic
   * - ``reset_cuts_packet``
     - start bits on 80 packets, then 40 resets of 1 to 5 cycles, each 3 to
       10 beats into a 9,000-byte packet with ``tready`` high one cycle in
       three. A receiver that is not reset sees no ``tvalid`` in reset, the
       start bit on exactly the first beat of every packet, and every packet
       after the cut intact once it discards the cut one

Every test ends with a cell audit. Each cell was read and released exactly
once, by its owner, and none is left held.

.. list-table:: Measured with ``make test`` (``pytest dv/landing``)
   :header-rows: 1

   * - figure
     - NIC
     - switch
   * - deparser output to the last beat of a lone 60-byte packet
     - 7 cycles
     - 8 cycles
   * - 60-byte packets on one output
     - 1.000 per cycle
     - 0.500 per cycle
   * - 257-, 300- and 600-byte frames on one output
     - at the beat rate
     - at the beat rate
   * - payload cell reads of one packet
     - every 3 cycles
     - at the output rate
   * - latest transmit event after its last beat
     - 1 cycle
     - 16 cycles
