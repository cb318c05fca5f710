Unit boundaries
===============

This page fixes the signals between the units of ``mns_core``. Types come
from ``mns_pkg``. Every unit runs on ``i_clk`` with the synchronous
active-low ``i_rst_n``. Cycle numbers are relative to the cycle ``L`` in
which a header window enters the parser.

Byte order
----------

Byte ``i`` of a frame, a window, a cell or a header sits at bits
``[8*i+7:8*i]`` of its bus, as on an AXI4-Stream ``tdata``. A container
loaded from header bytes ``[o, o+n)`` holds them in network order, so byte
``o`` is its most significant byte.

Header path timing
------------------

.. list-table::
   :header-rows: 1

   * - cycle
     - event
   * - ``A``
     - first beat of the packet accepted on the rx stream
   * - ``L - 2``
     - ingress drives ``ahead_t`` (module and bank, bank sampled here)
   * - ``L = A + 5``
     - window and sideband enter the parser (64-byte packet)
   * - ``L + 8``
     - parser drives ``ahead_t`` to stage 0
   * - ``L + 11``
     - vector enters stage 0
   * - ``L + 11 + 10 * k``
     - vector enters stage ``k``, its ``ahead_t`` three cycles earlier
   * - ``L + 91``
     - vector enters the deparser
   * - ``L + 98``
     - header leaves the deparser for the header writer
   * - ``L + 101``
     - descriptor linked into its egress queue (``A + 106``)

After the queue the packet takes the egress pipeline. Cycle ``Q`` is the
cycle in which its descriptor is on ``i_enq_valid`` of ``mns_egress`` and
``K`` the cycle after the buffer takes its header cell 0 read, which is
its egress launch. The egress side is elastic up to ``K`` and has fixed
latencies from there.

.. list-table::
   :header-rows: 1

   * - cycle
     - event
   * - ``I >= Q + 2``
     - the output issues the packet and reserves a landing slot
   * - ``K - 1 >= I + 1``
     - header cell 0 read taken on buffer read port 0, with release
   * - ``K``
     - ``mns_egress`` drives ``o_ahead`` from a flop
   * - ``K + 2``
     - window, window length, sideband and metadata enter the egress
       parser
   * - ``K + 13 + 10 * s``
     - vector enters egress stage ``s``, its ``ahead_t`` three cycles
       earlier
   * - ``K + 53``
     - vector enters the egress deparser
   * - ``K + 60``
     - header or release request leaves the egress deparser for
       ``mns_landing``
   * - ``K + 61``
     - landing write, with the landing event to ``mns_egress`` and the bank
       event to ``mns_cfg``
   * - ``K + 62``
     - the output join may read the slot

Every unit on the header path has a constant latency and no stall input.
A vector whose sideband has ``valid`` set, or whose ``maint.op`` is not
``MAINT_NONE``, is always preceded by an ``ahead_t`` with ``valid`` set
exactly ``T_AHEAD`` (2) cycles earlier at the parser input and exactly
``T_AHEAD_STAGE`` (3) cycles earlier at the input of a stage and of the
deparser. The stages and the deparser register ``ahead_t`` before their
overlay reads, which therefore still come two cycles before the vector.
Ingress sends ``ahead_t`` before the
admission answer is known, so an ``ahead_t`` can be followed by an idle
vector. Units use ``ahead_t`` only to read overlays and never count it. A
cycle with an idle vector is ignored by every unit.

Ingress to parser
-----------------

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - meaning
   * - ``o_ahead``
     - ``ahead_t``
     - module and bank, ``T_AHEAD`` cycles before the window
   * - ``o_window``
     - ``logic [WINDOW_W-1:0]``
     - the first 256 bytes of the frame. Bytes at or beyond the frame
       length are zero
   * - ``o_window_len``
     - ``window_len_t``
     - ``min(frame length, 256)``, with the window
   * - ``o_side``
     - ``hv_side_t``
     - ``valid``, ``module_id``, ``bank``, ``desc`` (with ``length`` and
       ``in_port``) and ``maint``. ``drop`` is zero, ``extracted`` and
       ``written`` are zero, and so are ``bypass`` and ``egress_desc``

