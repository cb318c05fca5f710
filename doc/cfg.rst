Configuration controller
========================

``mns_cfg`` turns the management stream into row writes on the
configuration bus for both pipelines, flips each module's active bank on
commit, counts each module's packets per bank, drives drop mode, and serves
the AXI4-Lite registers, the per-module counters, the interrupt and the ECC
log. It also sweeps its own counter RAMs after reset and combines the init
flags of every unit into ``o_init_done``.

The unit is split into these files in ``rtl/cfg/``:

.. list-table::
   :header-rows: 1

   * - file
     - content
   * - ``mns_cfg_pkg.sv``
     - record header type, cause codes, resource depths, delays, register
       offsets
   * - ``mns_cfg_decoder.sv``
     - stream framing, header checks, record assembly, error log
   * - ``mns_cfg_sequencer.sv``
     - configuration bus, maintenance slots, commit, drop mode, sync,
       error injection
   * - ``mns_cfg_banks.sv``
     - bank counts, commit done, held and refused records, egress stateful
       writes
   * - ``mns_cfg_regs.sv``
     - AXI4-Lite slave and register map
   * - ``mns_cfg_counters.sv``, ``mns_cfg_counter_bank.sv``
     - counter RAMs, read-modify-write pipelines, init sweep
   * - ``mns_cfg_irq.sv``
     - interrupt causes, commit-done and ECC flags, ECC log
   * - ``mns_cfg_init.sv``
     - init-done aggregation
   * - ``mns_cfg_scrub.sv``
     - scrubber walk, owner lookup, scrub registers
   * - ``mns_cfg.sv``
     - top of the unit

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - port
     - type
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - ``logic``
     - clock, synchronous reset (active low)
   * - ``i_mgmt_tvalid``, ``o_mgmt_tready``
     - ``logic``
     - management stream handshake
   * - ``i_mgmt_tdata``
     - ``logic [63:0]``
     - record word
   * - ``i_mgmt_tlast``
     - ``logic``
     - last word of a record
   * - ``i_mgmt_tuser``
     - ``logic``
     - start, set on the header word of every record
   * - ``i_axil_aw*``, ``i_axil_w*``, ``o_axil_b*``, ``i_axil_ar*``, ``o_axil_r*``
     - AXI4-Lite
     - slave port, 16-bit address, 32-bit data, ``awprot`` and ``arprot``
       ignored
   * - ``o_irq``
     - ``logic``
     - level interrupt
   * - ``o_cfg``
     - ``cfg_wr_t``
     - configuration bus, one row write per valid cycle
   * - ``o_active_bank``
     - ``logic [32:0]``
     - active bank of each module
   * - ``o_drop_mode``
     - ``logic [32:0]``
     - drop mode of each module
   * - ``o_maint_valid``, ``o_maint``, ``i_maint_ready``
     - ``maint_t``
     - stateful writes for ingress to insert as maintenance slots
   * - ``o_egress_maint_valid``, ``o_egress_maint``,
       ``i_egress_maint_ready``
     - ``maint_t``
     - egress stateful writes and scrub reads for ``mns_egress`` to insert
       as egress maintenance slots
   * - ``i_bank_enter``
     - ``bank_ev_t``
     - ingress launch of a packet that is not dropped at launch
   * - ``i_bank_leave_ingress``
     - ``bank_ev_t``
     - release request of the ingress deparser, with the packet's module
       and bank
   * - ``i_bank_leave_egress``
     - ``bank_ev_t``
     - landing of an egress header, from ``mns_landing``
   * - ``i_rx_event``, ``i_tx_event``
     - ``count_ev_t``
     - one received or transmitted frame and its length
   * - ``i_drop_event_ingress``
     - ``drop_ev_t``
     - a drop by ingress or admission (reasons 1 to 11)
   * - ``i_drop_event_pipe``
     - ``drop_ev_t``
     - a drop after launch (reasons 12 to 17)
   * - ``i_drop_event_egress``
     - ``drop_ev_t``
     - a drop at the egress launch or in the egress pipeline (reasons 3
       and 12 to 16)
   * - ``i_ecc``
     - ``ecc_ev_t [N_ECC_SOURCES-1:0]``
     - ECC reports of the units
   * - ``o_scrub_req``
     - ``scrub_req_t``
     - scrub read of one lookup-table row, see :doc:`units`
   * - ``i_scrub_rsp``
     - ``scrub_rsp_t``
     - result of the scrub read, see :doc:`units`
   * - ``i_unit_init_done``
     - ``logic [N_INIT_SOURCES-1:0]``
     - init flags of the units
   * - ``o_init_done``
     - ``logic``
     - every unit and the counter sweep have finished
   * - ``i_buffer_free_cells``, ``i_buffer_reserved_cells``, ``i_buffer_held_cells``
     - ``cell_count_t``
     - buffer occupancy for the status registers

