Packet buffer
=============

``mns_buffer`` stores every admitted packet in 256-byte cells until egress
has read it. It holds 8,192 cells in four single-port banks of 2,048 rows
by 2,048 bits, and each bank has its own free list. Four clients use it:
the payload writer, which stores the bytes of a long packet beyond its
256-byte window as they arrive from ingress, the header writer, which
stores the deparser's new header after the pipeline, the cell reader, and
the release path, which returns cells to the free lists. The reader has two
request ports. Port 0 is the egress launch, which reads header cell 0 of
each packet with release, and port 1 is the output join, which reads header
cell 1 and the payload cells.
Admission reserves every cell a packet can need before the packet is
launched, so the writers never wait and the header path never stalls. The
quota rows are given in :doc:`rows/buffer`.

A cell holds 256 bytes, byte ``i`` at bits ``8*i+7:8*i``. A long packet's
payload chain holds frame bytes 256 onwards, 256 to a cell, and is linked
through a link RAM. Header cells are not linked. The descriptor names them
and the payload head, so egress reads the header cells by number and then
follows the chain. Bytes past the end of a header or of the payload are
written as zero.

Ports
-----

.. list-table:: ``mns_buffer``
   :header-rows: 1
   :widths: 24 26 50

   * - port
     - type
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - ``logic``
     - clock, synchronous reset active low
   * - ``i_cfg``
     - ``cfg_wr_t``
     - configuration bus, ``RES_BUFFER_QUOTA`` rows with the egress select
       clear
   * - ``i_admit_valid``
     - ``logic``
     - reserve cells for one packet
   * - ``i_admit_module``
     - ``module_id_t``
     - module charged
   * - ``i_admit_cells``
     - ``cell_count_t``
     - cells to reserve, 1 to 37
   * - ``i_admit_port``
     - ``port_t``
     - port of the packet
   * - ``o_admit_result``
     - ``admit_result_t``
     - answer, in the cycle after the request
   * - ``i_payload_valid``
     - ``logic``
     - one payload word
   * - ``i_payload_port``
     - ``port_t``
     - port of the word
   * - ``i_payload_data``
     - ``logic [1023:0]``
     - bytes, byte 0 in bits 7:0
   * - ``i_payload_bytes``
     - ``logic [7:0]``
     - valid bytes, 1 to 128, below 128 only on the last word
   * - ``i_payload_last``
     - ``logic``
     - last word of the packet
   * - ``i_end_valid``
     - ``logic``
     - end of a long packet
   * - ``i_end_port``, ``i_end_module``
     - ``port_t``, ``module_id_t``
     - port and module of the packet
   * - ``i_end_keep``
     - ``logic``
     - 1 when the packet is launched, 0 when it is dropped
   * - ``o_end_payload_head``
     - ``cell_t``
     - first payload cell, in the cycle after ``i_end_valid``
   * - ``o_end_payload_cells``
     - ``logic [5:0]``
     - payload cells written, in the cycle after ``i_end_valid``
   * - ``i_header_valid``
     - ``logic``
     - a header or a release request
   * - ``i_header_release``
     - ``logic``
     - the packet was dropped after launch
   * - ``i_header_data``
     - ``logic [2559:0]``
     - new header, byte 0 in bits 7:0
   * - ``i_header_len``
     - ``logic [8:0]``
     - header bytes, 1 to 320
   * - ``i_header_bridged``
     - ``logic [31:0]``
     - bridged word, copied to the descriptor
   * - ``i_header_side``
     - ``hv_side_t``
     - ``module_id``, ``bank`` and ``desc`` are used
   * - ``i_header_port``
     - ``port_t``
     - output port, copied to the descriptor
   * - ``o_enq_valid``
     - ``logic``
     - one descriptor for egress
   * - ``o_enq``
     - ``enq_t``
     - the descriptor
   * - ``i_read_valid``
     - ``logic [1:0]``
     - read one cell, per port
   * - ``i_read_cell``
     - ``cell_t [1:0]``
     - cell to read
   * - ``i_read_release``
     - ``logic [1:0]``
     - free the cell after the read
   * - ``i_read_module``
     - ``module_id_t [1:0]``
     - module credited when the cell is freed
   * - ``o_read_ready``
     - ``logic [1:0]``
     - the read of the port is taken this cycle
   * - ``o_read_data_valid``
     - ``logic [1:0]``
     - returned data of the port, two cycles after its taken read
   * - ``o_read_data``
     - ``logic [2047:0]``
     - the cell, shared by both ports
   * - ``o_read_next``
     - ``cell_t``
     - cell linked after it in its payload chain, shared by both ports
   * - ``o_free_cells``
     - ``cell_count_t``
     - cells on the free lists that no reservation covers
   * - ``o_reserved_cells``
     - ``cell_count_t``
     - cells reserved and not yet taken
   * - ``o_held_cells``
     - ``cell_count_t``
     - cells taken and not yet back on a free list
   * - ``o_module_usage``
     - ``cell_count_t [32:0]``
     - each module's reserved plus held cells
   * - ``o_init_done``
     - ``logic``
     - the init sweep has finished