Only admitted packets are launched. A packet dropped by ingress or by
admission is counted there and never reaches the parser.

Parser, stages and deparser
---------------------------

The parser, each stage and the deparser take ``i_ahead``, ``i_hv``
(``hv_t``) and ``i_side`` (``hv_side_t``) and drive ``o_ahead``, ``o_hv``
and ``o_side`` with the latencies of the table above. The parser delays
``ahead_t`` by 10 cycles and the vector by 11, and a stage delays both by
10. The parser drives a
zeroed vector with its extracted containers and M0 filled. A stage passes
``drop`` and ``reason`` on unchanged once set, and sets them only when
``drop`` is clear, so the first reason stands. A dropped packet still
travels to the deparser, but no stage writes a table, a stateful word or a
container for it. ``extracted`` marks containers loaded by the parser.
``written`` marks containers written by an action. The header cache slot
is ``i_side.slot``, assigned by the parser at ingress and by the launch at
egress. The parser writes the window length into the header cache beside
the window (``o_hc_wr_window_len``), and the deparser reads it back with
the window (``i_hc_window_len``).

Each unit of the egress pipeline is the ingress unit with ``EGRESS`` set,
so it takes the configuration records and scrub requests whose ``egress``
bit is set and ignores the others. The egress stages have the sizes
``EXACT_BUCKETS = 256``, ``STASH_ENTRIES = 16``, ``TERNARY_ENTRIES = 64``
and ``STATEFUL_DEPTH = 8192``. Under ``MNS_LAYOUT_SMALL`` each is the
smaller of that and the reduced ingress size. The ``T_AHEAD`` and
``T_AHEAD_STAGE`` rules hold in the egress pipeline as in the ingress one.

Egress launch to egress parser
------------------------------

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - meaning
   * - ``o_ahead``
     - ``ahead_t``
     - module, bank and ``bypass``, in ``K``
   * - ``o_window``, ``o_window_len``
     - ``logic [WINDOW_W-1:0]``, ``window_len_t``
     - the first ``min(header_len, 256)`` header bytes and that length, in
       ``K + 2``. Bytes past the length are zero
   * - ``o_side``
     - ``hv_side_t``
     - module, bank, ``drop`` (drop mode), ``bypass``, the header cache
       slot, ``desc`` with the enqueued length and payload chain, and
       ``egress_desc``, in ``K + 2``
   * - ``o_meta``
     - ``egress_meta_t``
     - bridged word, queueing delay and module usage for M2 to M4, in
       ``K + 2``

``egress_desc`` holds the output, the landing slot, the enqueued header
length, header cell 1 and whether the issue spent a credit. The parser,
the stages and the deparser carry it unchanged to ``mns_landing``.

Deparser to buffer header writer
--------------------------------

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - meaning
   * - ``o_header_valid``
     - ``logic``
     - a header or a release request this cycle
   * - ``o_header_release``
     - ``logic``
     - the packet was dropped after launch. Its payload chain and its
       header-cell reservation are returned, and nothing is enqueued
   * - ``o_header_data``
     - ``logic [HEADER_MAX_BYTES*8-1:0]``
     - the new header, byte 0 first
   * - ``o_header_len``
     - ``logic [HEADER_LEN_W-1:0]``
     - header bytes (1 to 320)
   * - ``o_header_side``
     - ``hv_side_t``
     - module, descriptor, drop reason
   * - ``o_header_port``
     - ``port_t``
     - output port (M1 on the switch build, zero on the NIC)
   * - ``o_header_bridged``
     - ``logic [BRIDGED_W-1:0]``
     - M7 of the vector as it entered the deparser, with
       ``o_header_valid``

The header writer takes one cell for a header of up to 256 bytes and two
cells for a longer one, writes them in the same cycle, and returns a
reserved but unused header cell at once.