The parameters ``N_ECC_SOURCES`` and ``N_INIT_SOURCES`` give the number of
ECC reporters and init flags that the top level connects.

Management records
------------------

A record is one header word followed by ``length`` data words. The header
word carries ``tuser`` set, and the last word of the record carries
``tlast``.

.. list-table:: Header word
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 63:60
     - opcode
     - 1 write, 2 commit, 3 drop mode on, 4 drop mode off, 5 sync
   * - 59:52
     - resource
     - ``cfg_res_t`` code of the table written
   * - 51:49
     - zero
     - must be zero
   * - 48
     - egress select
     - 1: resource, stage and index name an egress table
   * - 47:45
     - stage
     - stage of a stage resource, 0 to 3 with the egress select
   * - 44:39
     - module
     - module ID, 0 to 32
   * - 38
     - bank
     - bank of an overlay row
   * - 37:32
     - zero
     - must be zero
   * - 31:16
     - index
     - row of the resource
   * - 15:5
     - zero
     - must be zero
   * - 4:0
     - length
     - data words that follow, 0 to 16

Data word ``k`` holds row bits ``[64k+63:64k]``. Missing words are zero, so
``o_cfg.data`` carries the concatenated words and zero above them. A unit
ignores data bits beyond the width of its row.

Resource, egress select, stage, bank and index are used by writes only.
Commit, drop mode on and drop mode off use the module field and act on
both pipelines, and sync uses nothing. The controller ignores the unused
fields of these control records, but still checks the module number, the
zero fields and the length of every record.

Writes
------

A write record leaves as one ``cfg_wr_t`` on ``o_cfg`` with ``valid`` set
for exactly one cycle. ``res``, ``stage``, ``module_id``, ``bank`` and
``index`` are copied from the header, ``egress`` is the egress select and
``data`` holds the record's words.
The bus is registered in ``mns_cfg`` and once more in every unit, which
writes its RAM in the following cycle. A write on ``o_cfg`` in cycle ``t``
is therefore in the RAM from cycle ``t + 2``.

A write to ``RES_STATEFUL`` does not use the bus. It is loaded into
``o_maint`` and held with ``o_maint_valid`` until ``i_maint_ready``
accepts it. Ingress inserts it into the pipeline as a maintenance slot.

.. list-table:: Maintenance slot from a stateful write
   :header-rows: 1

   * - ``maint_t`` field
     - value
   * - ``op``
     - ``MAINT_WRITE``
   * - ``stage``
     - record stage
   * - ``alu``
     - index bit 15
   * - ``addr``
     - index bits 14:0
   * - ``data``
     - data bits 31:0
   * - ``inject_single``, ``inject_double``
     - error injection, as for the bus

A write to ``RES_STATEFUL`` with the egress select goes the same way to
``o_egress_maint``, with ``alu`` from index bit 13 and ``addr`` from index
bits 12:0, and ``mns_egress`` inserts it among the egress launches.

Each port has at most one maintenance slot outstanding. A second stateful
write for the same port waits until the first one has been accepted, and
the stream waits behind it. Other writes do not wait for a maintenance
port.

Records are issued in the order they arrive, at most one per cycle. A
record of ``n`` data words occupies the stream for ``n + 1`` cycles, and
records that follow each other without gaps reach ``o_cfg`` without gaps.

Commit, drop mode and sync
--------------------------

All sequencing delays derive from ``PIPE_DRAIN``, the number of cycles
from the bank sample of a packet to the cycle in which its header has left
the deparser, with the ingress latency added as margin for the sample:

.. code-block:: text

   PIPE_DRAIN = T_AHEAD + INGRESS_LATENCY + PARSER_LATENCY
              + 8 * STAGE_LATENCY + DEPARSER_LATENCY
              = 2 + 5 + 11 + 80 + 7 = 105 cycles

A packet uses the bank sampled at its ingress launch in both pipelines, so
a commit must also wait for packets that sit in a queue or in the egress
pipeline. The controller counts them per module and bank in 14-bit
counters that are zero after reset. A count rises with ``i_bank_enter`` and
falls with ``i_bank_leave_ingress`` or ``i_bank_leave_egress``. Events on
all three ports in one cycle all apply, also for the same module and bank.