The parameter ``N_PORTS`` (1 or 4) sets the number of payload ports. The
three counts are registered and add up to 8,192 in every cycle. Reserved
cells are not part of ``o_free_cells`` (Cell accounting below). The module
usages are registered as well, so in cycle ``t`` they show the counts of
the start of the cycle, before the grants, takes, returns and frees of
``t``. They add up to ``o_reserved_cells + o_held_cells``.

Timing
------

Cycle ``t`` below is the cycle in which a request is on the inputs. Every
input but the read requests is registered before use, and every count
reflects the events of earlier cycles only. A read request is answered on
``o_read_ready`` of its port in its own cycle and registered before it
reaches a bank.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - event in cycle ``t``
     - effect
   * - admission request
     - decided on the counts of cycle ``t``. The answer is on
       ``o_admit_result`` in ``t + 1`` and a granted reservation is
       counted from ``t + 1``
   * - payload word that completes a cell
     - the cell is taken in ``t + 1`` and written in ``t + 2``
   * - end request
     - ``o_end_payload_head`` and ``o_end_payload_cells`` in ``t + 1``,
       the unused reservation returned in ``t + 1``
   * - header
     - its cells are taken in ``t + 1`` and written in ``t + 2``, the spare
       reservation is returned in ``t + 1``, and ``o_enq_valid`` is high
       in ``t + 2``, with ``o_enq.bank`` and ``o_enq.bridged`` taken from
       ``i_header_side.bank`` and ``i_header_bridged`` of ``t``
   * - release request
     - the header reservation is returned in ``t + 1`` and the chain is
       queued for the release path
   * - read taken (``o_read_ready[p]`` high)
     - ``o_read_data``, ``o_read_next`` and ``o_read_data_valid[p]`` in
       ``t + 2``
   * - quota row on ``i_cfg``
     - used by admission requests from ``t + 2``
   * - grant, take, return or free of module ``m``
     - ``o_module_usage[m]`` changes in ``t + 1``

With the header leaving the deparser in cycle ``L + 98``, its descriptor
is on ``o_enq`` in ``L + 100`` and egress links it in ``L + 101``.

Admission
---------

A packet of length ``L`` up to 256 bytes asks for ``ceil((L + 64) / 256)``
header cells at its end, which covers the largest push. A longer packet asks
for 37 cells (35 payload cells and two header cells) at its second word.
The answer is, in this order:

#. ``ADMIT_FULL`` when ``R + r > 4 * min(f)``, where ``R`` is the number of
   cells reserved and not yet taken, ``r`` the request and ``f`` the free
   count of each bank. A reserved cell stays on its free list until a
   writer takes it.
#. ``ADMIT_QUOTA`` when the module number is above 32, when
   ``usage + r`` exceeds the module's static quota, or when
   ``16 * (usage + r) > 2^k * (F - R)``. Here ``usage`` is the module's
   reserved plus held cells, ``F`` the sum of the free counts and ``k``
   the module's alpha shift, so the dynamic threshold is
   ``alpha * (F - R)`` with ``alpha = 2^(k - 4)`` (1/16 to 8).
#. ``ADMIT_OK`` otherwise. The cells are reserved and charged to the
   module.

``ADMIT_QUOTA`` and ``ADMIT_FULL`` reserve nothing. After reset every
module has a quota of 8,192 cells and ``k = 7`` (alpha 8).

