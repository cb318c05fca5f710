Layout
======

A block is laid out with the stock OpenROAD flow (ORFS) on ASAP7, from
synthesis to a routed and extracted database. Every block uses the same
flow settings, ``syn/orfs/config.mk``, and the same constraints,
``syn/orfs/constraints.sdc``. You name the block, its file list and its
parameters:

.. code-block:: sh

   make pnr DESIGN=mns_cfg FLIST=rtl/nic.f PARAMS="N_ECC_SOURCES=11 N_INIT_SOURCES=13"

``PNR_CORES`` sets the threads of the flow (all cores by default) and
``PNR_WORK`` its work folder (``build/pnr`` by default). The flow writes
its logs, reports and results below that folder, in
``logs/asap7/<block>/base``, ``reports/asap7/<block>/base`` and
``results/asap7/<block>/base``. ``PNR_SMALL=1`` lays the block out at its
reduced sizes (see Blocks and sizes), and ``PNR_TARGET`` stops the flow at
one of its own targets, for example ``PNR_TARGET=synth`` to count the cells
of a block before you lay it out, or ``PNR_TARGET=grt`` to stop after global
routing. A block gets only the parameters that you give in ``PARAMS``. The
default block, ``mns_ram_1r1w``, is the only one with default parameters
(``DEPTH=1024 WIDTH=64``).

Only one layout should run on a build machine at a time. The
configuration controller (27,851 cells) held 14.1 GB in detailed routing.

Flow settings
-------------

Yosys reads the RTL through ``read_slang``, which defines ``SYNTHESIS``.
The RAM wrapper then maps every array over 4,096 bits, and every array
built with its forced-macro option, to the PDK's ``fakeregfile`` macros,
because the flow refuses larger memories in flops. The flow adds the LEF
and liberty views of every macro that has a model in
``rtl/common/macros``.

.. list-table::
   :header-rows: 1
   :widths: 32 28 40

   * - setting
     - value
     - reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - the RTL uses SystemVerilog packages and packed structs
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - the generic ABC pass of ``synth`` is skipped, and the flow maps to
       cells with its own ABC script
   * - ``CORNERS``
     - ``WC BC``
     - slow corner (SS, 0.63 V, 100 C) for setup and fast corner (FF,
       0.77 V, 25 C) for hold. The macro libraries are read at both
   * - ``HOLD_SLACK_MARGIN``
     - 50 ps
     - hold is repaired to 50 ps, because the reroute after each repair
       moved the hold slack into the macros' data pins by up to 23 ps
   * - ``CORE_UTILIZATION``
     - 40
     -
   * - ``PLACE_DENSITY``
     - 0.60
     -
   * - ``MACRO_PLACE_HALO``
     - 2 2
     - the ``fakeregfile`` macros are 8.36 um wide. With the platform's
       10 um halo the 18 macros of ``mns_cfg`` would need about
       26,000 um\ :sup:`2`, more than its whole core
   * - ``ADDER_MAP_FILE``
     - empty
     - adders take the generic mapping
   * - ``DETAIL_PLACEMENT_ARGS``
     - ``-max_displacement {1000 200}``
     - the egress places macros along the die edge, and twelve of its port
       buffers were boxed in between them, beyond the default reach of
       27 um, so detailed placement failed. The limits are in microns, and
       the largest move of the egress was 49 um. The legalization calls of
       clock tree synthesis and global routing take no arguments, so
       ``syn/orfs/legalize.tcl`` (``PRE_CTS_TCL`` and
       ``PRE_GLOBAL_ROUTE_TCL``) gives them the same reach. Clock tree
       synthesis of ``mns_stage_exact`` had put seven leaf buffers between
       its macros at the die edge, beyond the default reach
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the macros have no GDS view

Constraints
-----------

The SDC has one clock and times every other port against it. The input
and output delays stand for the flops of the neighbouring blocks on the
same clock tree. The minimum input delay is their clock latency and
clock-to-q, so the hold repair does not pad every input path.

.. list-table::
   :header-rows: 1

   * - constraint
     - value
   * - clock ``core_clock`` on ``i_clk``
     - 2,500 ps (400 MHz)
   * - input delay, every input but the clock
     - 600 ps maximum, 300 ps minimum
   * - output delay, every output
     - 600 ps maximum, 0 ps minimum

The reset input is timed like any other input. No path is excepted.

Ports and macros
----------------

No input port of a unit reaches a data, address or enable pin of a RAM
macro without a flop in between. The macros' clock arrives late after
clock tree synthesis, so a path from a port with the SDC's 300 ps minimum
input delay to a macro pin cannot meet hold, and the egress layout failed
there (see Global-route figures). Logic between the port and the pin, such
as an ECC encoder or an address mux, does not count as a flop. The rule
covers the seven units and the two port stages, with every RAM that is a
macro at full size or at the reduced sizes. The reset counts as an input.
The parser's transition tables and the stage's overlays are forced onto
macros at the reduced sizes, so the check sees their pins there even where
they are flops at full size.

``make macro-inputs`` checks the rule with Yosys (``syn/macro_inputs.sh``
and ``syn/macro_inputs.tcl``). It reads each unit of each build at both
sizes with the macros as black boxes and every other array as flops,
follows every input but the clock through logic until it meets a flop or
a macro, and fails if it reaches a macro input pin or if a unit cannot be
read. On today's RTL it passes, with no path in any of its 26 runs, in
about 2 minutes on a shared machine. The paths it found on the release
1.0 RTL, and what removed each, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 44 42

   * - unit
     - inputs and the macro pins they reached
     - register added
   * - ``mns_egress``
     - ``i_read_data`` to the write data of the 45 cell macros of each
       output stream
     - the returned cell, its byte count and its output, in the reader.
       A 60-byte packet now leaves 13 cycles after ``i_enq_valid`` on the
       NIC build and 14 on the switch build, one more than before
   * - ``mns_buffer``
     - ``i_read_valid``, ``i_read_cell`` and ``i_read_release`` to every
       pin of the four bank RAMs, to the read enable and address of the
       reader's link RAM, and through the writers' bank choice to the
       read and write enables of the four free-list rings
     - every bank access and the link read, made one cycle later. The
       bank choice breaks ties with the read of the cycle before. The
       data register behind the banks was removed, so the read data still
       comes two cycles after the read is taken
   * - ``mns_ingress``
     - ``i_word`` to the read address and enable of the VLAN map, and
       ``i_rst_n`` to its write pins and read enable
     - the head of the next word, which the port stage now passes on a
       cycle early (``o_next_head``), and the reset of the table RAM. The
       VLAN map is read in the same cycle as before
   * - ``mns_parser``
     - ``i_rst_n`` to the write pins and read enables of the program RAMs
     - the reset of the table RAM
   * - ``mns_stage``
     - ``i_ahead`` to the read address and enable of the key extractor,
       key mask and segment overlays, ``i_hv`` and ``i_side`` to the write
       data of the vector delay RAM, and ``i_rst_n`` to every table RAM
     - ``i_ahead``, which now arrives three cycles before the vector
       instead of two, so the overlays are read in the same cycle as
       before. The vector and sideband before the delay RAM. The reset of
       the table RAMs. The stage latency stays 10 cycles
   * - ``mns_deparser``
     - ``i_ahead`` to the read address and enable of the program RAM, and
       ``i_rst_n`` to its pins
     - ``i_ahead``, three cycles before the vector as at a stage, and the
       reset of the table RAM
   * - ``mns_cfg``, ``mns_nic_port``, ``mns_switch_port``
     - none
     -

The table RAM (``mns_ecc_ram``) gates its init sweep and scrub accesses
with a registered copy of the reset, so its sweep starts one cycle later
and every unit's ``o_init_done`` rises one cycle later than before. The
parser sends ``ahead_t`` to stage 0 ten cycles after it came in instead of
eleven, so that every stage and the deparser get it ``T_AHEAD_STAGE`` (3)
cycles ahead. The latency from first beat to enqueue does not change.

The header cache sits in ``mns_core`` between the parser and the deparser
and is not a unit of its own. Its read enable and slot are the deparser's
``i_side`` passed through, so in the core a flop of the last stage drives
them with no logic between. It is not laid out alone, and the check does
not cover it.

Blocks and sizes
----------------

A block of up to about 40,000 cells is laid out whole, at full size.
Larger units are laid out at reduced sizes. ``PNR_SMALL=1`` defines
``MNS_LAYOUT_SMALL`` for the flow, and ``mns_pkg`` then sets
``LAYOUT_SMALL``, which the packages read. The reduced sizes cut the
modules, the buffer cells, the header vector containers, the parse steps
and the larger tables, the match tables of the stage among them. Bus widths, the pipeline depth and the mapping of
RAMs to macros are the same as in the full build, although a RAM with
fewer rows takes fewer macro tiles. The bank free lists of the buffer (256
rows of 8 bits at the reduced sizes) fall under the wrapper's flop limit,
so they are built with its forced-macro option and stay on
``fakeregfile_128x64`` tiles as at full size. The buffer keeps 256 rows
per bank because the wrapper would map 128 rows of 2,048 bits to
``fakeram7_64x21`` tiles instead of ``fakeram7_256x256``. The full build
never defines ``MNS_LAYOUT_SMALL``. The whole tops are also built at the
reduced sizes (builds ``nic_small`` and ``switch_small`` of ``make lint``
and ``make elab``), so you can simulate the block and its unit netlists
there. Every size that the reduced build changes is listed below, and
every size not listed is the same at both.

.. list-table::
   :header-rows: 1
   :widths: 40 18 21 21

   * - size
     - package
     - full size
     - reduced size
   * - tenant modules (``N_TENANTS``)
     - ``mns_pkg``
     - 32
     - 2
   * - modules with the operator module (``N_MODULES``), and the operator
       module ID (``OPERATOR_MODULE``)
     - ``mns_pkg``
     - 33, module 32
     - 3, module 2
   * - rows of each of the four buffer banks (``BANK_ROWS``)
     - ``mns_pkg``
     - 2,048
     - 256
   * - buffer cells (``N_CELLS``), and the buffer quota after reset
     - ``mns_pkg``
     - 8,192
     - 1,024
   * - cell ID width
     - ``mns_pkg``
     - 13 bits
     - 10 bits
   * - 2-byte, 4-byte and 8-byte containers (``N_H``, ``N_W``, ``N_D``)
     - ``mns_pkg``
     - 16, 16, 8
     - 1, 1, 1
   * - metadata words (``N_M``)
     - ``mns_pkg``
     - 8 (M0 to M7)
     - 2 (M0 and M1)
   * - container IDs of the H, W and D containers, and word numbers of the
       key and operand selectors for H, W, D and M
     - ``mns_pkg``, ``mns_stage_pkg``
     - H 0 to 15, W 16 to 31, D 32 to 39, M 40 to 47
     - H 0, W 1, D 2, M 3 and 4
   * - header vector width (``HV_W``)
     - ``mns_pkg``
     - 1,536 bits
     - 176 bits
   * - parse steps (``N_PARSE_STEPS``)
     - ``mns_pkg``
     - 8
     - 2
   * - parse states of a program (``N_STATES``)
     - ``mns_parser_pkg``
     - 16
     - 2
   * - transitions of a program (``N_TRANSITIONS``)
     - ``mns_parser_pkg``
     - 32
     - 4
   * - extracts of a parse state (``N_EXTRACTS``)
     - ``mns_parser_pkg``
     - 8
     - 2
   * - deparser fields (``N_FIELDS``)
     - ``mns_deparser_pkg``
     - 8
     - 2
   * - VNI map entries (``VNI_ENTRIES``)
     - ``mns_ingress_pkg``
     - 64
     - 4
   * - policers, buffer quotas, module enables and DWRR queues of each
       output (one per module)
     - ``mns_pkg``
     - 33
     - 3
   * - overlay rows of the parser, deparser, key extractor, key mask and
       segment tables (``OVERLAY_ROWS``, two banks per module)
     - ``mns_stage_pkg``
     - 66
     - 6
   * - VLIW rows of a stage (``VLIW_ROWS``)
     - ``mns_stage_pkg``
     - 1,056
     - 96
   * - exact buckets of each of the two ways (``BUCKETS``)
     - ``mns_stage_pkg``
     - 1,024
     - 256
   * - slots of a bucket (``SLOTS``)
     - ``mns_stage_pkg``
     - 4
     - 2
   * - exact entries of a stage
     - ``mns_stage_pkg``
     - 8,192
     - 1,024
   * - stash entries (``STASH_DEPTH``)
     - ``mns_stage_pkg``
     - 16
     - 2
   * - ternary entries (``TERNARY_DEPTH``)
     - ``mns_stage_pkg``
     - 256
     - 4
   * - action rows (``ACTION_ROWS``), and the first stash and first ternary
       action row
     - ``mns_stage_pkg``
     - 8,464, 8,192, 8,208
     - 1,030, 1,024, 1,026
   * - words of each stateful array (``STATEFUL_ROWS``)
     - ``mns_stage_pkg``
     - 32,768
     - 1,024