A commit waits until every earlier bus write is in its RAM and every
earlier stateful write of either pipeline has been accepted and has had
``PIPE_DRAIN`` cycles to pass the stages. It then flips
``o_active_bank[module]``. Ingress samples the bit for each packet, so the
flip falls between two packets of the module. Commit done is posted in
cycle

.. code-block:: text

   D = max(F + PIPE_DRAIN, X + 2)

where ``F`` is the flip and ``X`` is the cycle in which the event that
empties the old bank's count is on its port. A module with nothing counted
on the old bank sees commit done in ``F + 105``. Commit done sets the
module's ``COMMIT_DONE`` flag and the commit-done interrupt cause, and
clears its ``COMMIT_PENDING`` flag.

These records are held, and the stream waits behind them:

* a write, of either pipeline and any resource, whose module and bank
  fields name the module's old bank while its commit is pending. Software
  can therefore also protect a partition that is still in use by labelling
  its writes with the old bank. Writes to the new bank, and records for
  other modules, pass. The rule also covers resources without banks,
  whose owning unit ignores the bank field, so you label a write to them
  with the new bank to avoid the hold,
* a second commit of a module whose first commit is pending. Commits of
  different modules overlap,
* drop mode off, until both counts of the module are zero,
* a sync while any commit is pending.

A held record waits at most ``BANK_HOLD_LIMIT`` cycles (register 0x006C,
4,096 after reset). Let ``w`` be the first cycle in which nothing but the
hold keeps the record back. In each cycle ``c`` from ``w`` on, the record
leaves the hold if what it waits for is seen in ``c`` (commit done from the
cycle in which it is posted, a count emptied by an event in cycle ``X``
from ``X + 2``). It is refused if it does not and
``c - w >= BANK_HOLD_LIMIT``, and otherwise waits. A record that leaves
the hold in ``c`` is issued in ``c + 1``. Commit done in
``w + BANK_HOLD_LIMIT`` therefore still releases a held write, which is
issued in ``w + BANK_HOLD_LIMIT + 1``, and commit done in
``w + BANK_HOLD_LIMIT + 1`` comes too late. A refused record has no effect. It
is logged like a malformed record with cause 12, and the next record may be
issued in ``c + 1``, so one module whose packets cannot leave does not stall
the stream for the others. ``MGMT_ERROR_COUNT``, ``MGMT_ERROR_CAUSE`` and
``MGMT_ERROR_HEADER`` show the refusal from cycle ``c + 1``, so a read
whose address is accepted in cycle ``c`` or later returns it, and
``IRQ_STATUS.MGMT_ERROR`` is set in cycle ``c + 2``. The limit is read in
every cycle, and a new value also applies to a record that already waits.

Drop mode on sets ``o_drop_mode[module]``, which goes to ingress and to the
egress launch. Ingress drops the module's new packets as module reloading,
and the egress launch drops every packet of the module, also those queued
before, as :doc:`egress_pipeline` describes. The controller then holds
every later record for ``PIPE_DRAIN`` cycles, so that the module's packets
already in the pipelines drain first. Drop mode on for a module that is already in
drop mode starts the drain again. Drop mode off waits until the module has
no packet counted in either bank and then clears the bit.

Sync waits until every earlier record has taken effect, which includes bus
writes, accepted stateful writes of both pipelines and their drain, pending
commits and a drop-mode drain. It then increments ``SYNC_COUNT`` and sets
the sync interrupt cause.

Timing
------

