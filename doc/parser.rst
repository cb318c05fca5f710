Parser
======

``mns_parser`` walks each packet's first 256 bytes with its module's parse
program and builds a zeroed header vector with the extracted containers and
M0 filled in. It takes one packet per cycle, never stalls, and every packet
leaves exactly ``PARSER_LATENCY`` (11) cycles after its window arrives. The
raw window and a parse record go into the header cache,
``mns_header_cache``, which the deparser reads about 90 cycles later. The
row layouts of the parse program are given in :doc:`rows/parser`.

The parse program is an overlay with one program per module and bank. It
holds 16 states and 32 ternary transitions. The walk is unrolled into eight
parse steps, one header each, so the walk of one packet takes eight
pipeline cycles while the next packet follows one cycle behind it.

The same module parses at egress with the parameter ``EGRESS`` set. The
egress parser has its own programs and its own ``mns_header_cache``, fills
the egress metadata into the vector and passes bypassed packets and
packets dropped at the egress launch without a walk. `Egress mode`_
describes the differences. Everything else on this page applies to both
pipelines.

Ports
-----

.. list-table:: ``mns_parser``
   :header-rows: 1
   :widths: 22 22 56

   * - port
     - type
     - meaning
   * - ``i_clk``
     - ``logic``
     - clock
   * - ``i_rst_n``
     - ``logic``
     - synchronous reset, active low
   * - ``i_ahead``
     - ``ahead_t``
     - module and bank, ``T_AHEAD`` (2) cycles before the window
   * - ``i_window``
     - ``logic [2047:0]``
     - first 256 bytes of the frame, byte 0 in bits 7:0
   * - ``i_window_len``
     - ``window_len_t``
     - window length, 1 to 256, with ``i_window``. It is ``min(frame
       length, 256)`` at ingress and ``min(header_len, 256)`` at egress
   * - ``i_side``
     - ``hv_side_t``
     - sideband from ingress, with ``desc.length`` and ``desc.in_port``,
       or from the egress launch
   * - ``i_meta``
     - ``egress_meta_t``
     - bridged word, delay and usage for M2 to M4, with ``i_window``. Used
       only with ``EGRESS``
   * - ``o_ahead``
     - ``ahead_t``
     - ``i_ahead`` delayed by 10 cycles, so ``T_AHEAD_STAGE`` (3) cycles
       before the vector
   * - ``o_hv``
     - ``hv_t``
     - header vector, 11 cycles after the window
   * - ``o_side``
     - ``hv_side_t``
     - sideband, 11 cycles after ``i_side``
   * - ``o_hc_wr_en``
     - ``logic``
     - write of one header cache slot
   * - ``o_hc_wr_slot``
     - ``hc_slot_t``
     - slot written
   * - ``o_hc_wr_window``
     - ``logic [2047:0]``
     - window of the packet, as received
   * - ``o_hc_wr_window_len``
     - ``window_len_t``
     - window length of the packet, as received
   * - ``o_hc_wr_record``
     - ``parse_record_t``
     - parse record of the packet
   * - ``i_cfg``
     - ``cfg_wr_t``
     - configuration bus
   * - ``i_scrub``
     - ``scrub_req_t``
     - scrub bus request (see :doc:`units`, Scrub bus)
   * - ``o_scrub``
     - ``scrub_rsp_t``
     - scrub bus answer
   * - ``o_ecc``
     - ``ecc_ev_t``
     - one event per packet whose program read saw an ECC error
   * - ``o_init_done``
     - ``logic``
     - the init sweep has finished

.. list-table:: ``mns_header_cache``
   :header-rows: 1
   :widths: 22 22 56

   * - port
     - type
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - ``logic``
     - clock and reset. The reset only disables the assertions
   * - ``i_wr_en``, ``i_wr_slot``, ``i_wr_window``,
       ``i_wr_window_len``, ``i_wr_record``
     - 
     - write port, driven by the parser's ``o_hc_wr_*``
   * - ``i_rd_en``
     - ``logic``
     - read one slot
   * - ``i_rd_slot``
     - ``hc_slot_t``
     - slot to read, the packet's ``side.slot``
   * - ``o_rd_window``
     - ``logic [2047:0]``
     - window, one cycle after ``i_rd_en``, held until the next read
   * - ``o_rd_window_len``
     - ``window_len_t``
     - window length, with ``o_rd_window``
   * - ``o_rd_record``
     - ``parse_record_t``
     - parse record, with ``o_rd_window``

