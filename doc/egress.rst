Egress
======

``mns_egress`` keeps one queue per module on every output, chooses the
next packet of each output by deficit weighted round robin (DWRR) and
launches it into the egress pipeline of :doc:`egress_pipeline`. An issued
packet reserves a landing slot of its output. The launch reads the
packet's descriptor row and its header cell 0, decides whether the packet
is dropped, passed through or processed, and sends the header window, the
sideband and the egress metadata to the egress parser. ``mns_landing``
takes the packet from there, and sends it on its output.

The NIC build has one output towards host DMA with a credit per host
receive descriptor. The switch build has four outputs and no credits. The
quantum and egress enable rows are given in :doc:`rows/egress`.

.. list-table:: Parameters
   :header-rows: 1

   * - parameter
     - NIC
     - switch
     - meaning
   * - ``N_OUTPUTS``
     - 1
     - 4
     - outputs, each with 33 queues and ``LANDING_SLOTS / N_OUTPUTS``
       landing slots (128 or 32)

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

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
     - DWRR quanta (``egress`` clear) and egress enable rows (``egress``
       set)
   * - ``i_enq_valid``, ``i_enq``
     - ``logic``, ``enq_t``
     - one descriptor from the header writer, never refused. ``port``
       selects the output and is ignored on the NIC build
   * - ``i_credit_valid``, ``o_credit_ready``
     - ``logic``
     - credit return from host DMA
   * - ``i_credit_queue``, ``i_credit_count``
     - ``module_id_t``, ``logic [15:0]``
     - queue and number of receive descriptors posted
   * - ``i_drop_mode``
     - ``logic [32:0]``
     - drop mode of each module, from ``mns_cfg``
   * - ``o_read_valid``, ``o_read_cell``
     - ``logic``, ``cell_t``
     - buffer read port 0, header cell 0 only
   * - ``o_read_release``, ``o_read_module``
     - ``logic``, ``module_id_t``
     - every read releases its cell, charged to the module
   * - ``i_read_ready``
     - ``logic``
     - the read was taken. When low the same read is presented again
   * - ``i_read_data_valid``, ``i_read_data``
     - ``logic``, ``logic [2047:0]``
     - header cell 0, ``BUFFER_READ_LATENCY`` (2) cycles after the taken
       read
   * - ``i_module_usage``
     - ``cell_count_t [32:0]``
     - buffer usage of every module, sampled at issue
   * - ``i_egress_maint_valid``, ``i_egress_maint``,
       ``o_egress_maint_ready``
     - ``logic``, ``maint_t``, ``logic``
     - egress maintenance slot from ``mns_cfg``
   * - ``o_ahead``
     - ``ahead_t``
     - module, bank and ``bypass`` to the egress parser, in the launch
       cycle ``K``, the cycle after the buffer takes the read
   * - ``o_window``, ``o_window_len``
     - ``logic [2047:0]``, ``window_len_t``
     - header cell 0 masked past ``min(header_len, 256)`` bytes, and that
       length, in ``K + 2``
   * - ``o_side``, ``o_meta``
     - ``hv_side_t``, ``egress_meta_t``
     - sideband and metadata, in ``K + 2``
   * - ``i_land``
     - ``land_ev_t``
     - deficit correction and credit give-back, from ``mns_landing``
   * - ``i_slot_free``
     - ``logic [N_OUTPUTS-1:0]``
     - one landing slot of the output is free again
   * - ``o_init_done``
     - ``logic``
     - high from the second cycle after reset

Queues
------

A registered descriptor is split in two. The first header cell, the
output length and the bank go into the queue, and the rest is written to
the descriptor RAM at the row of the first header cell.

.. list-table:: Descriptor RAM row
   :header-rows: 1

   * - field
     - bits
     - content
   * - ``bridged``
     - 32
     - bridged word, for M2
   * - ``enq_cycle``
     - 32
     - cycle counter in the cycle ``Q`` of ``i_enq_valid``
   * - ``header_cell``
     - 13
     - second header cell
   * - ``header_len``
     - 9
     - enqueued header length, 1 to 320
   * - ``payload_head``, ``payload_cells``
     - 13, 6
     - first payload cell and payload cell count

The bank is kept in the queue entry rather than in the row, so that the
launch has it in the cycle before the row arrives and ``o_ahead`` does not
depend on the RAM output. Header cell 0 belongs to exactly one queued
packet, so the row stays valid until the launch frees that cell. The row
is read before the read of header cell 0 is taken, and an assertion checks
that no row is read once its cell is freed.