The relations below are exact where they say "equal" and lower bounds
otherwise. Cycle numbers are the cycles in which the signal is seen at the
port.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - event
     - consequence
   * - bus write on ``o_cfg`` in cycle ``t``
     - RAM holds the row from ``t + 2``. A commit that follows flips
       ``o_active_bank`` no earlier than ``t + 3``
   * - maintenance handshake of either port in cycle ``h``
     - a commit that follows flips no earlier than ``h + 107``, and a sync
       that follows increments ``SYNC_COUNT`` no earlier than ``h + 107``.
       Each is equal to it when it was waiting
   * - ``o_active_bank`` changes in cycle ``F``, the old bank's count is
       emptied by an event in cycle ``X``
     - ``COMMIT_DONE`` flag and interrupt status set in cycle
       ``D = max(F + 105, X + 2)``. A held write to the old bank is issued
       no earlier than ``D + 1``, and equal to it when it was waiting. A
       second commit of the module flips no earlier than ``D + 1``
   * - both counts of a module emptied by an event in cycle ``X``
     - a waiting drop mode off clears ``o_drop_mode`` in ``X + 3``, or
       later when the drain after drop mode on still runs
   * - a held record, ``w`` as above
     - leaves the hold in ``w + BANK_HOLD_LIMIT`` at the latest, and a
       write is then issued in the next cycle, or is refused in
       ``w + BANK_HOLD_LIMIT``
   * - ``o_drop_mode`` set in cycle ``d``
     - the next record is issued no earlier than ``d + 106``, and equal to
       it when it was waiting
   * - interrupt status bit set in cycle ``s``
     - ``o_irq`` follows in ``s + 1`` when the cause is enabled
   * - counter event at the port in cycle ``e``
     - included in every counter read whose address is accepted in cycle
       ``e + 3`` or later, and in none accepted earlier

A record is "issued" in the cycle its effect is first seen: the ``o_cfg``
cycle of a write, the first ``o_maint_valid`` or ``o_egress_maint_valid``
cycle of a stateful write, and the change of ``o_active_bank`` or
``o_drop_mode``.

Malformed records
-----------------

The decoder checks each header word as it arrives and the framing of each
record. A malformed record is discarded. ``MGMT_ERROR_COUNT`` is
incremented, ``MGMT_ERROR_HEADER`` receives the logged word,
``MGMT_ERROR_CAUSE`` the cause, and the record-error interrupt cause is
set. When a header word fails several checks, the lowest code is logged.

The decoder checks a word in cycle ``v``, the cycle after the word is
accepted on the stream, or later while a complete record ahead of it
waits to be issued or refused. When the word checked in ``v`` shows the
fault, the count, cause and logged word show it from cycle ``v + 1`` and
``IRQ_STATUS.MGMT_ERROR`` is set in cycle ``v + 2``, as for a refusal in
cycle ``v``.

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - code
     - rule
     - logged word
   * - 1
     - opcode not 1 to 5
     - header
   * - 2
     - a zero field (bits 51:49, 37:32 or 15:5) is not zero
     - header
   * - 3
     - module above 32
     - header
   * - 4
     - write to an unknown resource code
     - header
   * - 5
     - length above 16, or length not 0 for commit, drop mode or sync
     - header
   * - 6
     - write index at or above the resource's depth
     - header
   * - 7
     - ``tlast`` on a word before the record's last word
     - header
   * - 8
     - record's last word without ``tlast``
     - header
   * - 9
     - a start word inside a record
     - header of the partial record
   * - 10
     - a word without start where a header word is expected
     - that word
   * - 11
     - egress select on a stage resource (0x20 to 0x28) with a stage above
       3
     - header
   * - 12
     - a held record reached ``BANK_HOLD_LIMIT`` (bank busy)
     - header of the refused record

Codes 1 to 6 are checked on the header word first, then the framing of the
header word (7, 8), then code 11, so a header with several faults logs the
lowest code. The stage field is three bits wide, so a stage above 7 cannot
be encoded. The resource depths are those of :doc:`interface`, with the
egress table under the egress select and code 4 for a code that has no
egress table. ``RES_STATEFUL`` has 65,536 ingress rows (index bit 15 selects
the ALU) and 16,384 egress rows (index bit 13 selects the ALU).

A refused record (code 12) is counted, logged and raises the record-error
cause like a malformed one. When the decoder logs a malformed record in
the cycle of a refusal, both are counted and the malformed one is logged,
because it came later in the stream.

After a malformed record the decoder discards words without logging them
until the next word with start set, which opens a new record. A start word
always opens a new record, so a start word inside a record logs the partial
record (code 9) and is then checked as a header. If that header is also
malformed, both errors are counted in the same cycle and the header's error
is the one logged.

Reset in mid-record
-------------------

A reset can cut a record, and the sender may go on with the rest of its
words after reset. A leftover data word must never be decoded as a header,
however much it looks like one. After reset, and after the init sweep, the
decoder therefore discards words silently until one has ``tuser`` set.
These words are not counted as malformed. The first word with start set
opens a record as usual.

Error injection
---------------