A management record is checked against the depths of the reduced tables,
and the register ranges that hold one bit or one counter block per module
shrink with the modules. A record outside these limits is malformed with
the same cause as at full size, and an access to an unmapped offset gets
``SLVERR``. The register map itself, the record format and every field
width are the same at both sizes.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - record field or register range
     - full size
     - reduced size
   * - module of a record, above it the record is malformed
     - 0 to 32
     - 0 to 2
   * - index of a VNI map record
     - 0 to 63
     - 0 to 3
   * - index of a parser state record
     - 0 to 15
     - 0 to 1
   * - index of a parser transition record
     - 0 to 31
     - 0 to 3
   * - index of an exact bucket row record (way in ``index / BUCKETS``)
     - 0 to 2,047
     - 0 to 511
   * - index of a stash entry record
     - 0 to 15
     - 0 to 1
   * - index of a ternary entry record
     - 0 to 255
     - 0 to 3
   * - index of an action row record
     - 0 to 8,463
     - 0 to 1,029
   * - index of a stateful word record (ALU in bit 15, word in 14:0)
     - word 0 to 32,767
     - word 0 to 1,023
   * - ``COMMIT_DONE``, ``ECC_DOUBLE``, ``ACTIVE_BANK``, ``DROP_MODE`` and
       ``COMMIT_PENDING``, bits of the ``_LO`` register
     - 31:0, module 32 in bit 0 of ``_HI``
     - 2:0, ``_HI`` reads zero and ignores writes
   * - counters (``0x1000 + m * 0x100 + index * 8``)
     - 0x1000 to 0x30D7
     - 0x1000 to 0x12D7, offsets 0x1300 to 0x30D7 are unmapped
   * - rows walked by the scrubber in the overlay classes (parser,
       deparser, key extractor, key mask, segment)
     - 66
     - 6
   * - rows walked in the VLIW, bucket and action classes
     - 1,056, 2,048, 8,464
     - 96, 512, 1,030
   * - words walked in each stateful array
     - 32,768
     - 1,024

Rows that hold one field per container, extract, deparser field or slot
lose the fields of the missing ones, and the segment entry narrows its base
and count fields with the tables. Every other field keeps its width and
order, so it moves down by the bits left out below it. The 32-bit selectors
(``w0_sel``, ``w1_sel``, the operands of the W and M ALUs and the stateful
destination) count the W words and then the M words, as at full size, so
at the reduced sizes 0 is W0, 1 is M0 and 2 is M1. A selector past the last
word reads zero, and a stateful destination past M1 writes nothing.

.. list-table::
   :header-rows: 1
   :widths: 20 12 12 56

   * - row
     - full size
     - reduced size
     - layout at the reduced sizes
   * - segment entry (0x22)
     - 125 bits
     - 103 bits
     - ``exact_base`` 7:0, ``exact_count`` 16:8 (up to 256), ``stash_base``
       17, ``stash_count`` 19:18, ``ternary_base`` 21:20, ``ternary_count``
       24:22, ``default_action`` 28:25, ``sf0_offset`` 43:29, ``sf0_range``
       59:44, ``sf0_container`` 65:60, ``sf1_offset`` 80:66, ``sf1_range``
       96:81, ``sf1_container`` 102:97
   * - VLIW row (0x23)
     - 880 bits
     - 106 bits
     - ALU writing H0 17:0, W0 35:18, D0 53:36, M1 71:54, stateful ALU 0
       88:72, stateful ALU 1 105:89
   * - exact bucket row (0x24)
     - 928 bits
     - 464 bits
     - slot 0 in 231:0, slot 1 in 463:232
   * - parser state row (0x10)
     - 164 bits
     - 74 bits
     - extract 0 in 58:44, extract 1 in 73:59, bits 43:0 as at full size
   * - deparser program (0x30)
     - 637 bits
     - 559 bits
     - field 0 in 545:533, field 1 in 558:546, bits 532:0 as at full size

The module ID stays 6 bits wide, so the operator module is module 2 at the
reduced sizes. A table with one row or bit per module is indexed by the low
``MODULE_INDEX_W`` bits of the ID (2 at the reduced sizes, 6 at full
size), always after the ID has been checked against the operator module.
Cell IDs are 10 bits wide instead of 13. Container IDs stay
6 bits wide, and the state and transition numbers of the parse program keep
their 4-bit and 5-bit fields. The parser keeps its latency of 11 cycles
with two parse steps, because flops delay the walk result to the stage
where the full parser extracts. The parse state and transition rows are
placed on macros at both sizes. With two parse steps the deparser reads
only the low bit of the 3-bit header number of a pop in M1.

In the stage, the key stays 231 bits wide, and every slot, stash entry and
ternary entry holds the whole key, but a bucket row holds two slots instead
of four. The bucket, action, VLIW and stateful RAMs keep their macros with
fewer rows. The key extractor, key mask and segment overlays are built with
the forced-macro option, because their 6 rows fall under the flop limit.
The base and count fields of the segment entry narrow with the tables. The
stateful address stays 15 bits wide. At the reduced sizes a packet address
of 1,024 or more is out of range (``DROP_STATEFUL_RANGE``). The decoder
refuses a stateful record for such a word, and the scrubber stops at word
1,023, so a maintenance slot never carries one.

The cells of each block after the flow's synthesis step were counted with
``make pnr DESIGN=<block> FLIST=<list> PARAMS= PNR_TARGET=synth``, with
``PNR_SMALL=1`` for the reduced sizes. The counts include the macros.

.. list-table::
   :header-rows: 1

   * - block
     - file list
     - cells at full size
     - cells at reduced sizes
   * - ``mns_cfg`` (``PARAMS="N_ECC_SOURCES=11 N_INIT_SOURCES=13"``)
     - ``rtl/nic.f``
     - 27,851, 18 macros
     - not needed
   * - ``mns_nic_port``
     - ``rtl/nic.f``
     - 3,729
     - the same, it holds no sized table
   * - ``mns_switch_port``
     - ``rtl/switch.f``
     - 44,754
     - the same, it holds no sized table
   * - ``mns_ingress``
     - ``rtl/nic.f``
     - 106,564, 32 macros
     - 41,759, 32 macros
   * - ``mns_egress``
     - ``rtl/nic.f``
     - refused by the flow's synthesis on the earlier RTL (see below)
     - 16,251, 24 macros
   * - ``mns_buffer``
     - ``rtl/nic.f``
     - 215,687, 448 macros
     - 59,412, 56 macros
   * - ``mns_parser``
     - ``rtl/nic.f``
     - not counted in the flow (646,380 cells in its timing run)
     - 82,472, 12 macros
   * - ``mns_deparser``
     - ``rtl/nic.f``
     - not counted in the flow (660,041 cells in its timing run)
     - 303,673, 13 macros
   * - ``mns_stage`` (``PARAMS="STAGE_ID=0"``)
     - ``rtl/nic.f``
     - not counted, too large for a shared build machine
     - 79,283, 89 macros

The counts above were taken on earlier RTL. On the RTL of release 1.0 the
flow's synthesis gives 80,153 cells for the parser and 323,181 for the
deparser (``make netlist-test UNIT=... SMALL=1``) and 80,724 for the stage
(``make pnr ... PNR_TARGET=grt``, see Global-route figures). The egress
count is from the RTL of ``86543ed``, after the cell reader and output
streams moved from the egress to the landing unit. Before that move the
egress held 52,525 cells and 61 macros at the reduced sizes. The units
above 40,000 cells were not counted again on that RTL, because such a
synthesis needs the machine's heavy slot.

The ingress comes to about 40,000 cells at the reduced sizes, 1,759 above.
The switch port stage and the buffer stay above 40,000 cells,
because most of their logic is on the 1,024-bit words and 2,048-bit cells,
which the reduced sizes keep. The parser and the deparser stay above it
for the header window (below). The table gives the submodules that carry
those paths, each counted alone with
``make pnr DESIGN=<submodule> FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_TARGET=synth``.
A submodule counted alone keeps logic that the block's synthesis can
remove through its ports, so a count can be larger than the submodule's
share of the block.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - submodule
     - wide path
     - cells at reduced sizes
   * - ``mns_buffer_cell_store``
     - steering of three 2,048-bit writers onto four banks, the registers
       of every bank access, and the bank read select
     - 33,044, 32 macros (of 59,412 for ``mns_buffer`` on the earlier RTL)
   * - ``mns_buffer_payload_writer``
     - 1,024-bit word register, byte mask and half-cell register
     - 9,985
   * - ``mns_buffer_header_writer``
     - 2,560-bit header register and byte mask
     - 8,410
   * - ``mns_buffer_reader``
     - 2,048-bit read data path of the two read ports
     - 2,358, 8 macros
   * - ``mns_ingress_frame``
     - byte mask of the 1,024-bit word and the first two words of a frame,
       which form the 2,048-bit header window
     - 10,660 (of 41,759 for ``mns_ingress``)

None of these paths depends on the modules, the cells or a table depth, so
no reduced size cuts them further.

The parser and the deparser work on the whole 2,048-bit header window, and
the reduced sizes keep the window and both latencies. In the parser, 20,480
of its 24,930 flops hold the window for the 10 cycles up to the header
cache write, each byte of an extracted container is a 256-to-1 byte select
from the window (14 bytes with one container of each size), and each parse
step selects its lookahead and length bytes from the window. The deparser
holds 36,473 flops. Most of its logic is in the editor, which shifts the
window by up to 255 bytes for a pop and the 320-byte header by up to 64
bytes for a push, and in the checksum unit, which builds two prefix sums
over the 128 words of the window. Mapped alone to ASAP7 cells with Yosys
by hand, at the reduced sizes, the editor took about 111,000 cells and the
checksum unit about 109,000. Neither part shrinks with the containers, the
steps or the tables. Both counts were taken with
``PNR_CORES=2``, the parser in 3.4 minutes and the deparser in 17 minutes,
with at most 0.5 GB and 1.5 GB of memory.