Pipeline
--------

Cycle ``L`` is the cycle in which the window is on ``i_window``.

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - ``L - 2``
     - ``i_ahead`` registered
   * - ``L - 1``
     - program row read, all 16 states and 32 transitions of the module and
       bank
   * - ``L``
     - ECC correction of the program and one-hot byte selects of state 0,
       window and sideband registered, slot assigned
   * - ``L + 1`` to ``L + 8``
     - parse steps 0 to 7, one header each. The program travels beside the
       packet in flops
   * - ``L + 9``
     - drop decision, container extraction from the window, M0 and, at
       egress, M2 to M4
   * - ``L + 10``
     - header cache write, zeroing of idle slots
   * - ``L + 11``
     - ``o_hv`` and ``o_side`` valid, ``o_ahead`` three cycles earlier

The ECC event of a packet is driven on ``o_ecc`` in cycle ``L + 2``.

The walk
--------

The walk starts in state 0 at byte 0 of the window. Each parse step handles
one header in the current state:

1. It reads the state's row and the 16-bit lookahead at the state's
   lookahead offset from the header start, first byte most significant.
2. It computes the header length, a constant or a scaled field of the
   header.
3. It records the header's start, length and kind, and it performs the
   state's extractions.
4. It matches the transitions on the current state and the lookahead. The
   lowest-numbered matching transition is taken.

Accept is the outcome of a transition, taken after the current header. A
transition with ``accept`` set ends the walk, and the header that accepted is
recorded and extracted like every other header. A transition without it
moves to ``next_state`` at the byte just past the current header. A program
must therefore end each path with a transition that accepts, and a catch-all
transition (state mask set, lookahead mask zero) is the usual way to accept
an unknown next protocol.

Later extractions overwrite earlier ones into the same container: a later
step wins over an earlier one, and within one state a higher extraction
slot wins over a lower one. The container then holds the bytes of the last
extraction and ``offset`` in the parse record points at them.

Header vector and sideband
--------------------------

Every valid packet gets a vector that is zero except for what this packet
extracted and M0, and at egress M2 to M4 (see `Egress mode`_). An extracted container holds its bytes in network order
(the byte at the extraction offset is the most significant) and has its bit
set in ``side.extracted``.

.. list-table:: M0
   :header-rows: 1

   * - bits
     - content
   * - 13:0
     - frame length in bytes (``desc.length``)
   * - 17:16
     - ingress port (``desc.in_port``)
   * - 29:24
     - module ID
   * - other
     - zero

At ingress M1 to M7 are zero. ``side.written`` is zero. The parser sets
``side.slot`` and passes ``module_id``, ``bank``, ``desc``, ``maint``,
``bypass`` and ``egress_desc`` unchanged. A dropped packet keeps M0 but has no extracted container, so its
vector is zero apart from M0 and ``side.extracted`` is zero.

Parse record and header cache
-----------------------------

The header cache is a delay line of ``HC_DEPTH`` (128) entries in one 1R1W
RAM. Every valid packet writes its window, window length and parse record
to the slot given
by a free-running counter of its input cycle, and ``side.slot`` carries the
slot to the deparser. The counter restarts at zero after reset. Because the
path to the deparser has a fixed length of well under 128 cycles, a slot is
never rewritten before it is read. The cache holds no ECC. Its contents live
for about 100 cycles, and an error in them affects one packet only, so it is
not a table RAM and the scrubber does not cover it.

.. list-table:: Parse record (``parse_record_t``)
   :header-rows: 1

   * - field
     - content
   * - ``offset[c]``
     - window byte of the first byte of container ``c``, meaningful only
       where ``side.extracted[c]`` is set, zero otherwise
   * - ``header_valid[k]``
     - parse step ``k`` handled a header (the steps up to and including the
       one that accepted)
   * - ``header_start[k]``
     - first byte of header ``k``
   * - ``header_len[k]``
     - length of header ``k`` in bytes
   * - ``header_kind[k]``
     - kind from the state row