``ERR_INJECT`` selects a resource code, a stage, the egress select and a
single-bit or double-bit error, and its arm bit enables it. The next write
record whose resource, stage and egress select all match carries
``inject_single`` or ``inject_double`` on ``o_cfg`` (or on ``o_maint`` or
``o_egress_maint`` for a stateful write), and the arm bit clears in the
same cycle. The stage field of the record is
compared for every resource, so for a resource outside the stages you set
the injection stage to the stage field that the record carries, normally
0. When both error kinds are selected, only ``inject_double`` is driven.
An arming write in the cycle that a matching record clears the arm bit
leaves it armed.

Counters
--------

Each module has 27 counters of 64 bits: received packets and bytes,
transmitted packets and bytes, dropped packets for each reason 1 to 17, and
egress drops for reasons 3 and 12 to 16 (891 counters in all). They count
from zero after reset and wrap at 2^64. Their register addresses are given
in :doc:`registers`.

The counters sit in five RAMs, one per event port, so each port updates
one counter row per cycle without arbitration. The received and the
transmitted RAM hold packets and bytes of a module in one 128-bit row. The
ingress drop RAM has a row per module and reason 1 to 11, the pipeline
drop RAM a row per module and reason 12 to 17, and the egress drop RAM a
row per module for reason 3 and reasons 12 to 16.

Drops for reason ECC (15) are counted in flops instead, one 64-bit count
per module, because the ingress (a VLAN map row with a double-bit error)
and the pipeline can each report one in the same cycle. The count
takes one or two in a cycle, and it is updated two cycles later than the
RAM rows would be, so a read sees an event in the same cycle as it sees
the other counters. The pipeline drop RAM's rows for reason 15 stay zero.

.. list-table::
   :header-rows: 1

   * - RAM
     - rows
     - row
     - row width
   * - received
     - 33
     - module
     - 128 (packets in 63:0, bytes in 127:64)
   * - transmitted
     - 33
     - module
     - 128
   * - ingress drops
     - 363
     - ``module * 11 + reason - 1``
     - 64
   * - pipeline drops
     - 198
     - ``module * 6 + reason - 12``
     - 64
   * - egress drops
     - 198
     - ``module * 6``, and ``module * 6 + reason - 11`` for reasons 12 to
       16
     - 64

Events are registered at the port. The update pipeline reads the row in
the next cycle, adds the increment one cycle later and writes it back in
the same cycle. Two events for one row in consecutive cycles, or one cycle
apart, take the sum of the older event from the pipeline instead of the
RAM, so no increment is lost. Each RAM has a second copy that receives
every write and serves only register reads. A read therefore never waits
for events and can never be starved, even with events on every port in
every cycle.

An event with a module above 32, or with a reason outside its port's
range, is ignored. The ingress port takes reasons 1 to 11 and 15, the
pipeline port reasons 12 to 17. Events are also ignored until the counter sweep has
finished, because every stream is closed until then.

A counter is read low word first. Reading the low word returns bits 31:0
and latches bits 63:32 in one register that all counters share. A read of
any high-word address returns that latch, so you read the high word
straight after the low word.

Interrupts and ECC
------------------

``IRQ_STATUS`` has one sticky bit per cause: commit done, ECC double-bit
error, ECC correction, malformed record and sync. A bit is set by its event
and cleared by writing 1 to it. When an event and the clear of its bit
fall in the same cycle, the bit stays set. ``o_irq`` is high while any bit
set in ``IRQ_STATUS`` is also set in ``IRQ_ENABLE``, one cycle after the
status changes.

``i_ecc`` is registered before use. Every source that reports a single-bit
error without a double-bit error in a cycle adds 1 to ``ECC_CORRECTED``,
and so does each correction by the scrubber.
A double-bit report with ``module_valid`` sets that module's
``ECC_DOUBLE`` flag. The last double-bit report is kept in ``ECC_LOG``
(RAM, row, module), and when several sources report one in the same cycle,
the lowest-numbered source is logged. A report without a valid module is
logged but flags no module.

Scrubber
--------

The scrubber (``mns_cfg_scrub.sv``) walks the rows of :doc:`interface`
(ECC and scrubbing) one at a time. It sends a lookup-table row to its
unit on the scrub bus and a stateful word to ingress as a maintenance
slot, waits for the result, and then moves to the next row. It starts
when ``SCRUB_CONTROL.ENABLE`` is set and ``o_init_done`` is high.

