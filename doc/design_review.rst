Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: requests that meet on one state, full queues, errors and resets
in mid-operation, and the budgets. Each row below is a fault that was shown
with a case, the change made, and the tests that cover it. A test is
named by its testbench file and cocotb test, and a proof by its
SymbiYosys file and task. Where part of a case is not covered, the row
says so.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 26 26

   * - #
     - failing case
     - severity
     - fix
     - covering tests
   * - 1
     - A module loads new ternary rules into its shadow range while its old
       rules serve traffic. A bank-0 packet hits a new rule at a lower
       index and is dropped by the range check, and after the commit the
       old rules win the same way. The stash fails alike.
     - high
     - The ternary hit vector and the stash compares are masked with the
       ranges of the packet's own module and bank before the priority
       encoder.
     - ``dv/stage/stage_tb.py::shadow_swap``: stash and ternary entries
       loaded into the shadow range under traffic and swapped by the bank
       flip, with the shadow range below and then above the active one,
       and no packet of the module dropped or hitting the other bank.
       ``dv/top/stateful_tb.py::shadow_swap`` and
       ``dv/switch_top/stateful_tb.py::shadow_swap``: exact, stash and
       ternary entries swapped the same way end to end, with traffic
       through both commits.
   * - 2
     - A 240-byte packet gets a 50-byte VXLAN push and needs two header
       cells, but admission reserved one. At the buffer limit the header
       writer takes a cell promised to another module or finds none.
     - high
     - A packet of length L up to 256 bytes reserves ceil((L + 64) / 256)
       header cells. Longer packets keep two header cells through the
       trim, and the spare is returned.
     - ``dv/buffer/buffer_tb.py::encapsulation_at_the_limit`` (193 to
       256-byte frames pushing 64 bytes with every module at its quota) and
       ``dv/buffer/buffer_tb.py::admission_at_the_limit``, with the
       assertion ``a_reservations_covered`` of ``mns_buffer_admission``
       (reservations never above the free cells) in every buffer
       simulation. ``dv/formal/buffer_admission.sby::banks4`` proves the
       same rule at 16 cells.
   * - 3
     - A jumbo launched at its second word shows 256 bytes to M0, the
       bit-rate policer and the outer length fields. Dropped in stage 7, it
       is released while its payload is still arriving, and a MAC error
       found late costs a host credit.
     - high
     - The header window is held per port until the frame ends, and the
       frame is admitted and launched only then. Payload streams into cells
       under a worst-case reservation taken at the second word. A drop
       after launch is a release request that spends no credit.
     - ``dv/ingress/ingress_tb.py::long_frames`` (payload and end requests
       of 257 to 9,212-byte frames, launch only at the frame end, a MAC
       error on the last beat) and ``dv/ingress/ingress_tb.py::drop_reasons``.
       ``dv/buffer/buffer_tb.py::drops_after_launch`` (long packets dropped
       at their end and released by the deparser).
       ``dv/top/stateful_tb.py::same_word_line_rate``: jumbo frames (9,212
       stream bytes) among 60-byte frames at 200 Gb/s counted by a
       stateful byte counter, every result against the model and a
       sequential reference. ``dv/top/top_tb.py::random_traffic``: its
       fixed-seed mix has jumbo frames that take the VXLAN push, checked
       against the model.
       ``dv/top/top_tb.py::cut_and_oversize_frames``: MAC errors on jumbo
       frames at line rate.
       ``dv/top/isolation_tb.py::jumbo_bit_rate_policer``: a byte bucket
       below the load of one module's frames of 7,000 to 9,212 bytes at
       200 Gb/s, each frame's outcome against the model, the admitted
       bytes within the token-bucket bound and the policer counter.
       ``dv/top/top_tb.py::jumbo_drops_in_last_stage``: a 9,212-byte
       frame dropped by a stage-7 ACL with all 35 of its payload cells
       held, then jumbo frames dropped the same way among frames that pass
       at 200 Gb/s, with one credit per passing frame, the program-drop
       counter and the cell audit. The cell audit ends every buffer,
       egress and top-level test.
   * - 4
     - A header write waits in a bank's write queue while the reader
       streams from that bank. The packet is enqueued and read before its
       header is written, and another module's old data reaches the host.
     - high
     - No write queues. Every writer writes in the cycle it takes a cell,
       on different banks, and the reader retries. Admission counts four
       times the smallest bank's free count.
     - ``dv/buffer/buffer_tb.py::skewed_banks_at_the_limit`` with every
       byte checked, and the assertions ``a_read_of_written_cell`` and
       ``a_enq_of_written_cells`` of ``mns_buffer`` and ``a_no_link_race``
       of ``mns_buffer_reader`` (no read or descriptor names a cell that is
       not yet written, and no read meets the link of its cell) in every
       buffer and top-level simulation.
   * - 5
     - A configuration write clears a stateful word between a packet's
       read and write-back of it, and the write-back restores the old
       value. Configuration, scrubber and write-back also contend for one
       write port.
     - high
     - Stateful configuration writes and scrubber accesses travel as
       maintenance slots in cycles with no launch, ordered with packets and
       part of the forwarding window.
     - ``dv/stage/stage_tb.py::stateful``: same-word updates every cycle
       with maintenance writes and scrub slots mixed in, against the
       model's sequential execution, and
       ``dv/formal/stage_stateful.sby::words4``.
       ``dv/top/stateful_tb.py::stateful_write_among_updates``: a stateful
       write record among two modules' same-word updates at 200 Gb/s lands
       between two packets, and the other module's counts are unchanged.
       ``dv/top/scrub_tb.py::scrub_slot_races_stateful_updates``: scrubber
       slots with same-word updates in the cycles before and after them
       give the sequential result. ``dv/top/acceptance_tb.py::full_reload``:
       the stateful modules among the 32 others leave the same packets,
       which carry their stateful results, with and without the reload.
       The switch build runs the same three top-level tests
       (``dv/switch_top/stateful_tb.py::stateful_write_among_updates``,
       ``dv/switch_top/scrub_tb.py::scrub_slot_races_stateful_updates``,
       ``dv/switch_top/reload_tb.py::full_reload``).
   * - 6
     - On the switch build a 64-byte frame is two beats, and round-robin
       port arbitration adds zero to three cycles that depend on the other
       ports.
     - medium
     - Each port owns every fourth cycle of the internal bus and accepts a
       first beat only at a fixed phase of its slot. The NIC budget is 106
       cycles so that the switch build fits 110.
     - ``dv/switch_port/switch_port_tb.py::latency_independent_of_other_ports``
       (first word at a constant 5 cycles).
       ``dv/switch_top/switch_tb.py::latency``: 110 cycles to the linked
       descriptor on every port, idle and loaded.
       ``dv/top/top_tb.py::latency``: 106 cycles on the NIC build.
   * - 7
     - DWRR on one queue of 64-byte packets follows a linked list whose
       next-pointer read takes two cycles, so one queue drains at 200 Mpps
       against 297.6 Mpps and the buffer fills.
     - high
     - Each queue is two interleaved linked lists with prefetched heads, so
       one queue issues a packet every cycle.
     - ``dv/egress/egress_tb.py::single_queue_rate`` (one queue of 60-byte
       packets at one per cycle) and
       ``dv/formal/egress_queues.sby::queues2`` (order across both lists).
       ``dv/top/stateful_tb.py::same_word_line_rate``: 300 60-byte frames
       of one module at one per cycle, every one delivered.
       ``dv/top/top_tb.py::line_rate``: 60-byte frames of all 33 modules at
       200 Gb/s with no drop.
   * - 8
     - The block is reset in mid-traffic, and host credits restart at zero
       while the host still counts its posted credits as outstanding.
     - medium
     - Credits are zero after reset, and the host posts them again.
     - ``dv/egress/egress_tb.py::credits`` and
       ``dv/egress/egress_tb.py::reset_mid_traffic`` (a credit return in the
       first cycle after reset, held until the init sweep ends).
       ``dv/top/top_tb.py::reset_mid_traffic``: credits in flight at the
       reset, a credit held from reset on and taken in its first ready
       cycle, and traffic after it.
       ``dv/top/top_tb.py::first_cycle_after_reset``: a credit of two held
       from reset on lets exactly two packets leave.
   * - 9
     - A MAC that strips the FCS delivers a minimum-size frame as 60 bytes,
       and a 64-byte runt limit on the stream drops every one of them.
     - high
     - The runt limit is 60 stream bytes (64 with the FCS), the frame size
       is the stream length plus 4, and the minimum-size tests use 60-byte
       frames.
     - ``dv/ingress/ingress_tb.py::back_to_back_minimum_frames`` (60-byte
       frames at one per cycle) and ``dv/ingress/ingress_tb.py::drop_reasons``
       (59 bytes is a runt).
   * - 10
     - A 256-byte frame with a 64-byte push needs two header cells, and
       the next packet's header arrives one cycle later. With one cell per
       writer per cycle a header cell is lost.
     - high
     - The header writer writes both cells of a two-cell header in one
       cycle, so a cycle may take three cells on three different banks.
       The bank argument of the buffer covers three writers.
     - ``dv/buffer/buffer_tb.py::two_cell_header_then_short`` and the
       assertions ``a_writers_distinct_banks`` of
       ``mns_buffer_bank_arbiter`` and ``a_one_writer_per_bank`` of
       ``mns_buffer_cell_store`` (the writers of one cycle never share a
       bank).
   * - 11
     - A short frame after a long one leaves stale bytes of the long frame
       in the port's window register, and a parse program that walks past
       the frame end extracts them into another module's vector.
     - high
     - Window bytes at or beyond the frame length are zero, and a header,
       lookahead or extraction past the frame length is a parse error.
     - ``dv/ingress/ingress_tb.py::window_zeroing``,
       ``dv/parser/parser_tb.py::short_frame_after_long`` and
       ``dv/parser/parser_tb.py::parse_errors``.
   * - 12
     - An action writes a container that was never extracted, which then
       lands at offset 0 of the header. A wide container extracted over
       the same bytes as a rewritten narrow one restores the old value.
     - high
     - Only containers both extracted and written are written back. Where
       two of them cover one byte, the higher container number wins.
     - ``dv/deparser/deparser_tb.py::test_written_not_extracted`` and
       ``dv/deparser/deparser_tb.py::test_overlap_priority``.
   * - 13
     - A packet whose action runs no stateful operation is dropped because
       its speculative stateful address is out of range, and a module with
       no words in an array loses every packet.
     - high
     - Range and double-bit flags of each stateful read are carried to the
       ALU cycle and drop the packet only when the instruction enables
       that stateful ALU. Out-of-range reads stay blocked.
     - ``dv/stage/stage_tb.py::stateful``: addresses at and beyond the
       segment range on packets whose instruction enables only one
       stateful ALU, and a module range of 8 words at the top of an array.
       ``dv/stage/stage_tb.py::partitions``: a stateful range of zero with
       and without an instruction that uses the ALU.
       ``dv/top/stateful_tb.py::segment_limit`` and
       ``dv/switch_top/stateful_tb.py::segment_limit``: the same cases end
       to end, alone and back to back, with the drop counters.
   * - 14
     - A reset of the block in mid-frame leaves the MAC holding the rest of
       the frame, which is then taken as a new frame and classified from
       payload bytes. A management record cut the same way is decoded from
       a data word.
     - high
     - The receive and management streams carry a start bit in ``tuser``.
       After reset, beats are discarded until one has it set.
     - ``dv/ingress/ingress_tb.py::start_bit_rules``,
       ``dv/cfg/cfg_tb.py::test_reset_mid_record`` and
       ``dv/top/top_tb.py::reset_mid_traffic`` (the rest of a frame after
       the reset dropped as one MAC error, a leftover record word not
       decoded).