Steps past the accepting one have every field zero. A dropped packet writes
its window and an all-zero record, and so does a bypassed packet.

Parse errors
------------

A packet is dropped with ``DROP_PARSE_ERROR`` when any of the following
holds. The limit is the window length input ``i_window_len``, which is the
smaller of the frame length and 256 at ingress.

.. list-table::
   :header-rows: 1

   * - rule
     - condition in a step
   * - no accept within eight headers
     - step 7 takes a transition without ``accept``
   * - no matching transition
     - no valid transition matches the state and lookahead
   * - header past the limit
     - header start plus header length is above the limit, or the header
       starts at byte 256
   * - lookahead past the limit
     - ``lookahead_enable`` is set and lookahead offset plus 2 from the
       header start is above the limit
   * - length field past the limit
     - ``len_field`` is set and the length byte is at or beyond the limit
   * - extraction past the limit
     - an enabled extraction ends beyond the limit (container bytes 2, 4 or
       8)

The checks use the window length, so a program never reads bytes beyond the
frame end, even though ingress zeroes them in the window. At egress the
window length is the enqueued header length cut at 256, so a header that
crosses the end of the header written by the ingress deparser is a parse
error, even when payload bytes follow it in the frame. For example, when
module 1 sends a 256-byte frame and module 2 then sends a 64-byte frame whose
program has a state of constant length 128, the 64-byte frame is dropped in
its first step, and none of the 256-byte frame's bytes can reach module 2's
vector. A walk that ends exactly at the limit is legal, and so is a header
of length zero.

Errors, maintenance and configuration
-------------------------------------

**Drop precedence.** Ingress launches only admitted packets, so a packet
always arrives with ``drop`` clear at ingress, and the assertion
``a_no_drop_at_entry`` fails otherwise. An uncorrectable ECC error in its
program drops it with ``DROP_ECC``, and only then can a parse error drop
it. At egress a packet may arrive dropped, as described in `Egress mode`_.

**ECC.** Every program row is stored as a SECDED code word. A single-bit
error is corrected on read. A double-bit error in any row of the program
drops the packet with ``DROP_ECC``. One event is reported per packet on
``o_ecc`` in cycle ``L + 2``, with ``module_id`` and ``module_valid`` set.
It names a double-bit error before a single-bit one, state rows before
transition rows, and the lowest index first. The ``ram`` field is the
resource code (0x10 or 0x11) at ingress and the code with bit 7 set (0x90
or 0x91) at egress, and ``row`` is ``index * 128 + module * 2 + bank``.
The parser does not write corrected rows back. A packet whose ``i_ahead``
has ``bypass`` set reads no program row and raises no event.

**Maintenance and idle slots.** A slot with ``side.valid`` clear passes
through with the same latency, its sideband unchanged and a zero vector.
Nothing is written to the header cache and no ECC event is raised for it.

**Configuration.** The parser takes a record only when ``i_cfg.egress``
equals ``EGRESS``, and answers a scrub request only when
``i_scrub.egress`` does, so an ingress record never reaches the egress
parser and the reverse. The parser registers ``i_cfg`` and writes the row
in the next cycle. A row written on ``i_cfg`` in cycle ``W`` is used by packets
whose window arrives in cycle ``W + 3`` or later, and earlier packets read
the old row. Rewriting the bank in use therefore changes the program between
two packets and never inside one walk. The usual update writes the inactive
bank and commits.

**Reset.** Reset clears the pipeline, so ``o_side.valid`` is low from the
first cycle after reset is asserted. After reset the parser writes zero
code words to all 66 program rows in 66 cycles and then raises
``o_init_done``. Configuration writes during the sweep are ignored, and
``mns_cfg`` must hold them back until ``o_init_done`` is high. A packet of
a module whose program has not been written after reset has no valid
transition, so it is dropped with a parse error.

Egress mode
-----------

With ``EGRESS`` set the parser runs the walk above on the egress window,
which is the header written by the ingress deparser, and the following
differs.