A pass walks the ingress classes selected by ``SCRUB_SELECT`` and then the
egress classes 1 to 9 selected by ``SCRUB_EGRESS_SELECT``, in code order, a
stage class once for each selected egress stage from 0 to 3.
``SCRUB_ROW_LIMIT`` applies to both. An egress row goes out with
``scrub_req_t.egress`` set, and an egress stateful word goes to
``mns_egress`` as a slot on ``o_egress_maint`` with the ALU in row bit 13.
Its result is a report from that egress stage (``ram`` ``0xC7 + 8 * s``).
When no egress class is selected, the pass ends with the ingress walk.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - step
     - timing
   * - next row read
     - issued no earlier than ``SCRUB_INTERVAL`` cycles (at least 16)
       after the previous one, and only once the previous row has its
       result. This also holds for the first row of a pass, after the
       last row of the pass before or after a restart
   * - lookup-table row
     - one ``scrub_req_t`` on ``o_scrub_req``. Its result is the
       ``scrub_rsp_t`` that returns on ``i_scrub_rsp``
   * - stateful word
     - a ``MAINT_SCRUB`` slot on ``o_maint`` with the stage, ALU (row bit
       15) and word (row bits 14:0). Its result is a report on ``i_ecc``
       from that stage with ``module_valid`` clear and the stateful RAM
       number, or none for a clean word, within ``SCRUB_STATEFUL_WAIT``
       (112) cycles of the slot's handshake
   * - end of a pass
     - the cycle after the result of the last row

A stateful configuration write has priority on the maintenance port of its
pipeline. When one arrives while a scrub slot is offered on that port and
not yet taken, the write takes the port in the same cycle and the scrub
slot is offered again after it, so the valid never drops while a slot
waits.

When a result shows an error in a row of classes 7 to 9, the scrubber
looks up the owner. It reads the segment entries of the stage on the
scrub bus in the order module 0 bank 0, module 0 bank 1, module 1 bank 0
and so on, compares each corrected entry with the row, and stops at the
first that holds it, or after the last with module 32. For an egress row
it reads the egress segment entries of the same egress stage, with the
egress field widths and sizes. The walk waits
during the lookup, and ``SCRUB_STATUS.OWNER`` is set. The owner of the
other classes follows from the row.

A segment entry that reads with a single-bit error during the lookup is
written back and counted like a row of the walk, in ``SCRUB_CORRECTED`` of
class 5 and in ``ECC_CORRECTED``, and ``SCRUB_LAST`` names it until the
result of the row being looked up replaces it. The count is taken here
because the walk finds the entry clean afterwards. An entry with a
double-bit error is passed over and not counted by the lookup, since the
walk counts it every pass in which it reads the entry.

The result then updates the registers of :doc:`registers`: the class
counter (``SCRUB_EGRESS_CORRECTED`` or ``SCRUB_EGRESS_UNCORRECTABLE`` for
an egress row), ``SCRUB_LAST`` with its ``EGRESS`` bit, and for a
double-bit error the owner's ``ECC_DOUBLE`` flag. A correction adds 1 to ``ECC_CORRECTED``. Reports
on ``i_ecc`` that are stateful scrub results are handled here and are
not counted or logged by the ECC logic of `Interrupts and ECC`_.

Clearing ``SCRUB_CONTROL.ENABLE`` stops the walk once the row in flight
has its result, which includes its owner lookup. Setting it again starts
a new pass at the first row. A change of ``SCRUB_SELECT``,
``SCRUB_EGRESS_SELECT`` or ``SCRUB_ROW_LIMIT`` takes effect at the next row
the walk moves to.

Init and reset
--------------

After reset the counter RAMs are swept, one row per cycle in all five
RAMs at once, which takes 363 cycles. ``o_init_done`` rises within two
cycles once the sweep has finished and every ``i_unit_init_done`` flag is
high.
``o_mgmt_tready`` is low during reset, until ``o_init_done`` and while the
decoder waits on the sequencer. ``CONTROL.MGMT_PAUSE`` also holds it low.

The AXI4-Lite port accepts a read or a write in the first cycle after
reset and answers during the sweep. Counter reads return zero until the
sweep has finished.

Reset returns every module to bank 0 with drop mode off, clears every
pending commit, drain and maintenance slot of both ports, zeroes the bank
counts, the counters, the interrupt state and the logs, returns
``BANK_HOLD_LIMIT`` to 4,096, disarms error injection and disables every
interrupt. It also stops the scrubber and returns its registers, with
``SCRUB_EGRESS_SELECT``, to their reset values.

Verification
------------