Each queue is kept as two linked lists, and enqueue and dequeue alternate
between them, so packet ``k`` of a queue goes to list ``k mod 2``. A list
holds its first two entries in prefetch slots (flops) and the rest in a
next-pointer RAM indexed by cell. When a list is dequeued, the successor of
its last prefetched entry is read from the RAM in the next cycle and lands
in the freed slot one cycle later. A list is dequeued at most every second
cycle, so its head is always in a slot when its turn comes, and one queue
can be served in every cycle. Each output has its own next-pointer RAM and
makes at most one dequeue, and therefore one RAM read, per cycle.

A descriptor presented in cycle ``Q`` can be issued from cycle ``Q + 2``.
The cycle counter is 32 bits wide, zero in the first cycle after reset and
wraps at 2^32.

Scheduling
----------

Each output makes at most one decision per cycle, and only in a cycle in
which its issue FIFO (``ISSUE_FIFO_DEPTH``, 4 packets) has room and it
holds a free landing slot. Any other cycle changes nothing but the
corrections and credits below. A queue is eligible when it holds a packet
and, on the NIC build, has at least one credit or its module is in drop
mode. The scheduler keeps a current queue (0 after reset) and a signed
20-bit deficit per queue (0 after reset). Lengths are enqueued lengths in
bytes (``i_enq.length``). A decision is made as follows:

#. If the current queue is eligible and its deficit is at least the length
   of its head packet, the head packet is issued and its length is taken
   from the deficit.
#. Otherwise, if the current queue is not eligible, a positive deficit is
   set to zero and a negative one is kept. The next eligible queue is
   searched in the order current + 1, current + 2, and so on up to 32,
   then 0 and upwards, with the current queue itself last. If there is
   one, it becomes the current queue and its quantum is added to its
   deficit. If the sum is at least the length of its head packet, that
   packet is issued in the same cycle and its length is taken from the
   deficit.

The quantum defaults to 2,048 bytes after reset. A quantum smaller than a
packet costs the queue one decision cycle per visit until the deficit has
grown enough, and a quantum of zero means the queue is never served.

Landing slots
~~~~~~~~~~~~~

Output ``o`` owns slots ``o * S`` to ``o * S + S - 1`` of the landing
buffer, with ``S = LANDING_SLOTS / N_OUTPUTS``. Each issue reserves the next
slot of its output in ring order. ``i_slot_free`` returns one slot of the
output, and a decision uses the free slots of the start of its cycle, so a
slot reported free in cycle ``t`` can be reserved from ``t + 1``. An output
whose slots are all taken stops issuing, and the other outputs go on.

Corrections at landing
~~~~~~~~~~~~~~~~~~~~~~

``i_land`` carries the correction of one landed packet, its landed length
minus its enqueued length (-255 to +64). The correction is subtracted
from the deficit of the packet's queue at the end of the cycle, after that
cycle's decision, so a decision uses the deficit of the start of its cycle
and an issue and a correction on one queue in one cycle both apply. A
module that pushes bytes at egress therefore pays for them, and one that
pops gets them back. Because a current queue that is not eligible keeps a
negative deficit, a module cannot shed its debt by running empty.

Shares
~~~~~~

DWRR divides an output only among the queues that are eligible, so a
queue's share is defined over the steady part of a run, in which every
queue being measured holds a packet and has a credit from start to end.
Its share is the bytes it delivers on the output in that part, with the
corrections counted, divided by the bytes that all the measured queues
deliver. When the output is the bottleneck, each queue's share is its
quantum divided by the sum of their quanta. A queue's delivered bytes can
differ from that by up to its quantum plus the longest packet at either
end of the part, plus the corrections still in flight.

A queue that is not eligible for the whole run (for example one that never
receives a credit) takes no share and moves no other queue's share.

Credits
-------

Credits exist on the NIC build only. Each queue has a 16-bit credit count,
zero after reset, so the host must post its receive descriptors again after
every reset. ``o_credit_ready`` is low in reset and follows
``i_init_done`` one cycle later. A queue number above 32 is accepted and
ignored.

An issue spends one credit unless its module is in drop mode. A packet
that spent a credit and is dropped at egress gives it back, which
``mns_landing`` signals with ``i_land.credit``. A return accepted in cycle
``t``, a give-back in ``t`` and a spend in ``t`` all apply at the end of
``t``, and the sum saturates at 65,535. A decision uses the count of the
start of its cycle, so a queue with no credit is not issued in the cycle
its first credit arrives.

