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
of a block before you lay it out.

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

Blocks and sizes
----------------

A block of up to about 40,000 cells is laid out whole, at full size.
Larger units are laid out at reduced sizes. ``PNR_SMALL=1`` defines
``MNS_LAYOUT_SMALL`` for the flow, and ``mns_pkg`` then sets
``LAYOUT_SMALL``, which the packages read. The reduced sizes cut the
modules, the buffer cells and the larger flop tables. Bus widths, the
pipeline depth and the mapping of RAMs to macros are the same as in the
full build, although a RAM with fewer rows takes fewer macro tiles. The
full build never defines ``MNS_LAYOUT_SMALL``, and the reduced sizes are
used by layout runs only. No test runs at them.

.. list-table::
   :header-rows: 1

   * - parameter
     - package
     - full size
     - reduced size
   * - ``N_TENANTS`` (``N_MODULES`` with the operator module)
     - ``mns_pkg``
     - 32 (33)
     - 4 (5)
   * - ``BANK_ROWS`` (``N_CELLS`` over four banks)
     - ``mns_pkg``
     - 2,048 (8,192)
     - 256 (1,024)
   * - ``VNI_ENTRIES``
     - ``mns_ingress_pkg``
     - 64
     - 16

The module ID stays 6 bits wide, so the operator module is module 4 at the
reduced sizes. Cell IDs are 10 bits wide instead of 13.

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
     - 3,668
     - the same, it holds no sized table
   * - ``mns_switch_port``
     - ``rtl/switch.f``
     - 44,754
     - the same, it holds no sized table
   * - ``mns_ingress``
     - ``rtl/nic.f``
     - 106,564, 32 macros
     - 47,680, 32 macros
   * - ``mns_egress``
     - ``rtl/nic.f``
     - refused by the flow's synthesis (see below)
     - 57,091, 61 macros
   * - ``mns_buffer``
     - ``rtl/nic.f``
     - 215,687, 448 macros
     - 107,552, 48 macros
   * - ``mns_parser``, ``mns_stage``, ``mns_deparser``
     -
     - not counted in the flow (645,483 cells for the parser and 660,041
       for the deparser in their timing runs)
     - no reduced sizes

Four blocks stay above 40,000 cells. In the switch port stage, the ingress,
the egress and the buffer most of the logic is on the 1,024-bit words and
2,048-bit cells (the frame and classification pipeline of the ingress, the
realignment shifter of the egress output stream, the bank write and read
paths of the buffer), which the reduced sizes keep. At the rate of the
configuration controller, each of their layouts would take several hours.

The full-size egress stops in the flow's synthesis, because Yosys infers
its per-queue state arrays (33 queues, rounded up to 64 rows of up to 108
bits) as memories of up to 6,912 bits, over the flow's
``SYNTH_MEMORY_MAX_BITS`` of 4,096. At the reduced sizes those arrays have
8 rows.

Results
-------

The blocks are laid out one at a time with ``PNR_CORES=6``, each from a
clean work folder, and their figures come from ``make pnr-report``.

The configuration controller was laid out at full size with
``make pnr DESIGN=mns_cfg FLIST=rtl/nic.f PARAMS="N_ECC_SOURCES=11 N_INIT_SOURCES=13" PNR_CORES=6``
and meets every target. The NIC port stage was started after it. The
other blocks were not laid out for time.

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
   * - worst setup slack, slow corner, extracted parasitics
     - not negative
     - +701.4 ps (+1,118.4 ps at the fast corner)
   * - worst hold slack, fast corner, extracted parasitics
     - not negative
     - +31.1 ps (+93.7 ps at the slow corner)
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

Checking a run
--------------

The flow reports the worst slack over both corners together. You get the
figures of a finished block, each corner alone, with

.. code-block:: sh

   make pnr-report DESIGN=mns_cfg PNR_WORK=build/pnr

It first runs ``syn/orfs/corner_slack.tcl`` on the final database
(``6_final.odb``) with its extracted parasitics (``6_final.spef``) and the
SDC. That script writes ``6_final_corner_slack.rpt`` to the block's
reports, with the worst setup and hold slack and the total negative slack
at each corner, and the count of signal nets of two or more pins that have
no wire. ``syn/orfs/pnr_report.py`` then reads that report, the router's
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
   * - worst setup slack at the slow corner (WC)
     - ``6_final_corner_slack.rpt``
     - not negative
   * - worst hold slack at the fast corner (BC)
     - ``6_final_corner_slack.rpt``
     - not negative

The script fails on a missing file or figure, a line of the slack report
that it cannot parse, a slack report that was not timed from the extracted
parasitics, or a figure that misses its target. The slack script can also
time an earlier stage, with wires estimated from the placement, for
example after global routing:

.. code-block:: sh

   STAGE=5_1_grt RESULTS_DIR=build/pnr/results/asap7/mns_cfg/base openroad -no_init -exit syn/orfs/corner_slack.tcl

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
control output is unknown. It also checks what an idle block must show at the end: no valid
output, ``o_init_done`` set where the block sweeps its tables, and for the
buffer every cell free. ``dv/netlist/reset_x.sh`` compiles and runs it and
fails when the check fails:

.. code-block:: sh

   make netlist-reset DESIGN=mns_egress PNR_WORK=build/pnr PNR_SMALL=1

``PNR_SMALL=1`` selects the port widths of a netlist at reduced sizes, and
``NETLIST`` names a netlist outside the work folder.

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
   * - ``mns_egress``
     - reduced
     - buffer read valid, stream valid, credit ready, transmit event valid,
       ``o_init_done``
     - 500
     - pass

The netlists are those of ``make pnr ... PNR_TARGET=synth`` (see Blocks and
sizes), and for ``mns_cfg`` the netlist of its layout run. On a copy of the
egress testbench that never asserts reset, every cycle was reported unknown
and the check failed. The unit netlists of ``make synth`` run in the NIC
top's random traffic test with ``make netlist-test`` (:doc:`verification`,
Synthesized netlists).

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
times the paths between units. ``SYNTH_UNITS`` names the units to run
again. Before a unit starts, its old results are removed, and a unit is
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

The table below gives the last ``make synth`` result of every unit, each
run one unit at a time on a machine shared with a layout and other
builds, so the run times are longer than on a quiet machine. The
ingress, egress, buffer and parser rows are from ``make synth
SYNTH_UNITS="cfg ingress egress buffer"`` and ``make synth
SYNTH_UNITS=parser`` at a load of 16 to 27 on 8 cores. The ``cfg``,
deparser, stage and ``core`` rows are from ``make synth SYNTH_UNITS=<unit>``
run for each unit in turn on a later RTL, at a load of 5 to 13, so the
``cfg`` row differs from the first series (26,476 cells, +707.6 ps).
Cells and area are as mapped by Yosys, before buffering, with the macros
counted. The slack is the worst setup slack at the slow corner after
pre-placement buffering, against the 2,500 ps clock. The peak is the
largest resident memory of one process of the run.

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 10 10 8 42

   * - unit
     - cells
     - area (um\ :sup:`2`)
     - slack (ps)
     - run time
     - peak
     - critical path
   * - ``cfg``
     - 26,667
     - 8,671
     - +614.8
     - 0.8 min
     - 0.3 GB
     - ``u_counters.u_rx.add_base_r[64]`` to the write data of a counter
       RAM macro
   * - ``ingress``
     - 90,659
     - 23,622
     - +494.9
     - 9.1 min
     - 0.6 GB
     - ``i_word[1033]`` to ``u_classify.dst_port_r[12]``
   * - ``egress``
     - 108,189
     - 53,194
     - +582.6
     - 16.7 min
     - 0.7 GB
     - ``g_output[0].u_queues.deq_list_r[21]`` to
       ``g_credits.u_credits.credit_r[26][5]``
   * - ``buffer``
     - 176,618
     - 776,372
     - +365.1
     - 20.7 min
     - 1.2 GB
     - ``i_read_cell[12]`` to ``o_read_ready``
   * - ``parser``
     - 645,641
     - 105,553
     - +207.5
     - 55.8 min
     - 2.8 GB
     - a transition row read from its ``fakeregfile_128x64`` macro
       (``u_program.g_transition[29]``) to the ECC event flop
       ``program_ecc[7]``. -512.3 ps as mapped, before buffering
   * - ``deparser``
     - 659,404
     - 81,186
     - +417.0
     - 37.3 min
     - 3.1 GB
     - ``u_checksum.u_delta_prefix.block_sum[0]`` to
       ``u_checksum.delta_prefix[3095]``. +624.8 ps as mapped, before
       buffering
   * - ``stage``
     - 895,375
     - 424,527
     - -13.3
     - 37.9 min
     - 4.1 GB
     - ``operands[2704]`` through the 64-bit add to ``hv_result[1087]``.
       -12,963.4 ps as mapped, before buffering
   * - ``core`` (paths between units)
     - 507,568
     - 1,624,244
     - +455.1
     - 27.9 min
     - 3.2 GB
     - core input ``i_word[1034]`` to
       ``u_ingress.u_classify.dst_port_r[10]``. -1,470.4 ps as mapped,
       before buffering

The stage misses the clock by 13.3 ps on the carry chain of a 64-bit
add, from an operand register into the vector result register, so the
table fails on it. The path must be fixed in the RTL. The ``core`` run
keeps only the stage's interface paths, and those meet the clock. The
stage is synthesized with ``STAGE_ID`` 0 only. The parser was not run
again on the later RTL. A hierarchical synthesis of the whole
``mns_nic_top`` in one run has not been tried. It must run alone on the
machine, and a layout was running on it.