.. list-table:: Metadata at egress
   :header-rows: 1

   * - word
     - bits
     - content
   * - M0
     - 13:0
     - enqueued length (``desc.length``)
   * - M0
     - 17:16
     - output port (``side.egress_desc.out_port``)
   * - M0
     - 29:24
     - module ID
   * - M2
     - 31:0
     - ``i_meta.bridged``
   * - M3
     - 31:0
     - ``i_meta.delay``
   * - M4
     - 13:0
     - ``i_meta.usage``. Bits 31:14 are zero

The other bits of M0 and the words M1 and M5 to M7 are zero. A dropped or
bypassed packet keeps M0, M2, M3 and M4 and has no extracted container.

The launch marks two kinds of packet that must not be walked:

* A packet dropped at the launch (module reloading) arrives with
  ``side.drop`` set and ``bypass`` set in ``i_ahead``. It keeps its drop
  reason, writes its window and an all-zero record to the header cache,
  and raises no ECC event.
* A passed-through packet arrives with ``bypass`` set in ``i_ahead`` and
  in ``i_side``. No program row is read for it, and it is never dropped. It
  writes its window and an all-zero record to the header cache, and it
  leaves with ``drop`` clear and ``side.extracted`` zero.

In both cases the sideband, including ``side.bypass`` and
``side.egress_desc``, passes unchanged except for ``side.slot``, which the
parser assigns in both modes. The assertion ``a_no_drop_at_entry`` is
checked at ingress only. ``i_meta`` is not used at ingress, and M2 to M4
stay zero there. The reduced sizes of ``MNS_LAYOUT_SMALL`` keep only M0 and
M1 in the vector, so M2 to M4 are not filled in those builds.

Implementation notes
--------------------

The program is read once per packet, two cycles before the window, from
48 RAMs (one per state and one per transition) of 66 rows each. It then
travels beside the packet through the eight steps in flops, which is far
smaller than a copy of the RAMs per step. Beside it travel the lookahead
and length offsets of every transition's next state, looked up once in
cycle ``L + 1``.

A parse step is one cycle, and the chain from one step to the next is the
critical path of the unit. A step therefore receives its two byte positions
ready-made. The step before it takes the next state's offsets from the
winning transition, adds them to the end of the header and registers each
sum twice, in binary for the range checks and as a 256-bit one-hot select.
The lookahead pair and the length byte are then picked by AND-OR from the
one-hot flops. No select flop drives more than 16 gates, and neither the
state row select nor an adder comes before the byte select. Step 0 gets its
selects from the program read, decoded from the row of state 0 in cycle
``L``.

Container extraction is done once after the walk with one 256-way byte
select per container byte, instead of eight selects per step.

Timing
------

The parser is timed at 400 MHz (a 2,500 ps clock) at the ASAP7 slow corner,
with the RVT SS NLDM libraries. You run the measurement from the repository
root:

.. code-block:: sh

   make parser-timing

The script synthesizes ``mns_parser`` and ``mns_parser_step_timing``, a
harness in ``syn/`` that registers every input of one parse step, from
``syn/parser.f``. Yosys reads the RTL with ``read_slang``, which defines
``SYNTHESIS``, and ABC maps it to cells. ABC is given a driving cell and
an output load, which make it buffer and size the fanout. OpenSTA then
times the data pins against ``syn/orfs/constraints.sdc``. The reset port is excluded because
its net is buffered only at placement. Because ABC counts a net into macro
pins as a single load, OpenROAD ``repair_design`` then buffers the netlist
once more, without placement, and it is timed again. The script fails when
the slack after this repair is negative. Reports go to ``build/timing``.
The run of ``mns_parser`` alone (``make synth SYNTH_UNITS=parser``) took
21.7 minutes, 19 of them in synthesis, and peaked at 2.8 GB resident.