The ingress and buffer were counted again after the containers were cut,
which narrows the sideband (``hv_side_t``) from 193 bits to 116. The
ingress count is 74 cells below the one before the cut. The buffer count
is unchanged, because the buffer reads only the module and descriptor
fields of the sideband.

The stage was counted with
``make pnr DESIGN=mns_stage FLIST=rtl/nic.f PARAMS="STAGE_ID=0" PNR_SMALL=1 PNR_TARGET=synth PNR_CORES=2``
in 3.4 minutes with at most 0.5 GB of memory. Its 89 macros are 77
``fakeregfile_128x64`` (bucket, action, VLIW and stateful RAMs) and 12
``fakeregfile_32x46`` (the three overlays), and 12,819 of its cells are
flops. The vector delay RAM (8 rows of 292 bits) falls under the
wrapper's flop limit at the reduced sizes and is built from flops. The
eight stages differ only in ``STAGE_ID``, which is compared with the stage
field of the configuration, scrub and maintenance buses and sets the RAM
number of the ECC event, so stage 0 stands for all of them. The table
below splits the stage by unit. It comes from a Yosys synthesis run by
hand with the hierarchy kept (``read_slang --keep-hierarchy``, ``synth``,
then the same ASAP7 mapping as ``make synth``). It counts 69,078 cells.
The flow counts 10,205 more, of which 6,227 are buffers and the rest come
from its own ABC script.

.. list-table::
   :header-rows: 1

   * - part of ``mns_stage`` at reduced sizes
     - cells
     - share
   * - exact match (bucket SECDED, slot compare, hashes)
     - 17,791
     - 26%
   * - ternary match (4 entries) and stash (2 entries)
     - 10,271
     - 15%
   * - vector delay RAM (flops)
     - 10,936
     - 16%
   * - overlays, action RAM, stateful ALUs, stateful range check
     - 16,203
     - 23%
   * - container ALUs and vector update (4 ALUs)
     - 5,037
     - 7%
   * - operand crossbar (8 ALU operands and 2 stateful operands)
     - 2,628
     - 4%
   * - VLIW RAM (106-bit rows with SECDED)
     - 1,476
     - 2%
   * - key extractor
     - 1,317
     - 2%
   * - packet state, configuration, scrub
     - 3,419
     - 5%

The crossbar, the ALUs, the VLIW rows and the key extractor grow with the
container counts of ``mns_pkg`` (``N_H``, ``N_W``, ``N_D`` and ``N_M``).
With the full containers the same hand synthesis gave 171,030 cells for
these four parts, and with the reduced ones they take 10,458. The stage
stays above 40,000 cells. The largest parts left are the exact, stash and
ternary logic (28,062 cells), because every slot and entry holds the whole
231-bit key, which the reduced sizes keep, and the vector delay RAM.

Every container selection of the stage is decoded from the container
counts, so a stage at the reduced sizes addresses only the containers
that its vector holds. The configuration fields keep their full-size
widths (the 6-bit word index of the predicate and the segment entry, the
4-bit, 5-bit and 3-bit selectors of the key extractor row, the 5-bit
stateful ``dst`` and the operands). The numbering closes up with the
counts. At the reduced sizes the word index numbers H0, W0 and D0 as 0, 1
and 2 and M0 and M1 as 3 and 4, and a 32-bit selector, operand or ``dst``
numbers W0 as 0 and M0 and M1 as 1 and 2. A larger number reads zero or
writes nothing, and a ``dst`` naming M0 writes nothing at both sizes. At
full size the decode was checked equal to the one before the change with
a Yosys SAT miter of ``mns_stage_key``, ``mns_stage_alu_array`` and
``mns_stage_range``, run by hand.

On the RTL before the landing unit, the full-size egress stopped in the
flow's synthesis, because Yosys inferred its per-queue state arrays (33 queues, rounded up to 64 rows of up to 108
bits) as memories of up to 6,912 bits, over the flow's
``SYNTH_MEMORY_MAX_BITS`` of 4,096. At the reduced sizes those arrays have
4 rows. The full-size egress of today's RTL has not been run through the
flow.

Results
-------

The blocks are laid out one at a time, each from a clean work folder, and
their figures come from ``make pnr-report``. Every slack below is from the
final database with the extracted SPEF.

.. list-table::
   :header-rows: 1

   * - block, sizes
     - cells, instances after layout
     - area, utilization
     - unrouted nets, DRC
     - setup WC, BC
     - hold BC, WC
     - run
   * - ``mns_cfg``, full
     - 27,851, 41,076
     - 9,903 um\ :sup:`2`, 45%
     - 0 of 39,888, 0
     - +701.4 ps, +1,118.4 ps
     - +31.1 ps, +93.7 ps
     - 9,827 s at 6 threads, 15.5 GB
   * - ``mns_nic_port``, full, ``CORE_UTILIZATION=15``
     - 3,729, 6,585
     - 820 um\ :sup:`2`, 20%
     - 0 of 6,977, 0
     - +762.8 ps, +1,046.2 ps
     - +52.0 ps, +104.1 ps
     - 1,432 s at 2 threads, 3.5 GB
   * - ``mns_switch_port``, full
     - 44,754, 48,897
     - 7,020 um\ :sup:`2`, 43%
     - 0 of 47,492, 0
     - +845.9 ps, +1,094.8 ps
     - +49.8 ps, +101.7 ps
     - 3,821 s at 6 threads, 16.0 GB
   * - ``mns_ingress``, reduced
     - 41,833, 62,590
     - 17,706 um\ :sup:`2`, 44%
     - 0 of 60,271, 0
     - +396.2 ps, +1,028.2 ps
     - +31.5 ps, +96.5 ps
     - 6,680 s at 6 threads, detailed routing at 5, 23.4 GB

The switch port stage holds no macro, and the hold repair of global
routing found no violation, so its global routing took under 10 minutes and its detailed routing 44 (9,359
violations after the first pass, 890, 257, 3 and none after the fifth).
The ingress has 32 macros, and the hold repair of its global routing
inserted 600 hold buffers for 177 endpoints in 17 minutes. Its detailed
routing took 72 minutes at 5 threads (13,197 violations after the first
pass, 1,622, 755, 57, 5, 5 and none after the seventh) and reached
23.4 GB, of which 0.3 GB went to a swap file added to the 24 GiB machine
for the run. A first detailed routing run at 6 threads was stopped by the
kernel at 17.9 GB while other builds ran beside it, and the flow was started
again from its global routing result. The ingress was laid out before the
header-vector containers were cut, so its sideband is 193 bits wide instead
of 116, and it has 41,833 cells against 41,759 at today's reduced sizes.

The NIC port stage needs ``CORE_UTILIZATION=15``, because its 2,198 pins
need a die perimeter of 211 um, and the first attempt at 40% stopped in pin
placement.

The configuration controller was laid out at full size on an earlier RTL,
before the egress pipeline raised its ECC and init sources to 17 and 20 and
before the ECC drop counts moved into flops, with
``make pnr DESIGN=mns_cfg FLIST=rtl/nic.f PARAMS="N_ECC_SOURCES=11 N_INIT_SOURCES=13" PNR_CORES=6``.
Its figures in detail:

.. list-table::
   :header-rows: 1
   :widths: 44 20 36

   * - figure of ``mns_cfg``
     - target
     - measured
   * - cells after synthesis
     - about 40,000 or fewer
     - 27,851, of them 5,583 flops and 18 macros (10
       ``fakeregfile_128x64``, 8 ``fakeregfile_64x64``)
   * - instances after layout, area
     -
     - 41,076, 9,903 um\ :sup:`2` of cells and macros, 45% of the core
   * - unrouted nets
     - none
     - 0 of 39,888
   * - router DRC violations
     - none
     - 0 (10,818 after the first pass of detailed routing, 49 after the
       fourth)
   * - worst setup slack, slow and fast corner, extracted parasitics
     - not negative at either corner
     - +701.4 ps and +1,118.4 ps
   * - worst hold slack, slow and fast corner, extracted parasitics
     - not negative at either corner
     - +93.7 ps and +31.1 ps
   * - global routing estimate, both corners
     -
     - setup +638.2 ps, hold +37.5 ps, with 447 hold buffers for the
       50 ps margin
   * - run time, 6 threads
     -
     - 9,827 s in all: 1 minute synthesis, 2 floorplan and macro
       placement, 24 placement, 3 clock tree, 51 global routing (22 of
       them hold repair), 79 detailed routing, 4 filling and reports
   * - peak memory
     -
     - 1.4 GB through global routing, 15.5 GB in detailed routing

The configuration controller needs a hold margin. Clock tree synthesis
builds the macro clock tree apart from the flop tree, and one leaf buffer
drives four counter RAM macros over a long wire, so the macro clock arrives
up to about 155 ps after the launching flop's clock. The hold repair of the
global routing stage closes hold against its own estimate, and the
incremental reroute after it moved the slack into the write data pins of
those macros by up to 23 ps (-23.3 ps on 25 endpoints in an earlier run
without a margin). Hold is therefore repaired to 50 ps
(``HOLD_SLACK_MARGIN``), which took 447 hold buffers and 22 minutes in the
global routing stage of the run above.