Header writer to egress
-----------------------

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - meaning
   * - ``o_enq_valid``
     - ``logic``
     - one descriptor for an egress queue
   * - ``o_enq_module``
     - ``module_id_t``
     - queue within the output
   * - ``o_enq_port``
     - ``port_t``
     - output
   * - ``o_enq_header_cell``
     - ``cell_t [1:0]``
     - header cells, the second used only when the header exceeds 256
       bytes
   * - ``o_enq_header_len``
     - ``logic [HEADER_LEN_W-1:0]``
     - header bytes
   * - ``o_enq_payload_head``
     - ``cell_t``
     - first payload cell
   * - ``o_enq_payload_cells``
     - ``logic [5:0]``
     - payload cells, zero for a frame of at most 256 bytes
   * - ``o_enq_length``
     - ``len_t``
     - bytes sent on the output: header bytes plus frame bytes beyond the
       window
   * - ``o_enq_bank``
     - ``logic``
     - bank of the packet, ``i_header_side.bank``
   * - ``o_enq_bridged``
     - ``logic [BRIDGED_W-1:0]``
     - bridged word, ``i_header_bridged``

The fields are those of ``enq_t`` on ``o_enq``.

Egress deparser to landing buffer
---------------------------------

The egress deparser drives the signals of the ingress deparser above to
``mns_landing`` in ``K + 60``. ``o_header_port`` is not used at egress and
``o_header_bridged`` is zero there. Its ``o_drop_event`` goes to
``i_drop_event_egress`` of ``mns_cfg``.

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``o_land`` (``land_ev_t``)
     - ``mns_landing`` to ``mns_egress``
     - deficit correction and credit give-back of a landed packet, in
       ``K + 61``
   * - ``o_slot_free``
     - ``mns_landing`` to ``mns_egress``
     - one pulse per output for a freed landing slot, the cycle after the
       packet's last beat
   * - ``o_bank_leave`` (``bank_ev_t``)
     - ``mns_landing`` to ``mns_cfg``
     - the packet leaves its bank count, in ``K + 61``

Buffer read ports
-----------------

The buffer has two read request ports and takes one read per cycle. Port
0 belongs to the egress launch in ``mns_egress``, which reads header cell
0 of each packet with release. Port 1 belongs to the output join in
``mns_landing``, which reads header cell 1 and the payload cells with
release. When both ports ask in one cycle the buffer alternates between
them. Each port has its own ``valid``, ``cell``, ``release``, ``module``,
``ready`` and ``data_valid``, and the two share ``o_read_data`` and
``o_read_next``. The signals of one port, as seen from its reader, are
these.

.. list-table::
   :header-rows: 1

   * - signal
     - direction (reader)
     - meaning
   * - ``o_read_valid``
     - out
     - read one cell this cycle
   * - ``o_read_cell``
     - out
     - ``cell_t`` to read
   * - ``o_read_release``
     - out
     - free the cell after the read
   * - ``o_read_module``
     - out
     - module charged for the cell, used when it is freed
   * - ``i_read_ready``
     - in
     - the read was taken this cycle. Low when a writer holds the bank,
       and the reader retries
   * - ``i_read_data_valid``
     - in
     - returned data, ``BUFFER_READ_LATENCY`` cycles after a taken read
   * - ``i_read_data``
     - in
     - the 2048-bit cell
   * - ``i_read_next``
     - in
     - ``cell_t`` linked after the cell in its payload chain. Port 1 only

The buffer also drives ``o_module_usage`` (``cell_count_t [N_MODULES-1:0]``)
to ``mns_egress``, each module's reserved plus held cells at the start of
the cycle.

Configuration bus and events
----------------------------

``mns_cfg`` drives one ``cfg_wr_t`` to every unit. A unit takes the writes
whose ``res`` it owns (and, for stage resources, whose ``stage`` matches
its own) and writes the full row. It registers the bus before use. A row
write sets the row's check bits from the data, flipping bit 0 of the code
word when ``inject_single`` is set and bits 0 and 1 when ``inject_double``
is set.

Each unit with protected RAMs drives ``o_ecc`` (``ecc_ev_t``) for one cycle
per corrected or uncorrectable read. Ingress drives ``o_rx_event``
(``count_ev_t``) for every classified frame and ``o_drop_event``
(``drop_ev_t``) for its own and admission drops. The deparser drives
``o_drop_event`` for drops after launch, and the egress deparser for drops
at egress, including those decided at the egress launch. ``mns_landing``
drives ``o_tx_event`` for every packet whose last beat has left an output,
one cycle after that beat.