.. list-table:: Worst setup slack at 2,500 ps
   :header-rows: 1
   :widths: 24 22 10 44

   * - netlist
     - timed
     - slack (ps)
     - worst path
   * - ``mns_parser``
     - after ``repair_design``
     - 261.6
     - a transition row read from its macro, its SECDED syndrome and the
       priority select of the ECC event into the event's row register
   * - ``mns_parser``
     - as mapped by ABC
     - -483.8
     - module ID ahead to the read address of every program RAM macro,
       which ABC drives with one AO21 gate into 80 macro pins
   * - ``mns_parser_step_timing``
     - as mapped by ABC and after ``repair_design``
     - 965.5
     - one-hot lookahead select, compares and priority select to the next
       one-hot lookahead select
   * - ``mns_parser_step_timing``
     - after placement and ``repair_timing``
     - 220
     - state register, length field and header end to the next one-hot
       lookahead select

The mapped parser has 646,380 cells and 105,622 um\ :sup:`2` of cell and
macro area. It holds 72,954 flops (``DFFHQx4``) and 80
``fakeregfile_128x64`` macros, three for the rows of each state and one for
the rows of each transition. Counted by the nets they drive, 19,071 of
the flops carry the program beside the packet into the eight steps and
3,072 carry the successor offsets.

The figures include cell delays with pin loads, the liberty timing of the
macros, flop setup and the 600 ps port delays of the SDC. They leave out
clock tree skew, hold and the fast corner, and all but the last row leave
out wires. Wires matter in this unit
because every byte select spans the whole window. For the step harness you
can add them with ``TOPS=mns_parser_step_timing PLACE=1
syn/parser_timing.sh``, which runs OpenROAD global placement with random
pins, estimates the wires, and runs ``repair_design`` and ``repair_timing``.
The step keeps 139 ps of slack after placement before ``repair_timing``.
The two step rows come from earlier runs and were not run again when the
transition tables moved onto macros at full size, which left the step RTL
unchanged. The whole parser is not placed by the script.

The whole-parser rows above were measured on the ingress parser before the
window length input and the egress mode were added. The parse limit now
comes from a flop loaded from ``i_window_len`` instead of a compare of the
frame length, and the egress parser adds the metadata flops beside the
walk. Both parsers were run again on ``2a8f5cf`` with ``make synth
SYNTH_UNITS="parser parser_egress"``, the egress one through ``make
parser-timing PARSER_EGRESS=1``, which times ``mns_parser`` with
``EGRESS`` set and writes its reports to ``build/timing_egress``.

.. list-table:: Whole parser on ``2a8f5cf``, after ``repair_design``
   :header-rows: 1

   * - parser
     - slack (ps)
     - as mapped (ps)
     - cells
     - flops
     - run time and memory
   * - ingress
     - +245.4
     - -481.5
     - 647,203
     - 73,348
     - 14.2 minutes, 2.8 GB
   * - egress
     - +235.2
     - -481.5
     - 647,595
     - 74,206
     - 13.3 minutes, 2.8 GB

The worst path of each is a transition row read from its macro through
its SECDED syndrome to the ECC event flop, as before. The parse step has
no ``EGRESS`` parameter, so its rows hold for both parsers.

Verification
------------

The testbench in ``dv/parser`` drives ``mns_parser`` and
``mns_header_cache`` through ``tb_parser`` and checks every vector,
sideband, ECC event and header cache entry against the model in
``parser_model.py``. ``dv/parser/test_parser.py`` and
``dv/parser/test_parser_scrub.py`` run the following builds.

.. list-table::
   :header-rows: 1

   * - build
     - tests
   * - ingress
     - every test of ``parser_tb`` and the scrub tests, with
       ``window_length_limit`` and ``record_selection``
   * - egress (``EGRESS = 1``)
     - every test of ``parser_tb`` with egress records, output ports and
       metadata, and ``egress_metadata``, ``window_length_limit``,
       ``record_selection``, ``dropped_at_entry``, ``bypass_packets``,
       ``ecc_ram_numbers`` and ``scrub_egress_select``

``window_length_limit`` sends frames longer than their window length with
random bytes past it, and checks that a header, lookahead, length field or
extraction that ends at the window length is accepted and one that crosses
it is a parse error. The selection tests write records and scrub requests
with the other pipeline's egress bit, including injected errors, and check
that the unit ignores them. ``one_cycle_reset_in_traffic`` holds reset
for a single cycle while a packet arrives in every cycle, and the
testbench checks that every slot without a packet from the reset on
carries a zero vector.