The testbench is ``dv/cfg/``. A thin wrapper, ``tb_cfg.sv``, renames the
ports for cocotbext-axi, and ``cfg_model.py`` is a model of this page and
of :doc:`registers`. A monitor samples every output once per cycle, feeds
each accepted stream word to the model's decoder, and compares the bus
writes, maintenance slots, bank flips and drop-mode changes with the model
in order and value. The timing relations above are checked on every run.
Run the tests with ``pytest dv/cfg``. They build the unit twice, with the
counter RAMs as flops and as PDK macro tiles (``MNS_MACROS``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - checks
   * - ``test_first_cycle_and_reset_values``
     - a read and a write in the first cycle after reset, every register's
       reset value during the sweep, counters zero, stream closed until
       every unit's init flag is high
   * - ``test_every_record_type``
     - random writes to every resource, stateful writes with the
       maintenance port throttled, commits, drop mode and sync
   * - ``test_back_to_back_records``
     - records without gaps reach the bus without stalls
   * - ``test_malformed_records``
     - every rule of the table above, with its log, count and interrupt,
       and recovery on the next record
   * - ``test_reset_mid_record``
     - a leftover word shaped as a valid header is discarded after reset
   * - ``test_commit_sequencing``
     - flip after the last write, held old-bank writes (bus and stateful),
       commit done and its interrupt, W1C, serialized commits of one
       module, overlapping commits of two
   * - ``test_drop_mode``
     - the drain after drop mode on, no drain after drop mode off
   * - ``test_sync``
     - sync after commit done and after a throttled stateful write
   * - ``test_stateful_backpressure``
     - maintenance slots in order under backpressure
   * - ``test_error_injection``
     - one marked write per arming, on the bus and on maintenance slots
   * - ``test_injection_use_meets_partial_write``
     - ``ERR_INJECT`` written without byte 3 back to back while a matching
       record arrives, in eight rounds a cycle apart, so that a write meets
       the use. The record is marked and the arm bit reads 0
   * - ``test_register_access``
     - RO, RW and W1C behaviour, byte strobes, SLVERR, buffer status,
       pause
   * - ``test_interrupts_and_ecc``
     - corrected count, double-bit flags and log, enable gating, a clear
       meeting an event
   * - ``test_counters``
     - events on every port in every cycle with reads interleaved, each
       read checked against the model at its accept cycle, the latched
       high word, the carry into the high word and the 64-bit wrap (from
       preset values), ignored events, all 891 counters at the end
   * - ``test_reset_mid_traffic``
     - reset with records, events and reads in flight, reset values after
       it, traffic resumed
   * - ``test_one_cycle_reset_with_irq_raised``
     - a one-cycle reset with the sync interrupt raised and enabled and
       events on every port, ``o_irq`` low from the first cycle after it,
       ``IRQ_STATUS`` and ``IRQ_ENABLE`` zero after the sweep
   * - ``test_one_cycle_reset_during_writes``
     - a one-cycle reset while back-to-back writes are issued with one
       module on bank 1, ``ACTIVE_BANK`` zero when read in the first cycle
       after it, and the writes left in the stream applied after the sweep
   * - ``test_scrub_walk_order_and_rate`` (``scrub_tb.py``)
     - the rows of selected classes and stages up to the row limit in pass
       order, one request at a time, the interval and its floor of 16,
       pass count, pass length and interrupt, the next pass from row 0
       and the interval kept from the last row of a pass to the first row
       of the next
   * - ``test_scrub_errors_and_owners``
     - single-bit errors counted once and double-bit errors every pass, per
       class, the owner from the row and from the segment entries (a broken
       entry passed over, none found gives module 32), ``ECC_DOUBLE`` of the
       owners only, ``SCRUB_LAST``, ``ECC_CORRECTED``
   * - ``test_scrub_owner_lookup_corrections``
     - a segment entry corrected during an owner lookup counted once in
       class 5 and in ``ECC_CORRECTED``, a double-bit entry passed over
       and not counted, with the segment class left out of the walk
   * - ``test_scrub_stateful_words``
     - scrub slots in walk order, a stateful write taking the maintenance
       port from a waiting slot, results from ECC reports counted by the
       scrubber alone, owners of stateful words
   * - ``test_scrub_stash_and_ternary_owners``
     - owners of stash and ternary action rows in the last stage, found
       from the stash and ternary ranges of the segment entries
   * - ``test_scrub_pass_ends_on_last_stateful_stage``
     - a pass that ends on a stateful word of the last stage, and the next
       pass from its first word
   * - ``test_scrub_stop_and_restart``
     - clearing the enable stops the walk, setting it starts at row 0
   * - ``test_scrub_egress_walk_and_owners``
     - ingress and egress classes in one pass, ``SCRUB_STATUS.EGRESS``
       during the egress walk, owners from the egress segment entries of
       the same egress stage (an ingress entry that would hold the row is
       not read), the egress class counters and ``SCRUB_LAST.EGRESS``
   * - ``test_scrub_egress_stateful_words``
     - egress scrub slots on the egress port with the ALU in bit 13, an
       egress stateful write taking the port from a waiting slot, results
       from egress stage reports, owners of egress stateful words
   * - ``test_scrub_egress_stateful_owners_at_build_size``
     - owners of egress stateful words in both arrays, found from the
       stateful fields of the egress segment entry as the build lays it
       out, ``SCRUB_LAST`` of the first and last finding and
       ``ECC_DOUBLE`` of the two owners only, at full size and under
       ``MNS_LAYOUT_SMALL``
   * - ``test_scrub_egress_stash_and_ternary_owners``
     - owners of egress exact, stash and ternary action rows in the last
       egress stage, with the egress row numbering and field widths
   * - ``test_scrub_egress_after_last_ingress_row``
     - a pass whose ingress walk ends on a stateful word of the last stage
       going on with the egress rows, and the next pass from the first
       ingress word
   * - ``test_egress_records`` (``egress_tb.py``)
     - random egress writes to every egress resource among ingress writes,
       egress and ingress stateful writes with both ports throttled,
       commit, drop mode and sync with the egress select set
   * - ``test_egress_malformed_records``
     - reserved bits 51:49, codes without an egress table, every egress
       depth, stages 4 and 7 on every stage resource, lower codes ahead of
       code 11, stage fields that are not limited
   * - ``test_egress_stateful_port``
     - one egress stateful write outstanding with the stream waiting
       behind it, a commit flipping exactly 107 cycles and a sync raising
       its interrupt exactly 109 cycles after the last egress handshake
   * - ``test_egress_injection``
     - ``ERR_INJECT.EGRESS`` marks only the selected pipeline's write, on
       the bus and on both maintenance ports
   * - ``test_commit_done_waits_for_counts``
     - commit done and the held write with the old bank emptied before,
       in ``F + 103``, in ``F + 104`` and long after the drain, rises and
       falls in one cycle, packets of the new bank and of another module,
       ``STATUS.BUSY`` and ``COMMIT_PENDING`` during the wait
   * - ``test_hold_limit_cycle_rule``
     - a held write issued when commit done comes in ``w + LIMIT``, and
       refused in ``w + LIMIT`` when commit done comes in ``w + LIMIT + 1``,
       with ``w`` set by a drop-mode drain, the
       log, count and interrupt of the refusal, and a record of another
       module issued in the next cycle
   * - ``test_held_records_refused``
     - a second commit and a sync refused without effect while a record of
       another module passes, drop mode off waiting for both counts, a
       refused drop mode off, a limit lowered while a record waits, and a
       malformed record logged in the cycle of a refusal
   * - ``test_reset_clears_counts_and_holds``
     - reset with packets counted, a commit waiting for them, a held write
       and an egress slot waiting on its port, the new registers at their
       reset values after it, commit done in ``F + 105`` and drop mode off
       at once on the cleared counts

``scrub_tb.py`` answers the scrub bus like the units, with errors and
segment entries placed by each test, and checks against ``scrub_walk``,
``egress_scrub_walk`` and the owner rules in ``cfg_model.py``. The tests
of the ingress walk clear ``SCRUB_EGRESS_SELECT``. ``scrub_tb.py`` and
``egress_tb.py`` each run in their own simulation with flop counters
(``test_scrub``, ``test_egress``). Both builds pass all 16 tests of
``cfg_tb.py``, the flop build passes the 12 scrubber tests and the 8 tests
of ``egress_tb.py``. ``test_scrub_small`` builds the testbench with
``MNS_LAYOUT_SMALL`` defined and runs
``test_scrub_egress_stateful_owners_at_build_size`` there with
``MNS_LAYOUT_SMALL=1`` set, which selects the reduced egress segment entry
of :doc:`rows/stage`. The other scrubber tests take the full sizes. Like
the reduced-size tops, this build has no coverage counters.
``test_regs_header.py`` checks the offsets and fields of ``sw/mns_regs.h``
against the model and compiles the header.