``mns_cfg`` counts the packets of each module and bank from three
``bank_ev_t`` inputs. ``mns_core`` forms ``i_bank_enter`` from the ingress
sideband of every launched packet and ``i_bank_leave_ingress`` from the
release requests of the ingress deparser, with the module and bank of
their sideband. ``i_bank_leave_egress`` is ``o_bank_leave`` of
``mns_landing``.

``cfg_wr_t`` and ``scrub_req_t`` carry an ``egress`` bit, and a unit takes
a record or answers a request only when the bit equals its ``EGRESS``
parameter. The egress enable rows (resource 0x04 with ``egress`` set) are
taken by ``mns_egress``. Egress stateful writes and scrubs travel on a
second maintenance port (``o_egress_maint_valid``, ``o_egress_maint``,
``i_egress_maint_ready``) from ``mns_cfg`` to the egress launch, which
turns each into a maintenance slot of the egress pipeline. ``mns_cfg``
also drives ``o_drop_mode`` to ``mns_egress``.

ECC and scrub sources are numbered in ``mns_core`` in this order:
ingress, parser, deparser, the eight stages, then the egress parser, the
egress deparser and the four egress stages (17 in all). Init sources are
ingress, parser, deparser, buffer, ``mns_egress``, the eight stages, the
egress parser, the egress deparser, the four egress stages and
``mns_landing`` (20 in all).

Each unit sweeps its own RAMs after reset, writing zero data with valid
check bits to every row, and then raises ``o_init_done``. ``mns_cfg`` ANDs
the units' flags into the status register and into the rx and management
``tready``.

Scrub bus
---------

``mns_cfg`` drives ``o_scrub_req`` (``scrub_req_t``) to every unit with
lookup-table RAMs, and each of them drives ``o_scrub_rsp``
(``scrub_rsp_t``). ``mns_core`` registers the request once before it fans
out and ORs the responses into one register, because exactly one unit
answers a request. A unit registers the request before use.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``scrub_req_t.valid``
     - one request, for exactly one cycle
   * - ``scrub_req_t.ram_class``
     - ``scrub_class_t``, the RAM class of :doc:`interface`. Ingress takes
       class 0, the parser 1, the deparser 2, and the stage named by
       ``stage`` takes 3 to 8. With ``egress`` set the egress parser takes
       class 1, the egress deparser 2 and the egress stage named by
       ``stage`` takes 3 to 9 of the egress classes
   * - ``scrub_req_t.egress``
     - the request names an egress RAM
   * - ``scrub_req_t.stage``
     - stage of a stage class
   * - ``scrub_req_t.row``
     - row, numbered as in :doc:`interface`
   * - ``scrub_rsp_t.valid``
     - the row has been read, for exactly one cycle per request
   * - ``scrub_rsp_t.single_bit``, ``double_bit``
     - the row read with a single-bit or a double-bit error. For the parser
       program, any of its entries, and ``double_bit`` alone when it has
       entries with both kinds
   * - ``scrub_rsp_t.data``
     - the corrected row of a segment entry (class 5), zero for the other
       classes

Every SECDED table sits in ``mns_ecc_ram``, which holds the scrub
request until a cycle in which its read port is not used by a packet,
reads the row, and answers in the next cycle. A single-bit error is
written back corrected in the first cycle after the answer with no
configuration write to the RAM, unless a write of the same row came
first. The request is issued at most once per row and never while the
RAM still holds an earlier one, so no unit needs a queue.

Stateful words are not on the scrub bus. They travel as ``MAINT_SCRUB``
maintenance slots, and a stage reports the result on ``o_ecc`` with
``module_valid`` clear, ``ram`` set to its stateful RAM number and ``row``
to the word index, only when it finds an error.

After reset ``mns_ecc_ram`` writes zero data with valid check bits to
every row, one row per cycle from the second cycle after reset, and raises
``o_init_done`` when it is done. Its sweep and scrub accesses are gated by
a registered copy of ``i_rst_n``, so the reset input reaches no RAM pin
without a flop.
A RAM built with ``SWEEP_TILES`` set writes the same row of every tile in
each cycle instead, so its sweep takes as many cycles as one tile has rows.
The tile is the register-file macro that covers the array in the least
area, from ``fakeregfile_32x46``, ``fakeregfile_64x64`` and
``fakeregfile_128x64`` at 102.14, 234.08 and 280.90 um2 each. The same
tile is used where the array is built from flops, so the sweep takes the
same number of cycles in simulation and in the netlist. The stage's action
RAM and stateful arrays set it, and their sweeps take 128 cycles instead
of 8,464 and 32,768.