On the switch build ``o_credit_ready`` is held low and every queue counts
as having credit.

Drop mode
~~~~~~~~~

``i_drop_mode`` is registered for eligibility and for the credit spend, so
drop mode driven in cycle ``t`` makes the module's queues eligible without
credit from decisions in ``t + 1``. The treatment at the launch uses
``i_drop_mode`` of cycle ``K - 1``, in which the buffer takes the read.

Launch
------

An issued packet waits in its output's issue FIFO with its issue cycle
``I``, its usage sample (``i_module_usage`` of its module in ``I``), whether
it spent a credit and its landing slot. The launch takes the head of one
FIFO per cycle, round robin over the outputs, and each output's packets in
issue order. In the cycle in which it takes a packet it presents the read
of header cell 0 with release on buffer read port 0. A refused read makes
the packet the candidate, which presents the read again in each cycle
until the buffer takes it, and the next packet is taken in the cycle in
which the candidate's read is taken. The descriptor row is read in the
cycle in which the packet is taken and kept in flops while the read waits.

The buffer takes the read in cycle ``K - 1``, and the cycle ``K`` after it
is the launch, in which ``o_ahead`` is driven from a flop. The treatment
is decided in ``K - 1`` in this order:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - condition in cycle ``K - 1``
     - treatment
   * - ``i_drop_mode`` is set for the module
     - dropped as module reloading. ``o_ahead.bypass``, ``side.drop`` and
       ``side.reason`` 3
   * - the egress enable of the module in the packet's bank is clear
     - passed through. ``o_ahead.bypass`` and ``side.bypass``
   * - otherwise
     - processed by the module's egress program

An enable row written in ``K - 1`` already counts, so a row on the
configuration bus in cycle ``t`` is used by launches from ``t + 2``
(`Egress enables`_). The window, its length, the sideband and the metadata
follow in ``K + 2``. The header cell that the buffer returns in ``K + 1``
is masked and registered, so every launch output leaves from a flop.

.. list-table:: Launch outputs in ``K + 2``
   :header-rows: 1
   :widths: 34 66

   * - field
     - value
   * - ``o_window``
     - header cell 0, bytes at and past ``min(header_len, 256)`` zero
   * - ``o_window_len``
     - ``min(header_len, 256)``
   * - ``side.valid``, ``module_id``, ``bank``
     - 1, the packet's module and the bank sampled at its ingress launch
   * - ``side.slot``
     - egress header cache slot, a 7-bit count of launches and
       maintenance slots
   * - ``side.desc``
     - ``length`` (enqueued), ``payload_head``, ``payload_cells``,
       ``header_cells`` (2 above 256 header bytes), ``in_port`` 0
   * - ``side.egress_desc``
     - output, landing slot, enqueued ``header_len``, second header cell,
       ``credit_spent``
   * - ``side.drop``, ``reason``, ``bypass``
     - as in the treatment table
   * - ``o_meta``
     - ``bridged`` from the row, ``delay = (I - Q) mod 2^32``, ``usage``
       sampled in ``I``

With idle egress and a free read port, ``I = Q + 2`` and ``K = I + 2``, so
the metadata of such a packet holds a delay of 2. A queue of 60-byte
packets launches one packet per cycle on the NIC build. A slot comes back
about 70 cycles after its issue, so one switch output with its 32 slots
launches one packet every 2.2 cycles. The launch takes one packet per
cycle over all outputs.

A 60-byte packet enqueued into idle egress must leave its last beat a
constant number of cycles after ``Q``, at most 75 on the NIC build and 76
on the switch build. That figure includes the egress pipeline and
``mns_landing`` and is not measured by the tests of this unit.

Maintenance slots
~~~~~~~~~~~~~~~~~

``o_egress_maint_ready`` follows ``i_init_done`` one cycle later, so a slot
is taken in the cycle it is offered once the block is initialized. When a
slot is taken in cycle ``m``, no header cell 0 read is presented in
``m + 1``, ``o_ahead`` carries module 32 in ``m + 2``, and the slot reaches
the parser with ``side.valid`` clear and ``side.maint`` set in ``m + 4``.

Egress enables
~~~~~~~~~~~~~~

The egress enable of each module and bank is a flop, zero after reset. A
row on the configuration bus in cycle ``t`` is used by launches from
``t + 2``.

Paths between units
-------------------

