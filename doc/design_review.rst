Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: requests that meet on one state, full queues, errors and resets
in mid-operation, and the budgets. Each row below is a fault that was shown
with a case, the change made, and the test that covers it. A row whose
test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 26 26

   * - #
     - failing case
     - severity
     - fix
     - covering test
   * - 1
     - A module loads new ternary rules into its shadow range while its old
       rules serve traffic. A bank-0 packet hits a new rule at a lower
       index and is dropped by the range check, and after the commit the
       old rules win the same way. The stash fails alike.
     - high
     - The ternary hit vector and the stash compares are masked with the
       ranges of the packet's own module and bank before the priority
       encoder.
     - Stage ``shadow_swap`` (``dv/stage``): stash and ternary entries
       loaded into the shadow range under traffic and swapped by the
       bank flip, with both range orders. Top-level ``shadow_swap``
       (``dv/top/stateful_tb.py``): exact, stash and ternary entries
       swapped the same way end to end, with traffic through the commit.
   * - 2
     - A 240-byte packet gets a 50-byte VXLAN push and needs two header
       cells, but admission reserved one. At the buffer limit the header
       writer takes a cell promised to another module or finds none.
     - high
     - A packet of length L up to 256 bytes reserves ceil((L + 64) / 256)
       header cells. Longer packets keep two header cells through the
       trim, and the spare is returned.
     - Buffer unit tests ``encapsulation_at_the_limit`` and
       ``admission_at_the_limit`` (``dv/buffer``), with the assertion
       that free cells never fall below the reservations.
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
     - Ingress ``long_frames`` and ``drop_reasons`` (launch only at the
       frame end, end requests with keep or drop), buffer
       ``drops_after_launch``, and the cell audit at the end of every
       buffer and egress test. Top-level ``same_word_line_rate``
       (``dv/top/stateful_tb.py``): jumbo frames among 60-byte frames at
       200 Gb/s counted by a stateful byte counter, every result against
       the model and a sequential reference.
   * - 4
     - A header write waits in a bank's write queue while the reader
       streams from that bank. The packet is enqueued and read before its
       header is written, and another module's old data reaches the host.
     - high
     - No write queues. Every writer writes in the cycle it takes a cell,
       on different banks, and the reader retries. Admission counts four
       times the smallest bank's free count.
     - Buffer ``skewed_banks_at_the_limit`` with every byte checked, and
       the assertions that no read or descriptor names a cell written in
       the same or a later cycle.
   * - 5
     - A configuration write clears a stateful word between a packet's
       read and write-back of it, and the write-back restores the old
       value. Configuration, scrubber and write-back also contend for one
       write port.
     - high
     - Stateful configuration writes and scrubber accesses travel as
       maintenance slots in cycles with no launch, ordered with packets and
       part of the forwarding window.
     - Stage ``stateful``: same-word updates every cycle with
       maintenance writes and scrub slots mixed in, against the model's
       sequential execution. Top-level ``stateful_write_among_updates``:
       a stateful write record among two modules' same-word updates at
       200 Gb/s lands between two packets, and the other module's counts
       are unchanged. Top-level ``scrub_slot_races_stateful_updates``:
       scrubber slots with same-word updates in the cycles before and after
       them give the sequential result.
   * - 6
     - On the switch build a 64-byte frame is two beats, and round-robin
       port arbitration adds zero to three cycles that depend on the other
       ports.
     - medium
     - Each port owns every fourth cycle of the internal bus and accepts a
       first beat only at a fixed phase of its slot. The NIC budget is 106
       cycles so that the switch build fits 110.
     - Switch port stage ``latency_independent_of_other_ports`` (first
       word at a constant 5 cycles). Switch top ``latency``: 110 cycles
       to the linked descriptor on every port, idle and loaded, and NIC
       top ``latency``: 106 cycles.
   * - 7
     - DWRR on one queue of 64-byte packets follows a linked list whose
       next-pointer read takes two cycles, so one queue drains at 200 Mpps
       against 297.6 Mpps and the buffer fills.
     - high
     - Each queue is two interleaved linked lists with prefetched heads, so
       one queue issues a packet every cycle.
     - Egress ``single_queue_rate`` (one queue of 60-byte packets at one
       per cycle). The top-level line-rate runs are listed in
       :doc:`verification`.
   * - 8
     - The block is reset in mid-traffic, and host credits restart at zero
       while the host still counts its posted credits as outstanding.
     - medium
     - Credits are zero after reset, and the host posts them again.
     - Egress ``credits`` and ``reset_mid_traffic``, with a credit
       return in the first cycle after reset.
   * - 9
     - A MAC that strips the FCS delivers a minimum-size frame as 60 bytes,
       and a 64-byte runt limit on the stream drops every one of them.
     - high
     - The runt limit is 60 stream bytes (64 with the FCS), the frame size
       is the stream length plus 4, and the minimum-size tests use 60-byte
       frames.
     - Ingress ``back_to_back_minimum_frames`` (60-byte frames at one
       per cycle) and ``drop_reasons`` (59 bytes is a runt).
   * - 10
     - A 256-byte frame with a 64-byte push needs two header cells, and
       the next packet's header arrives one cycle later. With one cell per
       writer per cycle a header cell is lost.
     - high
     - The header writer writes both cells of a two-cell header in one
       cycle, so a cycle may take three cells on three different banks.
       The bank argument of the buffer covers three writers.
     - Buffer ``two_cell_header_then_short`` and the assertion that the
       writers of one cycle never share a bank.
   * - 11
     - A short frame after a long one leaves stale bytes of the long frame
       in the port's window register, and a parse program that walks past
       the frame end extracts them into another module's vector.
     - high
     - Window bytes at or beyond the frame length are zero, and a header,
       lookahead or extraction past the frame length is a parse error.
     - Ingress ``window_zeroing``, parser ``short_frame_after_long`` and
       ``parse_errors``.
   * - 12
     - An action writes a container that was never extracted, which then
       lands at offset 0 of the header. A wide container extracted over
       the same bytes as a rewritten narrow one restores the old value.
     - high
     - Only containers both extracted and written are written back. Where
       two of them cover one byte, the higher container number wins.
     - Deparser ``test_written_not_extracted`` and
       ``test_overlap_priority``.
   * - 13
     - A packet whose action runs no stateful operation is dropped because
       its speculative stateful address is out of range, and a module with
       no words in an array loses every packet.
     - high
     - Range and double-bit flags of each stateful read are carried to the
       ALU cycle and drop the packet only when the instruction enables
       that stateful ALU. Out-of-range reads stay blocked.
     - Stage ``stateful``: addresses at and beyond the segment range on
       packets whose instruction enables only one stateful ALU, and a
       module range of 8 words at the top of an array. Top-level
       ``segment_limit``: the same cases end to end, alone and back to
       back, with the drop counters.
   * - 14
     - A reset of the block in mid-frame leaves the MAC holding the rest of
       the frame, which is then taken as a new frame and classified from
       payload bytes. A management record cut the same way is decoded from
       a data word.
     - high
     - The receive and management streams carry a start bit in ``tuser``.
       After reset, beats are discarded until one has it set.
     - Ingress ``start_bit_rules`` and configuration
       ``test_reset_mid_record``.