``mns_ecc_ram`` is tested alone in ``dv/common_units/test_ecc_ram.py``
against a cycle model of this section, and the answers of each unit in
``test_ingress_scrub.py``, ``test_parser_scrub.py``, ``test_stage_scrub.py``
and ``test_deparser_scrub.py`` of its folder under ``dv/``.

Ingress to buffer
-----------------

Admission, payload and the end of a packet cross this boundary. At most
one admission request, one payload word and one end request arrive per
cycle.

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - meaning
   * - ``o_admit_valid``
     - ``logic``
     - reserve cells for one packet
   * - ``o_admit_module``
     - ``module_id_t``
     - module charged
   * - ``o_admit_cells``
     - ``cell_count_t``
     - ``LONG_RESERVE_CELLS`` at the second word of a packet that does not
       end there, otherwise ``ceil((L + 64) / 256)`` at its end
   * - ``o_admit_port``
     - ``port_t``
     - port of the packet
   * - ``i_admit_result``
     - ``admit_result_t``
     - answer in the cycle after the request. ``ADMIT_QUOTA`` and
       ``ADMIT_FULL`` reserve nothing
   * - ``o_payload_valid``
     - ``logic``
     - one payload word (the third and later words of an admitted long
       packet)
   * - ``o_payload_port``
     - ``port_t``
     - port of the word
   * - ``o_payload_data``
     - ``logic [WORD_W-1:0]``
     - bytes, byte 0 first
   * - ``o_payload_bytes``
     - ``logic [WORD_COUNT_W-1:0]``
     - valid bytes (1 to 128). Only the last word of a packet is short
   * - ``o_payload_last``
     - ``logic``
     - last word of the packet
   * - ``o_end_valid``
     - ``logic``
     - end of a long packet whose reservation was granted, at least one
       cycle after its last payload word
   * - ``o_end_port``
     - ``port_t``
     - port of the packet
   * - ``o_end_module``
     - ``module_id_t``
     - module charged
   * - ``o_end_keep``
     - ``logic``
     - one when the packet is launched: the reservation is trimmed to its
       payload cells plus two header cells. Zero when it is dropped: its
       payload chain and whole reservation are returned
   * - ``i_end_payload_head``
     - ``cell_t``
     - first payload cell, in the cycle after ``o_end_valid``
   * - ``i_end_payload_cells``
     - ``logic [5:0]``
     - payload cells written, in the cycle after ``o_end_valid``

Releases and accounting
-----------------------

A release request from the deparser returns ``desc.header_cells`` reserved
cells to the module at once and queues the payload chain (``payload_head``,
``payload_cells``) for the release path, which frees one cell per cycle.
A cell read with ``o_read_release`` set is freed in the same way and is
charged back to ``o_read_module``. The buffer drives ``o_free_cells`` (cells on
the free lists that no reservation covers), ``o_reserved_cells`` (reserved
and not yet taken) and ``o_held_cells`` (taken and not yet back on a free
list, including cells waiting in the release path). The three always add
up to 8,192.

Timing between units
--------------------

Each unit is timed alone at full size with ``make unit-timing
UNIT=<unit>``, which gives 600 ps of every cycle to the logic beyond each
port. The paths between units are timed with ``make unit-timing
UNIT=core``, and with the parameters of the switch build with ``make
unit-timing UNIT=core_switch``. Either run synthesizes ``mns_core`` from
an interface logic model of every unit and times the joined netlist with the same pre-placement method
(``syn/unit_timing.tcl``). Nothing is reduced in size. Every unit is read
at full size with the parameters its instance has, so the configuration
bus fans out to the same units and every bus has its real width. Each of
the eight ingress and four egress stages has its own model with its own
``STAGE_ID``, and the egress parser, stages and deparser are read with
``EGRESS`` set and the egress stages with the egress sizes. The landing
unit has a model like the others. The core's own logic, the scrub bus
registers and the OR of the scrub answers, is kept whole.