``make unit-timing`` gives the logic beyond each port of a unit 600 ps,
which holds only if no path runs through a unit from one port to another.
In ``mns_egress`` every input ends at a flop or a RAM and every output
leaves from flops, so it has no such path. ``mns_landing`` has none either.
The paths of the launch that run through a neighbour are these:

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - path
     - through
     - why it holds
   * - ``i_read_ready`` to ``o_ahead``
     - ``mns_egress``
     - removed. ``o_ahead`` is registered, and the launch is the cycle
       after the buffer takes the read
   * - ``i_drop_mode`` to ``o_ahead``
     - ``mns_egress``
     - removed. Drop mode of the cycle in which the read is taken goes
       into the ahead flop
   * - ``i_read_data`` to ``o_window``
     - ``mns_egress``
     - removed. The byte mask sits in front of the window register, and
       the parser takes the window one cycle later than the cell arrives
   * - ``o_read_valid``, ``o_read_cell``, ``o_read_release`` back to
       ``i_read_ready``
     - ``mns_buffer``
     - the buffer answers a read in the cycle it is presented, so its
       reader holds a path from ``i_read_valid``, ``i_read_cell`` and
       ``i_read_release`` to ``o_read_ready``. The path starts at the
       candidate flops or the issue FIFO heads and ends at the launch flops
       of ``mns_egress``, and the join reader of ``mns_landing`` meets it
       the same way. It is not timed across the three units yet (see the
       known issues in the README)

Reset and initialization
------------------------

Reset empties every queue and issue FIFO, drops the packet waiting for its
read and any taken maintenance slot, returns every quantum to 2,048 bytes,
clears the deficits, credits, egress enables and the cycle counter, and
frees every landing slot. The queue RAMs and the descriptor RAM hold no
configuration and every row is written before it is read, so egress has no
init sweep and carries no check bits on them. ``o_init_done`` rises in the
second cycle after reset. A read that was in flight at reset is discarded,
because the buffer is reset with egress.

Verification
------------

The tests in ``dv/egress`` act as buffer read port 0, refusing a share of
the reads at random, and as ``mns_landing``, with a constant 61-cycle
landing, a join delay that you can set and a correction chosen per
packet. ``dv/egress/egress_model.py``, a model of this page, replays the
decisions cycle by cycle. It takes from the block only the cycles in
which each output may decide (``i_issue_ready`` of its DWRR), checks that
an output decides whenever it has a free slot and room in its issue FIFO,
and never without a free slot. Every launch is compared with the model:
the output's issue order, the ahead record, each sideband and metadata
field and every window byte. At the end of a test the deficits and credits
of the block are compared with the model's. Both builds run every test
with ``make test``.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``mixed_traffic``
     - 500 packets from all 33 modules on every output, 25% refused reads,
       random corrections, egress drops and maintenance slots
   * - ``long_packets``
     - headers of 1 to 320 bytes with up to 35 payload cells, the window
       masked at its length
   * - ``landing_slot_limit``
     - an output holding all its slots stops issuing while the others go
       on, and resumes as slots come back
   * - ``dwrr_weights``
     - 3,000 packets with weights 1:2:4:8 on one output, the order packet
       by packet, and every share within 3%
   * - ``deficit_corrections``
     - modules that push and pop, each share of landed bytes within 3%,
       and a queue refilled while in debt
   * - ``dwrr_refill``
     - a queue that empties and a queue that runs out of credit, refilled
   * - ``single_queue_rate``
     - one queue of 60-byte packets, backlogged and streaming, at one
       launch per cycle on the NIC build and one per 2.2 cycles on a switch
       output
   * - ``idle_timing``
     - ``I = Q + 2`` and ``K = I + 2`` on every output
   * - ``credits``
     - no packet without credit after reset, spending, an unknown queue,
       give-back by egress drops, one return per cycle meeting one
       decision per cycle, a queue without credit that does not hold up
       another, and saturation
   * - ``drop_mode``
     - a backlog without credit drains in drop mode, packets issued with
       credit are dropped at launch, and drop mode toggled in mid-stream
   * - ``egress_enable``
     - pass-through with every enable clear, rows of other resources and
       indices ignored, and writes in mid-stream used from ``t + 2``
   * - ``maintenance_slots``
     - slot timing alone and among launches, back to back
   * - ``reset_mid_traffic``
     - reset with packets in flight, the cycle counter at zero, a credit
       return and a maintenance slot held until ``i_init_done``, and
       traffic afterwards

Every test ends with an audit. Each launched packet read its header cell 0
exactly once with release, no cell is left held and every landing slot came
back.