Reserved and held cells count against the module until they are freed.
When a long packet ends, its reservation is trimmed to its payload cells
plus two header cells, so ``35 - p`` cells are returned for ``p`` payload
cells. When it is dropped at its end, ``37 - p`` cells are returned and its
chain is freed. The header writer returns ``desc.header_cells - n`` cells
after taking ``n``, and a release request returns all ``desc.header_cells``.

Cell accounting
---------------

Every cell is on the free list of its bank or held. A reservation does not
move a cell. A reserved cell stays on its free list, and in its bank's free
count, until a writer takes it. The admission unit keeps three counts:
``F``, the cells on the four free lists, ``R``, the cells reserved and not
yet taken, and ``H``, the cells held. Its ports show the free cells that no
reservation covers:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - port
     - value
   * - ``o_free_cells``
     - ``F - R``
   * - ``o_reserved_cells``
     - ``R``
   * - ``o_held_cells``
     - ``H``

With ``f(b)`` the free count and ``h(b)`` the held cells of bank ``b``, the
following holds in every cycle:

* ``o_free_cells + o_reserved_cells + o_held_cells = 8,192``
* ``o_free_cells + o_reserved_cells = F``, the sum of ``f(b)`` over the
  four banks, so ``R <= F`` and every reserved cell is still on a free list
* ``f(b) + h(b) = 2,048`` for every bank

A reserved cell has no bank until it is taken, so there is no identity of
``R`` per bank. What a bank must supply is bounded by the rule of Bank
supply below, which keeps ``R`` within reach of the smallest banks.

``R`` changes only by grants, takes and returns. A request granted in cycle
``t`` is counted from ``t + 1``, and the cells taken and returned inside
the buffer in cycle ``t`` leave ``R`` in ``t + 1``. The writers take and
return only reserved cells, so what they take and return in one cycle never
exceeds ``R``. A cell taken moves from ``R`` to ``H``, and a cell freed
moves from ``H`` back to ``F``.

Writers and bank choice
-----------------------

There are no write queues. A writer takes the head of a bank's free list
in the cycle it needs a cell and writes the cell in the next cycle, and a
taken read is made in the cycle after it is taken as well. Every bank pin
is driven from flops, because the read request comes from a port and no
port may reach a macro pin without a flop (see :doc:`pnr`, Ports and
macros). Reads and writes move by the same cycle, so no read can meet a
pending write and every order between them is kept. The bank outputs and
the reader's link copy drive ``o_read_data`` and ``o_read_next`` directly,
so the data still comes two cycles after the read is taken.
Each cycle needs at most three writes: one payload cell (the payload writer
gets at most one word per cycle) and one or two header cells (a header over
256 bytes is written whole in one cycle). The three go to three different
banks.

The banks are ranked by free count, most free first. A tie is broken
against the banks the two read ports asked for in the cycle before
(``i_read_cell[p].bank`` of each port ``p`` whose ``i_read_valid[p]`` was
high), then by the lower bank number. A refused read is presented again, so
it meets the tie-break on its retry. The reads of the same cycle are not
used, because the ranks choose the free list that is popped, and the free
lists are macros. The first header cell takes rank 0, the second rank 1,
and the payload cell the next rank. A less-free bank is never chosen to
avoid a reader. A read whose bank is written in that cycle sees
``o_read_ready`` low and retries.

The payload writer keeps, per port, the first word of the cell being built
and the chain so far. A cell is written on its second word, or on the last
word of the packet (then its upper half is zero). Each new cell is linked
from the one before it. The link RAM exists twice, one copy for the reader
and one for the release path, and both are written one cycle after the
cell is taken. A finished chain waits for its end request in a queue of
four per port, and end requests on a port must come in packet order.

A packet cut by a start beat, or one whose payload stopped early as
oversize or MAC error, sends no last word. Its end request finds the
port's queue empty and closes the open chain instead. The cells written
so far form the chain, which is freed because ``i_end_keep`` is low, and a
half-built cell is discarded without taking a cell. The port's next packet
then starts a new chain. An end request with ``i_end_keep`` high must find
a finished chain.

Bank supply
-----------

Admission counts the free pool as four times the smallest bank's free
count. With the free counts sorted ascending, ``f(1) <= f(2) <= f(3) <=
f(4)``, and ``S_k = f(1) + ... + f(k)``, the following invariant holds in
every reachable state:

* ``4 * S_1 >= R - 3``
* ``4 * S_2 >= 2R - 4``
* ``4 * S_3 >= 3R - 3``
* ``S_4 >= R``

It implies that whenever ``w <= min(3, R)`` writes are needed, at least
``w`` banks have a free cell, so every writer always finds a cell. The
invariant holds after reset and is inductive under admissions checked
against the state at the start of the cycle, one to three greedy writes in
the same cycle, releases and returned reservations. ``test_bank_invariant.py``
checks this exhaustively for free counts 0 to 8, and ``make formal`` proves
it on the RTL with four banks of 4 rows (:doc:`verification`, Formal
proofs). The same test shows that a
policy that avoids the reader's bank at the cost of the most-free rule
breaks the invariant and starves a writer from an empty buffer.

The intuition is that reservations never exceed four times the smallest
bank, so each bank could cover its quarter of them if they fell evenly.
Greedy writes take from the fullest banks, so a small bank keeps its cells
until the larger ones have come down to it, and the ``k`` smallest banks
never have to serve more than their share. The constants 3, 4 and 3 are the
slack of the writes of one cycle, which can reach the smaller banks before
the others have caught up.

Reader and release path
-----------------------

The reader takes at most one read per cycle from its two ports. A port can
go unless a writer uses the bank of its read in that cycle, the init sweep
is running, or it asks for a release while the release queue holds 16
cells. When only one port can go, its read is taken, also while the other
port's read is refused. When both can go, the port that was not taken last
goes first, so ports that both ask every cycle alternate. The priority
moves only when a read is taken, and port 0 has it after reset. A refused
read does not take its turn away, so a launch read refused on a writer's
bank goes first once its bank is free.

The data and the cell's link come back two cycles after the read is taken,
on the shared ``o_read_data`` and ``o_read_next``, with
``o_read_data_valid`` of the port whose read it was. The link of the last
cell of a chain is stale, so egress must stop after ``payload_cells``
cells. At 200 Gb/s both ports together need at most about 0.75 reads per
cycle, reached with 60-byte frames that read one cell each (computed, not
measured).

The release path frees one cell per cycle. Cells read with release wait in
the 16-entry release queue. Chains of dropped packets, from release
requests and from end requests with ``i_end_keep`` low, wait in two queues
of eight and are walked one cell per cycle. The walker has priority over
the release queue because its sources cannot be stalled, and it serves the
two chain queues in turn. A freed cell is counted as held until it is back
on its free list:

* a cell read with release in cycle ``t`` is free from ``t + 3`` when the
  walker is idle,
* the chain of a release or end request in cycle ``t`` has its first cell
  free from ``t + 5`` when the release path is idle, and one more cell in
  each following cycle.

A late free is only conservative, so queueing here never affects
correctness.

Free lists
----------

Each bank's free list is a ring of row numbers in a 2,048 x 11 RAM with
three rows prefetched into flops, so a writer can take a row from every
bank in every cycle. A freed row goes straight into the prefetch when the
ring is empty and there is room, and into the ring otherwise. The list
keeps at least two rows staged whenever it holds two, so a take is always
served.

Reset and init
--------------

Reset empties every queue and pipeline and sets every free count to
2,048. After reset the buffer writes zero to every row of every bank and
the row numbers into every free-list ring (2,048 cycles), lets the free
lists prefetch, and raises ``o_init_done`` about 2,051 cycles after reset.
No request may arrive before ``o_init_done``, and the reader sees
``o_read_ready`` low until then. Quota rows return to their reset values.

Rules for the neighbours
------------------------

* An end request comes at least one cycle after the last payload word of
  its packet, and at most four finished chains wait per port.
* The payload words of a packet cut short come after the end request of
  the port's previous packet, and no word of the port arrives between
  them and the packet's own end request.
* A long packet sends at most 35 payload cells of words. A cell beyond
  that is not written.
* A header needs at most the header cells reserved for it.
* A cell is read only after its descriptor was enqueued, and a cell read
  with release is never read again, on either port.

The buffer carries no ECC. The cell banks have no spare bits, and the link
RAMs and free lists are rewritten for every packet. The quota rows are
flops.