``syn/interface_synth.tcl`` reduces each unit to these parts:

- the logic from its inputs to the first flops or macros they reach
- every gate that feeds that logic, back to flops or macros
- the logic from the last flops or macros to its outputs
- the flops and macros at both ends

The logic between two flops inside a unit is removed, because the unit's
own run times it. Clock and reset are not followed, since they reach every
flop. Arrays are read as flops, so an asynchronous read lies on the path
like any other gate. A path from a unit input to a unit output with no
flop between them, such as the buffer's read answer, is kept whole, so it
is timed from the flops of the unit that drives the input to those of the
unit that takes the output.

Three simplifications apply. A flop or macro whose output also drives
logic inside its unit is seen with its interface loads only, so its
buffering can be slightly faster than in the whole design. The inputs of
flops and macros that only launch interface paths are driven from extra
ports during synthesis, so that it keeps them, and these ports become
undriven nets again before timing, so they start no path. Each deparser
edits the header in the cycle its inputs arrive, so the logic behind ``i_hv``, ``i_side``,
``i_hc_window`` and ``i_hc_record`` is most of the unit and is left to its
own run, which gives those inputs 600 ps. They are driven straight from
the last stage's vector flops and from the header cache macros (218 ps
from clock to output), each with no other load. The read request that the
deparser passes to the header cache and the logic behind
``i_hc_window_len`` are kept.

The long admission request is formed from flops at both ends of the
boundary. Ingress takes the module, the checks of the second word and the
cell count from the classification it holds since the first word (not
from the VNI match of the cycle), and the buffer still decides in the
cycle the request arrives and answers in the cycle after it.

The figures below come from ``make synth SYNTH_UNITS=core`` and ``make
synth SYNTH_UNITS=core_switch`` on commit ``848b598``.

.. list-table:: ``make unit-timing UNIT=core`` and ``UNIT=core_switch`` at 2,500 ps, slow corner
   :header-rows: 1

   * - result
     - ``core`` (NIC)
     - ``core_switch``
   * - worst setup slack
     - +181.0 ps, total negative slack 0 ps. Before buffering +320.2 ps
     - +273.6 ps, total negative slack 0 ps. Before buffering +463.1 ps
   * - worst path
     - ``u_egress.g_credits.u_credits.credit_r`` through the DWRR
       decision back to ``credit_r``, inside ``mns_egress``
     - ``u_egress.g_output[2].u_queues.deq_list_r`` through the DWRR
       decision to ``u_egress.g_output[2].u_dwrr.deficit_r``, inside
       ``mns_egress``
   * - ten worst endpoints
     - +181.0 to +183.9 ps, host credit counts of ``mns_egress``
     - +273.6 to +303.4 ps, the deficit above and entries of the issue
       FIFO of the same output (``u_egress.g_output[2].u_issue.data_r``)
   * - cells
     - 847,985 after synthesis (160,246 flops and 3,766 macros), plus
       110,721 buffers
     - 980,831 after synthesis (185,244 flops and 3,766 macros), plus
       125,575 buffers
   * - run time and memory
     - 37.3 minutes in all (synthesis 30 minutes), 4.8 GB peak
     - 42.0 minutes in all (synthesis 33 minutes), 5.2 GB peak

The DWRR deficits and the host credit counts of ``mns_egress`` also take
the landing correction and the credit give-back from ``i_land``, so their
whole logic is kept in the egress model, and the worst paths of the core
are paths of that unit. The buffer's read answer is timed in this run
from the launch and join flops through ``mns_buffer`` back to
``mns_egress`` and ``mns_landing``. Release 1.0 gave +491.1 ps by this
method, on the path from the core input ``i_word`` to
``u_classify.dst_port_r``.

The run leaves out the following, and you should not read it as a sign-off
of the core:

- placement, wires and the clock tree. Delays use wire load models and an
  ideal clock
- hold and the fast corner
- the logic between two flops inside a unit, which each unit's own run
  times, except where it feeds an interface path as in the deficit sums
- the deparser logic behind its header inputs, left to its own run
- the worst path from one unit to another, which is not named. Its slack
  is at least the worst slack above