Today's configuration controller (``PARAMS="N_ECC_SOURCES=17
N_INIT_SOURCES=20"``) has 58,955 cells after the flow's synthesis at full
size (commit ``9faa7f9``, whose full-size netlist is today's) and 71,263
at the reduced sizes (``PNR_SMALL=1 PNR_TARGET=synth``, commit
``755d3c7``), where the counter RAMs fall below the macro limit and are
built of flops. It is not
routed. Two runs at full size stopped:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - run
     - last finished step and its figures
   * - ``CORE_UTILIZATION`` 40 (the default), 6 threads
     - clock tree synthesis: 75,931 instances, setup +249.8 ps and hold
       +50.0 ps with placement parasitics, 11,500 hold buffers. Global
       routing then ended with congestion (total overflow 56, at most 3
       on one layer) after 22 minutes, at 1.8 GB
   * - ``CORE_UTILIZATION=30``, 7 threads
     - detailed placement. Clock tree synthesis stopped when the hold
       repair reached its buffer limit after 13,097 buffers, with -71.1 ps
       left on the ECC event registers of ``u_irq``, which take their
       inputs straight from the ports

A third attempt, with the block split by submodule as the 40,000-cell
rule asks, was not made.

Layout by submodule
-------------------

The buffer, stage, parser and deparser stay above 40,000 cells at the
reduced sizes, so they are laid out one block at a time, where a block is
one submodule or a group of small submodules. The egress scheduler and
launch (``mns_egress``) holds 16,251 cells at the reduced sizes since its
cell reader and output streams moved to the landing unit, so it is laid
out whole. Each block is laid out alone, at the reduced sizes, with the
same config and SDC as a whole unit and with the parameters that its unit
gives the instance. Give each block its own work folder:

.. code-block:: sh

   make pnr DESIGN=mns_stage_table_group FLIST=syn/orfs/groups/groups.f PARAMS= PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_stage_table_group
   make pnr-report DESIGN=mns_stage_table_group PNR_WORK=$PWD/build/pnr/mns_stage_table_group

A submodule with several equal instances (the two stateful ALUs of the
stage, the four free lists of the buffer) is laid out once.

Small blocks are laid out together in one run, through a group wrapper
that only instantiates them and brings every port of each out to its own
top-level port, with the name of the member as a prefix
(``i_stash_key`` for ``i_key`` of the stash). The wrappers and their file
list are kept in ``syn/orfs/groups``, apart from ``rtl``, because the
groups exist only for layout and are no part of either build. A wrapper
takes the parameters that the unit gives its members. ``make lint-format``
checks the wrappers, and they were linted by hand with Verilator ``-Wall``
and slang at both sizes, and at the reduced sizes with ``EGRESS=1``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - group
     - members
   * - ``mns_stage_layout_group``
     - scrub sequencer, stateful range check, stash, operand crossbar
   * - ``mns_stage_lookup_group``
     - key extractor, ternary match, configuration decoder
   * - ``mns_stage_table_group``
     - key extractor, key mask and segment overlays, action RAM, one
       stateful ALU, vector delay RAM
   * - ``mns_buffer_write_group``
     - payload writer, header writer, bank arbiter, one bank free list
   * - ``mns_buffer_read_group``
     - cell reader, release path, admission
   * - ``mns_parser_walk_group``
     - program RAMs and both parse steps of the reduced sizes

The egress pipeline instantiates the parser, four stages and the deparser
a second time with ``EGRESS=1``. At the reduced sizes its stage tables have
the same depths as those of the ingress stages, but ``EGRESS`` changes the
configuration decoder, scrub sequencer and overlays, the 13-bit egress
stateful address changes the range check and the stateful ALU, and
``EGRESS`` changes the program RAMs and the module bodies of the parser
and the deparser. Each block that holds one of these is laid out a second
time in egress mode. Every other block is the same module with the same
parameters in both pipelines, so one layout stands for both. ``EGRESS``
also keeps actions from writing M3 and M4 in the ALU array, but the
reduced sizes hold no M3 or M4, so the ALU array synthesizes to the same
8,764 cells in both modes.

Plan
~~~~

The table gives every block of the NIC build at the reduced sizes. The
switch build's buffer (``N_PORTS=4``), egress and deparser
(``N_OUTPUTS=4``) take other parameters and are not planned. The
cells, macros and port bits come from the flow's synthesis on the RTL of
``86543ed`` (``make pnr ... PNR_TARGET=synth PNR_CORES=2`` with the block's
``DESIGN``, ``FLIST`` and ``PARAMS``, one block at a time, each in its own
work folder), except where the row says otherwise. Every block took at
most 3 minutes and 0.4 GB of memory, on a machine shared with a full-size
synthesis and other builds at a load of about 5 to 20. A submodule counted
alone keeps logic that the synthesis of its unit removes through the
ports, so the counts of a unit add up to more than the count of the whole
unit in Blocks and sizes.

.. list-table::
   :header-rows: 1
   :widths: 30 12 8 10 10 30

   * - block
     - cells
     - macros
     - port bits
     - ``CORE_UTILIZATION``
     - state
   * - ``mns_egress``, whole
     - 16,251
     - 24
     - 5,672
     - 35
     - not started. The egress of Results and Global-route figures held the
       cell reader and output streams
   * - ``mns_ram_1r1w``, landing RAM ``u_slots`` (``DEPTH=128 WIDTH=2639``)
     - 44
     - 42
     -
     -
     - not started, port bits not counted
   * - ``mns_landing_reader`` (``N_OUTPUTS=1 RETURN_DEPTH=8``)
     - 9,168
     - 
     -
     -
     - not started, port bits not counted
   * - body of ``mns_landing`` (``N_OUTPUTS=1 OUT_BYTES=128``)
     - 3,978
     - 
     -
     -
     - not started, port bits not counted
   * - ``mns_ram_1r1w``, piece store of the NIC stream (``DEPTH=16 WIDTH=2560``)
     - 58
     - 56
     -
     -
     - not started, port bits not counted
   * - ``mns_fifo``, beat FIFO of the NIC stream (``WIDTH=1054 DEPTH=2``)
     - 9,188
     - 
     -
     -
     - not started, port bits not counted
   * - ``mns_fifo``, header tag FIFO of the NIC stream (``WIDTH=31 DEPTH=8``)
     - 1,400
     - 
     -
     -
     - not started, port bits not counted
   * - ``mns_fifo``, cell tag FIFO of the NIC stream (``WIDTH=10 DEPTH=8``)
     - 515
     - 
     -
     -
     - not started, port bits not counted
   * - body of ``mns_landing_stream`` (``OUT_BYTES=128 RETURN_DEPTH=8``)
     - 19,147
     - 
     -
     -
     - not started, port bits not counted
   * - ``mns_stage_layout_group``
     - 7,281
     -
     - 1,819
     - 40
     - routed at 7,365 cells, every target met. Its RTL has changed since
   * - ``mns_stage_lookup_group``
     - 10,153
     -
     - 2,996
     - 25
     - routed at 10,156 cells, every target met. Its RTL has changed since
   * - ``mns_stage_table_group``
     - 28,481
     - 47
     - 1,959
     - 40
     - not started
   * - ``mns_stage_exact``
     - 21,961
     - 32
     - 775
     - 40
     - stopped before detailed routing, a listed miss (Results by submodule)
   * - ``mns_stage_alu_array``
     - 8,764
     -
     - 740
     - 40
     - routed at 8,612 cells, every target met. The ALU array has changed
       since
   * - ``mns_stage_vliw``
     - 1,836
     - 2
     - 265
     - 40
     - routed, every target met
   * - body of ``mns_stage`` (``STAGE_ID=0``)
     - 3,153
     -
     - 1,916
     -
     - needs abstract views (below)
   * - ``mns_stage_layout_group``, egress (``STAGE_ID=0 EGRESS=1 STATEFUL_INDEX_W=13``)
     - 7,341
     -
     - 1,815
     - 40
     - not started
   * - ``mns_stage_lookup_group``, egress (``STAGE_ID=0 EGRESS=1``)
     - 10,160
     -
     - 2,996
     - 25
     - not started
   * - ``mns_stage_table_group``, egress (``EGRESS=1 SEGMENT_ROW_W=83 STATEFUL_INDEX_W=13``)
     - 28,051
     - 46
     - 1,915
     - 40
     - not started
   * - body of ``mns_stage``, egress (``STAGE_ID=0 EGRESS=1 EXACT_BUCKETS=256 STASH_ENTRIES=2 TERNARY_ENTRIES=4 STATEFUL_DEPTH=1024``)
     - 3,142
     -
     - 1,916
     -
     - needs abstract views
   * - ``mns_buffer_cell_store``
     - 33,044
     - 32
     - 8,255
     - 40
     - not started
   * - ``mns_buffer_write_group``
     - 19,222
     - 2
     - 10,295
     - 4
     - not started
   * - ``mns_buffer_read_group``
     - 9,834
     - 16
     - 5,563
     - 20
     - not started
   * - body of ``mns_buffer``
     - 222
     -
     - 7,186
     -
     - needs abstract views
   * - ``mns_parser_walk_group``
     - 22,326
     - 12
     - 9,474
     - 6
     - not started
   * - ``mns_parser_extract``
     - 38,164
     -
     - 2,251
     - 40
     - not started
   * - body of ``mns_parser``
     - 25,950
     -
     - 6,006
     -
     - needs abstract views
   * - ``mns_parser_walk_group``, egress (``EGRESS=1``)
     - 21,485
     - 12
     - 9,474
     - 5
     - not started
   * - body of ``mns_parser``, egress (``EGRESS=1``)
     - 25,950
     -
     - 6,006
     -
     - needs abstract views
   * - ``mns_deparser_program``
     - 30,197
     -
     - 1,823
     - 40
     - not started
   * - ``mns_deparser_writeback``
     - 24,035
     -
     - 6,293
     - 10
     - not started
   * - ``mns_deparser_template``
     - 17,775
     -
     - 1,201
     - 40
     - not started
   * - ``mns_deparser_prefix`` (``IN_W=16``)
     - 35,340
     -
     - 5,145
     - 25
     - not started
   * - ``mns_deparser_prefix`` (``IN_W=17``)
     - 37,308
     -
     - 5,273
     - 25
     - not started
   * - body of ``mns_deparser_checksum``
     - 48,795 on the RTL of ``1e16ae9``
     -
     -
     -
     - above 40,000 cells, needs abstract views
   * - ``mns_deparser_editor``
     - 129,781 on the RTL of ``1e16ae9``
     -
     -
     -
     - above 40,000 cells, cannot be split without an RTL change
   * - body of ``mns_deparser`` (``N_OUTPUTS=1``)
     - 4,331
     -
     - 6,479
     -
     - needs abstract views
   * - ``mns_deparser_program``, egress (``EGRESS=1``)
     - 30,017
     -
     - 1,823
     - 40
     - not started
   * - body of ``mns_deparser``, egress (``N_OUTPUTS=1 EGRESS=1``)
     - 4,331
     -
     - 6,479
     -
     - needs abstract views

The landing unit's rows are of the NIC build. The body of the landing output stream
holds the chunk cut and the realignment of the output beats. Counted whole,
the NIC stream holds 51,412 cells, about 21,100 more than its body, its
piece store and its three FIFOs counted apart (30,308). That difference has
not been traced, and it was seen in the same stream when it was part of
the egress.

The landing unit comes to 62,862 cells on the NIC build and 106,693 on the
switch build when synthesized whole. Its blocks stay under 40,000 cells on
both builds: the NIC build needs the landing RAM, the reader, the body and
the five parts of its one stream, and the switch build needs the landing
RAM, the reader, the body and one stream laid out once for its four equal
instances. On the switch build a stream (``OUT_BYTES=32 RETURN_DEPTH=4``)
holds 20,521 cells with 56 macros, the reader (``N_OUTPUTS=4
RETURN_DEPTH=4``) 12,294 and the body with its four event FIFOs 12,050.
The landing counts were taken one at a time at ``PNR_CORES=2`` on a
machine at a load of 17 to 21, each in half a minute to 4 minutes with at
most 0.43 GB. The egress count above was taken before the launch's window
register was added, which puts 9,269 cells in the body of the NIC egress
(14,985 on the switch build) against 821 before.

The blocks are laid out with these commands, one at a time, and each is
read with ``make pnr-report`` with the same ``DESIGN`` and ``PNR_WORK``.
The routed stage blocks whose RTL has changed are laid out again:

.. code-block:: sh

   make pnr DESIGN=mns_egress FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_CORES=4 CORE_UTILIZATION=35 PNR_WORK=$PWD/build/pnr/mns_egress
   make pnr DESIGN=mns_stage_layout_group FLIST=syn/orfs/groups/groups.f PARAMS="STAGE_ID=0" PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_stage_layout_group
   make pnr DESIGN=mns_stage_lookup_group FLIST=syn/orfs/groups/groups.f PARAMS="STAGE_ID=0" PNR_SMALL=1 PNR_CORES=4 CORE_UTILIZATION=25 PNR_WORK=$PWD/build/pnr/mns_stage_lookup_group
   make pnr DESIGN=mns_stage_table_group FLIST=syn/orfs/groups/groups.f PARAMS= PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_stage_table_group
   make pnr DESIGN=mns_stage_exact FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_stage_exact
   make pnr DESIGN=mns_stage_alu_array FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_stage_alu_array
   make pnr DESIGN=mns_stage_layout_group FLIST=syn/orfs/groups/groups.f PARAMS="STAGE_ID=0 EGRESS=1 STATEFUL_INDEX_W=13" PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_stage_layout_group_egress
   make pnr DESIGN=mns_stage_lookup_group FLIST=syn/orfs/groups/groups.f PARAMS="STAGE_ID=0 EGRESS=1" PNR_SMALL=1 PNR_CORES=4 CORE_UTILIZATION=25 PNR_WORK=$PWD/build/pnr/mns_stage_lookup_group_egress
   make pnr DESIGN=mns_stage_table_group FLIST=syn/orfs/groups/groups.f PARAMS="EGRESS=1 SEGMENT_ROW_W=83 STATEFUL_INDEX_W=13" PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_stage_table_group_egress
   make pnr DESIGN=mns_buffer_cell_store FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_buffer_cell_store
   make pnr DESIGN=mns_buffer_write_group FLIST=syn/orfs/groups/groups.f PARAMS= PNR_SMALL=1 PNR_CORES=4 CORE_UTILIZATION=4 PNR_WORK=$PWD/build/pnr/mns_buffer_write_group
   make pnr DESIGN=mns_buffer_read_group FLIST=syn/orfs/groups/groups.f PARAMS= PNR_SMALL=1 PNR_CORES=4 CORE_UTILIZATION=20 PNR_WORK=$PWD/build/pnr/mns_buffer_read_group
   make pnr DESIGN=mns_parser_walk_group FLIST=syn/orfs/groups/groups.f PARAMS= PNR_SMALL=1 PNR_CORES=4 CORE_UTILIZATION=6 PNR_WORK=$PWD/build/pnr/mns_parser_walk_group
   make pnr DESIGN=mns_parser_extract FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_parser_extract
   make pnr DESIGN=mns_parser_walk_group FLIST=syn/orfs/groups/groups.f PARAMS="EGRESS=1" PNR_SMALL=1 PNR_CORES=4 CORE_UTILIZATION=5 PNR_WORK=$PWD/build/pnr/mns_parser_walk_group_egress
   make pnr DESIGN=mns_deparser_program FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_deparser_program
   make pnr DESIGN=mns_deparser_writeback FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_CORES=4 CORE_UTILIZATION=10 PNR_WORK=$PWD/build/pnr/mns_deparser_writeback
   make pnr DESIGN=mns_deparser_template FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_deparser_template
   make pnr DESIGN=mns_deparser_prefix FLIST=rtl/nic.f PARAMS="IN_W=16" PNR_SMALL=1 PNR_CORES=4 CORE_UTILIZATION=25 PNR_WORK=$PWD/build/pnr/mns_deparser_prefix16
   make pnr DESIGN=mns_deparser_prefix FLIST=rtl/nic.f PARAMS="IN_W=17" PNR_SMALL=1 PNR_CORES=4 CORE_UTILIZATION=25 PNR_WORK=$PWD/build/pnr/mns_deparser_prefix17
   make pnr DESIGN=mns_deparser_program FLIST=rtl/nic.f PARAMS="EGRESS=1" PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_deparser_program_egress

The VLIW RAM, whose count has not changed, has its command under Results
by submodule. The exact match unit is listed with the config's hold
margin, which stopped its first run in clock tree synthesis (Results by
submodule), because the plan does not relax a target.

``CORE_UTILIZATION`` is 40 (the config's value) where the cells fill enough
die for the pins, and lower where the port bits need more die edge than the
cells give. The NIC port stage needed about 211 um of die edge for 2,198
pins, about 0.096 um a pin. A block whose cells cover an area A at
utilization U gets a square core of about 4 * sqrt(A / U) of edge, so the
largest utilization that leaves room for its pins is A / (0.024 * pins)\
:sup:`2`, with A the cell area of the flow's synthesis. The table's values
are about three quarters of that bound, rounded down to a multiple of 5, or
to a whole percent below 10, and 40 at most. For example the buffer write
group has 10,295 port bits and 3,736 um\ :sup:`2` of cells, so its pins
need about 990 um of edge and its bound is 6.1%, and at 4% its core has
about 1,220 um. The two routed stage groups keep the values that they were
routed with, 40 for the layout group (bound 51%) and 25 for the lookup
group (bound 33%). These values are computed from the cell area, not
measured, and the die grows with the buffers that the flow adds.

The detailed routing of the blocks laid out so far took about 0.5 GB for
every 1,000 cells (3.6 GB for the ALU array, 13.0 GB for the exact match
unit when the kernel stopped it at 90% of the first pass, 15.5 GB for the
configuration controller and 23.4 GB for the ingress at 41,833 cells).
By that rate the cell store, the prefix units, the parser's extractor and
the deparser program RAM (30,197 to 38,164 cells) need about 15 to 19 GB,
so each of them must run alone on a build machine with nothing else large
beside it. These figures are computed from the earlier runs, not measured.

Inputs at macro pins
~~~~~~~~~~~~~~~~~~~~

A submodule's inputs come from flops of its unit, so the rule of Ports and
macros holds in the unit, but a block laid out alone is timed with the
SDC's 300 ps minimum input delay at every input. An input that reaches a
macro pin without a flop must then meet hold against the late macro clock
after clock tree synthesis, which the hold repair of the flow can fix on a
few paths (137 hold buffers for the 104 endpoints of the VLIW RAM) but
not on thousands (2,912 write data pins of the whole egress of the earlier
RTL). ``syn/macro_inputs.tcl`` was run by hand on each block with macros
at the reduced sizes (``TOP``, ``FLIST``, ``PARAMS`` and
``DEFINES=-DMNS_LAYOUT_SMALL`` set as in ``syn/macro_inputs.sh``):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - block
     - inputs that reach macro pins without a flop
   * - ``mns_egress``, ``mns_buffer_cell_store``
     - none. The cell store registers every access before its bank RAMs
   * - ``mns_stage_overlay``
     - ``i_ahead`` to the read enable and address, and the write inputs to
       the write pins, of all three overlays
   * - ``mns_stage_action``, ``mns_stage_vliw``
     - the read and write inputs to every pin of the RAM
   * - ``mns_stage_stateful``
     - ``i_read_en`` and ``i_read_addr`` to the read enable and address
   * - ``mns_stage_exact``
     - the key, live, base and count to the read pins and the write inputs
       to the write pins of both ways
   * - ``mns_buffer_reader``, ``mns_buffer_release``
     - the link write (``i_link_valid``, ``i_link_addr``, ``i_link_data``)
       to the write pins of the link RAM
   * - ``mns_buffer_free_list``
     - the sweep, take and put inputs to the write pins and read enable of
       the ring
   * - ``mns_parser_program``
     - ``i_read`` to the read enable and address of every program RAM
   * - ``mns_deparser_program``
     - none, its RAM is built from flops at the reduced sizes

None of these is fed from a 2,048-bit port, as the whole egress was. The
widest are the write data of the exact match unit (474-bit rows, two tiles
deep in each way, about 1,900 macro data pins) and of the action RAM
(141-bit rows, nine tiles deep, about 1,270 pins), computed from the row
widths and tile counts. The VLIW RAM's hold repair closed 104 endpoints,
and the whole egress's could not close 2,912. Whether the hold repair
closes each of these blocks is known only after its layout.

Bodies and oversized blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The logic in the module body of each unit, and of the deparser's checksum
unit, belongs to no submodule. It is to be laid out as that module's own
top, with every submodule a blackbox read from the abstract view (LEF and
a timing model at each corner) that the flow writes of a finished block
(the flow's ``generate_abstract`` target). A group wrapper cannot hold this
logic, because a wrapper only instantiates and connects, and its paths end
on the pins of the submodules, so they can only be timed against their
abstracts. This is not set up. The config reads no abstracts yet, and the
top of a unit can be laid out only after all of its submodules are. The
body counts come from the flow's synthesis with the submodules as
blackboxes, for example:

.. code-block:: sh

   make pnr DESIGN=mns_buffer FLIST=rtl/nic.f PARAMS="N_PORTS=1" PNR_SMALL=1 PNR_TARGET=synth \
     SYNTH_BLACKBOXES="mns_buffer_free_list mns_buffer_bank_arbiter mns_buffer_cell_store mns_buffer_payload_writer mns_buffer_header_writer mns_buffer_reader mns_buffer_release mns_buffer_admission"

Synthesis writes its statistics (``synth_stat.txt``), and the blackbox
instances are not counted. The flow then stops with an error when OpenROAD
reads the netlist with its blackbox instances (``STA-0171``). The stage
body was counted with every submodule and the delay RAM (``mns_ram_1r1w``)
as blackboxes, the parser body with its program, steps and extractor, and
the deparser body with its program, write-back, checksum, template and
editor.

Two blocks of the deparser stay above 40,000 cells. The editor holds its
pop and push shifters in its own module body, with no submodule, so it
cannot be split without an RTL change. The body of the checksum unit,
outside its two prefix units, holds 48,795 cells. Neither was counted
again, because a synthesis above 40,000 cells needs the machine's heavy
slot, and their counts are from the RTL of ``1e16ae9``. The parser's header
cache is instantiated in ``mns_core``, not in the parser, so it is not
planned.

The blocks are laid out one at a time, the egress first, then the stage
blocks, the buffer, the parser and the deparser. A block that has no
reset testbench under ``dv/netlist`` has no reset or no control output
(see Netlist out of reset).

Results by submodule
~~~~~~~~~~~~~~~~~~~~

Each block was laid out from a clean work folder on the RTL of
``1e16ae9``, at 4 threads, on a build machine shared with simulations,
proofs and elaborations at a load of 4 to 22 on 8 cores. A routed block's
figures come from ``make pnr-report`` with extracted wires at both
corners. A block that stopped is given with its last finished step and
the figures of that step. The run time is the wall time of the flow
steps, and the peak is the largest resident memory of one process, both
from ``/usr/bin/time -v``. The rows are grouped by unit. No block of the
buffer, parser, deparser, egress or landing unit has been started.

.. list-table:: Stage blocks
   :header-rows: 1
   :widths: 15 15 12 11 11 12 12 12

   * - block, ``PARAMS``
     - last finished step
     - cells after synthesis, instances
     - area, utilization
     - unrouted nets, router DRC
     - setup WC (BC)
     - hold BC (WC)
     - run time, peak memory
   * - ``mns_stage_layout_group`` (scrub, range check, stash, crossbar),
       ``STAGE_ID=0``
     - routed and extracted, every target met
     - 7,365, 9,064
     - 1,114 um\ :sup:`2`, 46%
     - 0 of 9,817, 0
     - +1,043.7 ps (+1,500.2 ps)
     - +51.8 ps (+103.0 ps)
     - 28.4 minutes, 3.9 GB in detailed routing
   * - ``mns_stage_exact``, ``HOLD_SLACK_MARGIN=-1000``
     - global routing (``5_1_grt``). Detailed routing stopped (below).
       Global-route figures
     - 21,961 (32 macros), 28,140
     - 12,512 um\ :sup:`2`, 41%
     - 0 of 28,374 without a global route, not detail-routed
     - +0.9 ps (+843.8 ps)
     - -6.7 ps (-58.4 ps), hold not repaired
     - 12 minutes through global routing, 1.3 GB. 13.0 GB in detailed
       routing
   * - ``mns_stage_lookup_group`` (key extractor, ternary match,
       configuration decoder), ``STAGE_ID=0``, ``CORE_UTILIZATION=25``
     - routed and extracted, every target met
     - 10,156, 13,083
     - 1,941 um\ :sup:`2`, 29%
     - 0 of 13,597, 0
     - +1,122.0 ps (+1,543.4 ps)
     - +51.9 ps (+100.8 ps)
     - 46.2 minutes after a synthesis of 0.6 minutes, 6.2 GB in
       detailed routing
   * - ``mns_stage_alu_array``
     - routed and extracted, every target met
     - 8,612, 8,294
     - 864 um\ :sup:`2`, 40%
     - 0 of 8,409, 0
     - +1,023.0 ps (+1,466.3 ps)
     - +112.2 ps (+195.1 ps)
     - 17.0 minutes after a synthesis of 0.3 minutes, 3.6 GB in
       detailed routing
   * - ``mns_stage_vliw``
     - routed and extracted, every target met
     - 1,836 (2 macros), 2,684
     - 862 um\ :sup:`2`, 43%
     - 0 of 2,571, 0
     - +685.3 ps (+1,188.4 ps)
     - +46.2 ps (+106.5 ps)
     - 7.9 minutes after a synthesis of 0.3 minutes, 2.5 GB in
       detailed routing

The blocks were run with these commands, and their figures read with
``make pnr-report`` (with ``PNR_TARGET=grt`` for a block stopped after
global routing):

.. code-block:: sh

   make pnr DESIGN=mns_stage_layout_group FLIST=syn/orfs/groups/groups.f PARAMS="STAGE_ID=0" PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_stage_layout_group
   make pnr DESIGN=mns_stage_exact FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_stage_exact HOLD_SLACK_MARGIN=-1000
   make pnr DESIGN=mns_stage_lookup_group FLIST=syn/orfs/groups/groups.f PARAMS="STAGE_ID=0" PNR_SMALL=1 PNR_CORES=4 CORE_UTILIZATION=25 PNR_WORK=$PWD/build/pnr/mns_stage_lookup_group
   make pnr DESIGN=mns_stage_alu_array FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_stage_alu_array
   make pnr DESIGN=mns_stage_vliw FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_stage_vliw
   make pnr-report DESIGN=mns_stage_layout_group PNR_WORK=$PWD/build/pnr/mns_stage_layout_group

The stage layout group needed 6 hold buffers for 3 endpoints in clock
tree synthesis and none in global routing. Its detailed routing took 21
minutes (2,377 violations after the first pass, 363, 283, 5, 1, 1 and
none after the seventh). The lookup group needed 10 hold buffers for 5
endpoints in clock tree synthesis and none in global routing, and its pins
were placed on the die of ``CORE_UTILIZATION=25``. Its detailed routing
took 32 minutes at a machine load of about 20 (2,641 violations after the
first pass, 315, 158, 4 and none after the fifth). Its synthesis was run
first with ``PNR_TARGET=synth`` in the same work folder, as was the ALU
array's. The ALU array needed no hold buffer. Its detailed routing took
12 minutes at a load of about 5 (2,584 violations after the first pass,
436, 247, 12 and none after the fifth). Its instance count after layout is
below its cell count, because the repair steps removed buffers.
The VLIW RAM, with its two macros, needed 137 hold buffers for 104
endpoints in clock tree synthesis and 18 for 17 endpoints in global
routing. Its hold slack at the fast corner, +46.2 ps, is below the flow's
repair margin of 50 ps but not negative. Its detailed routing took 4
minutes (548 violations after the first pass, 41, 25 and none after the
fourth).

The exact match unit places its 32 bucket RAM macros in rows along the top
and bottom edges of the die. Clock tree synthesis puts leaf buffers of the
macro clock pins in the gaps between them, and ``syn/orfs/legalize.tcl``
now gives the legalization of that step the reach of detailed placement.
The flow log of the step shows the hook sourced and a reach of 18,518
sites and 740 rows (1,000 um and 200 um), and every one of 25,845 cells
was placed, with a largest move of 57.3 um, where the earlier run had
stopped with ``DPL-0036``.

The first run of the exact match unit, with the config's hold margin of
50 ps, then stopped in the hold repair of clock tree synthesis
(``RSZ-0060``, the most buffers it may insert) after 5 minutes of flow
steps at 0.8 GB. Repair counts a path that misses hold at either corner,
and it found 2,364 endpoints below the margin, the worst reported at
-112.7 ps. It inserted 5,626 hold buffers and stopped with ``key_r[79]``
still reported at -59.9 ps. Timed after global routing in the second
run, in which hold was not repaired, the failing endpoints are these:

.. list-table::
   :header-rows: 1
   :widths: 12 48 20 20

   * - corner
     - endpoints
     - start points
     - worst hold slack
   * - WC
     - 231 key register bits (``key_r``), the reset register and a scrub
       request register of the bucket RAM wrappers
     - ``i_key``, ``i_rst_n``, ``i_scrub_en``
     - -58.4 ps
   * - BC
     - 11 write data pins of the bucket RAM macros of way 1
       (``g_way[1].u_bucket.u_ram``)
     - the RAM wrapper's write-back data register (``writeback_data_r``)
     - -6.7 ps

At the slow corner the clock of the key register arrives later than the
300 ps minimum input delay plus the port's wire, so a register loaded
straight from an input port misses hold there. No register can be added
in front of it, because the key register is itself the first flop
after the port. The fix that the flow attempted, hold buffers on more
than 2,000 paths, exceeded its limit. The fast-corner failures start at a
flop inside the block and would be repaired by the flow's hold repair,
which the second run skipped with ``HOLD_SLACK_MARGIN=-1000`` to reach
routing. The worst setup path after global routing, at +0.9 ps, runs from
the RAM wrapper's row select register (``rd_row_r``) through a bucket
macro's read data and the SECDED syndrome to the ``o_scrub_double``
output.

The detailed routing of the second run did not finish. Its first pass was
killed by the kernel at 90% of the pass, 28 minutes into the step, at
13.0 GB, when other builds left 0.8 GB of the machine's memory
available (5,242 violations at 80%). It was started again from the
global-route result at a machine load of about 18, reached 50% of the
first pass in 24 minutes at 10.9 GB, and was stopped so that the lookup
group could run in the time left.

Global-route figures
--------------------

Before they were laid out by submodule, the egress, buffer, stage, parser
and deparser were taken whole through the same flow stopped after global
routing, at the reduced sizes, one block at a time at 4 threads, because
they do not fit detailed routing in the 24 GiB of a build machine at any
reduced size that keeps their bus widths (see Blocks and sizes):

.. code-block:: sh

   make pnr DESIGN=mns_egress FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_CORES=4 PNR_TARGET=grt HOLD_SLACK_MARGIN=-1000
   make pnr DESIGN=mns_buffer FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_CORES=4 PNR_TARGET=grt
   make pnr DESIGN=mns_stage FLIST=rtl/nic.f PARAMS="STAGE_ID=0" PNR_SMALL=1 PNR_CORES=4 PNR_TARGET=grt
   make pnr-report DESIGN=mns_egress PNR_TARGET=grt

These are global-route figures, with wires estimated from the routing
guides, and no block here is detail-routed or extracted. A block that did
not reach the end of global routing is listed with its last finished flow
step and the figures of that step, timed by the slack script with wires
estimated from the placement. The egress row gives setup slack at the slow
corner and hold slack at the fast corner (its hold slack at the slow
corner is given below), and the buffer and stage rows give the flow's
slacks over both corners together. No block here can therefore be judged
on setup and hold at both corners. Run time and peak memory are from
``/usr/bin/time -v`` and the flow's step logs, on a machine shared with two
unit syntheses and other builds at a load of 5 to 30.

.. list-table::
   :header-rows: 1
   :widths: 14 22 12 14 10 10 18

   * - block, sizes
     - last finished step
     - cells after synthesis
     - area, utilization
     - setup WC
     - hold BC
     - run time, peak memory
   * - ``mns_egress``, reduced, ``HOLD_SLACK_MARGIN=-1000``
     - clock tree synthesis (``4_cts``), placement parasitics. Global
       routing ended with congestion (below)
     - 52,525 (61 macros), 59,206 instances
     - 15,979 um\ :sup:`2`, 41%
     - +419.4 ps
     - -180.1 ps
     - 39 minutes of flow steps through clock tree synthesis and 91 of
       global routing, 1.8 GB in global routing
   * - ``mns_buffer``, reduced
     - pin placement (``3_2_place_iop``). Global placement was stopped
       (below). Slacks from the flow's floorplan report, both corners
       together, ideal clock and no wires
     - 59,412 (56 macros)
     - 104,590 um\ :sup:`2`, 40%
     - +527.8 ps
     - +1.9 ps
     - 19 minutes of flow steps, 0.8 GB
   * - ``mns_stage``, reduced, ``STAGE_ID=0``
     - floorplan (``2_1_floorplan``). Macro placement was stopped (below).
       Slacks as for the buffer
     - 80,724 (89 macros)
     - 34,801 um\ :sup:`2`, 40%
     - +579.1 ps
     - +23.6 ps
     - 7 minutes of flow steps, 0.7 GB
   * - ``mns_parser``, reduced
     - not started
     - 82,472 (12 macros), from Blocks and sizes
     -
     -
     -
     -
   * - ``mns_deparser``, reduced
     - not started
     - 303,673 (13 macros), from Blocks and sizes
     -
     -
     -
     -

The egress first stopped in detailed placement, because twelve of its port
buffers were boxed in between macros at the die edge (see
``DETAIL_PLACEMENT_ARGS`` under Flow settings). With the wider reach, the
stock flow then stopped in the hold repair of clock tree synthesis. The
output stream writes ``i_read_data`` into its 45 ``fakeregfile_32x46``
cell macros through the port buffers alone. The macro clock tree spans
the die edge, so the macro clock arrives long after the 300 ps minimum
input delay of the SDC, and 2,912 write data pins failed hold by up to
279.2 ps at the slow corner. The repair inserted 11,842 hold buffers, the
most it may insert, and stopped with the worst pin at -108.9 ps
(``RSZ-0060``). The run in the table skips hold repair with
``HOLD_SLACK_MARGIN=-1000``, so that setup repair, global routing and the
hold slack itself can be measured. Its hold slack is that of the
unrepaired input paths, -279.2 ps at the slow corner and -180.1 ps at the
fast corner. The input delay of the SDC stands for a neighbouring flop
clocked with no insertion delay, which these paths cannot meet in this
block. The egress has since registered ``i_read_data`` before the cell
macros (see Ports and macros), and later its cell reader and output
streams, with those macros, moved to the landing unit. The egress of
today's RTL has not been laid out.

Global routing of the egress ran for 91 minutes, of which 959 s went to
pin access. After its 30 extra iterations the router still had an
overflow of 1,317 (at most 6 horizontal and 12 vertical on one edge, most
of it on M3, M5 and M7) over 60,738 nets and 1,065,296 um of wire, and the
flow stopped with ``GRT-0116`` and wrote ``5_1_grt-failed.odb``. No
global-route slack of the egress exists. Detailed routing of the egress
at 2 threads, which continues from ``5_1_grt.odb``, was not tried for the
same reason.

The buffer was held in global placement while the egress ran, to keep
one layout on the machine at a time. Both were stopped when other builds
left 1.2 GB of memory free, and only the egress was started again, from
its clock tree. The stage, which started in the meantime, was held in
macro placement and not resumed. The parser and the deparser were not
started. The stage counted 80,724 cells in this run, against 79,283 on
the earlier RTL of Blocks and sizes.

Checking a run
--------------

The flow reports the worst slack over both corners together. You get the
figures of a finished block, each corner alone, with

.. code-block:: sh

   make pnr-report DESIGN=mns_cfg PNR_WORK=build/pnr

It first runs ``syn/orfs/corner_slack.tcl`` on the final database
(``6_final.odb``) with its extracted parasitics (``6_final.spef``) and the
SDC. The flow extracts one SPEF, and the script reads it once for each
corner with ``-corner``. Read once without ``-corner``, the SPEF
annotated the slow corner only, and the fast corner was timed with no wire
capacitance at all. That script writes ``6_final_corner_slack.rpt`` to the
block's reports, with the worst setup and hold slack and the total negative
slack at each corner, the count of signal nets of two or more pins that
have no wire, and at each corner the count of those nets that are timed
with wire capacitance. ``syn/orfs/pnr_report.py`` then reads that report, the router's
violation report (``5_route_drc.rpt``) and metrics (``5_2_route.json``),
the synthesis statistics (``synth_stat.txt``), the final report log
(``6_report.log``) and metrics (``6_report.json``), and prints:

.. list-table::
   :header-rows: 1

   * - figure
     - source
     - target
   * - cells after synthesis
     - ``synth_stat.txt``
     - about 40,000 or fewer
   * - instances after layout
     - ``6_report.json``
     -
   * - area and utilization
     - ``report_design_area`` in ``6_report.log``
     -
   * - unrouted nets
     - ``6_final_corner_slack.rpt``
     - 0
   * - router DRC violations
     - ``5_2_route.json``, equal to the count in ``5_route_drc.rpt``
     - 0
   * - worst setup slack at the slow (WC) and fast (BC) corner
     - ``6_final_corner_slack.rpt``
     - not negative
   * - worst hold slack at the slow (WC) and fast (BC) corner
     - ``6_final_corner_slack.rpt``
     - not negative

The script fails on a missing file or figure, a line of the slack report
that it cannot parse, a slack report that was not timed from the extracted
parasitics, a net timed without wires at either corner, or a figure that
misses its target. Each of the four slacks must be present and numeric,
so a slack of ``INF``, which the slack script writes when no path was
timed, fails as an unparsed line. Every figure that misses its target gets
its own line, for example ``FAIL hold worst slack at WC is -58.4 ps``.

The fast-corner figures of the earlier ``mns_cfg``, ``mns_switch_port``
and ``mns_ingress`` in Results were taken before this fix, so their
fast-corner slacks (hold at BC, and setup at BC) were timed without wires.
They have not been timed again, so these blocks cannot be judged on all
four slacks. ``mns_nic_port`` was laid out again with the fix and meets
all four. On ``mns_stage_layout_group`` the fix moved the
hold slack at BC from +51.2 ps to +51.8 ps and the setup slack at BC from
+1,524.8 ps to +1,500.2 ps, and left the slow corner as it was.

A block stopped after global routing (``PNR_TARGET=grt``) is read with the
same target:

.. code-block:: sh

   make pnr-report DESIGN=mns_egress PNR_TARGET=grt

The slack script then times ``5_1_grt.odb`` with wires estimated from its
routing guides (``estimate_parasitics -global_routing``), as the flow's
own global routing step does, and writes ``5_1_grt_corner_slack.rpt``
with the worst slacks of each corner, the count of signal nets that
have no global route and, at each corner, the count of nets timed with
wires. The report is headed as global-route figures and
prints:

.. list-table::
   :header-rows: 1

   * - figure
     - source
   * - cells after synthesis
     - ``synth_stat.txt``
   * - instances after global routing
     - ``5_1_grt.json``
   * - area and utilization
     - the last ``report_design_area`` in ``5_1_grt.log``
   * - nets without a global route
     - ``5_1_grt_corner_slack.rpt``
   * - worst setup and hold slack at WC and at BC, from the routing
       guides
     - ``5_1_grt_corner_slack.rpt``

It fails in the same way on a missing file, figure or line, on a slack
report that was not timed from the routing guides, on a net without a
global route and on a negative slack at either corner. When every figure
is met, it ends by saying that the block is not detail-routed or
extracted, and never prints ``PASS``, because unrouted nets and router
violations are not measured. Without ``PNR_TARGET``, a block stopped after global routing
fails on its missing final database.

The slack script can also time an earlier stage without routing guides,
with wires estimated from the placement, for example after clock tree
synthesis:

.. code-block:: sh

   STAGE=4_cts RESULTS_DIR=build/pnr/results/asap7/mns_cfg/base openroad -no_init -exit syn/orfs/corner_slack.tcl

On the configuration controller after clock tree synthesis it counted
every one of 37,606 nets unrouted, as it must before routing.

Netlist out of reset
--------------------

The synthesized netlist of a block (``1_2_yosys.v`` of its flow run) is
simulated from power-up in Icarus Verilog with the PDK's cell models and
the macro models of ``rtl/common/macros``, so every flop and RAM row
starts unknown. Each block has its own testbench,
``dv/netlist/<block>_reset_tb.v``, which holds the instance, the control
outputs and the idle checks of the block. The clock, the reset sequence,
the per-cycle check and the report are shared in
``dv/netlist/reset_check.vh``, and the NIC and switch port stages share
one body in ``dv/netlist/port_reset_tb.vh``. The check requires the
control outputs to be unknown before the first clock edge, holds reset for
4 cycles with every input idle, and then checks in every cycle that no
control output is unknown. It also checks what an idle block must show at
the end: no valid output, ``o_init_done`` set where the block sweeps its
tables, and for the buffer every cell free. ``dv/netlist/reset_x.sh``
compiles and runs it and fails when the check fails:

.. code-block:: sh

   make netlist-reset DESIGN=mns_egress PNR_WORK=$PWD/build/pnr/mns_egress PNR_SMALL=1

``PNR_SMALL=1`` selects the port widths of a netlist at reduced sizes,
``EGRESS=1`` those of an egress-mode block, and ``NETLIST`` names a netlist
outside the work folder.

A flop that idle inputs reload in every cycle becomes known without any
reset, so a block made only of such flops passes the check even if its
reset is missing. ``NO_RESET=1`` runs a copy of the testbench whose reset
is never asserted (a copy of ``reset_check.vh`` in
``build/netlist/no_reset``) and passes only if the check then fails, which
shows that the check can see the block's reset:

.. code-block:: sh

   make netlist-reset DESIGN=mns_egress PNR_WORK=$PWD/build/pnr/mns_egress PNR_SMALL=1 NO_RESET=1

The stage layout group's testbench therefore looks up its empty stash in
every cycle, because the stash's entry valid bits are the only state of
that group that idle inputs do not reload. A lookup must miss.

The blocks of the plan in Layout by submodule were checked on the netlists
of their flow synthesis (``PNR_TARGET=synth``) on the RTL of ``86543ed``,
with and without ``NO_RESET=1``. A layout run writes the same netlist
(``1_2_yosys.v``), so the check runs unchanged on a laid-out block. In the
table, a member whose control outputs stay known in the copy without reset
is named, because the check cannot see its reset.

.. list-table::
   :header-rows: 1
   :widths: 22 30 10 38

   * - block
     - control outputs checked
     - cycles
     - result, and the copy without reset
   * - ``mns_egress``
     - buffer read valid, credit ready, maintenance ready, launch valids of
       the ahead record and the sideband, ``o_init_done``
     - 500
     - pass. Fails without reset through the read valid and the launch
       valids
   * - ``mns_stage_layout_group``, also egress
     - scrub enables and answer valid, range violations, stash hit and
       violation
     - 2,000
     - pass. Fails without reset through the stash. The scrub sequencer's
       answer register is reloaded from its inputs, so its reset is not
       seen
   * - ``mns_stage_lookup_group``, also egress
     - predicate, ternary hit and violation, table write enables and error
       injects, ``o_init_done``
     - 500
     - pass, ``o_init_done`` 20 cycles after reset. Fails without reset in
       the first 16 cycles, through ``o_init_done``
   * - ``mns_stage_table_group``, also egress
     - scrub answers and their flags of the overlays and the action RAM,
       their ECC event flags, the stateful error flags, the three
       ``o_init_done``
     - 2,000
     - pass, every table swept 128 cycles after reset. Fails without
       reset. The overlay and action ECC event flags stay known
   * - ``mns_stage_exact``
     - scrub answer and its flags, violation, hit, ECC error flags,
       ``o_init_done``
     - 3,000
     - pass, ``o_init_done`` 256 cycles after reset. Fails without reset
   * - ``mns_stage_vliw``
     - scrub answer and its flags, ECC error flags, ``o_init_done``
     - 2,000
     - pass, ``o_init_done`` 96 cycles after reset. Fails without reset
   * - ``mns_buffer_write_group``
     - cell requests, link, return and chain valids of both writers, the
       enqueue valid, the bank choice, the free list's count and ready
       flag
     - 1,000
     - pass, all 256 rows of the bank free. Fails without reset through
       the bank arbiter and the free list. Every output of the payload
       and header writers stays known, so their reset is not seen
   * - ``mns_buffer_read_group``
     - read ready and data valids, store read, release and free valids,
       the release queue's full flag, the admission result, the free,
       reserved and held cell counts, the module usage
     - 1,000
     - pass, all 1,024 cells free. Fails without reset through the release
       path and the admission. Every output of the cell reader stays
       known, so its reset is not seen
   * - ``mns_parser_walk_group``, also egress
     - scrub answer and its flags, the double-error drop, the ECC event
       flags, ``o_init_done``, the walk state and extracted containers of
       both steps
     - 1,000
     - pass, ``o_init_done`` 6 cycles after reset. Fails without reset
       through the program RAMs. Every output of the two parse steps stays
       known, so their reset is not seen
   * - ``mns_deparser_program``
     - scrub answer and its flags, the double-error drop, the ECC event
       flags, ``o_init_done``
     - 1,000
     - pass, ``o_init_done`` 6 cycles after reset. Fails without reset

Several blocks of the plan have no testbench. The stage ALU array, the
parser's extractor and the deparser's write-back, template, prefix units,
checksum unit and editor have no reset input, and the buffer's cell store
has a reset but no control output, only its read data, and its reset flops
are reloaded from its inputs in every cycle. The check has nothing to
observe in them, so it was not written for them. The module bodies are not
laid out yet and have no testbench.

Earlier runs of the check, on netlists of earlier RTL, are listed below.
The whole-unit testbenches of the stage and the buffer have not been
updated for today's ports (the buffer's second read port, its bridged word
and module usage, and the wider sideband), because those units are laid
out by block.

.. list-table::
   :header-rows: 1

   * - block
     - sizes
     - control outputs checked
     - cycles
     - result
   * - ``mns_cfg``
     - full
     - stream and AXI4-Lite valid, ready and response signals, ``o_irq``,
       the valid bits of the configuration, maintenance and scrub outputs,
       the maintenance opcode, ``o_init_done``, ``o_active_bank``,
       ``o_drop_mode``
     - 2,000
     - pass, ``o_init_done`` 363 cycles after reset
   * - ``mns_nic_port``
     - full
     - ``o_rx_tready``, word valid
     - 200
     - pass
   * - ``mns_switch_port``
     - full
     - ``o_rx_tready`` of every port, word valid
     - 200
     - pass
   * - ``mns_ingress``
     - full and reduced
     - scrub response, maintenance ready, ahead, sideband, admission,
       payload and end valids, receive and drop event valids, ECC error
       flags, ``o_init_done``
     - 6,000
     - pass at both sizes, ``o_init_done`` 4,095 cycles after reset
   * - ``mns_buffer``
     - full and reduced
     - admission result, enqueue valid, read ready, read data valid,
       ``o_init_done``, free, reserved and held cell counts
     - 3,000
     - pass at both sizes, ``o_init_done`` 2,051 cycles after reset with
       8,192 cells free, and 259 cycles with 1,024 cells free
   * - ``mns_egress``, with the cell reader and output streams
     - reduced
     - buffer read valid, stream valid, credit ready, transmit event valid,
       ``o_init_done``
     - 500
     - pass
   * - ``mns_stage`` (``STAGE_ID=0``)
     - reduced
     - scrub response, ahead and sideband valids, ECC error flags,
       ``o_init_done``
     - 3,000
     - pass, ``o_init_done`` 1,030 cycles after reset
   * - ``mns_stage_exact``
     - reduced
     - scrub answer and its flags, violation, hit, ECC error flags,
       ``o_init_done``
     - 3,000
     - pass, ``o_init_done`` 256 cycles after reset
   * - ``mns_stage_layout_group`` (``STAGE_ID=0``)
     - reduced
     - scrub enables and answer valid, range violations, stash hit and
       violation
     - 2,000
     - pass
   * - ``mns_stage_lookup_group`` (``STAGE_ID=0``)
     - reduced
     - predicate, ternary hit and violation, table write enables and error
       injects, ``o_init_done``
     - 500
     - pass, ``o_init_done`` 20 cycles after reset
   * - ``mns_stage_vliw``
     - reduced
     - scrub answer and its flags, ECC error flags, ``o_init_done``
     - 2,000
     - pass, ``o_init_done`` 96 cycles after reset

The earlier netlists are those of ``make pnr ... PNR_TARGET=synth`` (see
Blocks and sizes), and for ``mns_cfg`` and the four stage blocks the
netlists of their layout runs. The reduced-size ingress, buffer and stage
netlists were run after the containers were cut. The lookup group's
testbench reports the stage's table sweeps done 20 cycles after reset, so
that the decoder's ``o_init_done`` must come from its own reset. The unit
netlists of ``make synth`` run in the NIC top's random traffic test with
``make netlist-test`` (:doc:`verification`, Synthesized netlists).

Unit synthesis
--------------

A flat synthesis of the whole NIC top does not fit on a 24 GiB machine, so
``make synth`` with no ``TOP`` synthesizes and times every unit at full
size, one after the other, and then the paths between them:

.. code-block:: sh

   make synth
   make synth SYNTH_UNITS="cfg ingress"

Each unit is run through ``make unit-timing``, and the parser through
``make parser-timing``. Yosys maps the unit to ASAP7 cells with a driver
and a load given to ABC, OpenROAD buffers its nets before placement, and
OpenSTA times its data pins at the slow corner. The ``core`` run keeps
only the interface logic of every unit, joined in ``mns_core``, so it
times the paths between units. A unit whose instance in ``mns_core`` takes
other parameters in the switch build (the ingress, buffer, ingress
deparser, egress, landing unit and the core itself) is run a second time
with them, under its name with ``_switch`` (``egress_switch`` is
``mns_egress`` with ``N_OUTPUTS`` 4). The egress deparser reads
``N_OUTPUTS`` only in ingress mode, so it has no such run. ``SYNTH_UNITS``
names the units to run again. Before a unit starts, its old results are removed, and a unit is
left out when less than 8 GB of memory is available
(``MIN_AVAILABLE_GB``). ``syn/synth_table.py`` then reads the result
files of every unit and prints one table. It fails on a unit without
results, on a result it cannot parse and on a negative slack. The table
gives the finish time of each run, so you can tell a fresh result from
one left by an earlier run.

When ``TOP`` is given on the command line, ``make synth`` synthesizes that
one block with ``syn/synth.tcl`` and times it with ``syn/sta.tcl``:

.. code-block:: sh

   make synth TOP=mns_ram_1r1w FLIST=rtl/common/common.f PARAMS="DEPTH=1024 WIDTH=64"

The table below gives the last ``make synth`` result of every unit. The
ingress, egress and buffer were run again on ``7157c1d``, whose RTL puts
a flop between every unit input and the RAM macros (see Ports and
macros), with ``make synth SYNTH_UNITS="egress buffer ingress"``, and the
stage on ``14d3209`` (the same RTL) with ``make synth
SYNTH_UNITS=stage``. Each table then failed, as it must, on the units
that its run did not repeat. The parser was run on ``725531d``, which
puts its transition tables on macros at every size, with ``make synth
SYNTH_UNITS="parser stage"``, before those registers. The parser and
deparser changed with the registers and were not run again, and neither
was the ``core``, whose ingress and buffer interfaces changed. Their rows
are from the earlier RTL. The other runs were made with ``make synth
SYNTH_UNITS=<unit>``, at most two at a time, on a machine shared with a
layout and other builds at a load of 4 to 40 on 8 cores, so the run times
are longer than on a quiet machine. The RTL column names the commit that
each run read. The deparser ran on ``b7822f7``. In that unit the RTL of
``ab4ba93`` adds only a write input to the RAM wrapper, which it ties
low, and a Yosys equivalence check run by hand (``equiv_induct``) finds
``mns_header_cache``, ``mns_deparser_program`` and a flop-built
``mns_ecc_ram`` equal at the two commits. The RTL of ``725531d`` forces
the parser's table RAMs, the stage's overlays and the buffer's free-list
rings onto macros at every size. At full size only the parser's 32
transition RAMs change their mapping, because the other forced arrays are
over the flop limit anyway, so the earlier runs stand for the other units.
Cells and area are as mapped by Yosys, before buffering, with the macros
counted. The slack is the worst setup slack at the slow corner after
pre-placement buffering, against the 2,500 ps clock. The peak is the
largest resident memory of one process of the run.

.. list-table::
   :header-rows: 1
   :widths: 9 9 9 8 8 7 9 41

   * - unit
     - cells
     - area (um\ :sup:`2`)
     - slack (ps)
     - run time
     - peak
     - RTL
     - critical path
   * - ``cfg``
     - 41,182
     - 11,822
     - +523.7
     - 1.1 min
     - 0.4 GB
     - ``86543ed``
     - ``u_irq.ecc_valid_r[15]`` to ``u_irq.corrected_count_r[31]``.
       +640.5 ps as mapped, before buffering
   * - ``ingress``
     - 91,134
     - 23,688
     - +522.6
     - 1.6 min
     - 0.6 GB
     - ``9053b8a``
     - ``i_word[1030]`` to ``u_classify.vni_r[4]``. +690.9 ps as mapped,
       before buffering
   * - ``ingress_switch``
     - 120,973
     - 28,067
     - +377.3
     - 2.2 min
     - 0.7 GB
     - ``848b598``
     - ``i_word[1030]`` to ``u_classify.dst_port_r[13]``. +139.8 ps as
       mapped, before buffering
   * - ``egress``
     - 89,217
     - 65,111
     - +6.2
     - 3.2 min
     - 0.6 GB
     - ``d14415e``
     - ``g_output[0].u_queues.head_r[8][1]`` to
       ``g_output[0].u_dwrr.deficit_r[158]``. -1,008.7 ps as mapped,
       before buffering
   * - ``landing``
     - 63,229
     - 24,682
     - +1,175.2
     - 0.8 min
     - 0.5 GB
     - ``86543ed``
     - ``land_egress_r[22]`` to the output ``o_land[10]``. -809.3 ps as
       mapped, before buffering
   * - ``landing_switch``
     - 101,093
     - 42,658
     - +1,085.6
     - 1.4 min
     - 0.7 GB
     - ``848b598``
     - ``i_tx_tready[0]`` to ``open_r[2][3]``. -1,247.7 ps as mapped,
       before buffering
   * - ``buffer``
     - 168,591
     - 776,439
     - +350.9
     - 4.0 min
     - 1.2 GB
     - ``86543ed``
     - ``i_admit_module[3]`` to the ``u_admission.usage_r`` flop that
       drives ``o_module_usage[246]``. -828.8 ps as mapped, before
       buffering
   * - ``buffer_switch``
     - 185,947
     - 779,002
     - +397.1
     - 4.1 min
     - 1.3 GB
     - ``848b598``
     - ``i_admit_module[0]`` to the flop that drives
       ``o_module_usage[299]``. -828.8 ps as mapped, before buffering
   * - ``deparser``
     - 661,739
     - 81,459
     - +445.5
     - 36.5 min
     - 3.5 GB
     - ``dcf5c98``
     - ``u_checksum.u_delta_prefix.block_sum[0]`` to
       ``u_checksum.delta_prefix[3095]``. +627.5 ps as mapped, before
       buffering
   * - ``stage``
     - 921,364
     - 427,219
     - +220.6
     - 32.9 min
     - 4.3 GB
     - ``b4e5406``
     - the row select register of the VLIW RAM
       (``u_vliw.u_ram.u_ram.g_macro.rd_row_r[0]``) through the tile read
       mux and the SECDED correction to ``operands[1239]``. -17,967.7 ps
       as mapped, before buffering
   * - ``stage_egress``
     - 444,601
     - 162,885
     - +335.7
     - 12.5 min
     - 2.1 GB
     - ``9053b8a``
     - the write address of stateful array 0
       (``g_stateful[0].u_stateful.u_ram.i_wr_addr[4]``) through the
       forwarding compare to ``hv_result[1514]``. -2,402.2 ps as mapped,
       before buffering
   * - ``parser``
     - 647,203
     - 105,828
     - +245.4
     - 14.2 min
     - 2.8 GB
     - ``2a8f5cf``
     - the read data of a transition RAM macro
       (``u_program.g_transition[31]``) through its SECDED syndrome to the
       ECC event flop ``program_ecc[7]``. -481.5 ps as mapped, before
       buffering, on the module ID ahead that drives the read address of
       all 80 program RAM macros
   * - ``parser_egress``
     - 647,595
     - 106,088
     - +235.2
     - 13.3 min
     - 2.8 GB
     - ``2a8f5cf``
     - the read data of a transition RAM macro
       (``u_program.g_transition[30]``) through its SECDED syndrome to
       ``program_ecc[7]``. -481.5 ps as mapped, before buffering
   * - ``core`` (paths between units)
     - 847,985
     - 1,797,188
     - +181.0
     - 37.3 min
     - 4.8 GB
     - ``848b598``
     - ``u_egress.g_credits.u_credits.credit_r[489]`` through the DWRR
       decision to ``u_egress.g_credits.u_credits.credit_r[252]``, kept in
       the egress model because the credit give-back feeds the same
       counts. +320.2 ps as mapped, before buffering
   * - ``core_switch``
     - 980,831
     - 1,817,784
     - +273.6
     - 42.0 min
     - 5.2 GB
     - ``848b598``
     - ``u_egress.g_output[2].u_queues.deq_list_r[13]`` through the DWRR
       decision to ``u_egress.g_output[2].u_dwrr.deficit_r[278]``. +463.1
       ps as mapped, before buffering

Every unit meets the clock. The stage, which missed it by 13.3 ps with a
carry-select adder in its container ALUs, meets it with the Kogge-Stone
carry tree, and its worst path no longer goes through an ALU. The parser
holds 72,954 flops and 80 ``fakeregfile_128x64`` macros, three for each of
its 16 state RAMs and one for each of its 32 transition RAMs. In an
earlier run with the transition RAMs in flops it held 186,586 flops and
1,218,843 cells. The stage holds 139,762 flops and 1,126 macros (1,088
``fakeregfile_128x64`` and 38 ``fakeregfile_32x46``), and its cells, area
and slack equal those of its run on ``ab4ba93``. The ``core`` run keeps
only the interface paths of the units. The stage is synthesized with
``STAGE_ID`` 0 only. A hierarchical synthesis of the whole ``mns_nic_top``
in one run has not been tried. It must run alone on the machine, and a
layout was running on it.