The review also raised two points that are not rows of their own. The
bit-rate policer saw only the first 256 bytes of a long frame, which the
fix of row 3 removes, because a frame is policed at its end with its whole
length. ``dv/top/isolation_tb.py::jumbo_bit_rate_policer`` covers it. A
configuration write that meets a lookup of the same match entry needed a
stated order. The order is given in ``doc/interface.rst`` (Where requests
meet): the lookup reads the old row, and software writes an action row
before the match entry that points at it and removes them in the reverse
order. ``dv/stage/stage_tb.py::cfg_race`` writes a bucket row, an action
row and a stash entry in the cycles around lookups of them and checks the
cycle from which each lookup sees the new row.

Egress match-action pipeline
----------------------------

The plan of the egress pipeline was reviewed in the same way against the
requirements and release 1.0 as built. Its rows continue the numbering
above. Each covering test runs on both builds, in
``dv/top/egress_programs_tb.py`` and ``dv/switch_top/egress_programs_tb.py``,
and ``drop_mode_on_large_backlog`` in the ``drop_backlog_tb.py`` of the same
folders.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 26 26

   * - #
     - failing case
     - severity
     - fix
     - covering tests
   * - 15
     - A 1,000-byte VXLAN frame loses 50 bytes to an ingress pop, so its
       header is 206 bytes long and it is enqueued at 950. Built from
       ``min(frame length, 256)`` window bytes, the egress header gets 50
       zero bytes between it and the payload, even under a pass-through
       egress program.
     - high
     - The parser and deparser take the window length as an input,
       ``min(frame length, 256)`` at ingress and ``min(header_len, 256)``
       at egress. M0 keeps the frame length for the length fields of
       pushed headers.
     - ``window_length_after_ingress_edits``: frames of 257 to 1,500
       bytes popped or pushed at ingress, through pass-through and editing
       egress programs, every byte checked. ``egress_programs`` adds pops
       and pushes of 60 to 1,500 bytes.
   * - 16
     - DWRR charges the enqueued length at issue. A weight-1 module that
       pushes 50 bytes at egress onto 60-byte packets pays for 60 and
       sends 110, and takes 11.6% of the output instead of 6.7%.
     - high
     - The deficit is signed. Issue charges the enqueued length and the
       landing corrects it by the landed minus the enqueued length.
     - ``shares_with_egress_edits``: weights 1:2:4:8 with a 50-byte push,
       a 50-byte pop and a 64-byte push, each share within 3%. The run is
       2,250 packets and not the 20,000 of the acceptance run.
   * - 17
     - The descriptor row is indexed by header cell 0, which is freed when
       it is read at issue. With the buffer nearly full another packet
       takes the cell and overwrites the row before the first packet's
       payload is joined, and one module's payload leaves behind another
       module's header.
     - high
     - The row is read at issue, and the fields needed later travel with
       the packet to its landing slot.
     - ``buffer_limit_behind_landing``: every output held with the
       landing buffer full and long frames queued up to the buffer's
       limit, then every byte and owner checked. The assertion that no row
       is read after its header cell 0 is freed belongs to the RTL and is
       not checked by this test.
   * - 18
     - A module enters drop mode with 7,000 cells of jumbo frames queued.
       Each egress drop hands a 35-cell chain to the release walker, reads
       with release are refused, and every output stops for about 7,000
       cycles while the other modules fill the buffer. Header cell 1 is
       not on the chain and leaks.
     - high
     - A dropped packet keeps its landing slot, and the output join reads
       its header cell 1 and payload with release and discards them in the
       output time that DWRR charged its module.
     - ``drop_mode_with_backlog`` and ``full_reload_with_backlog`` (120
       frames of 1,500 bytes queued, the other modules' bytes equal and
       their latency within 1% of a run without the reload), and
       ``drop_mode_on_large_backlog`` (7,004 cells of frames up to 9,212
       bytes queued, every cell free after the drain, the other modules'
       bytes equal and their latency within 1% of a run that sends the
       backlog).
   * - 19
     - A module moves a VXLAN push from its ingress to its egress program
       and commits with 300 packets queued behind slow host credits. With
       the bank sampled again at egress they are pushed on both passes. A
       full reload leaves the same hole for packets queued before it.
     - high
     - The bank sampled at ingress travels in the descriptor and is used at
       egress. Packets are counted per module and bank from the ingress
       launch to the egress exit, commit done waits for the old bank's
       count, held old-bank writes are refused after ``BANK_HOLD_LIMIT``
       cycles, and drop mode drops at the egress launch.
     - ``commit_with_backlog``: a commit with packets queued and in both
       pipelines, each packet on one bank in both, commit done from two
       cycles after the last old-bank landing, a shadow swap of egress
       entries, an old-bank write refused as bank busy while another
       module's record passes. ``full_reload_with_backlog`` for the full
       reload.

The review also found that a module without an egress parse program would
lose every packet as a parse error, so a release 1.0 image would lose its
traffic. Each module now has an egress enable, clear after reset, and a
module whose enable is clear passes the egress pipeline unchanged.
``release_image`` checks a release 1.0 image, and egress tables loaded
with every enable clear, against a model of release 1.0.