Assertions
----------

The RTL asserts, in every cycle: that the writers of one cycle use
different banks, take exactly the banks they are given and never find an
empty bank, that no writer takes a bank with fewer free cells than an
unused one, that the three identities of Cell accounting hold, that the
free cells never fall below the reservations, that the module usages add
up to reserved plus held, that the bank supply invariant holds, that an
answer is ``ADMIT_FULL`` exactly when ``R + r > 4 * min(f)``, that ``R``
follows the grants, takes and returns of the cycle before, that the cells
taken and returned in a cycle never exceed ``R``, that no cell is taken
twice or freed while free, and that no read or descriptor names a cell
that was not written in an earlier cycle. The queues assert that they
never overflow. The reader asserts that it takes at most one read per
cycle, only from a port that asks and never on a bank being written, that
the preferred port goes when both can, that the priority passes to the
other port after every read taken, and that each port's data valid follows
its taken read by two cycles.

A second group books every event to the packet's own module, kept apart
from the admission counters. A payload cell belongs to the oldest granted
long reservation of its port whose chain is still open, a header cell to
the module of its header, and a freed cell to the module that took it. The
RTL asserts that every end request names the module of its port's oldest
long reservation, that no module takes or returns more cells than it has
reserved, that each module's quota usage equals its reservations plus the
cells it holds, that a freed cell and a cell read with release are
credited to their owner, that a cell is read with release at most once
and is not taken again before that release frees it, and that a cell is
linked into one chain only, with one successor, both cells held by the
same module. The ingress asserts that each end request names the module of
its port's oldest granted long reservation.

Verification
------------

``dv/buffer`` has its own testbench. A cycle model written from this page
predicts the counts, every module usage in every cycle, every admission
answer, ``o_read_ready`` and ``o_read_data_valid`` of each port, the bank
of every cell handed out and every descriptor field, and a scoreboard
checks every byte read back and that no cell is handed out twice. Every
test ends with a cell-count audit after draining. The egress agent reads
header cell 0 of each packet with release on port 0, and header cell 1 and
the payload chain on port 1 once that read was taken. Reads without release
come only on port 1.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - test
     - what it covers
   * - ``init_and_first_access``
     - sweep length, counts after reset, an admission in the first cycle
       after ``o_init_done``
   * - ``two_cell_header_then_short``
     - a 256-byte frame with a 64-byte push (two header cells) followed by
       a 64-byte frame in the next cycle, then back-to-back one- and
       two-cell headers with payload writes in the same cycles
   * - ``random_traffic``
     - mixed lengths, drops at the end and after launch, reads without
       release, egress stalls
   * - ``admission_at_the_limit``
     - dynamic threshold with alpha 1, static quota, skewed banks, and
       ``ADMIT_FULL`` for a long packet when the buffer is full
   * - ``skewed_banks_at_the_limit``
     - most held cells in two banks, random traffic held at the admission
       limit, every byte checked
   * - ``encapsulation_at_the_limit``
     - 193 to 256-byte frames pushing 64 bytes with every module at its
       quota
   * - ``drops_after_launch``
     - long packets dropped at the end and by the deparser, and reads with
       release held back by a full release queue while the walker runs
   * - ``cut_payload_chains``
     - payloads that stop without a last word after 0 to 5 words and at the
       oversize limit, each followed by a packet on the same port, then
       random traffic with such payloads on every port
   * - ``reset_in_mid_traffic``
     - reset with cells held, then a clean start and an admission in the
       first cycle after init
   * - ``other_resources_ignored``
     - quota writes with another resource, index or module number, or with
       the egress select
   * - ``two_read_ports``
     - both ports asking with no writer, every back-to-back pair of cycles
       with both able taking different ports, then random traffic with
       refusals on a writer's bank on each port, the other port taken in a
       refused read's cycle, and reads with release on each port
   * - ``module_usage_every_cycle``
     - 400 packets over all 33 modules, each module's usage compared with
       the model in every cycle and zero after draining
   * - ``bridged_word_and_bank``
     - back-to-back headers with both banks and bridged words of all zeros,
       all ones and single bits, each checked in the descriptor
   * - ``test_bank_invariant.py``
     - the bank supply invariant, exhaustively
