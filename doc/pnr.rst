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
``results/asap7/<block>/base``.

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

Blocks
------

A block of up to about 40,000 cells is laid out whole, at full size.
Larger units must be laid out at reduced sizes through their parameters,
or one submodule at a time. Only the configuration controller
(``mns_cfg``) has been run, as far as global routing, at full size with the source
counts of the core (``N_ECC_SOURCES=11``, ``N_INIT_SOURCES=13``). It has
27,851 cells after synthesis, 18 of them ``fakeregfile`` macros. The other
units were not laid out. Their synthesized sizes in the timing runs are
far over the limit (the egress about 108,000 cells, the parser about
645,000 and the deparser about 725,000) and none has been given reduced
sizes for layout yet.

Results
-------

The configuration controller was run with
``make pnr DESIGN=mns_cfg FLIST=rtl/nic.f PARAMS="N_ECC_SOURCES=11 N_INIT_SOURCES=13" PNR_CORES=3``.
The flow went through synthesis, floorplan, macro placement, placement,
clock tree synthesis and global routing. Detailed routing was stopped by
hand at 20% of its first pass, when it held 10.1 GB resident and was
still growing, over the 6 GiB that one job may use on the build machine.
So the block has no detailed route, no router DRC count and no
extracted timing yet, and the slack below is from global-route estimates.

.. list-table::
   :header-rows: 1
   :widths: 44 20 36

   * - figure
     - target
     - measured
   * - cells after synthesis
     - under about 40,000
     - 27,851, of them 5,583 flops and 18 macros (10
       ``fakeregfile_128x64``, 8 ``fakeregfile_64x64``)
   * - instances after global routing
     -
     - 37,098, with 2,542 hold buffers from clock tree synthesis and 134
       from global routing
   * - area after global routing
     -
     - 9,614 um\ :sup:`2` of cells and macros (4,682 of macros) in a
       151.3 um square die, 43% of the core
   * - global routing
     - every net routed
     - 34,554 nets, no overflow on any layer
   * - detailed routing
     - every net routed, no DRC violation
     - not finished (stopped at 20% of the first pass)
   * - worst setup slack after placement, slow corner
     - not negative
     - +958.9 ps (``i_rst_n`` to ``o_mgmt_tready``)
   * - worst setup slack after clock tree synthesis
     - not negative
     - +598.1 ps
   * - worst hold slack after clock tree synthesis, fast corner
     - not negative
     - +0.03 ps
   * - worst setup slack after global routing, both corners
     - not negative
     - +640.7 ps, slow corner (decoder record header to record data)
   * - worst hold slack after global routing, both corners
     - not negative
     - -23.3 ps, 25 endpoints, fast corner (counter update sum into the
       write data of a counter RAM macro)
   * - maximum slew after global routing
     - 320 ps
     - 2 violations, both 337 ps, on one net into a hold buffer
   * - the same two figures after global routing with
       ``HOLD_SLACK_MARGIN=50``, from clock tree synthesis on
     - not negative
     - setup +638.2 ps, hold +37.5 ps, no hold or slew violation, with
       5,594 hold buffers from clock tree synthesis and 447 from global
       routing. 35 minutes and 1.5 GB for the two stages
   * - run time, 3 threads
     -
     - 78 minutes to the stop: 2 synthesis, 8 floorplan and macro
       placement, 13 placement, 3 clock tree, 29 global routing
       (16 of them pin access, 9 hold repair), 21 detailed routing
   * - peak memory
     - below 6 GiB
     - 1.4 GB through global routing, 10.1 GB in detailed routing when
       stopped

The hold failure of the first run comes from the macro clock pins. Clock
tree synthesis builds the macro clock tree apart from the flop tree, and
one leaf buffer drives four counter RAM macros over a long wire. On the
worst path the macro's clock arrives 155 ps after the launching flop's
clock, with a 464 ps slew at the macro pin. The hold repair of the global
routing stage closed hold against its own estimate (+0.02 ps), and the
incremental reroute after it moved the figure to -23.3 ps. The stages from
clock tree synthesis on were therefore run again with a hold margin of
50 ps, which is now the flow setting, and hold then held +37.5 ps after
the reroute. The synthesis, floorplan and placement of that run are the
first run's, and its detailed routing was not started.

Checking a run
--------------

The flow reports the worst slack over both corners together. To see each
corner alone, you run ``syn/orfs/corner_slack.tcl``. It reads the routed
database of a finished block with its extracted parasitics and the SDC,
and prints the worst setup and hold slack and the total negative slack at
each corner:

.. code-block:: sh

   RESULTS_DIR=build/pnr/results/asap7/mns_cfg/base openroad -no_init -exit syn/orfs/corner_slack.tcl

``STAGE`` names an earlier database instead (``STAGE=5_1_grt``), whose
wires the script estimates from the placement. Because no block has been
routed in detail, it has only been run that way, on the configuration
controller after global routing. It took 23 seconds and 0.7 GB.

.. list-table::
   :header-rows: 1

   * - corner
     - worst setup slack (ps)
     - worst hold slack (ps)
   * - slow (WC)
     - +598.1
     - -2.4 (total -5.4)
   * - fast (BC)
     - +1,101.2
     - +0.1

These differ from the flow's own figures after global routing because the
wires are estimated from the placement instead of the global routes.

The synthesized netlist of the configuration controller is simulated from
power-up in Icarus Verilog with the PDK's cell models and the macro models
of ``rtl/common/macros``, so every flop and RAM row starts unknown.
``dv/netlist/reset_x.sh`` holds reset for 4 cycles and then checks every
cycle for 2,000 cycles that no control output is unknown: the stream and
AXI4-Lite valid, ready and response signals, ``o_irq``, the valid bits of
the configuration, maintenance and scrub outputs, the maintenance opcode,
``o_init_done``, ``o_active_bank`` and ``o_drop_mode``. It also requires
``o_init_done`` to rise, with every unit's sweep reported done, and that
the control outputs were unknown before the first clock edge.

.. code-block:: sh

   dv/netlist/reset_x.sh build/pnr/results/asap7/mns_cfg/base/1_2_yosys.v

The script fails when the check fails. It passed on the synthesized
netlist of the run above, with ``o_init_done`` set 363 cycles after reset,
in 39 seconds and 0.3 GB. On a copy of the testbench that never asserts
reset it reported every cycle unknown and failed. The unit netlists of
``make synth`` run in the NIC top's random traffic test with ``make
netlist-test`` (:doc:`verification`, Synthesized netlists).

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

The table below is from ``make synth SYNTH_UNITS="cfg ingress egress
buffer"`` and ``make synth SYNTH_UNITS=parser``, run one after the other
on a machine shared with a layout and other engineers' builds (load 16 to
27 on 8 cores), so the run times are longer than on a quiet machine.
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
     - 26,476
     - 8,655
     - +707.6
     - 1.8 min
     - 0.3 GB
     - ``u_counters.u_tx.add_base_r[64]`` to the write data of a counter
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
     - not run
     -
     -
     -
     -
     -
   * - ``stage``
     - not run
     -
     -
     -
     -
     -
   * - ``core`` (paths between units)
     - not run
     -
     -
     -
     -
     -

Only one full-size unit may run at a time on a shared 24 GiB machine, and
the deparser, the stage and the paths between units take 40 to 60 minutes
each on a quiet one, so they were left for a later run, and the table
fails on them. Their earlier figures are in the README and are not
repeated here. A hierarchical synthesis of the whole ``mns_nic_top`` in
one run has not been tried. It must run alone on the machine, and a
layout was running on it.
