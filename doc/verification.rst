Verification
============

The block is checked at two levels. Each unit has its own testbench,
described on the unit's page. The NIC build is checked as a whole by the
top-level testbench in ``dv/top``, which drives ``mns_nic_top`` on every
port and compares everything it sees with a transaction-level reference
model in ``dv/model``. The switch build is checked in the same way by
``dv/switch_top``, described in :doc:`switch`. The model and the top-level
tests are written from this specification alone, and where the design and
the model disagree, the specification decides which one is fixed.

Reference model
---------------

The model (``dv/model/mns_model``) predicts, for every frame on the receive
stream, either the packet that leaves on the transmit stream with its queue
and its place in that queue's order, or the drop with its reason and the
module it is counted against. It also keeps the counters of every module
and reads the same configuration image as the block. Records are applied in
stream order, with the decoder's malformed-record rules, error injection,
commit and drop mode.

The model is transaction level. It is given the accept cycle of each beat
of a frame, because the policers and the buffer admission depend on time,
and the credit returns with their cycles, because a packet's cells can
only be freed once the host has given it a credit. The NIC environment
gives it each frame whole at its end. On the switch build the requests of
four ports interleave, so the switch environment gives it a long frame's
admission request at the frame's second word and its payload words as
they arrive (``BlockModel.start_long`` and ``advance_long``, see
:doc:`switch`, "Top level").

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - file
     - content
   * - ``records.py``
     - record header, configuration image text, record decoder and its
       malformed-record causes (:doc:`interface`, :doc:`cfg`)
   * - ``config.py``
     - every table after the init sweep, row writes, commit, drop mode,
       sync and error injection
   * - ``ingress.py``
     - classification, checks 1 to 6 in order, packet and byte token
       buckets (:doc:`ingress`)
   * - ``admission.py``
     - buffer admission, reservations, trims, header cells, bank choice of
       the writers and cell release (:doc:`buffer`)
   * - ``parser.py``
     - parse graph walk, extraction and parse errors (:doc:`parser`)
   * - ``stage.py``
     - key, predicate, H3 hashes, exact, stash and ternary lookup with
       the segment ranges, action rows, VLIW ALUs and range checks
       (:doc:`stage`). ``stage_runner`` builds the stage function of each
       pipeline with its sizes
   * - ``deparser.py``
     - write-back, IPv4 and incremental TCP and UDP checksums, pop and
       push with the template (:doc:`deparser`)
   * - ``egress.py``
     - per-module queues, DWRR and credits of one output (:doc:`egress`),
       with the deficit correction at landing and the drop-mode
       eligibility of :doc:`egress_pipeline`
   * - ``egress_pass.py``
     - the egress pass of one launched packet, commit done and the hold
       limit (:doc:`egress_pipeline`)
   * - ``block.py``
     - the NIC build end to end and its counters

Two points of the model need care when you write a test.

* The buffer answer depends on the free count of each bank and on when the
  host frees cells (:doc:`interface`, "Buffer admission"). The model
  evaluates each admission with every free at the earliest and at the
  latest cycle that the ports allow, and one cycle either side of the
  request. A quota refusal needs the buffer not full, which fewer held
  cells favour, and few unreserved free cells, which more held cells
  favour, so after a release it can hold with part of the frees made and
  at neither end. The model therefore also evaluates the most held cells
  at which the buffer can still take the request, between the fewest and
  the most that the frees and the open packets allow, with the other
  modules' frees made first. When the answers differ, the frame is
  undecided: the model
  follows it as admitted, keeps its buffer changes apart and lists the drop
  reasons it may have instead (see "Bank counts after a release" below).
  The model keeps the cells of each module's packets in queue order and
  folds every change that no later request can miss, so a run of 20,000
  frames costs it about a minute and a half.
* The model runs the stateful operations of :doc:`interface` one packet
  after the other in the order the frames end, which is the sequential
  execution that the hardware must match. Each outcome lists its updates
  (stage, ALU, address, operation, operand, old and new word, returned
  value), and ``BlockModel.stateful_log`` holds all of them in order. A
  stateful word written by a record is applied when the test sends the
  record, so a test writes stateful words only while no frame of the
  module is in flight.

Where the specification leaves a choice, the model takes these readings:

* An oversize frame sends payload words up to the last one that ends at or
  below byte 9,212, so its chain holds at most 35 cells.
* The deparser program row is written only at index 0, although
  :doc:`interface` gives the resource a depth of 16, so a record with index
  1 to 15 is well formed and changes nothing.
* A cell read by egress is back on its free list at most 4 cycles after
  its packet's last transmit beat, because the read comes at least two
  cycles before the beat that carries the cell's last byte and the cell is
  freed three cycles after the read when no dropped chain is walked
  (:doc:`buffer`, "Reader and release path"). When a dropped chain may be
  walked around that beat, and for the cells of a dropped chain, the bound
  is 1,200 cycles.
* A write with the egress select, a stage above 3 and wrong framing
  (``tlast`` on the header word of a record with data words, or missing on
  a record without) is logged with cause 7 or 8 and not with cause 11,
  because :doc:`egress_pipeline` keeps the rule that the lowest code is
  logged.
* The deficit correction at landing is subtracted from the deficit, so a
  64-byte push at egress lowers it by 64 and a 50-byte pop raises it by 50.
  "Scheduler and issue" says both that the deficit is reduced by the landed
  minus the enqueued length and that the correction is added at the end of
  the landing cycle. The model takes the first, which makes a module pay
  for the bytes it pushes.
* A packet launched in drop mode has both ``bypass`` and ``drop`` set. The
  rule that a bypass packet is never dropped is read as "no unit adds a
  drop", so the packet is counted once, as module reloading in counter 21.
* Under ``MNS_LAYOUT_SMALL`` the vector holds M0 and M1 only, so M2 to M4
  and the bridged word (M7) do not exist. The model fills M0 and leaves
  the rest out. The egress parse programs take the reduced ingress depths,
  and the egress stateful arrays hold 1,024 words, so offset plus index
  must stay below 1,024 there where the page names 8,192.
* No port shows whether an issue spent a credit, because that depends on
  drop mode in the issue cycle. The model predicts it from its own drop
  mode at the launch, so it assumes that drop mode did not change between
  the issue and the launch. The testbench checks the prediction against
  ``credit_spent`` of the egress descriptor that it observes at the launch,
  and gives the model that bit instead while a drop mode record that the
  model has taken may not yet have reached the block.
* The cells of a packet dropped at egress are freed after the cycle in
  which its last beat would have left, which no port shows. The join
  passes the slots of an output in ring order, so the model frees them by
  the time the next packet leaves the same output, or at the drain.

Bank counts after a release
---------------------------

``ADMIT_FULL`` compares the reservations with four times the free count of
the smallest bank (:doc:`buffer`, "Admission"). No port or register shows a
bank's count, because ``BUFFER_FREE`` is the sum of the four, and a tie
between banks is broken against the bank that egress reads, which is not
visible either. Egress reads up to 8 cells ahead, a read that meets a write
to its bank is made again, and a freed cell may wait behind the walker of a
dropped chain, so whether a free lands before or after a write is open, and
that decides the bank the write takes. With two banks at 10 free cells, a
write to the first followed by the free of an older cell of the first
leaves 10 and 10, while a write to the second leaves 11 and 9.

The model therefore follows every bank from the writes only while no cell
has been freed since the buffer was last empty, and while no undecided
frame has taken a cell. Otherwise it uses ``max(0, 2,048 - H) <= min(f) <=
floor((8,192 - H) / 4)`` for ``H`` held cells, as :doc:`interface` states.
A request is full for certain when ``R + r`` is above four times the upper
bound and never full when it is at most four times the lower bound. In
between, both answers are possible, which a request meeting about 400
reserved cells reaches above about 1,950 held cells.

An undecided frame is handled as follows.

* Its buffer changes are booked to a token of the frame and counted apart.
  A later request is evaluated once without them and once with them, the
  latter capped at the module's static quota because the block never lets
  a module's usage pass it. A later answer that is the same both ways is
  exact, so a module without credit at its limit, or a module far from it,
  is still decided beside a module whose answers are open.
* The frame is expected on the transmit stream like any other, marked as
  undecided. When a packet of its module leaves, the scoreboard matches it
  against the undecided packets ahead of the module's next decided packet
  and that packet itself. The one it equals was admitted, and the
  undecided packets ahead of it were dropped. Its token then joins the
  exact counts or is discarded, and the queue positions that the credits
  are matched with move up.
* The drain ends when every decided packet has left. If undecided packets
  are still expected, the testbench waits until ``BUFFER_HELD`` and
  ``BUFFER_RESERVED`` read 0, because cells are freed only after their
  packet has left, and takes the rest as dropped.
* A dropped frame whose reason is still open (buffer quota or buffer full,
  or a pipeline drop when the frame was undecided at admission) takes its
  reason from the module's drop counters before they are compared. A
  counter that no assignment meets is reported as a mismatch.

The model still stops with ``AdmissionAmbiguous`` when an undecided frame
updates a stateful word or the ECC log, because later packets would see
the update or not. An exact model would need the reads between egress and
the buffer (``i_read_valid``, ``i_read_cell``, ``o_read_ready``) and the
walker's frees, cycle by cycle, which are signals between units and not
ports of the block.

Configuration images and tenant programs
----------------------------------------

``dv/model/image.py`` builds records for every resource from named fields,
with the row layouts of the rows pages, and writes them as a configuration
image. It also places exact-match entries in software. An entry goes into a
free slot of either of its two H3 buckets, entries are moved to their other
bucket along a random walk when both are full, and the last one left over
goes into the module's stash range. Action rows are written before the
match entries that point at them.

``ImageBuilder.egress_view()`` returns a builder that adds to the same
records with the egress select set, the egress row widths and the egress
index numbering, so the parser, stage and deparser methods and
``write_parse_graph`` write egress tables through it. ``egress_enable``
writes the enable row of a module and bank. For egress partitions,
``StageAllocator`` takes ``EGRESS_SIZES`` and ``ExactTable`` takes
``EGRESS``.

``dv/model/programs.py`` holds seven tenant programs and a pass-through
program. Each one writes its module's parse graph, key extractor, key mask,
segment entry, VLIW rows and table entries, and takes its partitions from a
per-stage allocator.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - program
     - behaviour
   * - ``L2Forward``
     - exact match on the destination MAC (H0 and W0). A hit writes the
       egress port into M1, a miss drops the packet
   * - ``Acl``
     - ternary rules on source and destination address, protocol and
       destination port, lowest index first. A deny rule drops the packet,
       and a packet that matches no rule passes
   * - ``Ipv4Router``
     - exact match on the IPv4 destination. A hit writes both MAC bytes of
       the destination, decrements the TTL and may rewrite the destination
       address, so the IPv4 checksum is recomputed and the TCP or UDP
       checksum is updated. A miss drops the packet
   * - ``VxlanDecap``
     - exact match on the VNI and a pop to the inner Ethernet header
   * - ``VxlanEncap``
     - exact match on the destination MAC, which writes the tunnel address
       and the VNI into W5 and W6 and pushes a 50-byte Ethernet, IPv4, UDP
       and VXLAN template with both fields laid over it
   * - ``FlowCounter``
     - per-flow packet counter in stateful array 0 and byte counter in
       array 1, indexed by the stats header. The stage before masks the
       frame length out of M0 into M2 for the byte counter
   * - ``Tracker``
     - saturating counter and minimum in array 0, conditional write
       (value above 0x80000000) and maximum in array 1, reads with both
       read codes, and a command whose two returns and a container ALU
       meet on one word
   * - ``PassThrough``
     - parses Ethernet, VLAN tags, IPv4 or IPv6 and TCP or UDP and leaves
       every byte unchanged

The two stateful programs parse a 12-byte stats header after UDP to port
0x4D53: a command (H8), a flow index (H9) and a value (W9), followed by a
second word (W10). Ternary entries turn each command into an action, and
command 0 or an unknown command takes action 0, which runs no stateful
ALU. The index selects the word in both arrays, within 16 words each. The
first result is returned into W9 over the value and the second into W10,
so both leave in the packet.

``dv/model/traffic.py`` puts one program on each of the 33 modules in
stage ``module % 8``. Modules 16 to 31 run the stateful programs, the odd
ones ``FlowCounter`` and the even ones ``Tracker``, so both stateful ALUs
of every stage are used. The kind of the other modules follows the module
number, and module 32 passes through. Tenant ``m`` is classified by VLAN
``100 + m``, the VXLAN decapsulation tenants by their VNIs and module 32
by the port default. The scapy frames built for each tenant hit or miss
its tables, and a stateful tenant's frames carry random commands, values
and indices, a few of them past the range. The image of that set is
committed as ``dv/tests/cases/tenants.img``. You regenerate it with
``python -m dv.model.traffic > dv/tests/cases/tenants.img``, and
``test_model.py`` fails when it is out of date.

Egress pass
-----------

The model runs the egress pass of :doc:`egress_pipeline` for every packet
that the tops launch at egress, and the top-level tests below check the
RTL against it. Egress records are decoded and applied like ingress
records, into their own parser, stage and deparser tables
(``ConfigState.egress``).

DWRR order between modules is not predicted. The testbench observes each
launch between ``mns_egress`` and the egress parser and passes it on with
``BlockModel.launch`` (or a list of ``Launch`` records with
``run_launches``), in the block's order and interleaved with the records,
because drop mode and the egress enable are read from the model's tables
as they stand at the call. Each launch gives the module, the cycle ``K``,
the output, the observed M3 and M4 and the credit bit of the issue, which
the model checks against its own prediction (``credit_seen``).
The ``n``-th launch of a module on an output takes that queue's ``n``-th
packet. When packets whose admission is still open are ahead in the queue,
the observed window picks the one launched, as the transmitted data does
on the transmit side. The model checks that M3 lies between 2 and
``K - Q - 2`` and that M4 lies within the module's usage that the buffer
model allows one cycle either side of the issue cycle ``Q + M3``. The
buffer model folds its counts up to two cycles before the latest
admission request, so a tally of an earlier cycle would count the folded
changes made after that cycle. The model therefore keeps each module's
folded changes of the last 1,024 cycles with their cycles, and takes back
those made at or after the cycle it tallies. Past that history, or behind
the fold for a module with a packet whose admission is still open, the
model checks M4 only against the module's static quota.

The top-level testbenches give each launch to the model in the cycle in
which they see it, two cycles after ``K`` and at least four after the
issue. The model must by then hold every change that the block's M4 can
count. The NIC testbench therefore gives a long frame's admission request
in the cycle of the request (``BlockModel.start_long``, two cycles after
the second beat, after that cycle's credit returns) and not at the frame's
end, as the switch testbench does with its words. The switch testbench
gives the credit of a queue that a quantum record serves from the cycle
in which the record was accepted, as soon as it sees the record and not
after the sync that follows it. An M4 outside the bound is an error on
both builds. Each test logs how many readings of packets with a decided
admission it checked, and how many of them against the counts rather than
the quota.

A packet dropped at egress keeps its landing slot, so the model frees its
cells only once a packet of the same output that was launched after it has
left.

The bank of a packet is the one sampled at ingress. The model keeps, per
module and bank, the packets counted from their ingress launch ``L`` to
their ingress release request (``L + 98``) or their landing (``K + 61``),
and from them gives the following:

* ``egress_bank_counts(module, cycle)``, both counts in a cycle,
* ``commit_done(module, flip)``, ``max(F + 105, X + 2)`` for a flip in
  ``F``, or None while a packet of the old bank has not launched,
* ``counts_zero(module)``, the first cycle in which drop mode off may
  find both counts at zero,
* ``apply_held(record, w, met)``, which applies a held record that was
  issued and logs one that was refused with cause 12, by the rule of
  ``held_record`` in ``egress_pass.py`` and ``BlockModel.bank_hold_limit``.

The flip cycle and ``w`` are not visible at the ports, so the testbench
supplies them and passes each held record through ``apply_held``. The
model does not time the landing buffer, the output join, the launch
arbitration, the egress maintenance slots or the enable's two-cycle delay,
and it does not walk the egress scrub classes.

The tests in ``dv/model/test_egress_model.py`` check the model against
values worked out by hand from :doc:`egress_pipeline` or built with scapy:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - case
   * - ``test_egress_record_encoding``, ``test_egress_malformed_records``,
       ``test_egress_select_ignored_by_control_records``
     - header words, egress indices, causes 2, 4, 6, 7 and 11
   * - ``test_release_image_passes_every_packet_unchanged``
     - egress tables loaded but the enable clear
   * - ``test_window_picks_the_launched_packet_among_open_admissions``
     - the observed window settles two open admissions
   * - ``test_ecn_by_queueing_delay``, ``test_ecn_by_buffer_usage``,
       ``test_usage_check_after_later_frames``
     - CE marking at a threshold of M3 and of M4, the M3 and M4 range
       checks
   * - ``test_usage_behind_the_fold_follows_the_history``
     - the M4 bounds behind the fold, tallied from the folded history,
       equal to those of a buffer model that never folds, over 90 frames
       with credits and sent packets
   * - ``test_egress_acl_drop_and_counters``
     - a deny rule, counter 26, the credit given back, the transmit
       counters
   * - ``test_drop_mode_at_the_egress_launch``
     - a queued packet dropped at its launch, with and without a credit
       spent
   * - ``test_vxlan_push_at_egress_after_an_ingress_pop``,
       ``test_pop_at_egress_after_an_ingress_push``
     - push and pop at egress, pushed length fields from the enqueued
       length, a pop to a header not parsed
   * - ``test_bridged_word_from_ingress_to_egress``,
       ``test_metadata_words_at_egress``,
       ``test_switch_output_port_in_egress_metadata``
     - M7 to M2, M0 with the output of the switch build, M3 and M4 read
       only
   * - ``test_egress_stateful_counter_on_consecutive_launches``,
       ``test_egress_stateful_index_on_the_segment_limit``
     - one word updated in consecutive cycles, range and 8,192-word limits
   * - ``test_egress_program_off_beside_one_on``
     - two modules with the same tables, one enabled, and the bank kept
       from ingress across a commit
   * - ``test_egress_partition_violation``,
       ``test_egress_double_bit_error_in_a_vliw_row``
     - a bucket at 256 or more, an egress ECC drop and its RAM number
   * - ``test_egress_exact_match_placed_in_software``
     - exact entries placed in an egress partition, their action rows,
       hits and a miss
   * - ``test_window_length_through_a_pass_through_egress_program``
     - frames of 257 to 1,500 bytes with an ingress pop and push, every
       byte
   * - ``test_small_egress_sizes_and_pass``
     - the egress sizes and segment width under ``MNS_LAYOUT_SMALL``, and
       one packet through an egress program there
   * - ``test_dwrr_deficit_correction_at_landing``,
       ``test_drop_mode_queue_needs_no_credit``
     - the deficit after pushes and pops, a negative deficit kept, a queue
       in drop mode without credit
   * - ``test_counted_commit_done``,
       ``test_ingress_pipeline_drop_leaves_the_count_at_its_release``,
       ``test_bank_hold_limit``,
       ``test_old_bank_write_refused_past_the_hold_limit``
     - commit done from the last landing or release, commit done at
       ``w + BANK_HOLD_LIMIT`` and ``w + BANK_HOLD_LIMIT + 1``, an old-bank
       write refused and then issued

Top-level testbench
-------------------

``dv/top/tb_nic_top.sv`` only renames the ports of ``mns_nic_top`` to the
names that cocotbext-axi expects. ``dv/top/top_env.py`` drives the receive,
management and credit streams with ``AxiStreamSource``, takes the transmit
stream with ``AxiStreamSink`` and reaches the registers with
``AxiLiteMaster``. A monitor samples every port at the falling edge of each
cycle. It hands each received frame to the model with the accept cycle of
every beat, as soon as its last beat is taken, gives a long frame's
admission request to the model in the cycle in which the block makes it,
and passes every credit return to the model. It also checks that the
start bit (``o_tx_tuser``) is set on the first beat of every transmitted
packet and on no other beat. A scoreboard compares each transmitted packet, byte
for byte, with the next packet the model expects for its ``tdest``. The
order between modules is not compared, because DWRR decides it from timing
that the model does not follow, but the order within each module is. A
packet that differs from the expected one is reported as a duplicate when
it equals a packet that already left, as reordered or lost when it equals
a later expected one, and as a mismatch otherwise. A packet that never
leaves stops the drain. ``dv/top/test_scoreboard.py`` runs the scoreboard
without a simulator on a duplicated, a reordered, a lost and a changed
packet and checks that each one is reported.

Configuration is sent as the records of an image file, and the model reads
the same file. A test waits for a sync record to complete before it sends
traffic. Every test ends in the same way: all frames have been received,
every expected packet has left and no unexpected one has, all 21 counters
of every module match the model, and the cell audit reads
``BUFFER_FREE`` 8,192, ``BUFFER_RESERVED`` 0 and ``BUFFER_HELD`` 0.

You run the model tests with ``pytest dv/model`` and the top-level tests
with ``pytest dv/top``. Both run under ``make test``. The top level is
built once into ``build/top_nic`` and each test runs in its own simulation
under ``build/top_nic/run/<testbench>.<test>`` (for example
``build/top_nic/run/top_tb.latency``), so ``pytest -n`` spreads them over
your cores. The folder and the coverage counter file carry the testbench
name because two testbenches of one top hold a test named
``reset_mid_traffic``, and side by side they would share one results file.
The build is repeated only when a source file changes.

Test plan
---------

.. list-table:: Model tests (``dv/model/test_model.py``)
   :header-rows: 1
   :widths: 28 72

   * - test
     - checks
   * - ``test_image_round_trip``
     - image text written and read back, the example of :doc:`interface`
   * - ``test_tenant_image_is_current``
     - the committed tenant image is what the builder writes
   * - ``test_small_tenant_image_is_current``
     - the same for ``tenants_small.img`` at the reduced sizes
   * - ``test_small_sizes_and_traffic``
     - the sizes and row widths at the reduced sizes, and 600 random frames
       of the reduced tenant set through the model, using every stateful
       ALU
   * - ``test_malformed_records``
     - every cause code of the decoder
   * - ``test_leftover_words_after_reset_are_discarded``
     - words before the first start word are dropped silently
   * - ``test_h3_is_linear_and_buckets_stay_in_partition``
     - hash linearity, bucket range of a partition
   * - ``test_classification_paths``
     - VLAN, QinQ, VXLAN over IPv4, Geneve over IPv6, IPv4 options, a
       fragment, an unknown VNI, an invalid map row, the port default
   * - ``test_ingress_drop_reasons_in_order``
     - reasons 1 to 8 and 10, their order, receive and drop counters
   * - ``test_policer_fractional_rate``
     - byte bucket at 1.5 bytes per cycle, checked three cycles after the
       last beat
   * - ``test_pipeline_drop_reasons``
     - stateful range, partition violation decided by the hash, parse
       error of a module without a program
   * - ``test_parse_limits``
     - a header past the frame end, a walk that never accepts
   * - ``test_l2_forwarding``, ``test_acl``, ``test_ipv4_rewrite_checksums``,
       ``test_vxlan_decapsulation``, ``test_vxlan_encapsulation``,
       ``test_pass_through_keeps_bytes``
     - each tenant program on known packets, with every IPv4, TCP and UDP
       checksum confirmed by scapy, lengths of the pushed headers and
       frames from 60 to 9,212 bytes
   * - ``test_cuckoo_placement_fills_a_partition``
     - 120 keys in 16 buckets and a stash of four, every key found
   * - ``test_buffer_quota_and_full``
     - jumbo frames without credit up to the dynamic threshold, then
       ``ADMIT_FULL`` with the buffer nearly full
   * - ``test_open_admission_follows_the_block``
     - two requests at a quota of 2 cells while a packet's cells may be
       freed are both open, the block sends the later one, so the earlier
       one is counted as a quota drop
   * - ``test_open_admission_taken_as_granted``
     - the same requests with the earlier one sent, the later one taken as
       dropped when the buffer has emptied, and no count left behind
   * - ``test_open_admission_leaves_other_modules_exact``
     - a module without credit at its quota is refused exactly beside an
       open answer of another module, whose count stays within its quota
   * - ``test_open_drop_reasons_from_counters``
     - drops that may be quota or buffer full take their reasons from the
       counters, and counters that no assignment meets leave a drop open
   * - ``test_switch_long_request_before_a_shorter_frame``
     - on the switch build a long frame's request and first payload cell,
       made at its second word, are seen by a short frame of another port
       that ends first, which is refused at the module's quota
   * - ``test_switch_long_request_behind_a_short_one``
     - a long request in the cycle of a short request of another port is
       made one cycle later and sees the short frame's grant. On the NIC
       build it keeps its cycle
   * - ``test_commit_switches_bank``
     - a commit moves the next packet to the other bank
   * - ``test_parser_ecc_log``
     - a single-bit error in a parse program row logs nothing, double-bit
       errors in a transition row and then a state row of a higher index
       log the state row, and the other bank stays clean until its own row
       is hit
   * - ``test_stateful_double_bit_error``
     - a word in error drops only the commands that use its ALU, ALU 0 is
       named when both words are in error, and clean writes end the drops
   * - ``test_stateful_ecc_row_at_both_sizes``
     - the ECC row of a word of each array is ``alu * 32768 + address`` at
       the full and the reduced sizes
   * - ``test_dwrr_shares_1_2_4_8``
     - 20,000 mixed packets of four modules weighted 1:2:4:8, each
       module's bytes within 3% of its share
   * - ``test_dwrr_blocked_tenant_moves_no_one``
     - a module without credit for the whole run moves no other module's
       bytes by more than 1%
   * - ``test_dwrr_rules``
     - a quantum below the packet length, a zero quantum, no credit

.. list-table:: Top-level tests (``dv/top/top_tb.py``)
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks and covers
   * - ``first_cycle_after_reset``
     - an AXI4-Lite read and write presented for the first cycle after
       reset, and a frame, a sync record and a credit held on the streams
       from reset on
     - AXI4-Lite ready in the first cycle and answering during the sweep,
       ``INIT_DONE`` low during the sweep, each stream taking its held
       transfer in its first ready cycle, the frame counted, the sync
       counted, the credit of two letting exactly two packets leave
   * - ``random_traffic``
     - 1,200 frames of 60 to 9,212 bytes from all 33 modules and every
       tenant program, mostly hits, with idle gaps
     - every packet, counter and the cell audit against the model, and
       both stateful ALUs of every stage used by some packet
   * - ``host_backpressure``
     - random host ``tready``, then a stall of 3,000 cycles under traffic
     - no packet leaves during the stall, ``rx_tready`` never falls,
       every packet against the model (requirement 3, host DMA)
   * - ``credits``
     - traffic with no credit after reset, credits of three, an unknown
       queue, one credit per cycle to two queues, saturating returns
     - no packet without a credit, one packet per credit, a queue without
       credit holds up no other (design review 8)
   * - ``drop_reasons``
     - one module per drop reason, MAC errors on short and long frames,
       a runt, policers, quota on short and long frames, a double-bit error
       injected into a deparser program, parse error, partition and
       stateful range violations, program drop, the buffer filled with
       jumbo frames without credit, a malformed record
     - every reason from 1 to 16 except oversize reached and counted
       against its module, the buffer counts at the limit against the
       model, ``ECC_DOUBLE``, ``ECC_LOG`` and the interrupt, the
       record-error log (design review 3 and 13)
   * - ``cut_and_oversize_frames``
     - long frames cut by a new start beat after 1, 2, 3, 8 and 72 beats,
       frames of 9,213, 9,340 and 9,400 bytes, each followed by a good
       frame
     - MAC error for the cut frames and oversize for the long ones, the
       frames after them delivered, counters and the cell audit
   * - ``jumbo_drops_in_last_stage``
     - module 21 runs a stage-7 ACL that drops one UDP destination port.
       One 9,212-byte frame to that port alone with ``BUFFER_HELD`` read
       in a loop, then 12 jumbo and 6 short frames to the port and 6 of
       each to another port, spread among 240 frames of the other modules
       (60 to 9,212 bytes) at 200 Gb/s. Module 21 gets one credit per
       frame that passes
     - all 35 payload cells held before the frame alone is dropped and
       none after it, every dropped frame counted as a program drop and
       every other frame delivered, against the model and by count from
       the stimulus, no passing packet held back for want of a credit,
       ``rx_tready`` never low, counters and the cell audit (design
       review 3)
   * - ``reset_mid_traffic``
     - reset during a long frame with records and credits in flight, then
       the rest of a frame, a leftover record word and a credit held from
       reset on
     - no packet leaves after the reset, the rest of the frame is one MAC
       error drop of module 32, the leftover word is not decoded, the
       credit is taken in its first ready cycle, reset values and the cell
       audit, traffic after a reload (design review 8 and 14)
   * - ``latency``
     - 60-byte frames of one module, idle and between frames of all other
       modules at line rate, which have no credit so that egress stays
       free, with the ECN-marking egress program of every module loaded
     - first beat accepted to first transmit beat, and to ``o_enq_valid``
       of the buffer when the simulation exposes it, constant and equal to
       the figures of :doc:`units` (acceptance target 2)
   * - ``line_rate``
     - frames of 60, 61, 124, 125, 128, 129, 252, 256, 257, 1,496 and
       9,212 stream bytes from all 33 modules, offered at 200 Gb/s, with
       the ECN-marking egress program of every module loaded
     - no drop, every frame delivered, processed at egress and checked,
       ``rx_tready`` never low, delivered rate and latency spread
       (acceptance target 1, design review 7 and 9)

.. list-table:: Reset tests (``dv/top/reset_tb.py``)
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks and covers
   * - ``readies_low_in_reset``
     - after the sweep, a frame, a sync record and a credit of one offered
       from the cycle before each of five resets of 1 to 5 cycles, by
       stream models that are not reset
     - every ready, read after both clock edges, low in every cycle with
       ``i_rst_n`` low, no transfer in reset, each held transfer taken in
       its first ready cycle after the sweep, the sync counted, and the
       credit letting exactly one packet of its queue leave
   * - ``short_resets_under_traffic``
     - resets of 1 to 5 cycles, each after 600 cycles of 60 to 256-byte
       frames of every module at 200 Gb/s, then 300 frames after the last
       sweep
     - the RTL assertions through every reset, every packet before each
       reset and after the last one against the model, counters and the
       cell audit
   * - ``reset_cuts_transmit_packet``
     - eight resets of 1 to 5 cycles after 3 to 10 beats of a 9,000-byte
       packet of module 0, the host holding ``tready`` high one cycle in
       three and not reset, some of them with ``tready`` high in the first
       reset cycle. After each sweep one packet of 60 to 460 bytes of
       module 1 or of module 0 again
     - ``o_tx_tvalid`` low in every cycle with ``i_rst_n`` low, the host
       dropping exactly the beats sent before the reset when the next start
       beat arrives, and the next packet intact, alone and equal to the
       model
   * - ``one_cycle_reset_with_irq_raised``
     - the sync cause alone enabled, a sync record, then a one-cycle reset
       after 600 cycles of frames of module 1
     - the RTL assertions through the reset, ``o_irq`` low in every cycle
       from the first cycle after the reset, ``IRQ_STATUS`` and
       ``IRQ_ENABLE`` zero after the sweep, and 100 frames after it
       against the model
   * - ``one_cycle_reset_during_writes``
     - module 1 committed to bank 1, then 300 back-to-back VLAN map writes
       of one data word and a one-cycle reset 80 cycles after the first is
       taken
     - the RTL assertions through the reset, a read of ``ACTIVE_BANK_LO``
       accepted in the first cycle after the reset returning zero, both
       halves zero after the sweep, and 100 frames after it against the
       model

The switch build runs the same five tests in ``dv/switch_top/reset_tb.py``
with the four receive readies, a frame held on every port and the long
packet sent to output 1. The reduced-size builds run every test but
``readies_low_in_reset``, ``reset_cuts_transmit_packet`` with a long
packet of 1,500 bytes.

.. list-table:: Stateful top-level tests (``dv/top/stateful_tb.py``)
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks and covers
   * - ``same_word_line_rate``
     - 300 frames of 60 bytes of one flow, one per cycle, then 200 at
       200 Gb/s with jumbo frames and every counter command, then 600
       tracker frames on two words one per cycle, and read frames
     - the results of every packet against the model and against a
       sequential reference in the test, a saturating counter reaching
       0xFFFFFFFF and staying there, the final words read back in the data
       path (requirements, corner case of same-word updates, design review
       3 and 5)
   * - ``segment_limit``
     - indices at the range limit and one above it for each stateful ALU
       alone and both, a range that ends at the last word, one that runs
       past it, commands that enable no stateful ALU with indices up to
       0xFFFF, then the same cases back to back
     - range limit minus one served, the limit dropped with
       ``DROP_STATEFUL_RANGE`` and counted, no drop without a stateful ALU
       (design review 13)
   * - ``commit_mid_pipeline``
     - every overlay of one module's other bank written under its traffic
       (parser, key extractor, key mask, segment, VLIW rows in all eight
       stages and deparser), then two commits with the module's frames
       every few cycles and two other modules, one of them a counter on
       one word, running beside them
     - each packet equal to the model on the bank it launched in, the flip
       between two packets with old-bank packets still in the pipeline,
       the first new-bank packet within 150 cycles of the commit,
       ``COMMIT_DONE``, and the other modules' packets and stateful results
       against the model
   * - ``shadow_swap``
     - exact, stash and ternary entries with the same keys loaded into a
       shadow partition above the active one under traffic, flipped by a
       commit, then a new generation loaded below it and flipped back
     - every packet hits only the entries of its own bank, and the
       generations follow each other (design review 1)
   * - ``stateful_write_among_updates``
     - two modules counting on a word each in one stage at 200 Gb/s, and
       a stateful write record to one of the words in their midst
     - the write lands between two packets: the counts follow the model
       until one packet returns the written value plus one, and the later
       ones continue from it, the other module's counts unchanged, and a
       read of the word at the end (design review 5)

A packet's bank around a commit is decided by the hardware, so the test
predicts each of the module's packets in a window after the commit on
both banks. The scoreboard takes the new-bank prediction from the first
packet that matches it, and every later packet of the module must match
the new bank too. Stateful words have no register, so the final words are
read by packets whose action reads them. A stateful write record among
packets is handled the same way: the model does not apply it, and the
test accepts the counts of the module from the first packet that returns
the written value plus one, at the same distance from the model's counts,
and moves the model's word by that distance once the traffic has drained.

The line-rate sweep uses stream lengths, which are the frame sizes less
the 4-byte FCS. The worst case for the 1,024-bit stream is therefore a
129-byte stream frame (133 bytes with the FCS), which takes two beats per
153 wire bytes, and it is in the sweep together with its neighbours. The
129-byte frame of the requirements is 125 stream bytes and takes one beat.

.. list-table:: Acceptance tests (``dv/top/acceptance_tb.py``)
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks and covers
   * - ``dwrr_shares``
     - 20,000 frames of 60 to 9,212 stream bytes (55% of 60 bytes, 1% of
       9,212) at 200 Gb/s from four pass-through modules with quanta of
       256, 512, 1,024 and 2,048 bytes and static quotas of 384 cells. Each
       frame goes to the module furthest behind its weighted share of the
       bytes offered so far. The host model takes beats at a fixed rate,
       set so that each module offers 1.6 times its share of what the host
       takes, posts 1,024 receive descriptors per queue when the traffic
       starts and one more for every packet it takes, every 64 cycles, so
       credits never limit a weighted queue. A 60-byte probe of a fifth
       module every 150 cycles. Every module marks at egress
     - each module's delivered bytes over the window within 3% of its
       weighted share, each module offering at least 1.5 times its share
       in the window and refused by its quota before the window opens,
       every queue holding a packet throughout the window, the queue depths
       sampled every 1,000 cycles, ``BUFFER_RESERVED`` plus
       ``BUFFER_HELD`` sampled every 2,000 cycles and never above the sum of
       the quotas, every packet, counter and the cell audit against the
       model with the buffer's open answers followed, the probe's first
       beat to ``o_enq_valid`` constant at 105 cycles (acceptance targets 2
       and 3)
   * - ``dwrr_backpressured_tenant``
     - the run of ``dwrr_shares`` with 5% more frames from module 20,
       which has a quota of 128 cells, alpha 1/16 and never a credit. Its
       slots are idle in ``dwrr_shares``, so both runs offer the other
       frames in the same cycles, and the run without module 20 offers
       95% of 200 Gb/s. The run without module 20 is taken from
       ``dwrr_shares`` when that test passed on the same build and
       testbench sources, and is otherwise simulated after a reset in the
       same test
     - no other module's delivered bytes in the window moved by more
       than 1%, module 20 refused only with ``DROP_BUFFER_QUOTA``, each of
       its admitted packets enqueued, ``rx_tready`` never low, the checks
       of ``dwrr_shares`` on both runs (acceptance targets 2 and 3)
   * - ``buffer_quota_and_threshold``
     - quota rows from the image: module 9 a static quota of 300 cells,
       modules 10 and 13 alpha 1/16. Frames of each module without credit,
       spaced so that no answer depends on the timing of a neighbour: module
       9 with mixed sizes and then single cells, module 10 alone, and module
       13 beside 110 jumbo frames of two other modules. Each module's cells
       are freed before the next one starts
     - module 9 holding exactly 300 cells, modules 10 and 13 holding the
       largest usage that the dynamic threshold of :doc:`buffer` allows,
       481 cells alone and fewer beside the others, the counts against
       the model, refusals counted as ``DROP_BUFFER_QUOTA``, the cell audit
   * - ``full_reload``
     - the tenant image with frames of all 33 modules at 200 Gb/s, module 2
       in every fourth slot with 60-byte frames and without credit until
       the end. In the second run, after a reset, module 2 is reloaded
       under the traffic: drop mode on, every overlay row of the parser,
       the eight stages and the deparser in its idle bank, its exact
       bucket, stash and action rows, its egress program, commit, drop
       mode off (3,262 words). Every module marks at egress
     - the other modules' packets bit-identical and in the same order in
       both runs, module 2's packets first on its old bank, then dropped as
       reloading, then on its new bank and never a mix, the first beat
       launched on the new bank (last beat accepted plus 5) at most 150
       cycles after the commit record is accepted, counters and the cell
       audit of both runs, the probe latency constant (acceptance targets 2
       and 4)

The window of the DWRR runs starts 40,000 cycles after the first frame
and ends when the last weighted frame of the run has been accepted. A
queue holds a packet from the cycle in which the model puts its
descriptor on ``o_enq_valid`` (first beat plus 105 for a 60-byte frame)
until its last transmit beat. Because every weighted module is held at
its quota while its queue is served, most of its refusals meet a free of
one of its own cells and are open answers that the scoreboard follows.
The share check was run once against a deliberate fault in a copy of
``rtl/``, never in ``rtl/`` itself. In the copy, the quantum write of
``mns_egress`` swaps modules 11 and 15 (weights 4 and 8): the line
``.i_quantum_queue(cfg_module_r),`` of ``rtl/egress/mns_egress.sv``
became ``.i_quantum_queue(cfg_module_r == 11 ? module_id_t'(15) :
cfg_module_r == 15 ? module_id_t'(11) : cfg_module_r),``. The NIC top was
built from the copy with ``MNS_RTL_ROOT`` and its own ``MNS_BUILD_ROOT``,
and ``dwrr_shares`` failed with "a share deviates by +67.94%, the limit
is 3%". The deviations were +19.02%, +18.20%, +67.94% and -40.90%.
Module 11 then offers less than the share it is served, so its queue ran
empty in the window, which the test also reported. Every packet and
counter still matched the model, which does not predict the order between
modules.

The model cannot place management records between frames, so in
``full_reload`` the records reach only the block, and the reloaded
module's packets are compared with the model's packet on each bank.

.. list-table:: Buffer-full tests (``dv/top/buffer_full_tb.py``, ``dv/switch_top/buffer_full_tb.py``)
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks and covers
   * - ``no_credit_during_fill`` (NIC)
     - pass-through programs, a static quota of 120 cells on modules 0 to
       3 and the reset quota on the others. 6,000 frames of all 33 modules
       at 200 Gb/s with no host credit, 70% of 60 bytes and the rest of
       128, 192, 256, 1,496 and 9,212 bytes, sizes held near the limit as
       described below. Modules 29 to 32 send one frame in 150 and stay
       light. Then one-cell frames of the light modules 120 cycles apart,
       eight more than the free cells, a jumbo frame and a frame of a
       heavy module, then credit for every module
     - ``BUFFER_RESERVED`` and ``BUFFER_HELD`` every 1,000 cycles, held
       cells never falling before the credit, both against the model
       after the fill and at the limit. At the limit 8,189 cells held,
       none reserved and 3 free, the last frames refused as buffer full.
       Each module's cells at the limit within its quota, equal to the
       model and adding up to ``BUFFER_HELD``, modules 0 to 3 at exactly
       120. Frames offered less packets delivered equal to each module's
       quota and full drop counters, both reasons reached. Every packet,
       counter and the cell audit against the model, every admitted frame
       enqueued once and each 60-byte frame at 105 cycles, ``rx_tready``
       never low (requirements 2 and 3)
   * - ``credit_trickle_during_fill`` (NIC)
     - the same with one credit every 64 cycles to each module in turn
       during the fill and the top-off, and the size mix kept up to the
       limit
     - the same checks, without the figures that hold only while no cell
       is freed. The registers are read with the trickle paused, and both
       refusal reasons must be reached
   * - ``outputs_held_during_fill`` (switch)
     - the same modules and quotas, module ``m`` on input and output
       ``m mod 4`` and every queue held by a zero quantum. 2,600 frames
       per port at 50 Gb/s, 65% of 60 bytes and the rest of 100, 192, 256,
       1,496 and 9,212 bytes, the long ones only close to the limit. The
       top-off on the light module's own port and the jumbo frame on one
       port alone, then the quanta restored
     - the checks of ``no_credit_during_fill``, with each 60-byte frame
       enqueued at 109 cycles and ``tready`` low only in front of a start
       beat, for at most three cycles (:doc:`switch`, "Line rate")
   * - ``output_trickle_during_fill`` (switch)
     - the same with the reset quanta and the transmit ``tready`` of every
       output high in one cycle of 32 during the fill
     - as ``credit_trickle_during_fill``, with the outputs paused for the
       register reads
   * - ``long_frames_held_during_fill`` (switch)
     - the fill of ``outputs_held_during_fill`` with the size mix sent as
       on the NIC build, so frames of 1,496 and 9,212 bytes overlap on the
       four ports from the start until close to the limit and again once
       they must be refused as full
     - the checks of ``outputs_held_during_fill``, and long frames that
       asked while a long frame of another port was open both admitted and
       refused as buffer full, and short frames judged below 400 unreserved
       free cells while a granted long frame of another port was open

Admission refuses before the buffer holds all 8,192 cells. With alpha 8, a
module is refused once its usage plus the request exceeds eight times the
unreserved free cells, so during the line-rate fill the modules that hold
the most cells stop first, and only modules holding few cells are still
admitted near the end. Those meet the full rule, ``R + r > 4 * min(f)``
(:doc:`buffer`, "Admission"). While no cell is freed, the writers take the
most-free banks, so the four free counts stay within one of each other. A
one-cell request with nothing reserved is then granted down to one free
cell in every bank and refused once a bank is empty, at three free cells,
so the spaced frames of the top-off end at 8,189 held cells. A request
that meets reservations not yet taken can come closer, up to every cell,
because the rule adds ``R`` rather than the cells already held, but such
an answer depends on the timing of the other requests. The top-off frames
are spaced by 120 cycles, so every earlier reservation has been taken.

The register map has no count per module, so a module's cells at the
limit are taken from the packets it delivers once it is served. No cell is
freed without a credit, so every delivered packet held its cells at the
limit: one header cell and ``ceil((L - 256) / 256)`` payload cells for a
pass-through packet of ``L`` bytes.

The model decides an answer only when it stays the same with the counts
one cycle earlier or later. A frame of 193 bytes or more returns part of
its reservation in a later cycle, which can change a neighbour's answer at
the limit, so once the model counts fewer than 400 unreserved free cells
(``F - R``) the fill sends a 60-byte frame in place of a longer one. Below
28 it sends long frames again. A long frame asks for 37 cells, and while
no cell is freed ``F - R`` only falls, so ``R + 37 > F >= 4 * min(f)``
holds whatever the timing and the frame is refused as full without
reserving anything. On the switch build a long frame of another port
that is still open gives back up to 36 cells less its payload cells when
it ends, so ``long_frames_held_during_fill`` adds those cells to ``F - R``
before it compares with 28. The other two switch forms
send long frames only below 28 free cells and a 60-byte frame in their
place before.

With credit during the fill, cells come back while the buffer is nearly
full, and the model then bounds the smallest bank instead of following it
(see "Bank counts after a release"). Most answers near the limit are then
open, and the scoreboard follows the block. The NIC fill keeps its size
mix up to the limit. The switch fill sends long frames only once the model
counts fewer than 28 unreserved free cells, as in the held form, with the
open packets counted as admitted. Because cells come back, such a frame can
still be admitted, and the model judges its request at its second word
like any other. No figure that holds
only while no cell is freed is checked. Instead, every packet, the
per-module drop totals, the cell audit and the enqueue latency are
checked, and both refusal reasons must be reached. The registers are read
with the credit or the outputs paused, because the three reads are a few
cycles apart.

.. list-table:: Trickle forms, last run
   :header-rows: 1
   :widths: 30 35 35

   * - figure
     - ``credit_trickle_during_fill`` (NIC)
     - ``output_trickle_during_fill`` (switch)
   * - line-rate fill
     - 6,000 frames over 50,835 cycles
     - 10,400 frames over 24,203 cycles
   * - after the fill (free, reserved, held)
     - 31, 0, 8,161
     - 33, 0, 8,159
   * - top-off, then a jumbo and a heavy frame
     - 39 admitted, both admitted
     - 41 admitted, both admitted
   * - highest reserved plus held in the samples
     - 8,169
     - 8,184
   * - frames offered, delivered
     - 6,041, 4,316
     - 10,443, 9,160
   * - refused as buffer quota, as buffer full
     - 1,510, 215
     - 1,233, 50
   * - packets with an open answer at the drain
     - 4,183
     - 7,425
   * - drops whose reason came from the counters
     - 1,707 of 1,725
     - 1,283 of 1,283
   * - 60-byte frames, first beat to ``o_enq_valid``
     - 105 cycles for all 3,093
     - 109 cycles for all 6,643
   * - run time
     - 125 s
     - 180 s

Nearly every drop reason in these runs is open, so they check the split
between quota and full refusals only as far as each module's counters add
up to its lost frames.

.. list-table:: Long frames on four ports, ``long_frames_held_during_fill``, last run
   :header-rows: 1
   :widths: 50 50

   * - figure
     - measured
   * - line-rate fill
     - 10,400 frames over 63,061 cycles
   * - after the fill and after the top-off (free, reserved, held)
     - 3, 0, 8,189 both times, equal to the model
   * - top-off, then a jumbo and a heavy frame
     - all 11 and both refused as buffer full
   * - frames offered, delivered
     - 10,413, 4,269
   * - refused as buffer quota, as buffer full
     - 3,552, 2,592
   * - long frames that asked while a long frame of another port was open
     - 168 admitted, 12 refused as buffer quota, 293 as buffer full
   * - short frames judged below 400 unreserved free cells while a granted
       long frame of another port was open
     - 9, one of them refused as buffer quota
   * - cells held at the limit
     - 120 by each of modules 0 to 3, 211 to 410 by the other heavy
       modules, 13 or 14 by each light module
   * - packets with an open answer at the drain
     - 1, a drop whose reason came from the counters
   * - 60-byte frames, first beat to ``o_enq_valid``
     - 109 cycles for all 2,866
   * - run time
     - 128 s

With long frames in the mix the buffer reaches the limit of the full rule
during the line-rate fill, so the top-off finds it full. Because the fill
sends 60-byte frames between 400 and 28 unreserved free cells, few short
frames meet an open long frame close to the limit.
``jumbo_frames_on_four_ports`` (:doc:`switch`) covers that case with jumbo
frames on all four ports up to the limit.

.. list-table:: Isolation tests (``dv/top/isolation_tb.py``)
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks and covers
   * - ``drop_mode_around_reload``
     - every module at line rate. A burst of short frames of module 6,
       20 quiet cycles, then drop mode on with a full reload of module 6
       from L2 forwarding to IPv4 routing on the same partitions right
       behind it, while its frames keep arriving. Quiet again, drop mode
       off, then its frames on the new program
     - the burst's frames still in the pipeline finishing on the old
       program, the module's frames in drop mode counted as module
       reloading and shown by ``DROP_MODE_LO``, the new program rewriting
       packets, and every frame of the other modules equal to a model run
       of the same frames without drop mode and reload (requirement 4)
   * - ``reserved_port_frames``
     - frames whose outer UDP destination is the reserved port on modules
       0, 6, 13, 20, 27 and 32, over IPv4, IPv6 and two tags, from 60 to
       1,500 bytes, each carrying records that would remap, disable,
       commit and sync its module. The same probe frames of every stateless
       module before and after them. The port as UDP source and as the
       inner destination of a VXLAN frame, and after it is disabled
     - only the receive and reserved-port counters move, no record inside
       a frame is decoded (sync and error counts, bank, drop mode and
       commit registers unchanged), the probes leave with the same bytes
       and counts as before (requirement 4)
   * - ``action_entry_double_bit_error``
     - the same 1,200 frames at line rate twice, with a double-bit error
       injected through ``ERR_INJECT`` into the action row of one exact
       entry of module 12 between the two runs
     - only the frames that hit the entry are dropped and counted as ECC.
       Every stateless module leaves the same bytes in both runs, and every
       module other than 12 the bytes of a model run without the error.
       ``ECC_DOUBLE`` of module 12 alone, ``ECC_LOG``, the interrupt and
       its clear
   * - ``vlan_map_double_bit_error``
     - the VLAN map row of VID 342 written with a double-bit error, then
       200 frames of every module with five frames of 60 to 200 bytes
       tagged with VID 342 among them, one of them VXLAN with a VNI that no
       entry holds. Also on the switch build and at the reduced sizes
     - each of the five dropped as ECC and counted in counter 18 of the
       operator module, ``ECC_LOG`` naming RAM 1 and row 342 without a
       module, no ``ECC_DOUBLE`` flag, the interrupt cause, received
       packets equal to transmitted plus dropped on every module, and every
       counter against the model
   * - ``parser_double_bit_error``
     - frames of every module at line rate in four runs of 300, module 2
       in about a sixth of them. Before the second run a double-bit error
       is injected into transition row 20 of module 2's parse program,
       before the third into state row 7, and before the fourth both rows
       are rewritten clean
     - every frame of module 2 dropped as ECC while a row is in error and
       none in the clean runs, ``ECC_LOG`` read after each run against the
       model and against the row rule of :doc:`parser` (RAM 0x11, then
       0x10 because state rows come first), ``ECC_DOUBLE`` of module 2
       alone, the interrupt, and the log kept after the flags are cleared
   * - ``stateful_word_double_bit_error``
     - frames of every module at line rate in three runs of 300, with the
       flow counter of module 17 sending the four counter commands to
       words 0, 2 and 5. Before the second run word 2 of its packet array
       is rewritten with a double-bit error, and before the third it is
       rewritten clean with the same value
     - the commands that run ALU 0 on word 2 dropped as ECC, the byte-only
       command on that word still counted, every packet and counter
       against the model, ``ECC_LOG`` against the model and the RAM
       numbers of :doc:`stage`, ``ECC_DOUBLE`` of module 17 alone, and the
       interrupt
   * - ``policers_at_line_rate``
     - a packet bucket on module 3 and a byte bucket on module 20 below
       their load, one frame of each in every ten and the other modules
       filling the stream at 200 Gb/s
     - the admitted packets and bytes of each policed module within the
       token-bucket bound, every frame of the other modules delivered
       (requirement 3)
   * - ``jumbo_bit_rate_policer``
     - a byte bucket of 20 bytes per cycle and a burst of 18,432 bytes on
       module 9, which sends one frame of 7,000 to 9,212 bytes (about half
       of them 9,212) in each of 40 periods of about 290 cycles. The other
       modules fill each period with frames of 60 to 1,496 bytes at
       200 Gb/s
     - each frame passed or dropped as the model predicts, both outcomes
       and a 9,212-byte frame among the drops, the admitted bytes within
       the token-bucket bound, the bit-rate policer counter equal to the
       frames lost, every frame of the other modules delivered (design
       review 3, requirement 3)

The policed modules of ``policers_at_line_rate`` send one frame of a fixed
size every ten frames, and the longest gap between two of them adds less
than one frame's cost to the bucket. Once traffic runs the bucket never
reaches its burst, so the admitted cost over the checks from cycle ``t0``
to ``t1`` lies between ``R * (t1 - t0 + 1)`` and that plus the burst
``B``.

``jumbo_bit_rate_policer`` keeps the same property with jumbo frames. The
test asserts that ``R`` times the longest gap between two checks, plus
one cycle, is at most the smallest frame, and that the largest frame plus
that refill is at most ``B``. After a pass the bucket then stays below
``B``, and after a drop it holds less than one frame plus the refill. The
first check sees a full bucket, so the admitted bytes lie above
``R * (t1 - t0)`` and at most that plus ``B``. A bucket charged with the
256 bytes of the header window would admit nearly every frame and break
the upper bound.

.. list-table:: Scrubber tests (``dv/top/scrub_tb.py``)
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks and covers
   * - ``single_bit_errors_corrected``
     - single-bit errors through ``ERR_INJECT`` in one idle row of every
       RAM class and two stateful words, the walk narrowed to rows 0 to 15
       of stages 0 and 5, pass-through traffic of every module at 30% of
       line rate
     - every error corrected and counted in its class within the first
       pass, ``ECC_CORRECTED``, ``SCRUB_LAST``, the interrupts, the pass
       length against the interval, and the next pass finding every row
       clean
   * - ``double_bit_error_flags_owner``
     - double-bit errors in idle rows of the VLAN map, a segment entry, a
       VLIW row, a bucket row, an action row and a stateful word, owned by
       six different modules, with the other modules' traffic
     - ``ECC_DOUBLE`` of exactly the owners that the owner rule gives, the
       uncorrectable counts, ``SCRUB_LAST``, no packet dropped, and the
       same flags and counts again in the next pass
   * - ``scrub_under_line_rate``
     - 60-byte frames of every module at 200 Gb/s, with two passes over
       rows 0 to 3 of every class of stages 0 and 3 and four single-bit
       errors in idle rows
     - ``rx_tready`` never low, every packet equal to the model, the
       enqueue latency of every packet at 105 cycles, the corrections
       counted
   * - ``correction_races_configuration_write``
     - a walk of one action row, read every 256 cycles, and 24 rounds that
       write the row with a single-bit error after a pass and then with new
       data, the header of the new data one cycle later in each round
       relative to the pass interrupt, then send a packet through the entry
     - every packet carries the data of the last write, so a write-back
       never replaces a newer configuration write. The scrubber counts the
       error only from one offset on, which marks the round whose write
       lands in the cycle of the scrub read, and at least two rounds follow
       it, so the writes in the cycle of the read and in the two cycles
       after it are each run
   * - ``scrub_slot_races_stateful_updates``
     - a walk of word 0 of both arrays of a flow counter's stage, every 400
       cycles, and twelve rounds that write word 0 with a single-bit error
       after a pass end and then offer only the counter's frames on word 0
       at 64-byte line rate across the next slot, reads ahead of the slot
       and an add right behind it
     - a probe on the stage's input sideband shows each slot after the
       same number of frames, with a counter vector in the cycle before and
       the cycle after it, and the scrubber counts one correction per
       round. Every returned value equals sequential execution in the
       model, so a scrub write-back never replaces a newer value
   * - ``egress_stateful_word_owner``
     - module 0's egress segment entry in egress stage 0 with stateful
       array 0 at words 3 to 182, and module 1's with array 1 at words 6
       to 10, packed with the layout of :doc:`rows/stage` for the build's
       size. Double-bit errors in word 10 of array 0, then in words at
       both edges of each partition and just outside them, found by walks
       of egress class 9
     - ``SCRUB_LAST``, ``ECC_DOUBLE`` and ``SCRUB_EGRESS_UNCORRECTABLE``
       of each finding naming the owner that the owner rule gives, the
       operator module for the words outside both partitions. The switch
       twin is in ``dv/switch_top/scrub_tb.py``, and both run at the
       reduced sizes too

The two race tests place the competing write or update by the pass
interrupt. The one-row or one-word walk makes the next scrub read follow
the interrupt by a fixed number of cycles, so a test that waits for the
interrupt can reach the cycle of the read exactly.

Egress pipeline at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each test below runs on both builds from one sequence, the NIC one in
``dv/top/egress_programs_tb.py`` and the switch one in
``dv/switch_top/egress_programs_tb.py``. The testbench hands every launch
it observes to the model, so every byte that leaves is compared with the
model's egress result. An M4 outside the model's bounds fails the test
(see `Egress pass`_). Each test ends with
all 27 counters of its modules,
the six egress drop counters (21 to 26) included, read against the model
and with the cell audit. A queue is held by a DWRR quantum of zero and
served by writing the quantum back, on both builds. On the switch build
the model gets the queue's credit from the cycle in which the quantum
record was accepted. ``dv/top/egress_tb.py`` and
``dv/switch_top/egress_tb.py`` add a first test of an egress ACL and ECN
marking.

.. list-table:: Egress pipeline tests
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks and covers
   * - ``egress_programs``
     - all 33 modules at once: an egress ACL drop, ECN marking by M3 (400
       cycles) and by M4 (16 cells), a VXLAN push at egress after an
       ingress pop, a pop at egress after an ingress push, a bridged word
       set at ingress and written into the IPv4 destination at egress, an
       egress stateful add and maximum on four words with initial words
       written through egress maintenance slots, a module with egress
       tables and its enable clear and one with no egress program. The
       other 24 modules, module 32 among them, mark every packet and send
       every third frame of the mixed traffic. The ECN and counter modules
       are held for 900 cycles and then served, and 40 counter frames
       follow back to back
     - every module launched in both phases of mixed traffic, each
       module's treatment, both outcomes of each ECN program,
       drops, pushes and pops, the bridged word, at least five
       counter launches in consecutive cycles and some of them on the
       word the launch before updated, with stateful results equal to
       sequential execution in launch order
   * - ``release_image``
     - the release 1.0 tenant image and 500 frames of the tenant set, the
       second half with egress tables loaded for 12 modules and every
       enable written clear
     - every launch passed through, and each frame's drop reason, bytes
       and every counter equal to a model of release 1.0 fed the same
       frames, which runs no egress pass
   * - ``window_length_after_ingress_edits``
     - frames of 257 to 1,500 bytes, four of each size, popped (VXLAN) or
       pushed at ingress on two modules each, one of each pair with a
       pass-through egress program and one with an editing one (a push
       after the pop, ECN marking after the push)
     - every byte, egress window lengths of 206 and 256, the corrections
       (design review 15)
   * - ``egress_errors``
     - an egress segment of 256 buckets from bucket 255, stateful ranges
       of 16 words at word 100 and at the end of the 8,192-word array,
       frames on indices 0 to 17, the last index inside each limit and
       the first on it back to back, and double-bit errors injected with
       ``ERR_INJECT.EGRESS`` into an egress action row and then an egress
       stateful word, with a bystander in the same stage
     - partition, stateful range and ECC drops counted for their owners
       only, the last two words of the array used and no word past it,
       ``ECC_LOG`` against the model (egress RAM numbers) and
       ``ECC_DOUBLE`` naming the owner alone after each error, index 15
       of the 16-word range and the last word of the array passing and
       the first index on each limit dropped as a stateful range
       violation
   * - ``usage_at_issue``
     - one module issuing a backlog of 60-byte packets while its long
       frames arrive, and a sweep that samples a 60-byte packet in idle
       egress from 26 cycles before to the end of a 1,500-byte frame
     - every M4 within the model's bounds, which counts the long frame's
       reservation from the cycle after its request and its trim from the
       cycle after its end request
   * - ``single_queue_rate``
     - 12 single 60-byte packets through an ECN-marking egress program,
       then a backlog of 240 packets of one queue served at once. Every
       module has the marking program loaded
     - the latency from ``o_enq_valid`` to the last beat constant and at
       most 75 cycles (NIC) or 76 (switch), every probe marked, the
       backlog leaving at one packet per cycle on the NIC build and at
       least 0.19 per cycle (64-byte frames at 50 Gb/s) on a switch output
   * - ``output_held_fills_its_slots`` (switch)
     - output 0 held by ``tready`` under traffic to all four outputs, then
       traffic to the other three
     - exactly 32 launches on the held output, no packet on it while held,
       the other outputs sending
   * - ``reset_mid_traffic``
     - reset in a cycle with packets queued, in the egress pipeline and
       landed behind a held output, then the image without its enable
       rows, then the enables
     - no packet after the reset, ``BANK_HOLD_LIMIT`` at 4,096, egress
       counters zero, the cell audit, every packet passed through until
       the enables are written again
   * - ``commit_with_backlog``
     - a module with two banks whose ingress programs set different
       bridged words and whose egress programs differ, bank 1's egress
       entry below bank 0's in the same stage. A backlog drained at a
       small quantum beside a busy module on the same output, and a commit
       with packets queued and in both pipelines. Then a second commit held
       by a queued backlog, a write to the old bank, a write of another
       module behind it and ``BANK_HOLD_LIMIT`` at 500
     - every packet on one bank in both pipelines, ``COMMIT_PENDING``
       while old-bank packets wait, commit done on the interrupt pin from
       two cycles after the last old-bank landing, the held write refused
       with cause 12 and its header logged, the other module's record
       issued after it (design review 19)
   * - ``drop_mode_with_backlog``
     - ten packets queued, drop mode on, the queue served, drop mode off
     - each packet dropped at its egress launch as module reloading,
       counter 21 (design review 18)
   * - ``full_reload_with_backlog``
     - a backlog of 120 frames of 1,500 bytes, the other modules at half
       the line rate, and drop mode on, new bank-1 tables, commit and drop
       mode off, against a run without the reload
     - the backlog dropped at egress, the next packets on the new egress
       program, the other modules' packets equal packet for packet and
       their mean and largest
       latency within 1% of the run without the reload (design review 18
       and 19)
   * - ``shares_with_egress_edits``
     - four modules weighted 1:2:4:8 on one output with a 50-byte push, a
       50-byte pop, a 64-byte push and no change at egress, backlogs of
       150 packets per unit of weight
     - each module's bytes within 3% of its share while every queue is
       backlogged (design review 16)
   * - ``buffer_limit_behind_landing``
     - every output held, and 440 frames of 1,500 to 9,212 bytes from four
       modules
     - 128 launches with the outputs held, the buffer refusing frames at
       its limit, then every byte, owner, counter and cell after the
       release (design review 17)

   * - ``stateful_with_maintenance``
     - four rounds of 40 counter frames on one egress stateful word,
       launched back to back, with three configuration writes to a word two
       away in the same array during each round, and a scrub walk over
       words 0 to 5 of that array (``SCRUB_EGRESS_SELECT`` alone)
     - every returned word equal to sequential execution in launch order,
       at least two scrub passes during the rounds, the written word
       holding the last write. Where each write or scrub slot falls among
       the launches is not observed, so the test uses a word that no
       update in flight reads

``full_reload_with_backlog`` runs the block twice from reset with the
same frames. Module 16 queues 120 frames of 1,500 bytes behind a quantum
of zero, and its host credits are posted while the quantum holds it. The
quantum is then written back in a record right behind a drop mode record,
which names module 16 in the run with the reload and module 30, which has
no traffic, in the run without it. The quantum record is therefore issued
in the same cycle in both runs, and the backlog starts to drain at the same
point of the other modules' traffic. This matters because a packet of
modules 1, 2 and 3 on the NIC output waits behind every landing slot
reserved for the backlog before it. In a first version of the test the
run without the reload was served on the credit return that followed the
quantum, and the run with it on the quantum written after drop mode on.
The drain started 61 cycles later with the reload, 483 of the 1,200 other
packets changed latency (from 572 cycles shorter to 90 cycles longer), and
the largest latency was 1,570 and 1,615 cycles. Both runs set
``BANK_HOLD_LIMIT`` to 1,000,000, because the switch output takes longer
than the reset limit of 4,096 cycles to land the backlog that drop mode
off waits for, and a refused record fails the run.

``drop_mode_on_large_backlog`` takes drop mode to a backlog of about
7,000 cells. It is in ``dv/top/drop_backlog_tb.py`` and
``dv/switch_top/drop_backlog_tb.py``, one sequence for both builds. Module
16 queues stats frames of 1,500, 4,000 and 9,212 bytes until they hold at
least 7,000 cells, with the frames of modules 1, 2 and 3 (ECN marking, an
egress ACL and a VXLAN push at egress) among them. The queue is held by a
quantum of zero and, on the NIC build, gets no host credit, so that in
drop mode it is served without one. A zero quantum is never served, also
in drop mode, so the quantum is written back in a record right behind the
drop mode record. On the switch build the stats command spreads the
frames over the four outputs. An output held by ``tready`` is not used,
because the model cannot tell when such an output frees the cells it has
read ahead, and this backlog takes the buffer close to the module's
dynamic threshold.

The block runs twice from reset with the same frames, once sending the
backlog and once dropping it. The run that sends it posts the NIC credits
without waiting and puts module 30, which has no traffic, in drop mode in
place of module 16, so that the quantum record is issued in the same
cycle in both runs. Each other module's packet waits behind the landing
slots of its output, so its latency depends on how many packets of the
backlog are ahead of it. In a first version of the test, which served the
backlog a few cycles earlier in the run without drop mode, the same
packets left with mean latencies 1.6% (NIC) and 1.1% (switch) apart.

.. list-table:: ``drop_mode_on_large_backlog``
   :header-rows: 1
   :widths: 20 40 40

   * - run
     - drives
     - checks
   * - without drop mode
     - the backlog served from the point of the traffic at which the other
       run sends drop mode on, the other modules at the line rate
     - every byte and counter against the model, ``rx_tready`` (NIC) or
       the start-beat waits (switch), the cell audit
   * - with drop mode
     - two frames of the module in the ingress pipeline, drop mode on with
       the quantum and a sync behind it, a drop mode off at
       ``BANK_HOLD_LIMIT`` 4,096 followed by a sync, then new bank-1
       tables, commit and drop mode off at a limit of 1,000,000, and 20
       frames of the module after it, while the other modules run at the
       line rate with 29 frames of the module among their first 600
     - at least 7,000 cells queued and held or reserved in the buffer, the
       frames in the ingress pipeline counted and queued, every backlog
       launch in drop mode and dropped as module reloading, counter 21
       equal to the backlog, no packet of the module sent before drop mode
       off, its frames in drop mode dropped at ingress. The sync behind
       drop mode on seen by no read answered before 106 cycles after the
       drop mode header. The early drop mode off refused with cause 12 and
       its header logged, its record-error interrupt 4,096 to 4,136 cycles
       after its header, the module still in drop mode and the sync behind
       it completed after the refusal. ``DROP_MODE_LO`` clear in no read
       answered before ``X + 3`` and in a read sent by ``X + 27``, where
       ``X`` is the last backlog landing, commit done on the interrupt pin
       from ``X + 2``, every cell free before the next frames, and the new
       egress program on each of them
   * - both
     -
     - the other modules' packets during the drain equal and in the same
       order, their mean and largest latency within 1%

Cases at the top of both builds
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The table below gives, for each case that the egress pipeline must show at
the top level, the test of each build that drives it and checks it. A
test is named by its file and cocotb test, in ``dv/top`` for the NIC build
and in ``dv/switch_top`` for the switch build. The two
``egress_programs_tb.py`` files run one shared sequence for each test.
Every test in the table compares each packet with the model, reads the
counters of its modules and ends with the cell audit. You run one of them
with, for example, ``pytest dv/switch_top -k egress_programs_tb.egress_errors``.

The release 1.0 acceptance tests in the table are the same tests as in
release 1.0, not copies. Each now loads an ECN-marking egress program on
all 33 modules (``mark_every_module`` in ``dv/model/egress_programs.py``,
egress stage ``m mod 4`` and ternary entry ``m`` for module ``m``) before
its traffic, and it fails when a packet launched at egress was not
processed by that program. The marking changes no length, so the release
1.0 targets apply unchanged. In the two full reload tests the reload also
writes the module's egress program into its new bank, and the expected
packets of the reloaded module are the model's ingress and egress passes
on each bank (``egress_prediction`` in ``dv/top/acceptance_tb.py``).

.. list-table:: Egress cases and their tests
   :header-rows: 1
   :widths: 34 33 33

   * - case
     - NIC build
     - switch build
   * - egress programs on all 33 modules at once: an ACL drop, ECN marking
       by M3 and by M4, a VXLAN push at egress after an ingress pop, a pop
       at egress after an ingress push, a bridged word set at ingress and
       used at egress, an egress stateful counter updated by one module in
       consecutive cycles, modules with their egress program off, and the
       other 24 modules marking
     - ``egress_programs_tb.py::egress_programs``, and the first check in
       ``egress_tb.py::egress_acl_and_marking``
     - the same two tests
   * - design review 15, window length after an ingress pop or push
     - ``egress_programs_tb.py::window_length_after_ingress_edits``
     - the same
   * - design review 16, DWRR shares with egress edits
     - ``egress_programs_tb.py::shares_with_egress_edits``
     - the same
   * - design review 17, the buffer at its limit behind a full landing
       buffer
     - ``egress_programs_tb.py::buffer_limit_behind_landing``
     - the same
   * - design review 18, drop mode with a backlog
     - ``egress_programs_tb.py::drop_mode_with_backlog`` and
       ``::full_reload_with_backlog``
     - the same
   * - design review 19, the bank sampled at ingress, commit done and the
       hold limit
     - ``egress_programs_tb.py::commit_with_backlog`` and
       ``::full_reload_with_backlog``
     - the same
   * - an egress partition violation, a stateful index on an egress
       segment limit and on the end of the array, double-bit errors in an
       egress action row and an egress stateful word, each flagging only
       its owner
     - ``egress_programs_tb.py::egress_errors``
     - the same
   * - a commit with the module's packets in its queue and in both
       pipelines, a shadow swap of egress entries, an old-bank write
       refused past the hold limit while another module's record passes
     - ``egress_programs_tb.py::commit_with_backlog``
     - the same
   * - a full reload with a backlog queued
     - ``egress_programs_tb.py::full_reload_with_backlog``
     - the same
   * - line rate at the release sizes, egress programs on all modules
     - ``top_tb.py::line_rate``
     - ``switch_tb.py::line_rate``
   * - 64-byte latency to enqueue unchanged, egress programs on all
       modules
     - ``top_tb.py::latency`` (106 cycles to the linked descriptor), also
       checked in ``acceptance_tb.py::dwrr_shares`` and ``::full_reload``
     - ``switch_tb.py::latency`` (110 cycles), also checked in
       ``reload_tb.py::full_reload``
   * - DWRR 1:2:4:8, egress programs on all modules
     - ``acceptance_tb.py::dwrr_shares`` (20,000 packets)
     - ``switch_tb.py::dwrr_per_output`` (5,400 frames on two outputs).
       The 20,000-packet run is not repeated on this build (known issues)
   * - a backpressured module, egress programs on all modules
     - ``acceptance_tb.py::dwrr_backpressured_tenant``
     - cannot apply. The switch build has no host credits (:doc:`switch`),
       so no module can be held alone. ``switch_tb.py::output_backpressure``
       holds one output under the same egress programs
   * - full reload with the other modules bit-identical, egress programs
       on all modules
     - ``acceptance_tb.py::full_reload``
     - ``reload_tb.py::full_reload``
   * - one queue of 60-byte packets at one packet per cycle through an
       editing egress program, egress programs on all modules
     - ``egress_programs_tb.py::single_queue_rate``
     - the same test checks 0.19 packets per cycle. One packet per cycle
       cannot apply, because a 60-byte packet takes two beats of a 256-bit
       output (:doc:`egress_pipeline`, "Landing buffer and output join")
   * - an output held by ``tready`` until its landing slots are full while
       the other outputs go on
     - cannot apply, because the NIC build has one output.
       ``egress_programs_tb.py::buffer_limit_behind_landing`` checks that
       the held output takes exactly its 128 slots
     - ``egress_programs_tb.py::output_held_fills_its_slots`` (32 slots)
   * - reset in mid-traffic with packets in every part of the egress path
     - ``egress_programs_tb.py::reset_mid_traffic``
     - the same

Every test of the table was run on both builds with ``pytest -n 2`` or
``-n 3`` (for example ``pytest -n 3 dv/top/test_top.py -k
"top_tb.latency or acceptance_tb.full_reload"``) on a shared eight-core
machine at a load of 8 to 20, and every one passed. The wall times below
are pytest's call durations, or the simulator's real time where pytest
printed none. ``dwrr_backpressured_tenant`` simulated both of its runs,
because ``dwrr_shares`` waited behind it on the same worker.

.. list-table:: Wall time of each test of the table, seconds
   :header-rows: 1

   * - test
     - NIC
     - switch
   * - ``egress_programs`` (all 33 modules)
     - 80
     - 59
   * - ``egress_errors``
     - 64
     - 30
   * - ``window_length_after_ingress_edits``
     - 51
     - 75
   * - ``shares_with_egress_edits``
     - 115
     - 232
   * - ``buffer_limit_behind_landing``
     - 85
     - 212
   * - ``drop_mode_with_backlog``
     - 64
     - 61
   * - ``full_reload_with_backlog``
     - 147
     - 216
   * - ``commit_with_backlog``
     - 45
     - 52
   * - ``single_queue_rate``
     - 53
     - 41
   * - ``output_held_fills_its_slots``
     -
     - 85
   * - ``reset_mid_traffic`` of ``egress_programs_tb``
     - 92
     - 122
   * - ``egress_acl_and_marking``
     - 43
     - 52
   * - ``line_rate``
     - 70
     - 95
   * - ``latency``
     - 63
     - 110
   * - ``dwrr_shares``, ``dwrr_per_output``
     - 594
     - 159
   * - ``dwrr_backpressured_tenant``, ``output_backpressure``
     - 984
     - 121
   * - ``full_reload``
     - 207
     - 132

The other tests of ``egress_programs_tb`` (``release_image``,
``usage_at_issue`` and ``stateful_with_maintenance``) ran in the same
batches and passed on both builds. Against the tree before the changes of
this table, ``egress_programs`` on the NIC build grew from 22,777 to
27,196 simulated cycles (54 and 80 s, the second at a higher load) and
``egress_errors`` by 12 cycles. The marking programs of every module are
726 records (2,607 words), which add about 2,600 cycles of image load to
each release 1.0 test that loads them.

The M4 readings of the tests with the most launches are below, from one
run of the four top-level test files (``pytest -n 3`` on
``dv/top/test_top.py``, ``dv/switch_top/test_switch_top.py`` and their
reduced-size twins, as ``make test`` runs them). A reading is counted
when its packet's admission was decided at the launch. No reading of any
of the 99 tests lay outside the model's bound.

.. list-table:: M4 readings at the egress launch
   :header-rows: 1

   * - test
     - build
     - launches
     - readings checked
     - against the counts
   * - ``acceptance_tb.dwrr_shares``
     - NIC
     - 18,588
     - 3,413
     - 3,079
   * - ``stateful_tb.same_word_line_rate``
     - NIC
     - 1,103
     - 1,103
     - 1,103
   * - ``egress_programs_tb.shares_with_egress_edits``
     - NIC, switch
     - 2,250
     - 2,250
     - 2,250
   * - ``egress_programs_tb.commit_with_backlog``
     - NIC, switch
     - 1,012
     - 1,012
     - 1,012
   * - ``egress_programs_tb.buffer_limit_behind_landing``
     - NIC
     - 412
     - 107
     - 107
   * - ``egress_tb.egress_acl_and_marking``
     - NIC, switch
     - 240, 320
     - 240, 320
     - 240, 320
   * - ``buffer_full_tb.output_trickle_during_fill``
     - switch
     - 9,264
     - 2,247
     - 1,596

Formal proofs
-------------

``make formal`` runs ``dv/formal/run.py``, which proves properties of fourteen
blocks with SymbiYosys at reduced sizes. Each property is stated on the
block's ports from the rules of its unit page and is checked by a small
checker module in ``dv/formal`` that a ``bind`` statement places inside
the block. The checker is written twice. In the proof (``FORMAL``
defined) it uses immediate assertions, because the Yosys front end takes
no other form, and it assumes the rules that the block's neighbours must
keep. In simulation it uses concurrent SVA, asserts the same neighbour
rules instead of assuming them, and is bound into the unit's own cocotb
test build, so every property also runs in Verilator on every instance
of the block in those tests. The buffer admission checker, below, is the
exception. ``make formal`` also runs two proofs that back the waived
mutants, ``mutant_cfg_banks`` and ``deparser_push``, which are described
with the mutants.

A proof can also have a ``cover`` task. It searches from reset for a trace
to each cover statement of the checker and passes only when every one is
reached, which shows that the cases the assertions speak about do occur.
The cover statements are part of the proof form only.

The sizes come from ``mns_pkg``. For each proof task the runner writes a
copy of the package with the sizes of the table below into
``build/formal/<proof>/src/<task>/`` and fails if a size line is missing.
Module parameters (the FIFO depth) are set on the command line of the
proof. Every proof also defines ``MNS_FLOP_TABLES``, which stops the RAM
wrapper from forcing an array under its flop limit onto a macro, so the
free list ring stays in flops where its checker reads the rows. The
synthesis and layout runs never define it, and there the forced table
RAMs are on macros at every size. A proof by k-induction holds in every
reachable state at that size. A bounded check holds only for the stated number of cycles after
reset.

.. list-table::
   :header-rows: 1
   :widths: 16 22 34 16 12

   * - proof
     - block and size
     - properties
     - method
     - time (s)
   * - ``fifo``
     - ``mns_fifo``, depths 4, 5 and 16, 8-bit words
     - the count and both flags follow the words pushed and popped, and
       every word leaves in push order and unchanged (nothing lost,
       duplicated or reordered)
     - k-induction, depth 8 to 10
     - 2 to 5 each
   * - ``free_list``
     - ``mns_buffer_free_list``, 4 rows, 3 prefetch slots
     - every row is either held or on the list exactly once (in the ring,
       in the read in flight or in a prefetch slot), a take never hands
       out a held row, and the free count equals the rows not held
     - k-induction, depth 2
     - 5
   * - ``buffer_admission``
     - ``mns_buffer``, 2 modules, 4 banks of 4 rows (16 cells), long
       packets of 5 cells, with the writers, release path, reader and cell
       store cut out
     - the cell accounting identities for the buffer and for each bank,
       reservations within the free cells, the bank supply invariant, the
       ``ADMIT_FULL`` rule and the booking of grants, and every writer of a
       cycle served from its own non-empty bank
     - k-induction, depth 2
     - 23 to 26
   * - ``egress_queues``
     - ``mns_egress_queues``, 2 queues, 8 cells, 2-bit lengths
     - a queue shows a head exactly while it holds a packet, the head of
       every queue is its oldest packet, unchanged, and every packet
       reaches the head of its queue in enqueue order, across both
       interleaved lists (nothing lost, duplicated or reordered)
     - k-induction, depth 1
     - 21 to 22
   * - ``egress_dwrr`` ``turns3``
     - ``mns_egress_dwrr``, 3 queues, any length and quantum
     - while a queue is eligible, at most ``N - 2`` turn changes go to
       other queues before it gets the turn, so no eligible queue is
       passed over
     - k-induction, depth 4
     - 2
   * - ``egress_dwrr`` ``bound3``
     - the same, packets of 1,024 to 2,048 bytes, quanta of 1,024 to
       2,048 bytes
     - an eligible queue is dequeued within 18 decision cycles
     - k-induction, depth 24
     - 39 to 61
   * - ``stage_stateful``
     - ``mns_stage_stateful`` with the real SECDED encoder and decoder,
       4 words of 32 bits, forwarding window of 8
     - every value returned at cycle 8 without ``o_double`` (``o_old``,
       and ``o_new`` for an update) is the old or new word of sequential
       execution of all earlier updates, maintenance writes and scrubs,
       also for the same word in consecutive cycles. ``o_single`` and
       ``o_double`` are set exactly when the word is taken from the RAM
       and holds an injected single-bit or double-bit error, and a scrub
       of a single-bit error writes the corrected word back
     - k-induction, depth 2
     - 31 to 39
   * - ``cfg_sequencer`` ``modules33``
     - ``mns_cfg_sequencer``, 33 modules, ``PIPE_DRAIN`` of 105, 64-bit
       record data
     - the commit, drop-mode, sync and issue rules of the table below
     - k-induction, depth 2
     - 38 to 51
   * - ``cfg_sequencer`` ``drain5``
     - the same with 3 modules and every unit latency set to 1, so
       ``PIPE_DRAIN`` is 5
     - the same
     - k-induction, depth 2
     - 2
   * - ``cfg_rtl_asserts`` ``irq``
     - ``mns_cfg_irq`` at full size, the RTL's own assertions
     - ``a_irq_level`` and ``a_status_sticky`` in every cycle with the
       reset high, also after a reset of one cycle from any state
     - k-induction, depth 3
     - 1
   * - ``cfg_rtl_asserts`` ``sequencer``
     - ``mns_cfg_sequencer`` at the sizes of ``drain5``, the RTL's own
       assertions with the sequencer checker bound
     - every assertion of the sequencer's RTL, ``a_commit_waits_for_writes``
       among them, in the same cycles
     - k-induction, depth 3
     - 1
   * - ``cfg_decoder`` ``words2``
     - ``mns_cfg_decoder``, records of up to 2 data words
     - every well-formed record of the stream is offered once, in stream
       order, with its header and data, no malformed record is offered,
       and a complete record is offered without delay. The error count,
       logged word and cause follow the malformed records of the stream,
       the error flag marks each rise of the count, and the busy flag
       follows the records being received or waiting
     - k-induction, depth 2
     - 3 to 5
   * - ``cfg_decoder`` ``cover``
     - the same
     - cover statements for each cause 1 to 10 logged, two errors counted
       in one cycle, a third error, a word that leaves the log unchanged,
       an error waiting in the decoder behind a record not yet taken, and
       the busy flag rising and falling
     - cover, depth 8, every statement reached by step 5
     - 6 to 7
   * - ``overlay_bank`` ``ingress``
     - ``mns_ingress``, NIC form (one port), every size of the package
     - every module sent ahead carries the bank that ``i_active_bank``
       shows for it in that cycle, and every launched packet carries the
       module and bank sent ahead ``T_AHEAD`` cycles earlier, whatever the
       bank vector does in between
     - k-induction, depth 4
     - 45 to 78
   * - ``overlay_bank`` ``parser``, ``stage``, ``deparser``
     - ``mns_parser``, ``mns_stage`` and ``mns_deparser``, every size of
       the package, table RAMs free
     - every overlay read of a packet is addressed with the module and
       bank that came ahead of it, the module goes on ahead of the next
       unit, and the packet leaves with that module and bank
     - k-induction, depth 15, 14 and 11
     - 25 to 35, 20 to 32 and 23 to 38
   * - ``overlay_bank`` ``egress_parser``, ``egress_stage``,
       ``egress_deparser``
     - the same units with ``EGRESS = 1``, the stage at the egress table
       sizes
     - the rules of the ingress tasks, and no overlay read is enabled for
       a packet that goes ahead as bypassed, which leaves bypassed only if
       it went ahead so
     - k-induction, depth 15, 14 and 11
     - 12 to 23, 12 to 23 and 10 to 18
   * - ``egress_launch`` ``slots4``, ``switch8``
     - ``mns_egress``, 2 queues, 8 cells, with the queues cut out. The NIC
       form with one output of 4 landing slots, and the switch form with
       four outputs of 2 slots
     - each launch takes the next slot of its output's ring while fewer
       than all of the output's slots are held, reads header cell 0 of a
       queued packet with that packet's module, and sends the module and
       the bank of the packet's descriptor ahead in the next cycle. The
       sideband follows two cycles after the ahead record with the same
       module, bank, output and slot. The launch takes the outputs round
       robin
     - k-induction, depth 2
     - 9 and 39
   * - ``landing_slots`` ``nic4``, ``switch8``
     - ``mns_landing``, one output of 4 slots and four outputs of 2
       slots, with the output streams and the cell reader cut out
     - the join reads each output's slots in ring order, each once and
       only after it landed, and a slot is freed only while a landed
       packet of its output holds it
     - k-induction, depth 2
     - 1 to 2 and 2 to 4

The times are those of single runs. The buffer admission proof alone
took 23 to 26 s, one ``make formal`` with the egress queue and stateful
proofs in their inductive form took 146 s for eleven tasks at a load of
about 28, and one with the four ``overlay_bank`` tasks took 293 s for
fifteen tasks at a load of about 11, 113 s of it for those four. Two runs
of ``dv/formal/run.py --only overlay_bank`` at a load of 17 to 20 took 149
and 183 s. One ``make formal`` with the error log properties and the
decoder's cover task took 187 s for seventeen tasks at a load of about 9,
9 s of it for the two decoder tasks. The time of the whole ``make
formal`` is given with the CI run in the README. Each task runs on one
core. One run of ``dv/formal/run.py``, as ``make formal`` calls it, with
the egress tasks took 265 s for 23 tasks at a load of about 13 to 15, 67
s of it for the six egress tasks then present. A later run with the
``egress_launch`` ``switch8`` task took 420 s for all 24 tasks on a busier
machine, 114 s of it for the seven egress tasks (44 s for ``switch8``).
With the two proofs for the waived mutants, one ``make formal`` took 391
s for 26 tasks, 35 s of it for those two, beside other work on the
machine.

A checker follows one word or packet at a time, except the overlay bank
checkers, which follow every packet in the proof and in simulation. In the proof the choice
of which one to follow is a free input, so the proof covers every word.
In simulation the checker follows the next word pushed after the last one
has left. The rule that every row of the free list is on the list once or
held is stated on the ring RAM and the prefetch flops, which the
simulation build does not reach, so it runs in the proof only. The
simulation checks the two rules that it implies at the ports.

The egress queue checker also keeps its own copy of every queue, oldest
packet first, and asserts in both forms that each head equals the
oldest packet of the copy. For the induction, the proof ties every
interleaved list to that copy. Packet ``2j + s`` of a queue, counted
from its head, is entry ``j`` of the list ``s`` places after the list
that dequeues next. The proof asserts each list's slot count and RAM
count against the copy, the valid prefetch slots and their entries, the
slot waiting for a fill and the link read data on its way to it, the
fetch pointer, the tail, and the link RAM entry of every packet from the
last prefetched one to the tail. It also asserts that no first cell is
held twice and that the checker's held cells are exactly those of the
copy. The copy shifts on a dequeue in the proof and is a ring in
simulation, where 33 queues of 8,192 cells would be too slow to shift.

The stateful checker keeps, beside each word's value, the error that the
RAM copy of the word holds (none, single or double, set by the injection
marks of a maintenance write and cleared by an update or a scrub
write-back) and the words of the last ``FORWARD_DEPTH`` writes. A word
read at cycle 1 is taken from the RAM exactly when none of those writes
is to it, because a write reaches the RAM one cycle after cycle 8. For
the induction, the proof ties the write-back register and the window to
the checker's last writes, every word of the RAM to the code of its
value with the injected bits flipped, and each read in flight (RAM
output, corrected word and error flags, the cycle-7 match) to the value
and error of its word, unless the word was written after the read. The
code that the proof compares with is that of the product's encoder.

The wait bound of ``mns_egress_dwrr_check`` is computed from four
parameters: the shortest and longest packet and the smallest and largest
quantum. A queue needs at most ``ceil(LENGTH_MAX / QUANTUM_MIN)`` visits,
between two of which every other queue gets one visit of at most
``1 + (LENGTH_MAX - 1 + QUANTUM_MAX) / LENGTH_MIN`` decision cycles. The
checker counts only decision cycles (the issue FIFO has room) in which
every eligible head, every quantum and every deficit lies inside that
range, and starts again otherwise. In simulation it uses 60 to 9,276
bytes and quanta of 1,024 to 16,384 bytes, so queues with smaller quanta
are not counted there. The proof of the bound assumes that the issue FIFO
always has room, because a full FIFO changes nothing in the scheduler.

The sequencer checker (``mns_cfg_sequencer_check``) applies every record
taken at ``o_record_take`` to its own copy of each module's bank and drop
mode and counts the cycles since the last bus write, the last maintenance
handshake, the last drop mode on and each module's last flip. An effect is
dated by the cycle in which it is seen at the port, as in :doc:`cfg`
(Timing). Its rules, with ``D`` for ``PIPE_DRAIN``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - assertion
     - rule
   * - ``a_take_needs_record``
     - a record is taken only while it is offered
   * - ``a_inject_once``
     - ``o_inject_used`` is set exactly when a write is taken while
       injection is armed for its resource and stage
   * - ``a_write_issued_once``
     - ``o_cfg.valid`` is set exactly in the cycle after a write other
       than a stateful write is taken, with the record's resource, stage,
       module, bank, index and data, and with ``inject_double`` or else
       ``inject_single`` when the write was marked
   * - ``a_maint_issued_once``
     - ``o_maint_valid`` rises exactly in the cycle after a stateful write
       is taken, with ``MAINT_WRITE``, the record's stage, ALU bit, word
       and data and the injection marks, and the slot is held unchanged
       until ``i_maint_ready``. No slot is replaced before it is accepted
   * - ``a_sync_per_record``
     - ``o_sync`` is set in the cycle after each sync is taken, and
       ``o_sync_count`` equals the number of syncs taken
   * - ``a_bank_per_commit``
     - ``o_active_bank`` of each module is bank 0 flipped once for each
       commit of that module, in the cycle after the commit is taken
   * - ``a_commit_pending``, ``a_commit_done``
     - after a flip in cycle ``F``, ``o_commit_pending`` is set from ``F``
       to ``F + D - 1`` and ``o_commit_done`` in ``F + D - 1`` only. The
       interrupt logic registers it, so ``COMMIT_DONE`` is set in
       ``F + D``
   * - ``a_commit_after_effects``
     - a commit is taken no earlier than 2 cycles after the last bus
       write, with no maintenance slot waiting, no earlier than ``D + 1``
       cycles after the last maintenance handshake, and only while its
       module has no commit pending. It therefore flips no earlier than
       ``t + 3``, ``h + D + 2`` and ``F + D + 1``
   * - ``a_old_bank_held``
     - a write of any resource to the bank that its module has left is not
       taken while that module's commit is pending
   * - ``a_drop_mode_per_record``
     - ``o_drop_mode`` of each module follows the last drop mode on or off
       of that module taken, in the cycle after it
   * - ``a_drain_holds_records``
     - no record is taken in the ``D`` cycles that start with the one in
       which a drop mode on is seen, so the next record is issued no
       earlier than ``D + 1`` cycles after it
   * - ``a_sync_after_effects``
     - a sync is taken under the write and maintenance rule of a commit and
       only while no commit is pending
   * - ``a_no_needless_wait``
     - outside a drain, a drop mode on or off, and a write that no pending
       commit holds and (if stateful) that no waiting slot holds, is taken
       in the cycle it is offered. So a held write and the record after a
       drain are issued exactly at the bounds above
   * - ``a_taken_within_bound``
     - every record is taken within ``D + 1`` cycles (106 at full size)
       of being offered, not counting cycles in which a maintenance slot
       waits for ``i_maint_ready``. This bounds the sync answer and every
       other record

The checker takes these rules from :doc:`cfg` and not from the RTL. For
the induction, the proof also asserts that each of the sequencer's timers
(drain, write settle, maintenance settle and each module's commit timer)
equals the value that the checker's cycle counts give, and that a waiting
record's count plus the cycles still holding it back is at most ``D + 1``.
The proof covers the flip as one change of ``o_active_bank``. That the
flip falls between two packets is proved by ``overlay_bank`` (Overlay bank
of a packet, below).

The decoder checker (``mns_cfg_decoder_check``) frames the accepted
stream words itself by the rules of :doc:`cfg` (Management records and
Malformed records), with the resource depths of :doc:`interface`, and
queues each well-formed record until it is taken.
``a_record_complete_and_in_order`` requires that an offered record is the oldest one in that queue, with
its header and its data words (zero above them), so a record that is
lost, duplicated, reordered, changed or malformed fails it.
``a_two_records_held`` bounds the queue at two records (one offered, one
in the input register), so the stream stops instead of dropping one.
``a_record_offered_in_time`` requires a record on offer whenever two
records are queued, and whenever one is queued whose last word was
accepted two or more cycles earlier. For the induction, the proof ties the
decoder's input register, framing state, header, word count and buffer
to the checker's framing before or after the word that the decoder
holds.

The decoder checker also keeps the error log that the accepted words
give by the same rules: the number of malformed records modulo 2^32, and
the cause and logged word of the last one. A start word inside a record
whose header is also malformed counts twice and logs the header's error,
and words are discarded without a log entry after a malformed record and
after reset until a start word. The checker keeps this log after every
accepted word and after all but the last one. The decoder's outputs are
the values that ``MGMT_ERROR_COUNT``, ``MGMT_ERROR_HEADER_LO``,
``MGMT_ERROR_HEADER_HI`` and ``MGMT_ERROR_CAUSE`` show, and the inputs of
``IRQ_STATUS.MGMT_ERROR`` and ``STATUS.BUSY``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - assertion
     - rule
   * - ``a_error_log_in_order``
     - ``o_error_count``, ``o_error_header`` and ``o_error_cause`` equal the
       checker's log after every accepted word or, until they have shown
       it once, the log before the last accepted word. An error lost,
       counted twice, or counted once where a word gives two, a log held
       from an earlier error, a log written by a word that is not
       malformed, a wrong cause or logged word, and a leftover word logged
       after reset all fail it. The count wraps at 2^32 and is never
       cleared except by reset
   * - ``a_error_flagged``
     - ``o_error`` is set exactly in the cycles in which the count moves
   * - ``a_busy_while_work``
     - ``o_busy`` is set while a record is being received (its header is
       accepted and its last word is not), while a complete record waits
       to be taken, and while the log does not yet show every accepted
       word
   * - ``a_idle_when_done``
     - ``o_busy`` is clear when no record is being received or waits and
       no word was accepted in the cycle before

:doc:`cfg` gives the log one cycle after the decoder checks a word, but the
decoder checks a word in the cycle after it is accepted or later, while a
record ahead of it waits, and :doc:`registers` does not say whether
``BUSY`` covers a word that is being checked or discarded. The checker
therefore lets the log trail the stream by the last word, which it can only do while ``o_busy``
is set, and leaves ``o_busy`` free in the cycle after each accepted word.
Because ``o_busy`` must clear one cycle after the last word unless a
record waits, the log is then up to date. While a record waits to be
taken, the rules let the log entry of the word behind it wait too. For the
induction, the proof ties the decoder's log to the checker's log before
the word that the decoder holds, or after the last word when it holds
none.

``STATUS.BUSY`` is the decoder's flag or the sequencer's, and
``IRQ_STATUS.MGMT_ERROR`` is set from ``o_error`` in ``mns_cfg_irq``.
The sequencer's flag, that OR, the interrupt register and the register
reads are outside the proof and are checked by the ``dv/cfg`` tests.

The two proofs meet at the record handshake. What the sequencer proof
assumes of its records follows from the decoder's rules: an offered
record is the oldest well-formed one, so its opcode is known and its
module is at most 32, and while it is not taken it stays the oldest, so
it stays on offer unchanged.

The admission checker (``mns_buffer_admission_check``) runs in the proof
only. It reads the counts at the ports of ``mns_buffer``, the free count of
each bank and the writers' requests and banks, and keeps its own count of
the rows held in each bank. The identities are those of :doc:`buffer`
(Cell accounting), in which the reserved cells are counted inside the free
lists. The checker states the supply invariant for every subset of ``k``
banks instead of the ``k`` smallest, which is the same rule without a sort.
Each property and each rule it assumes is also a concurrent assertion at
the end of the unit that owns it, so it runs in every simulation of the
buffer, in ``dv/buffer`` and in both top-level builds:

.. list-table::
   :header-rows: 1
   :widths: 48 52

   * - property of the proof
     - assertion in simulation
   * - cells conserved, ``o_free_cells + o_reserved_cells + o_held_cells``
       equals ``N_CELLS``
     - ``a_cells_conserved`` in ``mns_buffer_admission``
   * - free count is the free lists, ``o_free_cells + o_reserved_cells``
       equals the sum of the bank counts
     - ``a_free_matches_banks`` in ``mns_buffer_admission``
   * - reservations within the free cells, ``R <= F``
     - ``a_reservations_covered`` in ``mns_buffer_admission``
   * - rows of each bank conserved, ``f(b) + h(b) = BANK_ROWS``
     - ``a_bank_rows_conserved`` in ``mns_buffer``
   * - bank supply
     - ``a_bank_invariant`` in ``mns_buffer_admission``
   * - full rule, ``ADMIT_FULL`` exactly when ``R + r > 4 * min(f)``
     - ``a_full_rule`` in ``mns_buffer_admission``
   * - grant booked, ``R`` of the next cycle is ``R`` less the cells taken
       and returned, plus a granted request
     - ``a_reservation_booked`` in ``mns_buffer_admission``
   * - writer finds a cell
     - ``a_writer_finds_cell`` in ``mns_buffer_bank_arbiter``
   * - writers in distinct banks
     - ``a_writers_distinct_banks`` in ``mns_buffer_bank_arbiter``
   * - banks taken are the banks named
     - ``a_takes_named_banks`` in ``mns_buffer_bank_arbiter``
   * - assumed: second header cell only with the first
     - ``a_header_cells_in_order`` in ``mns_buffer_bank_arbiter``
   * - assumed: cells taken and returned in a cycle at most ``R``
     - ``a_takes_reserved`` in ``mns_buffer_admission``
   * - assumed: a cell freed only while held
     - ``a_free_only_held_cells`` in ``mns_buffer``

Landing slots and the bank at the egress launch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A landing slot passes between two units. ``mns_egress`` reserves it when
an output issues a packet, names it in ``o_side.egress_desc.slot`` two
cycles after the launch, and counts it free again on ``i_slot_free``.
``mns_landing`` writes the packet's header into it, reads it once for the
output join and pulses ``o_slot_free`` of the output after the packet's
last beat. No slot number travels with a free, so both units keep the
same ring per output, and the ``n``-th free of an output is the ``n``-th
slot of its ring.

Each unit is proved at its own ports, with the other unit's rule as an
assumption, because the two units together with the egress pipeline
between them are far beyond the solver. ``egress_launch`` assumes that
the landing frees a slot of an output only while a launched packet of
that output holds one. ``landing_slots`` assumes that each landing of an
output names the next slot of its ring while fewer than all of its slots
are held, which is what ``egress_launch`` proves at the launch. The egress
parser, stages and deparser carry ``egress_desc`` unchanged with a
constant latency of 58 cycles from ``o_side`` of the launch to
``i_header_side`` of the landing. That link is not proved. The two
checkers are bound into both top builds, where each asserts the rule that
the other proof assumes, so every top-level test checks the link.

The launch checker (``mns_egress_launch_check``) also follows each
packet from its descriptor on ``i_enq`` to its launch. It keeps the
module, bank and output of every first header cell from the enqueue and
asserts that the launch reads a queued cell, charged to that module, and
sends that module and bank ahead on ``o_ahead`` in the next cycle. ``mns_egress`` has no
input that shows the active bank, so a commit between the two cannot
change the bank, and the enable row is read with the packet's own bank.
The sideband two cycles later carries the same module, bank, output and
slot, with ``bypass`` or ``drop`` set exactly when ``o_ahead.bypass`` was
set. This is the rule ``a_entry_follows_ahead`` that the egress parser's
bank checker assumes, so along the launch, the egress parser, the four
egress stages and the egress deparser every overlay read of a packet uses
the bank that its descriptor carried from ingress. The ``overlay_bank``
tasks ``egress_parser``, ``egress_stage`` and ``egress_deparser`` prove
the units' part of that chain with ``EGRESS = 1``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - assertion
     - rule
   * - ``a_slot_in_ring``
     - ``mns_egress``: a launch of an output finds fewer than
       ``OUTPUT_SLOTS`` of its slots held, and its sideband names the next
       slot of the output's ring
   * - ``a_launch_own_cell``
     - ``mns_egress``: a taken read is of the header cell 0 of a queued
       packet, charged to its module
   * - ``a_launch_own_bank``
     - ``mns_egress``: in the cycle after a taken read, ``o_ahead``
       carries the packet's module and the bank of its descriptor
   * - ``a_launch_round_robin``
     - ``mns_egress``: the launch takes the issue FIFOs round robin, the
       first one holding a packet at or after the output that follows the
       last one taken
   * - ``a_ahead_launch_or_maint``
     - ``mns_egress``: anything else on ``o_ahead`` is a maintenance slot
       of module 32 on bank 0
   * - ``a_side_follows_launch``
     - ``mns_egress``: ``o_side`` is valid exactly two cycles after the
       ahead record of a launch, with its module, bank and output, and is
       dropped or bypassed exactly when the launch went ahead as bypassed
   * - ``a_enq_cell_not_held``
     - assumed by ``egress_launch``: a descriptor names a first cell that
       no queued or issued packet holds, a module below 33 and an output
       that exists
   * - ``a_free_of_held_slot``
     - assumed by ``egress_launch``: ``i_slot_free`` of an output only
       while a launched packet of the output holds a slot
   * - ``a_land_in_ring``
     - assumed by ``landing_slots``: a landing names the next slot of its
       output's ring, while fewer than ``OUTPUT_SLOTS`` landed packets of
       the output hold a slot, and a release comes with a header
   * - ``a_fetch_in_ring``
     - ``mns_landing``: the join reads the next slot of the output's ring,
       only while a landed slot of the output is unread
   * - ``a_free_once``
     - ``mns_landing``: ``o_slot_free`` of an output only while a landed
       packet of the output holds a slot, so each slot is freed once
   * - ``a_end_after_header``
     - assumed by ``landing_slots``: an output stream ends a packet only
       after it was given that packet's header

The proofs cut out the blocks that have their own rules. In
``egress_launch`` the outputs of ``mns_egress_queues`` are free, and the
checker keeps its own set of queued cells and lets a dequeue name only a
queued cell with the module and bank of its descriptor, which is the
rule that ``egress_queues`` proves. The real DWRR, issue FIFO, launch
selection and launch registers remain. In ``landing_slots`` the outputs
of the four streams and of the cell reader are free, and a stream may end
a packet whose header it holds in any cycle. For the induction each
checker also asserts, in the proof only, how the unit's state matches its
counts. At the launch, every issued packet (the candidate, then the issue
FIFO from its read pointer) holds the next slots of the ring, a live first
cell of its own that is no longer queued, and its descriptor's module and
bank, and the free count plus the held slots plus the issued packets
equals ``OUTPUT_SLOTS``. At the landing, the landed marks of an output
are set exactly for the slots from the ring pointer on that have landed
and not been read, and the held slots are the sum of the landing in the
register, the marked slots, the slot read in flight, the headers in the
stream and the free in the register.

Overlay bank of a packet
~~~~~~~~~~~~~~~~~~~~~~~~

A packet takes its bank once, in ingress. In the cycle in which a frame
end (or a maintenance slot, as the operator module) goes ahead on
``o_ahead``, the bank is read from the sequencer's ``i_active_bank`` at
the module's bit (``ahead_bank``). Nothing else in ingress reads the
vector. The bit is registered (``s3_bank_r``) and launched with the
packet on ``o_side.bank`` ``T_AHEAD`` cycles later. From there the bank
travels twice: on the ahead path, which every unit delays by its own
latency, and with the packet's sideband. Every overlay RAM is addressed
with ``{module, bank}``:

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - unit
     - overlay read
     - cycle after the module arrives, and the address
   * - ``mns_parser``
     - state and transition rows of the parse program
     - 1, ``ahead_q[0]`` (``u_program.read_row``), used by the first
       parse step as the vector comes in
   * - ``mns_stage``
     - key extractor, key mask and segment rows
     - 1, ``ahead_r[0]`` (``u_overlay.rd_row``)
   * - ``mns_stage``
     - VLIW instruction row, ``{module, bank, action index}``
     - 9, the packet state of cycle 6 (``control_r[6]``), whose bank came
       with ``i_side``
   * - ``mns_deparser``
     - deparse program row
     - 1, ``ahead_r`` (``u_program.read_row``)

The proof goes unit by unit, because the units joined are far beyond the
solver, and the units meet at the ahead and sideband ports. The ingress
proof shows that every module sent ahead carries the bank of
``i_active_bank`` in that cycle and that every launched packet carries
the module and bank sent ahead ``T_AHEAD`` cycles before it. Each of the
parser, stage and deparser proofs assumes that rule at its input, with
``T_AHEAD_STAGE`` in place of ``T_AHEAD`` at a stage and the deparser, and
shows that each overlay read in the cycle of a packet (table above) uses
the module and bank that came ahead of it, that its ``o_ahead`` is its
``i_ahead`` delayed by the stage latency (one cycle less in the parser),
and that a packet leaves (on
``o_side``, or ``o_header_side`` of the deparser) with the module and
bank that came ahead of it. That is the rule that the next unit assumes,
so along ingress, parser, the stages and the deparser every overlay read
of a packet uses the one bank sampled for it in ingress. A read is
checked only for a packet whose vector came in, because a module also
goes ahead of a frame that ingress drops after it, and the stage and
deparser read its rows without effect.

The bank vector is a free input of the ingress proof, so it may change
in any cycle. A packet keeps the bank it took, and the first packet of
the module to go ahead after a change takes the new bank. With
``a_bank_per_commit`` of the sequencer proof, a commit therefore changes
the bank of the module's packets that go ahead after the flip only, and
every overlay read of an earlier packet uses the old bank.

The rules, by assertion of the simulation form:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - assertion
     - rule
   * - ``a_bank_sampled``
     - ingress: a module sent ahead carries bit ``i_active_bank[module]``
       of the same cycle (a module ID of ``N_MODULES`` or more reads no
       overlay and is not checked)
   * - ``a_launch_keeps_bank``
     - ingress: a launched packet carries the module and bank sent ahead
       ``T_AHEAD`` cycles earlier
   * - ``a_entry_follows_ahead``
     - parser, stage, deparser: a packet coming in carries the module and
       bank that came ahead ``T_AHEAD`` cycles earlier (``T_AHEAD_STAGE``
       at a stage and the deparser), and ``bypass`` only if it came ahead
       with ``bypass``. The proof assumes it
   * - ``a_read_own_bank``
     - each overlay read of the table above, in its cycle, is addressed
       with the module and bank of the packet, and a read enabled on the
       ahead path is made only for a module that came ahead, at egress
       only for one that came ahead without ``bypass``
   * - ``a_ahead_carried``
     - parser and stage: ``o_ahead`` is ``i_ahead`` delayed by 10 cycles,
       the stage latency, which brings it ``T_AHEAD_STAGE`` cycles before
       the vector, ``bypass`` included
   * - ``a_side_keeps_bank``
     - a packet leaving carries the module and bank that came ahead of it,
       and ``bypass`` only if it came ahead with ``bypass``

The checkers (``mns_ingress_bank_check`` and ``mns_bank_check``) follow
every packet through a shift register of the ahead path, so the proof
covers every packet and not one chosen packet. In simulation they are
bound into the ingress, both parsers, all twelve stages and both
deparsers of both top builds (``BANK_CHECKS`` in
``dv/common/top_runner.py``), with ``mns_egress_launch_check`` and
``mns_landing_slot_check``, so every top-level test checks every packet.
The unit test builds do not include them, except that ``dv/egress`` binds
``mns_egress_launch_check``. The ``dv/landing`` tests land a packet of
the old ring in the first cycle after a reset, which ``a_land_in_ring``
forbids, so they do not bind ``mns_landing_slot_check``.

With the checkers bound in, these top-level tests were run one by one
with ``MNS_BUILD_JOBS=2`` and passed:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - build
     - tests
   * - NIC
     - ``stateful_tb.commit_mid_pipeline``, ``stateful_tb.shadow_swap``,
       ``acceptance_tb.full_reload``, ``isolation_tb.drop_mode_around_reload``,
       ``top_tb.random_traffic``, ``top_tb.reset_mid_traffic``,
       ``top_tb.drop_reasons``, ``top_tb.latency``,
       ``top_tb.first_cycle_after_reset``, ``top_tb.host_backpressure``,
       ``top_tb.credits``, ``top_tb.cut_and_oversize_frames``,
       ``isolation_tb.reserved_port_frames``,
       ``isolation_tb.action_entry_double_bit_error``,
       ``isolation_tb.parser_double_bit_error``,
       ``stateful_tb.same_word_line_rate``, ``stateful_tb.segment_limit``,
       ``stateful_tb.stateful_write_among_updates``
   * - switch
     - ``stateful_tb.commit_mid_pipeline``, ``reload_tb.full_reload``,
       ``isolation_tb.drop_mode_around_reload``,
       ``switch_tb.random_traffic``, ``switch_tb.reset_mid_traffic``,
       ``switch_tb.first_cycle_after_reset``, ``switch_tb.latency``,
       ``switch_tb.output_backpressure``, ``switch_tb.invalid_egress_port``,
       ``stateful_tb.same_word_across_ports``

The other top-level tests (the line-rate, DWRR, policer, scrub and
remaining isolation and drop tests) have not yet run with the checkers.

With the egress pipeline in the tops and every checker bound, including
those of the egress units, ``mns_egress_launch_check`` and
``mns_landing_slot_check``, the NIC tests ``top_tb.reset_mid_traffic``,
``stateful_tb.commit_mid_pipeline``, ``top_tb.latency``,
``top_tb.random_traffic`` and ``top_tb.first_cycle_after_reset`` passed
(``pytest -n 2``). ``egress_tb.egress_acl_and_marking`` and
``isolation_tb.drop_mode_around_reload`` passed in a later run with the
testbench's handling of drop mode at the egress launch.
``acceptance_tb.full_reload`` failed in both runs on the scoreboard, with
no checker assertion: counter 6 of the reloaded module reads 151 where
the model expects 205, and one of its packets matches neither bank's
prediction. A NIC top built from a copy
whose issue names the slot after the ring position
(``LANDING_SLOT_W'(ring_r + 1'b1)``) stopped ``top_tb.random_traffic`` on
``a_slot_in_ring`` in cycle 11,422, at the first launch. On the switch
build ``switch_tb.random_traffic``, ``switch_tb.reset_mid_traffic``,
``switch_tb.output_backpressure``, ``switch_tb.first_cycle_after_reset``
and ``stateful_tb.commit_mid_pipeline`` passed with every checker bound
(``pytest -n 3``), and ``egress_tb.egress_acl_and_marking`` failed on the
scoreboard, with no checker assertion, on an M4 reading and an output
byte of module 13 that differ from the model.

The proofs keep every size of the package. Every ``mns_ecc_ram`` of the
unit is replaced by ``dv/formal/mns_ecc_ram_free.sv``, whose outputs (row
data, check-bit flags, scrub answers and init done) are free in every
cycle, so a rule holds for any table contents and any check-bit event.
Because the rows are free, the proof checks the address of each read in
the cycle in which the unit reads the packet's row, and not the data that
the packet then uses. That the unit uses the data of that read follows
from the one-cycle read of ``mns_ecc_ram`` and is covered by the unit
tests. The stage's vector delay RAM is the real ``mns_ram_1r1w`` with its
``fakeregfile_32x46`` model, because the sideband passes through it. The
number of modules does not enter the proof once the rows are free, and
the number of stages does not either, because the stage proof covers any
stage between two others. It is run with ``STAGE_ID`` 0, which selects
only the maintenance slots and scrub requests that the stage takes.
Before the proof, ``overlay_bank.sby`` removes the unit's output ports and
splits registers and small arrays to bits, so that only the logic behind
the rules remains. Without that step the parser task did not finish
within 480 s.

The proofs assume these rules of the neighbours, and the simulation
asserts them:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - proof
     - rules
   * - ``fifo``
     - no push while full, no pop while empty
   * - ``free_list``
     - the init sweep writes rows 0 upwards once after reset, no take or
       return before ``o_ready``, no take from an empty list, and only a
       held row is returned
   * - ``buffer_admission``
     - the second header cell only with the first, the cells taken and
       returned in a cycle at most ``R``, and a cell freed only in a bank
       that holds one. Admission requests, quota writes and the reader's
       bank are free
   * - ``egress_queues``
     - queue numbers in range, a dequeue only of a queue with a head, and
       the first cell of a new descriptor not held by a queued packet
   * - ``egress_dwrr``
     - quantum writes to queues in range
   * - ``stage_stateful``
     - no access before the init sweep ends, at most one of packet update,
       scrub and maintenance write per cycle, a packet update or scrub
       only for a word read 7 cycles earlier, and no commit of an update
       that carries ``o_double`` (the stage drops that packet). The error
       injection inputs of a maintenance write are free
   * - ``cfg_sequencer``
     - a record and its data are held until taken, and a record carries a
       known opcode and a module below ``N_MODULES``. ``i_maint_ready``,
       the error injection inputs and the reset are free
   * - ``cfg_rtl_asserts``
     - reset in the first cycle, free after it. The sequencer task adds the
       rules of ``cfg_sequencer``, and the interrupt block's inputs are
       free
   * - ``cfg_decoder``
     - a record is taken only while it is offered. The stream words,
       ``i_enable`` and the take are otherwise free, so malformed records,
       start words inside records and a reset in any cycle are
       included
   * - ``overlay_bank``
     - a packet coming in carries the module and bank that came ahead
       ``T_AHEAD`` cycles earlier (parser) or ``T_AHEAD_STAGE`` cycles
       earlier (stage and deparser), and ``bypass`` only if it came ahead
       with ``bypass``, and reset
       is held for two cycles at least. Every other input is free, also
       the bank vector of ingress
   * - ``egress_launch``
     - ``a_enq_cell_not_held``, ``a_free_of_held_slot``, and a dequeue of
       a queued cell with the module and bank of its descriptor. Drop
       mode, the enables, the credits, the read ready, the maintenance
       slots and the quanta are free
   * - ``landing_slots``
     - ``a_land_in_ring`` and ``a_end_after_header``. The header data,
       lengths, the read port and ``tready`` are free

What the reduced sizes leave out:

* ``fifo`` uses 8-bit words. The order argument does not depend on the
  word width.
* ``free_list`` proves one bank of 4 rows, in which the ring never holds
  more than one row beyond the three prefetch slots. A proof with 8 rows
  did not finish within 5 minutes with either solver tried and was left
  out. The four banks are independent instances, so a row of one bank is
  never on another bank's list.
* ``egress_queues`` uses 2 queues and 8 cells, so one queue can hold
  every cell, and each list up to two packets in its prefetch slots and
  two in the link RAM. The same proof with 16 cells did not close within
  7 minutes when run by hand. The
  length field is cut to 2 bits, because the first cells already tell the
  packets apart. The descriptor RAM and the scheduler are not part of
  it.
* ``egress_dwrr`` uses 3 queues, so at most one turn change goes to
  another queue while a queue waits. The bound for 33 queues follows from the same formula
  but is not proved.
* ``stage_stateful`` uses 4 words. With 4 words, two addresses in the
  window collide far more often than at 32,768 words, and the window
  logic does not depend on the address width. The same proof with 8
  words closed in 117 s when run by hand and is left out of
  ``make formal`` for time. The data width is fixed at
  32 bits in the block and is not reduced, so the proof runs the SECDED
  code of the product (39-bit code words). Errors enter only through the
  injection path of a maintenance write, which flips code bit 0 for a
  single-bit error and bits 0 and 1 for a double-bit error. Errors at
  other positions, and the RAM's own scrub port, which this block ties
  off, are not part of the proof.
* ``cfg_sequencer`` keeps every size of the block but the record data,
  which is cut from 1,024 to 64 bits because it only passes through. The
  proof with the data at 1,024 bits also closed, in 80 s, and was left
  out of ``make formal`` to keep the task short. ``drain5`` proves the
  same rules with a drain of 5 cycles so that a broken copy fails within
  a short bounded check, because a bounded check of the full drain to the
  112 cycles that it needs did not finish within 480 s. ``o_busy`` has no
  property, and the arm bit of ``ERR_INJECT`` lives in the register block,
  outside the proof.
* ``cfg_rtl_asserts`` proves the RTL's own concurrent assertions, which
  the other proofs leave out, because ``read_slang`` defines ``SYNTHESIS``
  and rejects ``|->``. ``dv/formal/run.py`` copies the two RTL files,
  writes each assertion as one expression (``A |-> B`` as ``!(A) || (B)``,
  ``A |=> B`` also requiring that the reset was high in the cycle of
  ``A``, ``$stable(x)`` as ``x == $past(x)``) and reads the copies with
  ``SYNTHESIS`` undefined. It stops on a sequence operator or a file
  without an assertion. The sequencer task at 33 modules took 129 s and
  is left out of ``make formal`` for time.
* ``cfg_decoder`` cuts the record data from 16 words to 2, which is
  enough for records with and without data words and for ``tlast`` one
  word early or late. The proof with 16 words, error log included, closed
  in 18 s at a load of about 8 when run by hand with the Bitwuzla solver
  that the proof now uses (the record rules alone took 326 s with Yices),
  and is not part of ``make formal``. The proof maps
  the constant table of ``resource_depth()`` from a ROM to logic
  (``memory_map`` in ``cfg_decoder.sby``), because the induction treats
  the contents of a memory as free and found a state with a wrong depth.
  A bounded check from reset cannot reach the wrap of the 32-bit error
  count, so the wrap rests on the induction, which starts from any count,
  and no cover statement shows it. The copy that holds the count at
  0xFFFFFFFF fails the induction step from that count.
* ``buffer_admission`` proves the admission unit, the bank arbiter, the
  four free lists and their wiring in ``mns_buffer``. The outputs of the
  payload and header writers, the release path, the reader and the cell
  store are cut (``cutpoint`` in ``buffer_admission.sby``), so the writers
  may take any one to three cells and return any cells in a cycle within
  the rules above. That includes every pattern of the real writers, but
  not that they keep those rules, which the unit and top-level tests
  assert. Neither the supply invariant nor the full rule depends on the
  bank depth, and 4 rows are enough for three writers, an admission and a
  free to meet in one cycle on nearly empty banks. No proof at the full
  2,048 rows was run. The same proof with 8 rows per bank (32 cells)
  closed in 161 s by hand and was left out of ``make formal`` for time.
  The broken copies were checked to 12 cycles, two of them to 20, and
  each failed by step 7.
* ``overlay_bank`` proves the ingress of the NIC build (one port). The
  four-port ingress of the switch build runs the same checker in the
  switch top-level tests only. The instruction read of a stage is checked
  for the row address of every packet in cycle 6, read or not, because
  its read enable follows the match result and would bring the match
  tables into the proof. The proof found that ``mns_stage`` registered
  the valid bit of ``o_side`` without reset, so after a reset of one cycle
  the packet state of cycle 9 left as a valid vector in the first cycle
  after reset. That bit is now reset, and the proofs take any reset of
  one cycle or more. The stage before the fix fails ``overlay_bank``
  ``stage`` at step 1.

* ``egress_launch`` proves the NIC form, one output with 4 slots and an
  issue FIFO of 4, so the FIFO can hold every slot of the output, and the
  switch form with four outputs of 2 slots, where each FIFO can hold more
  packets than its output has slots. The switch task reads the issue
  FIFOs of four outputs (``MNS_FORMAL_FOUR_OUTPUTS`` in the binding). The
  queues are cut out, so the proof does not depend on their size, and 8
  cells are enough for every slot and queue to hold a packet.
* ``landing_slots`` proves one output of 4 slots and four outputs of 2.
  The rings and marks do not depend on the slot count beyond the width
  of the ring pointer. The streams and the cell reader are cut out, so
  the order in which a stream ends its packets is assumed, not proved.
  That the streams keep their packets in order is checked by the
  ``dv/landing`` tests, which compare every output with the model.

Each property was shown to fail on a broken copy of the RTL, made in the
build folder and never in ``rtl/``. The runner option ``--check-depth N``
turns every task into a bounded check of ``N`` cycles without the
induction strengthening, so that the counterexample names the property
itself, and ``--rtl-root`` points it at the copy.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - block
     - change in the copy
     - property that failed
   * - ``mns_fifo``
     - data written at the read pointer
     - word leaves in order
   * - ``mns_fifo``
     - count raised on a push with a pop
     - count
   * - ``mns_fifo``
     - empty flag set at one word
     - empty flag
   * - ``mns_fifo``
     - full flag set one word early
     - full flag
   * - ``mns_buffer_free_list``
     - prefetch slots not shifted on a take
     - no held row handed out
   * - ``mns_buffer_free_list``
     - returned rows not counted
     - free count
   * - ``mns_buffer_free_list``
     - a returned row written to the ring as well as the prefetch
     - on the list once or held
   * - ``mns_buffer_admission``
     - held count not raised by a take
     - cells conserved
   * - ``mns_buffer_admission``
     - a freed cell not added to the free count
     - cells conserved, free count is the free lists
   * - ``mns_buffer``
     - every freed cell put on bank 0
     - rows of each bank conserved
   * - ``mns_buffer_bank_arbiter``
     - banks ranked least free first
     - bank supply
   * - ``mns_buffer_bank_arbiter``
     - the second header cell given the least-free bank
     - bank supply
   * - ``mns_buffer_bank_arbiter``
     - an empty bank ranked above every other bank
     - writer finds a cell
   * - ``mns_buffer_bank_arbiter``
     - the payload cell given the first header cell's rank
     - writers in distinct banks
   * - ``mns_buffer_bank_arbiter``
     - banks taken without a writer
     - banks taken are the banks named
   * - ``mns_buffer_admission``
     - ``ADMIT_FULL`` when the request exactly fills the pool
     - full rule
   * - ``mns_buffer_admission``
     - grants not added to ``R``
     - grant booked
   * - ``mns_buffer_admission``
     - a pool of eight times the smallest bank
     - full rule. With the full rule and the supply rule of one to three
       banks left out of a copy of the checker, reservations within the
       free cells
   * - ``mns_egress_queues``
     - head validity read from the enqueue list
     - head while held
   * - ``mns_egress_queues``
     - head entry read from the other prefetch slot
     - packet in order and unchanged
   * - ``mns_egress_queues``
     - an entry placed in a free prefetch slot while older entries wait
       in the link RAM
     - packet in order and unchanged
   * - ``mns_egress_dwrr``
     - next queue always the lowest eligible one
     - no queue passed over
   * - ``mns_egress_dwrr``
     - the current queue searched first
     - served within the bound
   * - ``mns_stage_stateful``
     - the write-back in progress not forwarded to cycle 8
     - old and new value of sequential execution
   * - ``mns_stage_stateful``
     - the oldest matching window entry taken instead of the youngest
     - old and new value of sequential execution
   * - ``mns_stage_stateful``
     - the oldest age of the window left out of the match
     - old and new value of sequential execution
   * - ``mns_egress_queues``
     - a fill of a prefetch slot written to the head slot
     - head is the oldest packet
   * - ``mns_egress_queues``
     - the fetch pointer not moved by a fill
     - head is the oldest packet
   * - ``mns_egress_queues``
     - a new entry linked behind the last prefetched entry instead of the
       tail
     - head is the oldest packet
   * - ``mns_secded_dec``
     - the flipped data bit not corrected
     - old and new value of sequential execution
   * - ``mns_stage_stateful``
     - a scrub of a single-bit error not written back
     - ``o_single`` exactly for an erroneous word from the RAM
   * - ``mns_stage_stateful``
     - ``o_double`` set only together with a single-bit flag
     - ``o_double`` exactly for an erroneous word from the RAM
   * - ``mns_stage_stateful``
     - ``o_single`` not cleared for a forwarded word
     - ``o_single`` exactly for an erroneous word from the RAM
   * - ``mns_cfg_sequencer``
     - a commit flips the bank of every module
     - ``a_bank_per_commit``
   * - ``mns_cfg_sequencer``
     - commit timer loaded one cycle short
     - ``a_commit_done``
   * - ``mns_cfg_sequencer``
     - a commit taken before the maintenance slot has drained
     - ``a_commit_after_effects``
   * - ``mns_cfg_sequencer``
     - a second commit of a module taken while the first is pending
     - ``a_commit_after_effects``
   * - ``mns_cfg_sequencer``
     - writes to the old bank not held
     - ``a_old_bank_held``
   * - ``mns_cfg_sequencer``
     - drop mode off sets the bit
     - ``a_drop_mode_per_record``
   * - ``mns_cfg_sequencer``
     - drop-mode drain one cycle short
     - ``a_drain_holds_records``
   * - ``mns_cfg_sequencer``
     - a sync taken while a commit is pending
     - ``a_sync_after_effects``
   * - ``mns_cfg_sequencer``
     - stateful writes also driven on the bus
     - ``a_write_issued_once``
   * - ``mns_cfg_sequencer``
     - a maintenance slot cleared without ``i_maint_ready``
     - ``a_maint_issued_once``
   * - ``mns_cfg_sequencer``
     - ``SYNC_COUNT`` raised by 2
     - ``a_sync_per_record``
   * - ``mns_cfg_sequencer``
     - every write waits for earlier bus writes to settle
     - ``a_no_needless_wait``
   * - ``mns_cfg_sequencer``
     - maintenance settle one cycle longer
     - ``a_taken_within_bound``
   * - ``mns_cfg_sequencer``
     - ``inject_single`` driven when both error kinds are selected
     - ``a_write_issued_once``
   * - ``mns_cfg_sequencer``
     - injection used by a write that does not match
     - ``a_inject_once``
   * - ``mns_cfg_decoder``
     - a start word inside a record stored as a data word
     - ``a_record_complete_and_in_order``
   * - ``mns_cfg_decoder``
     - the record not cleared when it is taken
     - ``a_record_complete_and_in_order``
   * - ``mns_cfg_decoder``
     - every data word written to the first word of the buffer
     - ``a_record_complete_and_in_order``
   * - ``mns_cfg_decoder``
     - only a bad opcode treated as a malformed header
     - ``a_record_complete_and_in_order``
   * - ``mns_cfg_decoder``
     - a header without data words completed without ``tlast``
     - ``a_record_complete_and_in_order``
   * - ``mns_cfg_decoder``
     - a data word with ``tlast`` before the last one not discarded
     - ``a_record_complete_and_in_order``
   * - ``mns_cfg_decoder``
     - a held word processed while a record waits to be taken
     - ``a_two_records_held``
   * - ``mns_cfg_decoder``
     - a held word processed only once the record slot is empty
     - ``a_record_offered_in_time``
   * - ``mns_cfg_decoder``
     - the error count held at 0xFFFFFFFF instead of wrapping
     - the induction step, on ``a_error_flagged``, ``a_busy_while_work`` and the log tie
   * - ``mns_cfg_decoder``
     - a start word inside a record with a malformed header counted once
     - ``a_error_log_in_order``
   * - ``mns_cfg_decoder``
     - the logged word overwritten by every word checked
     - ``a_error_log_in_order``
   * - ``mns_cfg_decoder``
     - only the first error logged, later ones counted
     - ``a_error_log_in_order``, ``a_busy_while_work``
   * - ``mns_cfg_decoder``
     - code 9 logged when the header inside the record is also malformed
     - ``a_error_log_in_order``, ``a_busy_while_work``
   * - ``mns_cfg_decoder``
     - the module checked before the zero fields
     - ``a_error_log_in_order``
   * - ``mns_cfg_decoder``
     - framing left in the header state by reset, so a leftover word is logged as code 10
     - ``a_error_log_in_order``, ``a_busy_while_work``
   * - ``mns_cfg_decoder``
     - ``o_error`` not set for code 9 alone
     - ``a_error_flagged``
   * - ``mns_cfg_decoder``
     - ``o_busy`` low while a word waits in the input register
     - ``a_busy_while_work``
   * - ``mns_cfg_decoder``
     - ``o_busy`` held for one cycle after each logged error
     - ``a_idle_when_done``
   * - ``mns_ingress``
     - the bank sent ahead taken from the packet launched before (``s3_bank_r``)
     - ``a_bank_sampled``
   * - ``mns_ingress``
     - the bank read again from the vector at launch, one cycle after the module went ahead
     - ``a_launch_keeps_bank``
   * - ``mns_parser``
     - the program row read with the bank of the previous read
     - ``a_read_own_bank``
   * - ``mns_parser``
     - the module sent on one cycle early
     - ``a_ahead_carried``
   * - ``mns_parser``
     - the packet given the bank of the module ahead at its entry
     - ``a_side_keeps_bank``
   * - ``mns_stage``
     - the key extractor, key mask and segment rows read one cycle late
     - ``a_read_own_bank``
   * - ``mns_stage``
     - the instruction row read with the bank of the vector coming in
     - ``a_read_own_bank``
   * - ``mns_stage``
     - the module sent on one cycle early
     - ``a_ahead_carried``
   * - ``mns_stage``
     - the vector delay RAM read one cycle late
     - ``a_side_keeps_bank``
   * - ``mns_deparser``
     - the program row read with the bank of the previous read
     - ``a_read_own_bank``
   * - ``mns_deparser``
     - the header sideband taken one cycle early
     - ``a_side_keeps_bank``
   * - ``mns_egress``
     - an output decides with no free landing slot
     - ``a_slot_in_ring``, in both tasks
   * - ``mns_egress``
     - launch pointer held at output 0 outside reset (mutant M102)
     - ``a_launch_round_robin`` (``switch8``, the NIC form has one output)
   * - ``mns_egress``
     - ``o_ahead.bank`` taken from an enable row instead of the packet
     - ``a_launch_own_bank``
   * - ``mns_landing``
     - a slot also freed when its header enters the stream
     - ``a_free_once``
   * - ``mns_landing``
     - every output's ring pointer advanced by any slot read
     - ``a_fetch_in_ring`` (``switch8``, the NIC form has one output)
   * - ``mns_landing``
     - an output's next slot read without its landed mark
     - ``a_fetch_in_ring``
   * - ``mns_stage`` with ``EGRESS = 1``
     - overlay rows read for a bypassed packet
     - ``a_read_own_bank``

The egress launch copies were checked with ``--only egress_launch
--check-depth 8`` to ``14`` and failed at steps 4 to 8 in 1 to 16 s, the
landing copies with ``--only landing_slots --check-depth 12`` at steps 1
to 6 in 2 to 3 s, and the egress stage copy with ``--only
overlay_bank:egress_stage --check-depth 6`` at step 2 in 27 s.

The sequencer's broken copies were checked with ``--only
cfg_sequencer:drain5 --check-depth 16`` and failed in 1 to 5 s each, and
the decoder's with ``--only cfg_decoder --check-depth 10`` in 2 to 4 s
each. Nine of the decoder copies for the error log and busy flag failed
that check at steps 2 to 4. The copy with the held
count was run through the proof itself (``--only cfg_decoder:words2``
without ``--check-depth``), which ended undecided with an induction
counterexample in 4 to 5 s, because 2^32 errors lie far beyond any bounded
check. The RTL as it is passes both checks. The last three egress queue
copies were checked with ``--only egress_queues --check-depth 16`` or
``20`` and failed at steps 8 and 11 in 6 to 16 s, and the last four
stateful copies with ``--only stage_stateful --check-depth 20`` at steps
14 and 15 in 59 to 118 s each.

The overlay bank copies were checked with ``--only overlay_bank:<unit>
--check-depth 16`` and failed in 26 to 79 s each, at steps 2 to 15. A
copy whose overlay row kept its own bank bit in a flop without reset
(``rd_row = {i_ahead.module_id, rd_row_r[0]}``) passed, because Yosys
treats a flop that never changes and has no initial value as undefined
and may choose its value. The late read above replaced it.

In simulation, the copy that reads the instruction row with the bank of
the vector coming in stopped the NIC top's
``stateful_tb.commit_mid_pipeline`` on ``a_read_own_bank`` of stage 0 in
cycle 35,515, 27 cycles after the commit was taken, when it was built with
``MNS_RTL_ROOT`` pointing at the copy.

In simulation, the copy of the free list that does not shift its prefetch
slots stopped the ``dv/buffer`` test on ``a_take_free_row`` of the bound
checker. With the RTL as it is, ``test_fifo``, both ``test_buffer`` builds
and both ``test_egress`` builds pass with the checkers bound, and so does
``test_stage``. In simulation the stateful checker skips the value of a
word that carries ``o_double``, because such a word is not the one
written, and asserts instead that the flag is set exactly when the
checker expects it. The copy of the egress queues that links a new entry
behind the last prefetched entry stopped the ``dv/egress`` NIC build on
``a_head_oldest``, and the stateful copy that does not write a scrubbed
word back stopped ``test_stage`` on ``a_single_flagged``. The copies of the sequencer with the short
drain and with old-bank writes not held stopped ``test_cfg`` (flop build)
on ``a_drain_holds_records`` and ``a_old_bank_held`` in
``test_every_record_type``. The decoder copy that stores a start word
inside a record as data stopped ``test_malformed_records``, and the copy
that waits for an empty record slot stopped ``test_every_record_type``,
both on ``a_record_offered_in_time``. The decoder copy with ``o_busy`` low
while a word waits stopped ``test_cfg`` (flop build) on
``a_busy_while_work`` in its first test, and the copy that logs only the
first error stopped ``test_malformed_records`` on
``a_error_log_in_order``. With the RTL as it is both
``test_cfg`` builds and ``test_scrub`` pass with both configuration
checkers bound.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - checker
     - unit test builds that bind it
   * - ``mns_fifo_check``
     - ``dv/common_units`` ``test_fifo``, ``dv/buffer``, ``dv/egress``
   * - ``mns_buffer_free_list_check``
     - ``dv/buffer``
   * - ``mns_egress_queues_check``, ``mns_egress_dwrr_check``,
       ``mns_egress_launch_check``
     - ``dv/egress``
   * - ``mns_stage_stateful_check``
     - ``dv/stage`` ``test_stage``
   * - ``mns_cfg_decoder_check``, ``mns_cfg_sequencer_check``
     - ``dv/cfg`` ``test_cfg`` (both builds), ``test_scrub``,
       ``test_scrub_small``

You run one proof with ``python3 dv/formal/run.py --only fifo`` or one
task with ``--only egress_dwrr:bound3``. A task that times out (480 s),
runs out of memory (4 GiB), ends without a status or passes without the
expected method counts as a failure, and ``make formal`` then fails. A
cover task also fails when a cover statement is not reached. The runner
skips cover tasks under ``--check-depth`` and prints that it did.

Mutants
-------

A mutant is a one-line fault in a copy of the RTL. ``dv/mutants.tsv``
lists each one with its unit, file and line, the old and the new text,
its kind (``control`` for the next state of a control register or a
condition, ``data`` otherwise), the test that must fail on it and its
status. ``make mutants`` (``scripts/mutants.py run``) copies ``rtl/`` to
``build/mutants/<id>/``, applies the row there and runs its test against
the copy with ``MNS_RTL_ROOT`` and ``MNS_BUILD_ROOT``. ``make test`` runs
the rows of the units in ``CI_UNITS`` of the script as
``dv/test_mutants.py``, one test per row. A row leaves the table only when
it no longer builds (``no-build``) or its line is gone (``gone``). A row
that no test can kill is waived with its reason, and at most two rows may
be waived, which ``make mutants`` checks before it runs.

Rows are drawn by ``scripts/mutants.py draw <unit> <count>``. The
eligible lines are the assignments and the ``if`` conditions of the
unit's files, outside functions and assertions. GNU ``shuf`` draws half
of the rows from the control lines and half from the data lines, with a
random source derived from the unit and the table length, and a hash of
the line picks the fault from a fixed list of operators (a comparison,
logic or arithmetic operator swapped, a constant flipped, a ``!`` or
``~`` dropped, a condition inverted, ``_r`` and ``_nxt`` swapped).

Rows M100 to M112 cover the egress pipeline. They were drawn once, unit
after unit, from the lines that the egress pipeline added or changed since
the package commit that opened it (``--since 45fe218``), with
``--seed-tag egress --first-id 100``, two per unit, and three in the
controller from ``mns_cfg_banks.sv`` and ``mns_cfg_decoder.sv`` (bank
counts, hold limit and egress select, ``--files``). The pools held 69
control and 100 data lines in ``mns_landing``, 25 and 50 in
``mns_egress``, 3 and 10 in the parser, 3 and 7 in the stage, 3 and 8 in
the deparser and 38 and 34 in the controller. Before any run, M102 was
given the switch build of ``dv/egress``, because its line only matters
with more than one output, and M108 the NIC build of ``dv/deparser``,
because at egress the port it changes is unused. ``landing`` joined
``CI_UNITS``.

.. list-table:: Egress pipeline mutants, ``pytest dv/test_mutants.py -k "M100 or ... or M112" -n 2``
   :header-rows: 1
   :widths: 8 12 36 24 20

   * - row
     - unit
     - fault
     - test
     - outcome
   * - M100
     - landing
     - a stream takes the packet fields in every cycle but the one in
       which a header leaves
     - ``test_landing[nic]``
     - killed, wrong ``tdest``
   * - M101
     - landing
     - credit given back for every packet that spent one
     - ``test_landing[nic]``
     - killed, ``o_land`` differs
   * - M102
     - egress
     - launch pointer held at output 0 outside reset
     - ``test_egress[switch]``
     - survived the first run. Killed by ``a_launch_round_robin`` once
       ``mns_egress_launch_check`` was bound into the unit build
   * - M103
     - egress
     - launch taken on the read ready alone
     - ``test_egress[nic]``
     - killed, ``o_ahead`` valid without a launch
   * - M104
     - parser
     - every packet that is not dropped at the launch dropped as a parse
       error, bypassed ones included
     - ``test_parser_egress``
     - killed, ``bypass_packets``
   * - M105
     - parser
     - all-ones parse record cached for a dropped or bypassed packet
     - ``test_parser_egress``
     - killed, cached record differs
   * - M106
     - stage
     - every configuration write taken, whatever its egress select and
       stage
     - ``test_stage_egress``
     - killed, ``pipeline_select``
   * - M107
     - stage
     - only dropped packets processed
     - ``test_stage_egress``
     - killed, sideband differs
   * - M108
     - deparser
     - header port all ones where it is zero
     - ``test_deparser_nic``
     - killed, 16 of 16 tests
   * - M109
     - deparser
     - M1 read as all ones for a bypassed packet
     - ``test_deparser_egress``
     - killed, 5 of 24 tests
   * - M110
     - cfg
     - refused header reset to all ones
     - ``dv/cfg`` ``test_egress``
     - survived. Retired as ``gone``, because the refused header has no
       reset now
   * - M111
     - cfg
     - bank counts reset to all ones
     - ``dv/cfg`` ``test_egress``
     - killed, controller stays busy
   * - M112
     - cfg
     - commit timer flag reset to one
     - ``dv/cfg`` ``test_egress``
     - survived, proved equivalent and waived

The thirteen rows ran in 130 s on two workers, and M102 again in 19 s
after the binding. M110 and M112 survived because each changed a reset
value that no port can show. M110's line is now gone. The refused header
register lost its reset, because it is shown only after a refusal writes
it. The commit timer flag of M112 is read only while a commit is pending,
and a commit take clears it in the cycle it sets pending.

Equivalent mutants
~~~~~~~~~~~~~~~~~~

Two rows are waived, M012 and M112, which is the most the requirements
allow. Each is proved equivalent to the RTL at full size. The runner
copies the row's module from ``rtl/``, applies the row to the copy,
renames its module with the suffix ``_mutant`` and checks it against the
original module. ``make mutant-proofs`` runs the three checks below with
``dv/formal/run.py``. The two quicker ones are also part of ``make
formal`` and so of CI. The times below are from one run of ``make
mutant-proofs``, 314 s in all, with other work on the machine.

.. list-table:: Proofs of the waived mutants, ``make mutant-proofs``
   :header-rows: 1
   :widths: 8 22 22 36 12

   * - row
     - check
     - block and size
     - what is proved
     - time (s)
   * - M112
     - ``mutant_cfg_banks:m112``, SymbiYosys miter, k-induction, depth 2
     - ``mns_cfg_banks``, 33 modules
     - Both copies take the same inputs and are reset in the first cycle.
       Every output is equal in every later cycle. The maintenance word,
       which has no reset, is compared while its valid is set.
     - 33
   * - M012
     - ``mutant_deparser_editor:m012``, Yosys equivalence check
     - ``mns_deparser_editor``, 256-byte window, 64-byte template
     - Both copies sit behind the same clamp of the push length to
       ``TEMPLATE_BYTES`` (``mns_deparser_editor_clamp``). Every register
       and output bit of the mutant equals the original's, 27,423 pairs
       in all, so from equal register contents the header is equal in
       every cycle.
     - 262
   * - M012
     - ``deparser_push:bound``, SymbiYosys, k-induction, depth 6
     - ``mns_deparser``, with the table RAM outputs free
     - The push length at the editor never exceeds ``TEMPLATE_BYTES``
       from the fifth cycle after power-up, whatever a program row holds.
     - 20

The M112 miter needs three kinds of induction strengthening, which are
assertions and are proved with the rest. Every register with a reset
matches in the two copies except the timer flags, a timer flag matches
wherever its commit is pending, and the maintenance word and refused
header match wherever they are shown. The miter assumes that a valid
record names a module up to ``OPERATOR_MODULE``, because the decoder
refuses the others with ``MGMT_BAD_MODULE``. A larger index reads past
the last row of the pending flags, which Yosys leaves undefined, and the
solver would then choose that flag apart in the two copies.

M012 holds only while the push length stays within the template, which
the deparser clamps. The editor has no reset and three register stages.
It therefore receives only clamped lengths from the fifth cycle after
power-up and holds nothing older from the eighth, before the first header
that a reset lets through can leave the deparser. The push bound checker
is also bound into the four deparser test builds in its concurrent form
(``a_push_in_template``), counting its five cycles from reset there.

The methods were chosen as follows. eqy had written 30,223 partitions of
the editor, each for a Yosys process of its own, when it was stopped,
still partitioning.
The Yosys passes that eqy runs on a partition (``equiv_make``,
``equiv_simple``, ``equiv_induct`` and ``equiv_status -assert``) ran on
the whole editor in one process instead. A SymbiYosys miter of the editor
with k-induction was stopped without a result. With Yices it had not
finished the base case at step 3, the first step that compares the
header, after about 4 minutes, and not after 2 minutes with identical
cells of the two copies merged first. With Boolector it was still at step
2 after 2 minutes. M112 changes a reset value, so its timer flags differ
after reset and a check that pairs registers by name cannot take it. The
miter relates them to the pending flags instead. mcy was not used,
because it draws and classifies its own mutants, while these rows come
from the project's table.

Each check was run on a broken input to show that it can fail. With row
M111 in place of M112 (``--only mutant_cfg_banks --mutant M111``), the
proof failed in 3 s, and the bounded form (``--check-depth 8``) failed on
the output comparison at step 2 in 4 s. A copy of the deparser without
the clamp (``--rtl-root`` and ``--check-depth 8``) failed
``deparser_push`` at step 5 in 18 s. The editor script was run by hand
with the clamp of its wrapper raised to ``TEMPLATE_BYTES + 1``. The
eight bits of byte 64 of the pushed frame stayed unproven after
``equiv_simple`` and ``equiv_induct``, and no other pair did. That is the
one byte that the all-ones fill of M012 then reaches. ``equiv_status
-assert`` stopped the script with an error after 351 s.

Measured results
----------------

The figures below come from ``make test``, which runs the ``latency`` and
``line_rate`` tests of ``dv/top`` and logs them as they run. A cycle is
2.5 ns.

.. list-table:: Latency of a 64-byte frame (60 stream bytes)
   :header-rows: 1
   :widths: 40 20 20 20

   * - interval
     - specified
     - idle
     - other modules at line rate
   * - first beat accepted to descriptor on ``o_enq_valid``
     - 105
     - 105
     - 105
   * - first beat accepted to descriptor linked into its queue (one cycle later)
     - at most 110
     - 106
     - 106
   * - first beat accepted to first transmit beat
     - 118 idle
     - 118
     - 118 or 119

The descriptor is seen on the ``o_enq_valid`` and ``o_enq`` ports of
``mns_buffer``, which ``dv/top/tb_nic_top.vlt`` makes visible to the
testbench. The transmit figure under load varies by one cycle because the
cell reader retries a bank that a header writer takes in the same cycle,
which :doc:`buffer` allows. The loaded modules have no credit, so that
egress scheduling does not add to the figure.

.. list-table:: Line rate at 200 Gb/s, all 33 modules active
   :header-rows: 1
   :widths: 16 16 14 18 18 18

   * - stream bytes
     - frame bytes
     - frames
     - offered (Gb/s)
     - delivered (Gb/s)
     - first beat to last transmit beat (cycles)
   * - 60
     - 64
     - 300
     - 200.4
     - 200.4
     - 117 to 118
   * - 61
     - 65
     - 300
     - 200.3
     - 200.3
     - 117 to 118
   * - 124
     - 128
     - 300
     - 200.0
     - 200.0
     - 117
   * - 125
     - 129
     - 300
     - 200.2
     - 200.2
     - 117
   * - 128
     - 132
     - 300
     - 200.0
     - 200.0
     - 117
   * - 129
     - 133
     - 300
     - 200.3
     - 200.3
     - 119
   * - 252
     - 256
     - 158
     - 200.1
     - 200.1
     - 119
   * - 256
     - 260
     - 156
     - 200.1
     - 200.1
     - 119
   * - 257
     - 261
     - 155
     - 200.1
     - 200.1
     - 121
   * - 1,496
     - 1,500
     - 40
     - 200.1
     - 200.1
     - 142 to 143
   * - 9,212
     - 9,216
     - 40
     - 200.0
     - 200.0
     - 296 to 299

No frame was dropped, ``rx_tready`` stayed high and every packet matched
the model. The rates are taken between the first beats of the first and
last frame, so a short run shows a little above 200 Gb/s where the
schedule rounds start cycles down. The line rate was measured before the
egress registered the cells returned by the buffer, which moves every
transmit beat one cycle later, and it has not been run again since. The
transmit column is therefore one cycle short of today's RTL, and the
latency table above was measured on today's RTL.

The acceptance figures below come from ``dv/top/acceptance_tb.py`` under
``make test``.

.. list-table:: Acceptance figures
   :header-rows: 1
   :widths: 30 22 26 22

   * - figure
     - required
     - measured
     - test
   * - delivered bytes against the weighted share, modules of weight 1, 2,
       4 and 8, each offering 1.67 times its share, over the window
       (cycles 40,000 to 163,677 after the first frame)
     - within 3%
     - +0.50%, +0.03%, +0.14%, -0.14%. The queues held at least 283, 175,
       137 and 46 packets at every sample of the window, the modules were
       refused 328, 498, 705 and 948 frames by their quotas, and
       ``BUFFER_RESERVED`` plus ``BUFFER_HELD`` read 1,354 to 1,471 cells
       (the quotas add up to 1,568). 1,137 frames still had an open buffer
       answer at the end of the traffic and were settled from the buffer's
       emptying and the counters
     - ``dwrr_shares``
   * - delivered bytes of the weighted modules moved by a module without
       credit
     - at most 1%
     - 0.000% for all four, the same bytes to the byte. Module 20 sent
       1,025 frames, 956 were refused with ``DROP_BUFFER_QUOTA`` and the 69
       admitted (128 cells) were all enqueued
     - ``dwrr_backpressured_tenant``
   * - cells held by a module with a static quota of 300 cells
     - 300
     - 300
     - ``buffer_quota_and_threshold``
   * - cells held by a module with alpha 1/16, alone and beside 3,960 cells
       of others
     - 481 and 249
     - 481 and 249
     - ``buffer_quota_and_threshold``
   * - other modules' packets during a full reload of module 2
     - bit-identical, in order
     - 1,074 packets identical and in the same order
     - ``full_reload``
   * - commit record accepted to the first packet launched on the new bank
     - at most 150 cycles
     - 29 cycles. Module 2's previous frame launched one cycle after the
       commit record and its frames come about 27 cycles apart, so most of
       the figure is that wait
     - ``full_reload``
   * - first beat accepted to ``o_enq_valid`` of a 60-byte frame during the
       DWRR run (1,092 probes) and the reload (37 probes)
     - constant, linked by 110
     - 105 every time, linked at 106
     - ``dwrr_shares``, ``full_reload``

The switch build repeats ``full_reload``, ``drop_mode_around_reload``,
``reserved_port_frames``, ``action_entry_double_bit_error``,
``parser_double_bit_error``, ``stateful_word_double_bit_error``,
``policers_at_line_rate``, the five scrubber tests, ``segment_limit``,
``shadow_swap`` and ``stateful_write_among_updates`` on its four ports.
Their rows and figures are in the test plan of :doc:`switch`. Most of
these NIC tests are written as a sequence that takes the environment and
a port set (``dv/top/port_set.py``). The NIC test runs it on its one
port, and the switch test on the four ports, each at 50 Gb/s.

What ran
--------

The last full runs of ``bash .ci/run`` were made one after the other, each
on a fresh clone with an empty ``HOME`` and an empty compiler cache. The
two-core run was limited with ``taskset -c 0,1``, and every other process
on the machine was held to cores 2 to 7, where syntheses and other tests
ran. The eight-core run (``taskset -c 0-7``) had the machine to itself but
for the last minutes of one synthesis's timing step. The two-core run read
the commit before the stage size parameters. The eight-core run passed
258 tests: 66 top-level simulations (33 of the NIC top, 33 of the switch
top), the two reduced-size top tests, the unit and model tests, and the
30 tests of ``dv/test_mutants.py``. The checks (lint, elaboration and the
17 formal tasks) run in the background beside the top builds and the
tests, so their time is not part of the total.

.. list-table::
   :header-rows: 1

   * - step
     - two cores, seconds
     - eight cores, seconds
   * - tools and Python environment
     - 14
     - 12
   * - top builds
     - 1,021
     - 285
   * - tests and mutants
     - 2,172
     - 874
   * - lint, elaboration and formal, in the background
     - 861
     - 419
   * - coverage report
     - failed in 6 s, see below
     - failed in 6 s, see below
   * - total
     - 3,213
     - 1,177

Each coverage report failed because an exclusion named a line that had
moved: in the two-core run the bank arbiter's, after the buffer's bank
accesses were registered, and in the eight-core run the stage's partition
check, after the stage size parameters. The first exclusion was moved to
its new line. The second no longer named any point left uncovered, so it
was removed. The report, run again on the same counter files, gave 100%
of lines and branches and every cover point each time. A last
eight-core run on the commit with both fixes passed whole in 1,641 s:
435 s of top builds, 1,185 s of tests and mutants (258 passed), 637 s of
checks in the background and 8 s of coverage report. Its builds and tests
took about a third longer than in the first eight-core run, with no other
work on the machine in either. The earlier runs took 6,353 s on two cores
and 2,483 s on six cores beside them.

The compiler cache (``MNS_CCACHE_DIR``, by default
``/var/tmp/minas-rmt-ccache``) is kept outside the checkout and Verilator
is given relative source names. It keeps only the Verilator run-time
library, because the model files are compiled against a precompiled header
that it cannot reuse (Build cost of the top-level models), so a later
clone compiles every model again. Both runs above started with an empty
cache.

Runs with other seeds
---------------------

CI runs the random-traffic tests on fixed seeds, so their results do not
move from one run to the next. You can run them on other seeds by setting
``MNS_SEED`` to an integer. It then replaces the tenant seed, from which
``tenant_set`` draws the tenants' addresses and the image builder places
the exact-match entries, and the seed of each traffic generator in the
test. Each generator draws from a stream derived from the seed and its
lane (the receive port on the switch build). The image of the seeded
tenant set is written under ``build/top_nic/images`` or
``build/top_switch/images`` and loaded in place of
``dv/tests/cases/tenants.img``. Unset or empty, ``MNS_SEED`` leaves the
tests as CI runs them. Each seeded test logs its seeds before it starts,
for example ``seed MNS_SEED=11: tenant seed 11, generators lane 0 '11 0'``.

The seeded tests are ``top_tb.random_traffic``,
``top_tb.host_backpressure``, ``top_tb.reset_mid_traffic``,
``switch_tb.random_traffic``, ``switch_tb.reset_mid_traffic`` and the
random traffic of ``make netlist-test``. Both builds take the seed
handling from ``dv/common/seeds.py``.

``make soak SEEDS="11 12 13"`` builds both tops and runs the five
top-level tests once per seed, one simulation at a time
(``dv/common/soak.py``). It prints one line per run with the seed, build,
test, outcome, frames received, packets checked at the transmit ports and
run time, then all lines again and the count of failures. The target
fails if any run fails, and a run also fails when its log does not show
the chosen seed or a packet count. Each run keeps its log in
``build/top_<build>/run/<test>_seed_<seed>``. To repeat one run, you call
the script with ``--build`` and ``--test``, for example
``.venv/bin/python -m dv.common.soak --build nic --test reset_mid_traffic 11``.
A seeded run that fails on a listed design fault is entered in
``KNOWN_FAILURES`` of ``dv/common/soak.py`` with its reason, so it is
reported without failing the target. ``make soak`` is not part of CI.

The table gives the packets checked and the frames received of each run
of ``make soak SEEDS="11 12 13 14 15 16"`` with ``MNS_BUILD_JOBS=2``, on
the shared machine with a layout and other builds beside it. Every run
passed. Each one took 32 to 92 seconds.

.. list-table::
   :header-rows: 1

   * - seed
     - ``top_tb.random_traffic``
     - ``top_tb.host_backpressure``
     - ``top_tb.reset_mid_traffic``
     - ``switch_tb.random_traffic``
     - ``switch_tb.reset_mid_traffic``
   * - 11
     - 1,063 of 1,200
     - 536 of 600
     - 334 of 409
     - 865 of 1,000
     - 251 of 307
   * - 12
     - 1,062 of 1,200
     - 531 of 600
     - 339 of 421
     - 870 of 1,000
     - 261 of 352
   * - 13
     - 1,065 of 1,200
     - 541 of 600
     - 347 of 427
     - 852 of 1,000
     - 259 of 311
   * - 14
     - 1,064 of 1,200
     - 534 of 600
     - 368 of 447
     - 862 of 1,000
     - 252 of 315
   * - 15
     - 1,069 of 1,200
     - 536 of 600
     - 347 of 451
     - 862 of 1,000
     - 274 of 311
   * - 16
     - 1,063 of 1,200
     - 535 of 600
     - 345 of 403
     - 876 of 1,000
     - 256 of 303

In the first run of that command ``top_tb.reset_mid_traffic`` failed on
seeds 11 and 12 with ``no long frame to cut``, before it checked anything
of the block. The test reset the block while the receive stream was
inside a long frame, and it took a finished sender as the sign that no
frame was left to cut. The sender gives its frames to the receive
source's queue without waiting, so it finishes at once, and the test
passed only where a long frame was open at its first look (the fixed
seed). The testbench was wrong. The test now asks the receive source
whether frames are left, and its runs on seeds 11 and 12 above are from
``dv/common/soak.py --build nic --test reset_mid_traffic 11 12`` after
that change. Seeds 13 to 16 ran with it in the first run. The seeded
random traffic of ``make netlist-test`` has not been run.

Reset probe
-----------

``make reset-probe`` places resets of 1, 2 and 3 cycles inside each kind
of activity of both tops, at the full and the reduced sizes
(``dv/top/reset_probe.py``, ``dv/switch_top/reset_probe.py``, run through
``dv/run_reset_probe.py``). It looks for RTL assertions that read back
into a reset and for state that a short reset leaves behind. Each
placement is its own run: reset, sweep, set up the activity, wait a
chosen number of cycles, pulse the reset and check the block. The
offsets of each activity are in ``ACTIVITIES`` of
``dv/top/reset_probe.py``, with a dense run of neighbouring offsets at
one-cycle resets. ``MNS_RESET_PROBE`` selects placements by
``activity:length:offset`` patterns (``!`` leaves one out), and the seeds
are fixed per placement, so a failing placement can be run alone.
``PROBE_BUILD`` (``nic``, ``switch``, ``nic_small`` or ``switch_small``)
limits the target to one build.

After each reset the probe checks:

* every ready and every AXI4-Lite ready and valid low in each reset cycle,
* a read and a write accepted in the first cycle after the reset, with
  one correct answer each and no stale response,
* every register, the scrubber's counts among them, at its reset value
  during and after the sweep, the counters of its modules zero and the
  cell audit,
* ``o_irq`` low from the first cycle after the reset,
* the readies first high in cycle 4,099 (the credit port in 4,100 and
  switch receive port ``p`` in ``4,099 + p``),
* frames dropped as unclassified until the image is loaded again, and on
  the NIC build no packet leaving before credits are posted again,
* traffic against the model afterwards, through an egress stateful
  counter whose words must start from zero.

The activities are traffic of five modules (three at the reduced sizes)
on every receive port, transmit backpressure, host credit returns (NIC
only), a commit pending and done, drop mode on, drain and off, sync
records among ingress and egress stateful writes, a burst of records of
every type with a malformed one, egress configuration and stateful
writes under traffic, AXI4-Lite accesses with every RW register moved
from its reset value and error injection armed, scrub passes over
single-bit and double-bit errors, counter reads, every interrupt cause
raised with and without its enable, and writes with a module on bank 1.

.. list-table:: Last run of ``make reset-probe JOBS=5`` on today's RTL
   :header-rows: 1

   * - build
     - tests
     - placements
     - result
   * - NIC
     - 14
     - 396
     - all passed
   * - switch
     - 13
     - 374
     - all passed
   * - NIC, reduced sizes
     - 14
     - 396
     - all passed
   * - switch, reduced sizes
     - 13
     - 374
     - all passed

The 54 runs took 1,343 s at 5 jobs, the longest 345 s. On the RTL before
the two guards of ``a_irq_level`` and ``a_commit_waits_for_writes``, the
interrupt and bank-1 activities failed on those assertions at every
one-cycle reset on all four builds, and no other assertion or check
failed. The probe is not part of CI because of its length.

Reduced sizes
-------------

The random-traffic tests also run on tops built at the reduced sizes of
``MNS_LAYOUT_SMALL`` (:doc:`pnr`, "Blocks and sizes"), so that the logic
laid out at those sizes is checked against the model as well.
``dv/top/test_top_small.py`` runs ``top_tb.random_traffic`` on
``tb_nic_top`` and ``dv/switch_top/test_switch_top_small.py`` runs
``switch_tb.random_traffic`` on ``tb_switch_top``. They are the same cocotb
tests as at full size, with the cell audit and every counter checked, and
only the sizes, the tenant programs, the image and the frame mix change.
``dv/top/test_top_small.py`` also runs
``isolation_tb.stateful_array_1_ecc_row``, which puts a double-bit error
into a word of stateful array 1 and reads ``ECC_LOG``, because the row
number ``alu * 32768 + address`` keeps the full-size address width at the
reduced sizes.
Both run under ``make test``, and ``make tops`` builds them beside the
full-size tops. You run them alone with

.. code-block:: sh

   .venv/bin/python -m pytest dv/top/test_top_small.py dv/switch_top/test_switch_top_small.py

The runner (``dv/common/top_runner.py``) gives Verilator
``+define+MNS_LAYOUT_SMALL``, builds into ``build/top_nic_small`` and
``build/top_switch_small``, and sets ``MNS_LAYOUT_SMALL=1`` in the
simulation's environment. ``dv/model/mns_model/constants.py`` reads that
variable once, at import, and every size of the model, the image builder
and the programs follows from its constants. The pytest process itself
keeps the full sizes, so the model tests and the full-size tests are not
affected. The reduced tops are built without coverage counters, because
their generate choices differ from the shipped build's and their counters
would be merged by line into its figures.

The model follows the row layouts, container and word numbers and record
limits of the reduced sizes given in :doc:`pnr`, "Blocks and sizes". Its
layouts (``layouts.py``) are built from the size constants, so the VLIW
row, the segment entry, the bucket row, the parse state row and the
deparser program narrow as that table gives, and the stage, parser,
deparser and ingress code take their counts from the same constants. The
decoder refuses a stateful record for a word past the array, and a pop
reads only the low bit of the header number in M1.

The tenant programs of "Configuration images and tenant programs" above do
not fit one container of each width and two parse steps, so ``tenant_set``
puts other programs on the three modules at the reduced sizes. Their image
is committed as ``dv/tests/cases/tenants_small.img``, and you regenerate it
with ``MNS_LAYOUT_SMALL=1 python -m dv.model.traffic``.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - module
     - program
     - behaviour
   * - 0
     - ``L2Forward``
     - as at full size, in stage 0, with the destination MAC in H0 and W0
   * - 1
     - ``StatefulChain``
     - a stats frame's command, index and value are taken into D0, H0 and
       W0. Ternary entries on the command select the action in all eight
       stages, and both stateful ALUs of every stage serve it. Every
       return goes to W0, so each stage sees the value that the stage
       before returned. Even stages run the tracker's operations and odd
       stages the counter's, with M0 as the byte operand. The last stage
       sends command ``c`` to output ``c % 4`` of the switch build
   * - 2
     - ``PassThrough``
     - Ethernet and IPv4 in two steps, every byte unchanged

The parse graph at the reduced sizes has two states: Ethernet with one VLAN
tag (untagged for the operator module), then IPv4, and a catch-all accept.

The traffic at the reduced sizes has no frame above 2,048 bytes, and every
frame of module 0 hits its table and every stats index of module 1 lies in
its range, so no packet is dropped in the pipeline. A drop leaves the cell
frees of the next 1,200 cycles open (:doc:`interface`, "Buffer
admission"), and the lower bound of the smallest bank, ``max(0, 256 -
H)`` at these sizes, then reaches zero with the cells that line-rate
traffic holds. Every answer would be open, and the model stops on the
first open frame that updates a stateful word. With drops the NIC test
stopped at frame 228 of 1,200, and without drops but with frames of up to
9,212 bytes at frame 840. Drops, jumbo frames and the segment limit are
checked at full size.

The model tests check the reduced sizes in a Python process of their own
(``test_small_tenant_image_is_current`` and
``test_small_sizes_and_traffic``). A reduced-size test that fails on a
listed design fault is entered in ``KNOWN_FAILURES`` of its test file,
because the full-size run of the same cocotb test must keep its own
result.

Both tests passed in a run of
``pytest -n 2 dv/top/test_top_small.py dv/switch_top/test_switch_top_small.py``
on the shared machine, which took 14 minutes, nearly all of it the two
Verilator builds. The simulations took 21 and 16 seconds.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - test at the reduced sizes
     - result
   * - ``top_tb.random_traffic``
     - 1,200 frames, 1,200 packets checked, 4,424 stateful updates on all
       16 stateful ALUs, every counter of the three modules equal to the
       model, cell audit 1,024 free, 0 reserved, 0 held
   * - ``switch_tb.random_traffic``
     - 1,000 frames on four ports, 732 packets checked (327, 130, 135 and
       140 on outputs 0 to 3), counters equal to the model, the same cell
       audit

Model optimization level
------------------------

The harness passes ``OPT_FAST=-O1`` to the make step of every Verilator
build, in place of Verilator's default ``-Os``. The NIC top was measured at
both levels and at ``-O2`` from one snapshot of the RTL. Each build was
compiled with an empty compiler cache, and the two tests of each pair
started together so that both saw the same load on the shared eight-core
machine. CPU is user plus system time of pytest and the simulator. The
NIC top spends about 78% of the samples of ``random_traffic`` in the
Verilated model and 19% in Python (perf, ``-Os``).

.. list-table::
   :header-rows: 1

   * - measurement
     - ``-Os``
     - ``-O1``
     - ``-O2``
   * - C++ compile of the NIC top, 2 jobs each side by side, CPU seconds
       (wall)
     - 1,227 (991)
     - 646 (699)
     - not paired
   * - whole build with 3 jobs, CPU seconds (wall, load)
     - 1,531 (1,444, 21)
     - 824 (622, 12)
     - 1,805 (1,343, 16)
   * - ``random_traffic``, CPU seconds, first pair
     - 68.3
     - 67.2
     -
   * - ``random_traffic``, CPU seconds, second pair
     - 53.3
     - 51.4
     -
   * - ``random_traffic``, CPU seconds, pairs with ``-O2``
     - 107.4, 67.2
     -
     - 108.6, 76.3
   * - ``dwrr_shares``, CPU seconds, pairs
     - 346.4, 244.0
     - 324.1, 254.2
     -
   * - ``dwrr_shares``, CPU seconds, pair with ``-O2``
     - 390.4
     -
     - 415.3

The whole build includes about 87 CPU seconds of Verilation and peaked at
2.6 to 2.9 GB over all its processes. The same test varies by up to a
factor of two between runs with the load, so only the figures of one pair
compare. ``-O1`` simulates within about 5% of ``-Os`` either way and
compiles in about half the CPU time. ``-O2`` compiles longer and ran up to
14% slower, so ``-O3`` was not tried. Every simulator log matched across the levels apart from
the wall-clock columns.

A build with ``--threads 2`` stops on Verilator's ``UNOPTTHREADS``
warning, because its scheduler finds no two-way parallelism in the NIC
top. Built with the warning waived, the model runs under cocotb's VPI and
``random_traffic`` passes with the same log, but it took 96.6 CPU seconds
and 92 seconds of wall time against 51.4 and 80 seconds single-threaded in
the same batch. Threads are therefore not used. The switch top, the unit
builds and profile-guided builds were not timed at each level. The function
split that the top builds now use is measured in the next section.

Note that make does not track flags and Verilator does not rewrite
identical output, so a build folder made before a change of level keeps
its old objects. Remove the folder to rebuild at the new level.

Build cost of the top-level models
----------------------------------

Every top build passes ``--output-split-cfuncs 500`` to Verilator
(``BUILD_ARGS`` in ``dv/common/top_runner.py``), so that no generated
function holds more than about 500 statements. At Verilator's default of
20,000, single functions of the NIC top ran to 39,000 lines of C++, and
GCC spends more time per line on such a function than on the same code cut
into small ones. The unit builds keep the default.

The coverage build of the NIC top (``MNS_COVERAGE=1``, made by the same
``build()`` that ``make tops`` calls) was measured from one snapshot of
the RTL, in two batches. Each build went to a fresh folder without a
compiler cache, so every file was compiled. The first batch built three
split sizes one after another with two or three jobs, while the load of
the shared machine fell from about 30 to 8. The second batch built the
default and 500 at the same time, each on one pinned core, at a load of 6
to 10. CPU time on this machine grows with its load, so only the columns
of the second batch compare exactly. CPU is user plus system time. A
timing wrapper around the runner and another in ``OBJCACHE``, neither of
them part of the repository, timed Verilator, make and each compiler run.

.. list-table::
   :header-rows: 1

   * - NIC top with coverage counters, CPU seconds
     - first batch, default split of 20,000
     - first batch, 2,000
     - first batch, 500
     - second batch, default
     - second batch, 500
   * - Verilator
     - 68.5
     - 64.3
     - 66.7
     - 42.3
     - 40.3
   * - C++ compile
     - 649
     - 523
     - 447
     - 477
     - 358
   * - per-cycle code at ``-O1`` (files)
     - 410 (65)
     - 300 (129)
     - 279 (143)
     - 301 (65)
     - 180 (143)
   * - constructors, counter table and settle code at ``-O0`` (files)
     - 211 (67)
     - 193 (124)
     - 137 (150)
     - 158 (67)
     - 158 (150)
   * - Verilator run-time library at ``-Os``
     - 26
     - 24
     - 25
     - 15
     - 14
   * - longest compiler run, and largest compiler memory
     - 30.0, 1.74 GB
     - 21.7, 0.70 GB
     - 17.0, 0.56 GB
     - 19.3, 1.74 GB
     - 14.2, 0.56 GB
   * - make, wall seconds
     - 376, 3 jobs
     - 352, 2 jobs
     - 296, 2 jobs
     - 490, 1 job
     - 369, 1 job

The generated C++ was 227 MB in 130 files at the default split, 222 MB in
251 files at 2,000 and 218 MB in 291 files at 500.
In the first batch, the largest files at the default split were a
constructor file with the coverage counter table and the variable reset
(10.9 MB, 28.8 CPU seconds at ``-O0``) and two files of per-cycle code
(8.6 and 6.8 MB, 30.0 and 24.7 CPU seconds at ``-O1``). At the default
split the other three top builds of a CI run took 83 CPU seconds of
Verilator and 687 of C++ (switch top with counters), and 170 and 195 CPU
seconds in all (reduced-size NIC and switch tops).

Two smaller builds were measured in pairs in the same way, one core each:

.. list-table::
   :header-rows: 1

   * - build, CPU seconds of make
     - default split
     - split 500
   * - NIC top at the reduced sizes (``top_nic_small``)
     - 135
     - 108
   * - the stage's unit build without counters, as a mutant builds it
     - 65
     - 73

The split helps the reduced-size top as it helps the full-size one. In the
stage's unit build it took 13 CPU seconds off the per-cycle code but added
19 to the constructors, which it spread from 10 files over 74, each of
them loading the precompiled header. The unit builds therefore keep the
default. The stage's simulator log was the same at both splits.

The simulation was timed on ``top_tb.latency`` (24,494 cycles) and
``top_tb.random_traffic`` (22,859 cycles), with the builds of one run
started together on three pinned cores and the cores rotated between runs.
CPU is user plus system time of the simulator and cocotb.

.. list-table::
   :header-rows: 1

   * - test, CPU seconds
     - split 20,000
     - split 2,000
     - split 500
   * - ``latency``
     - 49.1
     - 49.1
     - 48.5
   * - ``random_traffic``, three runs at a load of 11 to 16
     - 46.5, 40.3, 45.6
     - 50.9, 40.4, 42.0
     - 50.3, 41.5, 43.5
   * - ``random_traffic``, two later runs
     - 32.5, 29.2
     -
     - 32.8, 29.4

The split moves the simulation by less than runs of one test vary with the
load. In the two later pairs the 500 build was 0.6% and 1.0% slower.
Every simulator log matched apart from the wall-clock columns, and the
counter files that ``latency`` wrote were byte for byte the same on the
three builds, so the coverage report sees the same points and counts. The
split of 500 took a quarter off the C++ compile of the NIC top with
counters in the second batch (119 CPU seconds), all of it in the
per-cycle code, and is kept. Smaller splits and ``--output-split`` file
sizes were not tried.

The coverage options were left as they are. The builds count only line
and branch points (``--coverage-line``) and the cover properties
(``--coverage-user``). Toggle, expression and FSM coverage are off, so no
counter can be dropped without losing a figure of the report. The
constructors already compile at ``-O0``, since Verilator leaves
``OPT_SLOW`` empty. ``OPT_GLOBAL`` only compiles the run-time library,
which the compiler cache keeps after the first build of a run.

The compiler cache does not help the model files. Verilator compiles each
of them against a precompiled header (``Vtop__pch.h.fast.gch`` and
``.slow.gch``) that GCC writes anew in every build folder, and that file
differs from one compile of the same header to the next, even with address
space randomization off. ccache hashes it, so a model file never matches
an earlier compile. In the ``make tops`` run below, ccache 4.11.2 (the
Debian version that ``.ci/run`` installs) missed 800 of its 810 compiles.
Every build of a top or of a mutant's unit therefore compiles all of its
model code again.

Testbench speed
---------------

A top-level test spends most of its CPU time in the Verilated model, not
in Python. Sampled with ``perf`` from the end of start-up to the end of
the run, ``switch_tb.random_traffic`` spent 81% of its samples in the
model and 16% in the Python interpreter. The NIC top's ``random_traffic``
splits in about the same way (78% and 19%, as measured for the
optimization level above). The Python share holds the reference model,
the cocotb scheduler and the testbench together. cProfile overstates the
testbench part several times over, because it adds a fixed cost to every
Python call and the stream drivers make many small calls. Use ``perf``
when you need the split between the model and Python.

The testbench keeps its per-cycle work small in these ways:

- The monitors and the beat-wide stream drivers read a signal through its
  simulator object (``reader`` in ``dv/top/fast_axis.py``) and take the
  value as an integer, in place of the ``Logic`` or ``LogicArray`` object
  that ``handle.value`` builds on every read.
- The NIC monitor reads the ready of the management and credit streams
  only while valid is high or before the stream's first ready cycle is
  known. It reads ``rx_tready`` in every cycle, because ``rx_ready_low``
  counts every cycle with it low.
- The transmit sink writes ``tready`` only when it changes. Every write
  makes Verilator evaluate the design once more in that time step.
- The switch build drives and takes its eight 256-bit ports with the same
  beat-wide drivers as the NIC build (``BeatAxiStreamSource`` and
  ``BeatAxiStreamSink``), which handle a beat as one integer and not byte
  lane by byte lane.

No stimulus, seed, run length or check changed. Each test below was run
from the tree before the change and from the tree after it side by side on
the same build, pinned to cores 2 to 7 of the shared eight-core machine,
with ``/usr/bin/time`` around pytest. Both simulator logs of every pair
matched line for line apart from the wall-clock columns. CPU is user plus
system time of pytest and the simulator. The machine carried a load of 25
to 40 from other work at the time, so only the two figures of one row
compare.

.. list-table:: CPU seconds per test, before and after the change
   :header-rows: 1

   * - build
     - test
     - before
     - after
   * - NIC
     - ``top_tb.random_traffic``
     - 87.7
     - 86.1
   * - NIC
     - ``top_tb.first_cycle_after_reset``
     - 72.3
     - 71.1
   * - NIC
     - ``top_tb.host_backpressure``
     - 69.5
     - 66.3
   * - NIC
     - ``top_tb.latency``
     - 69.5
     - 71.9
   * - NIC
     - ``top_tb.credits``
     - 74.1
     - 72.9
   * - NIC
     - ``buffer_full_tb.no_credit_during_fill``
     - 154.2
     - 153.3
   * - NIC
     - ``isolation_tb.reserved_port_frames``
     - 77.8
     - 81.3
   * - NIC
     - ``scrub_tb.single_bit_errors_corrected``
     - 114.7
     - 112.5
   * - switch
     - ``switch_tb.random_traffic``
     - 112.0
     - 111.2
   * - switch
     - ``switch_tb.first_cycle_after_reset``
     - 70.8
     - 70.4
   * - switch
     - ``switch_tb.output_backpressure``
     - 112.9
     - 114.4
   * - switch
     - ``switch_tb.reset_mid_traffic``
     - 115.6
     - 97.6
   * - switch
     - ``stateful_tb.segment_limit``
     - 66.0
     - 65.2
   * - switch
     - ``drops_tb.cut_and_oversize_frames``
     - 100.0
     - 103.7

Thirteen of the fourteen pairs differ by less than five percent, in both
directions, which is inside the spread of the machine. Only
``switch_tb.reset_mid_traffic`` ran clearly faster, by 16%.
``acceptance_tb.dwrr_shares`` was run once before the change (375 CPU
seconds) and once after it (389 CPU seconds) at different loads, with the
same log. A top-level test therefore costs what its simulated cycles cost
in the model. In the tests above, the first 33,000
or so cycles were the initialization sweep after reset. The stage's action
RAM and stateful arrays now sweep all of their macro tiles at once, and
the sweep ends when ``INIT_DONE`` is set, 4,099 cycles after reset is
released (:doc:`interface`, Clock and reset),
which took ``top_tb.first_cycle_after_reset`` from about 70 CPU seconds to
13 seconds of wall time on the loaded machine.

Every job count of the CI run follows the cores that the run may use, as
``nproc`` reports them, so ``taskset`` limits the whole run. ``make test``
and ``make coverage`` start one pytest worker per core (``JOBS`` and
``COVERAGE_JOBS``).

``.ci/run`` starts lint, elaboration and the proofs (``make ci-checks``)
in the background with up to four make jobs (``CHECK_JOBS``), because two
elaborations take about 12 GiB. No test needs them, so they run beside the
top builds and then beside the tests, and the run waits for them before
the coverage report. The proofs start first, because their 17 tasks run
one after another. ``make tops`` builds the two full-size tops first, two
builds at a time with half the cores each, and then the two reduced-size
tops. The tests start as soon as the four builds are done.

Each part was measured alone on the shared machine at a load of 15 to 34.
CPU time on this machine grows with its load, so only figures of one batch
compare.

.. list-table::
   :header-rows: 1

   * - part
     - CPU seconds
   * - lint of the four builds and the format check
     - 130
   * - elaboration of the four builds (5.9 GB each at full size)
     - 335
   * - proofs (``make formal``, one after another, 277 s)
     - 270
   * - top builds at the default function split: NIC and switch with
       counters, NIC and switch at the reduced sizes
     - 718, 770, 170, 195
   * - the stage's unit build without counters, as a mutant builds it
     - 79, and its simulation took 12 s

``make tops`` at the split of 500, pinned to two cores (``taskset -c 5,6``)
with ccache and an empty cache, built the four tops in 544 s with 847 CPU
seconds at a load of 9 to 14. The NIC and switch tops with counters were
done after 432 and 463 s.

On two cores the run is bound by its total CPU time. The checks and the
four builds hold about 2,600 CPU seconds in the figures above, or 1,300
seconds on two cores. In the two-core run before these changes they took
2,014 s side by side, on a machine shared with a six-core run, and the
tests took 4,318 s on two workers, about 8,600 CPU seconds, most of them
in the top-level simulations. The function split and the new order take
a few minutes from a two-core run, and the rest came from faster
simulation (Model profile). The two-core run in What ran took 3,213 s,
of which 2,172 s were tests. On eight cores the tests now start
when the four tops are built, instead of after the last proof and
elaboration, and the full-size tops build with four jobs each instead of
two.

The test order starts the longest top-level tests first, one on each
worker. On two workers the two DWRR tests therefore start together.
``dwrr_backpressured_tenant`` takes the run without its blocked module
from ``dwrr_shares`` and waits for it only while a ``dwrr_shares`` of the
same build is running, so a single worker runs the two in turn and two
workers run them side by side.

Reference model speed
---------------------

The reference model and the frame builder run inside every top-level
test, so their time adds to the Python side of each run. They were made
faster without changing a prediction:

- An H3 hash is the XOR of one table entry per key byte. The 256-entry
  tables are built once per way from the matrix, which is exact because
  the hash is linear.
- VLIW, bucket and stash rows are decoded once per row value and kept. A
  stage whose action row writes nothing leaves the vector without copying
  it.
- A ternary lookup walks the module's own valid entries in index order.
  The list is rebuilt after any ternary write.
- Buffer admission tallies the counts once for each cutoff and timing,
  and reads the open packets both ways from that one tally.
- The frame builder marks every scapy layer whose fields hold fixed values
  as explicit, so scapy builds it without first copying each layer.

``dv/model/test_model.py`` checks the byte tables, the decoded rows and
the ternary index against the direct computation. To check a change of
this kind, you run ``pytest dv/model`` and compare the simulator logs of
top-level tests before and after it. Apart from the wall-clock columns
they must be identical.

Each test below was run as one pytest node (for example
``pytest dv/top/test_top.py::test_top[top_tb.random_traffic]``) on the
builds without coverage, pinned with ``taskset -c 2-7``. The before and
after runs of a test started together, so that both saw the same load,
and two such pairs ran at once on the shared machine. CPU is user plus
system time of pytest and the simulator. Every pair of logs matched.

.. list-table::
   :header-rows: 1

   * - test
     - before, CPU seconds
     - after, CPU seconds
   * - ``top_tb.random_traffic``
     - 87.5
     - 85.5
   * - ``acceptance_tb.dwrr_shares``
     - 384.4
     - 394.8
   * - ``stateful_tb.same_word_line_rate``
     - 75.9
     - 75.9
   * - ``switch_tb.random_traffic``
     - 108.8
     - 115.1
   * - ``buffer_full_tb.no_credit_during_fill``
     - 171.2
     - 166.8

The before and after figures of each pair differ by less than runs of
one test vary with the load, so no top-level test got measurably faster.
The reason shows inside the simulator. Timing wrappers around the model's
entry points and the frame builder (not part of the repository) found
them to be a small share of a run:

.. list-table::
   :header-rows: 1

   * - test, CPU seconds of the simulator
     - model, before and after
     - frame builder, before and after
     - whole simulator, before and after
   * - ``top_tb.random_traffic``
     - 1.95, 1.30
     - 1.80, 0.93
     - 76.4, 72.4
   * - ``switch_tb.random_traffic``
     - 1.03, 0.92
     - 1.30, 0.84
     - 90.9, 92.0

Profiled with cProfile part way through these changes,
``BlockModel.receive`` took about 11% of the Python time of
``top_tb.random_traffic`` and 17% of the first 200 seconds of
``dwrr_shares``, where up to about a thousand frames wait on an open
buffer answer. Most of the Python time goes to the testbench's per-cycle
monitor and cocotb's scheduler.

The egress pass left the receive path as it was. ``make model-speed`` runs
20,000 frames of the tenant set through the model alone and prints a
digest of every outcome and counter. It gave the same digest
(``c1f598dd0137e16c``) on the commit before the egress pass and with it,
also with ``MODEL_SPEED_ARGS=--launch``, which launches every packet at
egress with every enable clear. Its CPU time varied from 4.1 to 8.5 s per
pass with the load of the shared machine (about 20 to 30). Twelve runs of
each, alternating on one core while the change was written, gave medians
of 6.8 s before and 7.0 s after, which is within that spread, so the
instructions were counted as well. Under callgrind, with
``PYTHONHASHSEED=0`` and compiled modules, the receive loop and drain of
2,000 frames took 2,383.3 million instructions before and 2,382.1 million
with the egress pass. Each figure is a run of ``dv.model.speed`` less a
run that only built the frames and loaded the image, both through a
wrapper that is not part of the repository. With every packet launched, a
pass took 8.6 s against 6.6 s without launches, run side by side, so the
egress pass adds about 30% to the model's time per packet.

Model profile
-------------

The Verilated NIC top was profiled by function to find where its CPU time
goes. ``make model-profile`` runs the two steps below, which you can also
run one at a time with ``scripts/model_profile.py``:

- ``python scripts/model_profile.py record random_traffic`` builds
  ``tb_nic_top`` as ``dv/common/top_runner.py`` does, without coverage
  counters and with Verilator's ``--prof-cfuncs`` added, in
  ``build/profile/top_nic``. It runs ``top_tb.random_traffic`` on that
  build under ``perf record`` on the CPU clock, because the virtual CPUs
  of the machine have no hardware counters. It then charges every sample
  of the simulator executable to the RTL module and line that Verilator
  writes into each function name (``__PROF__<module>__l<line>``), or to
  Verilator's own function, and writes perf's report, a flat profile and
  the report of ``verilator_profcfunc`` to ``build/profile/profiled``.
  With ``--ordinary`` it samples the ordinary build instead and writes to
  ``build/profile/ordinary``.
- ``python scripts/model_profile.py phases latency`` runs ``top_tb.latency``
  on the ordinary build through ``dv/top/profile_phases.py``, which wraps
  the environment's start, init wait and image load and logs the CPU
  seconds of the simulator process and the simulated cycles of each
  phase. The wrappers are not part of ``top_tb`` and do not slow the
  ordinary runs.

The Verilator 5.052 package in use builds with an empty
``CFG_CXXFLAGS_PROFILE``, so ``--prof-cfuncs`` adds no ``-pg`` and the
figures come from perf and not from gprof. Note that ``--prof-cfuncs``
also puts every statement into a function of its own. The profiled build
ran ``random_traffic`` in about 30% more CPU time than the ordinary build,
and each assertion there asks Verilator for its assertion controls on its
own, where the ordinary build asks once for a group. Assertion control
took 14.2% of the model in the profiled build and 3.1% in the ordinary
build (``record --ordinary``), so read that row as an upper bound.

.. list-table:: Share of the model's samples in ``top_tb.random_traffic``, profiled build, before the changes below
   :header-rows: 1

   * - module or function
     - share
     - where it goes
   * - ``mns_deparser_writeback``
     - 20.5%
     - the byte select of 256 window bytes (17.9%), each a tree of 64
       packed structs that Verilator repacks word by word
   * - ``mns_ecc_ram``
     - 11.1%
     - the write port mux (4.5%), which read the reset input and so ran in
       Verilator's input region on every input change, and the
       assertions of 122 instances
   * - ``VerilatedContext::assertOnMask``
     - 7.7%
     - assertion control, called from every concurrent assertion
   * - ``VerilatedContext::assertCtlGet``
     - 6.5%
     - the same
   * - ``mns_egress_queues``
     - 5.0%
     - the slot arrays of 33 queues, two lists and their prefetch slots,
       each written through its own delayed-assignment flag
   * - ``mns_tcam``
     - 4.1%
     - the compare of 256 entries in each of eight stages
   * - ``mns_secded_dec``
     - 4.0%
     - the check and flip vectors of 122 decoders
   * - ``mns_stage_alu``
     - 3.3%
     - the Kogge-Stone carries of 320 ALUs
   * - ``mns_deparser_checksum``
     - 3.2%
     - the one-hot reads of the prefix sums at the region edges of eight
       headers (2.0%)
   * - ``mns_parser_step``
     - 3.1%
     - the AND-OR select of the lookahead and length bytes in eight steps

The simulator process spent 83.3% of its samples in the model and 14.1%
in the Python interpreter. Within the model, 68.7% went to the
non-blocking region (logic after the clock edge), 8.7% to the input
region, 14.2% to assertion control and 8.4% to Verilator's scheduler,
sampling and VPI. Apart from the deparser's byte select and the table
RAMs, no module held more than about 5%, so the remaining time is spread
thinly over the whole design.

``top_tb.latency`` was split into phases on the ordinary build, before and
after the rewrites below, with both runs started together. CPU is that of
the simulator process, which also runs Python:

.. list-table:: ``top_tb.latency`` by phase, CPU seconds (ms per cycle)
   :header-rows: 1

   * - phase
     - cycles
     - before
     - after
   * - model construction, random initial state and Python start-up
     - 0
     - 0.32
     - 0.30
   * - testbench imports
     - 0
     - 0.95
     - 1.03
   * - reset and init sweep
     - 5,038
     - 3.74 (0.74)
     - 2.37 (0.47)
   * - image load (6,211 management words)
     - 6,220
     - 5.15 (0.83)
     - 3.55 (0.57)
   * - the test itself
     - 13,235
     - 12.01 (0.91)
     - 9.26 (0.70)
   * - whole run
     - 24,493
     - 22.18 (0.91)
     - 16.53 (0.67)

Model construction and random initial state take well under a second, so
a test costs what its cycles cost. The init sweep and the image load are
46% of the cycles of ``latency`` and are repeated by every top-level
test. The image load is bound by the management stream, which takes one
64-bit word per cycle, so only a saved model state after the load would
remove it, and that was not tried. A cycle of the init sweep, with no packet in flight, costs about 80% of a
cycle of the test, because Verilator evaluates all logic behind a clock
edge in every cycle.

What was not measured: the switch top, the unit builds, a call graph
(``-O1`` leaves no frame pointers), cache and branch counters, and the
Python side, which is covered above.

Rewrites for the model
~~~~~~~~~~~~~~~~~~~~~~

The largest costs were removed by writing the same hardware in a form
that Verilator evaluates cheaply. No test, seed, run length or check
changed.

- The deparser's byte select (``mns_deparser_writeback``) builds its tree
  once for the whole window. Each node takes the bytes of its right
  branch through that branch's byte mask, where before each of the 256
  window bytes had a tree of its own over a packed array of structs. The
  coverage of each container is formed as bits and as byte masks, and
  nodes whose right branch holds no container, which only passed their
  left branch through, are left out. The tree, its order and its
  registers are unchanged.
- The write port mux of ``mns_ecc_ram`` no longer reads the reset input.
  In reset it selected the sweep row and zero data with the write
  disabled, so reset now gates the write enable alone. Logic that reads a
  top-level input runs in Verilator's input region on every input change,
  so before the change 122 write muxes and encoders ran there at least
  twice per cycle, once for each clock edge.
- The address range assertions of ``mns_ram_1r1w``, ``mns_ram_sp`` and
  ``mns_tcam`` are built only where the address can reach past the last
  row, that is where the depth is not a power of two (or, for the tile
  row, where the tile is shallower than the address space). Elsewhere the
  assertion could not fail, and each one cost an assertion-control call in
  every cycle.

A Yosys equivalence check (``equiv_make``, ``equiv_simple`` and
``equiv_induct``) of the old and new ``mns_ecc_ram`` at 8 rows of 8 bits,
with the RAM mapped to flops, proved every output and every flop equal.
Only the write address and data nets stay unproven, because they differ
while reset holds the write off. The same check of
``mns_deparser_writeback`` was stopped at its limit of 40 minutes after
proving 24,224 of the 42,600 bits that it paired, none failing. The old
and new byte select were therefore also run side by side in Verilator on
49,995 cycles of random containers, offsets, enables and frame lengths,
with at least one byte written in 49,795 of them, and both outputs
matched in every cycle. A copy of the new select with the priority of its
tree reversed mismatched in 4,918 of 4,995 cycles of the same comparison.
These checks and their scripts are not part of the repository.

On the new RTL, ``make lint``, ``make elab``, the unit tests of
``dv/common_units``, ``dv/deparser``, ``dv/stage``, ``dv/parser``,
``dv/cfg``, ``dv/ingress``, ``dv/buffer``, ``dv/egress`` and
``dv/switch_port``, every test of ``dv/top`` and ``dv/switch_top`` (73,
the reduced-size tops included) and the proofs ``stage_stateful:words4``
and ``overlay_bank:deparser`` passed. The mutants, the other proofs and a
coverage run were not repeated.

The two rewritten modules were synthesized and timed alone before and
after the change with ``syn/unit_timing.sh`` (``TOPS=mns_deparser_writeback``,
and ``TOPS=mns_ecc_ram`` with ``PARAMS="DEPTH=512 DATA_W=132
SWEEP_TILES=1"``, an action RAM on macros), at the ASAP7 slow corner after
pre-placement buffering, one after the other under the slot lock. The
units themselves were not synthesized again (``make synth``), so the
unit figures of the README are those of the RTL before the rewrites.

.. list-table:: Submodules alone, before and after the rewrites
   :header-rows: 1

   * - module
     - cells before
     - cells after
     - worst slack before
     - worst slack after
   * - ``mns_deparser_writeback``
     - 185,166
     - 185,513
     - +1,448.2 ps
     - +1,427.2 ps
   * - ``mns_ecc_ram``, 512 rows of 132 bits
     - 3,433
     - 3,141
     - +542.1 ps
     - +521.8 ps

The byte select grew by 0.2% in cells and 0.7% in area (20,047 to
20,186 um2) and its worst path still runs from a container offset to
``o_new``. The RAM lost 292 cells with reset out of its write mux, and
its worst path is the read path from the macro row register in both
runs. The writeback runs took 677 and 531 s.

Each test below ran from the ordinary builds before and after the
rewrites, both runs started together, through ``scripts/model_profile.py
phases <test>`` with ``/usr/bin/time`` around it. CPU is user plus system
time of the whole command. The switch test ran the same way without the
phase wrappers. Both simulator logs of every pair matched line for line
apart from the wall-clock columns and the phase lines. The first two
pairs ran beside one synthesis and other engineers' jobs at a load
average of 5 to 8 on the eight cores, the third at a load of about 15.

.. list-table:: CPU per test and per simulated cycle, before and after the rewrites
   :header-rows: 1

   * - test
     - cycles
     - before, CPU seconds (ms per cycle)
     - after, CPU seconds (ms per cycle)
   * - ``top_tb.random_traffic``
     - 22,858
     - 21.05 (0.92)
     - 15.86 (0.69)
   * - ``top_tb.latency``
     - 24,493
     - 22.64 (0.92)
     - 16.96 (0.69)
   * - ``top_tb.random_traffic``, load about 15
     - 22,858
     - 33.72 (1.48)
     - 25.61 (1.12)
   * - ``switch_tb.random_traffic``, switch top, load about 4
     - 26,809
     - 37.56 (1.40)
     - 30.47 (1.14)

The rewrites take about a quarter off the CPU time of both NIC tests and
a fifth off the switch top's random traffic. As the third row shows, the
same test costs half as much again on a busier machine, so only the two
figures of one row compare.

The profiled build of the new RTL gives the shares below. They are shares
of a smaller total, so a module that was not changed shows a larger
share. In the ordinary build the input region fell from 6.4% to 0.6% of
the model, assertion control went from 3.1% to 3.9%, and the model's share
of the simulator process from 76.5% to 72.4%, the rest being Python.

.. list-table:: Share of the model's samples in ``top_tb.random_traffic``, profiled build
   :header-rows: 1

   * - module or function
     - before
     - after
   * - ``mns_deparser_writeback``
     - 20.5%
     - 7.5%
   * - ``mns_ecc_ram``
     - 11.1%
     - 8.5%
   * - ``VerilatedContext::assertOnMask`` and ``assertCtlGet``
     - 14.2%
     - 15.7%
   * - ``mns_egress_queues``
     - 5.0%
     - 6.3%
   * - ``mns_tcam``
     - 4.1%
     - 5.1%
   * - ``mns_secded_dec``
     - 4.0%
     - 4.5%
   * - ``mns_stage_alu``
     - 3.3%
     - 4.6%
   * - ``mns_deparser_checksum``
     - 3.2%
     - 3.3%
   * - ``mns_parser_step``
     - 3.1%
     - 4.0%

The remaining costs were left as they are:

- Assertion control is Verilator's run-time library, called by every
  concurrent assertion in every cycle. Fewer assertions would weaken the
  checks.
- The slot arrays of ``mns_egress_queues`` are read by the formal checker
  of the egress queues through its bind file, so a change of their form
  is a change of the proof as well.
- The TCAM compares 256 entries in each of the eight stages in every cycle.
  That compare is the hardware itself.
- The SECDED decoders, the ALUs, the parser's AND-OR selects and the
  checksum's one-hot prefix reads each hold 3 to 5% of the model. A cheaper
  form of each would gain a few percent at most, less than the run-to-run
  spread of a test.

The egress pipeline in the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The egress pipeline adds a parser, four stages, a deparser and the landing
unit to each top, and every one of them is evaluated in every cycle. The
tops were built from the release 1.0 tree and from the tree with the egress
pipeline, without coverage counters and without a compiler cache, one
build at a time with three jobs. The ``random_traffic`` test of each top
then ran on both builds side by side. The builds and runs went through
``build_top`` and ``run_case`` of ``dv/common/top_runner.py``, called from
a timing wrapper that is not part of the repository. CPU is user plus
system time of the simulator process, which also runs the Python
testbench. The runs of one
test take the same cycles on both trees apart from the egress latency, so
the CPU time compares directly. On the egress tree the NIC test ends with
errors of the egress launch check, but only after its full run.

.. list-table:: CPU per test and per simulated cycle, both pairs at a load of about 14
   :header-rows: 1

   * - test
     - cycles
     - release 1.0, CPU seconds (ms per cycle)
     - with the egress pipeline, CPU seconds (ms per cycle)
   * - ``top_tb.random_traffic``
     - 22,899 and 22,939
     - 17.46 (0.76)
     - 26.41 (1.15)
   * - ``switch_tb.random_traffic``
     - 26,809 and 26,869
     - 22.22 (0.83)
     - 33.88 (1.26)

A simulated cycle costs about 1.5 times as much in both tops. The builds
grew by about as much:

.. list-table:: Top builds without counters, three jobs, empty compiler cache
   :header-rows: 1

   * - build
     - release 1.0
     - with the egress pipeline
   * - NIC top: Verilator, CPU seconds
     - 41.9
     - 61.1
   * - NIC top: generated C++
     - 129 MB in 169 files
     - 210 MB in 273 files
   * - NIC top: whole build, CPU seconds (wall)
     - 386 (385)
     - 460 (328)
   * - switch top: Verilator, CPU seconds
     - 28.1
     - 51.7
   * - switch top: generated C++
     - 149 MB in 202 files
     - 230 MB in 306 files
   * - switch top: whole build, CPU seconds (wall)
     - 233 (154)
     - 402 (247)

The two switch builds ran at a load of about 13 and compare. The two NIC
builds ran while the load moved between 15 and 23, so their CPU times
compare less well than the sizes of their C++, which grew by 63%.

To see where the added time goes, both NIC tops were profiled as ``make
model-profile`` does it, with ``scripts/model_profile.py record
random_traffic`` in each tree. The two recordings ran side by side at a
load of about 29. On the egress tree ``record`` then stopped with the
test's failure after perf had written its samples, so
``scripts/model_profile.py report`` wrote the report from them. ``record``
now writes the report of a failing run before it fails. The simulator
process took 20,768
samples on release 1.0 and 31,912 with the egress pipeline. The model's
share grew from 16,410 to 26,947 samples (64%) and Python's from 3,782 to
4,320 (14%).

.. list-table:: Samples that the egress pipeline added to the model, profiled builds, ``top_tb.random_traffic``
   :header-rows: 1

   * - module or function
     - release 1.0
     - with the egress pipeline
     - share of the added samples
     - where it goes
   * - assertion control
     - 2,838
     - 4,264
     - 13.5%
     - 2,984 assertions in the NIC top instead of 2,021
   * - ``mns_deparser_writeback``
     - 1,059
     - 2,363
     - 12.4%
     - the second deparser, lines 86 and 122 (3.6% and 3.5% of the
       new model)
   * - ``mns_ram_1r1w``
     - 927
     - 1,872
     - 9.0%
     - the address checks of 168 RAMs (lines 180 and 182, 4.0% of the new
       model) and the tile writes of the egress stateful and action arrays
       (line 147, 1.2%)
   * - ``mns_ecc_ram``
     - 1,240
     - 2,108
     - 8.2%
     - 207 table RAMs instead of 122
   * - ``mns_parser_step``
     - 592
     - 1,414
     - 7.8%
     - lines 79, 135 and 72 (2.0%, 1.4% and 0.8%)
   * - ``mns_deparser_checksum``
     - 641
     - 1,337
     - 6.6%
     - lines 355 to 358 (3.0% together)
   * - Verilator's scheduler, sampling and VPI
     - 1,488
     - 2,175
     - 6.5%
     -
   * - ``mns_secded_dec``
     - 756
     - 1,378
     - 5.9%
     - lines 80 and 53 (2.3% and 2.0%)
   * - ``_vl_insert_WW``
     - 335
     - 659
     - 3.1%
     - wide part-select writes, 92% of them from the byte select of the
       two deparsers (instruction counts below)
   * - ``mns_landing_stream``
     - 0
     - 225
     - 2.1%
     - the byte mask of a chunk at line 289 (0.7%)
   * - ``mns_cfg_banks``
     - 0
     - 168
     - 1.6%
     - the bank counts

No other module added more than 2.6% of them. Most of the added time is
the same logic as at ingress, evaluated once more. The units that only
the egress pipeline has, the launch in ``mns_egress`` and the landing
buffer, hold 1.3% of the new model. The parser, deparser and controller
were still being changed while this was measured, and their RTL was left
as it is.

Two rewrites remove the costs that the egress pipeline brought in a form
that the model evaluates poorly. No test, seed, run length or check
changed.

- The write of the same row into every tile of ``mns_ram_1r1w``, which
  the init sweep of the action RAM and the stateful arrays uses, is a loop
  over the tiles. An egress stateful array (8,192 words in 64 tiles) and
  an egress action RAM (17 tiles) are within Verilator's unroll limit of
  64, so the model gave each tile a delayed write of its own, with a flag
  that it clears and tests in every cycle, 592 flags in all. The ingress
  arrays have more tiles, were never unrolled, and queue only the writes
  made. A ``/*verilator unroll_disable*/`` comment now keeps the loop
  rolled in every instance. The delayed-write flags of the NIC model fell
  from 2,710 to 2,118 (release 1.0: 2,008). Every other tool reads the
  comment as a comment.
- ``mns_landing_stream`` clears the bytes past the end of a chunk with one
  shifted mask instead of one compare per byte (128 in the NIC build).
  A Yosys equivalence check (``equiv_make`` and ``equiv_simple``) of the
  old and the new mask proved all 1,024 output bits equal at 128 bytes and
  all 256 at 32 bytes, for every chunk and byte count.

The test order (``dv/conftest.py``) now also starts
``buffer_full_tb.long_frames_held_during_fill`` (93,025 cycles),
``drops_tb.jumbo_frames_on_four_ports`` and ``drops_tb.buffer_full`` of
the switch top among the long runs. In the logs of a run of all
top-level tests of the egress tree on three workers they took 317, 263
and 247 s, behind only the DWRR tests, the reloads and the double-bit
error tests, which already start first.

Run side by side on the NIC top, ``random_traffic`` took 26.40 CPU
seconds before the two rewrites and 26.13 after, and both simulator logs
matched line for line apart from the wall-clock columns. The gain is
smaller than the spread of the loaded machine, so both builds also ran
the test under callgrind (``valgrind --tool=callgrind``), whose
instruction count does not depend on the load. The count fell from 81.31
billion to 79.47 billion, by 2.3%. On the switch top,
``switch_tb.random_traffic`` took 38.73 and 37.19 CPU seconds side by
side, again with matching logs.

The same counts show where the egress tree spends its instructions
outside the units changed here. ``_vl_insert_WW``, the run-time routine
that writes a wide value into part of a wider one, took 9.8% of the
instructions of the run, and 92% of its calls came from
``mns_deparser_writeback`` (52.5% from the egress deparser and 39.6% from
the ingress one), which builds its coverage bits and byte masks with such
writes. ``assertOnMask`` and ``assertCtlGet`` of the assertion control
took 5.8% and 1.8%.

.. list-table:: Options tried on the egress tree and not kept
   :header-rows: 1

   * - option
     - result
   * - ``-fno-inline``, every module a class of its own
     - 122 MB of C++ in 852 files, 675 CPU seconds of build against 460,
       and ``random_traffic`` took 41.4 CPU seconds against 33.9 in a pair
   * - ``OPT_GLOBAL=-O2`` or ``-O3`` for the run-time library, whose
       ``assertOnMask`` loops over the eight assertion types at ``-Os``
     - ``random_traffic`` took 37.2 and 39.9 CPU seconds against 37.6 in
       one batch of three, inside the spread
   * - ``--verilate-jobs 3``
     - Verilator took 65 CPU seconds in 63 s of wall time, so it found
       nothing to run in parallel

Byte masks of the write-back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The NIC top of the egress tree was sampled with ``python
scripts/model_profile.py record --ordinary random_traffic`` on a build
without counters. The simulator process took 16,172 samples, 80.6% of them
in the model and 16.6% in the Python interpreter. Within the model,
assertion control took 7.1% (``assertOnMask`` 4.2% and ``assertCtlGet``
2.9%) and ``_vl_insert_WW`` 3.2%. The functions of the ordinary build carry
no module name, so each was charged to the instance whose signals it names
most often, by a script that is not part of the repository. The functions
of the two ``mns_deparser_writeback`` instances held 12.5% of the model,
the largest share of any module, and most calls of ``_vl_insert_WW`` came
from them.

The cause was the byte mask of each container. It was widened from the
start byte by shifting the whole 2,048-bit mask by 8, 16 and 32 bits and
merging each shifted copy with an OR. A shift by 8 or 16 bits is not
aligned to the 32-bit words of the model, so Verilator runs it through
``_vl_insert_WW``, a loop
over all 64 words, for every container of both deparsers in every cycle.
The covered bits were widened in the same way on 256 bits.

The write-back now places the run of a container (as many ones as it has
bytes) in a field of two rows of 16 bytes, shifted by the low half of the
offset. Each row of the window takes the low half of the field when the
high half of the offset selects that row, and the high half of the field
when it selects the row below. A run that would pass the last byte of the
window is cut off as before. No wide shift is left in the module, and the
rotation, the selection tree and every register are unchanged. No test,
seed, run length or check changed.

The old and new mask logic of all 40 containers were put side by side in
two wrapper modules, with the registered offsets and enables as inputs.
Yosys (``equiv_make``, then ``equiv_simple``) paired 92,800 bits by name,
the covered bits, the byte masks and the row decodes, and proved every one
of them equal, with none unproven, in 402 CPU seconds. The rest of the
module is the same text before and after. One SAT miter of the same
wrappers (``sat -prove``) was stopped after 15 minutes on a problem of 2.7
million variables. The wrappers and scripts are not part of the
repository.

The NIC top was built from the commit before the change and with it,
without counters, with an empty compiler cache and two jobs on two pinned
cores (``taskset -c 0,1``). ``top_tb.random_traffic`` then ran on both
builds, both runs started together and pinned to one core each, and a
second pair ran with the cores swapped. CPU is user plus system time of the
command, which includes the simulator and Python. The machine carried a
load of about 20 from other work. Both simulator logs of each pair matched
line for line apart from the wall-clock columns.

.. list-table:: ``top_tb.random_traffic``, 24,919 cycles, before and after the change
   :header-rows: 1

   * - run
     - before, CPU seconds (cycles per CPU second)
     - after, CPU seconds (cycles per CPU second)
   * - first pair
     - 31.88 (782)
     - 30.80 (809)
   * - second pair, cores swapped
     - 33.31 (748)
     - 32.07 (777)

The test takes 3.4% and 3.7% less CPU time. Sampled again after the
change, ``_vl_insert_WW`` fell from 414 samples to 46, and the write-back's
share of the model from 12.5% (and most of ``_vl_insert_WW``) to 9.1%.
What remains there is the selection tree itself, 39 nodes each of which
merges two 2,048-bit vectors through a byte mask.

.. list-table:: Top builds of the NIC top without counters, empty compiler cache, two jobs on two pinned cores
   :header-rows: 1

   * - build
     - CPU seconds
     - wall seconds (CPU use)
   * - before the change
     - 415
     - 497 (83%)
   * - after the change
     - 419
     - 865 (48%)

The two builds compiled the same amount of code. The second ran while
other work took the same two cores, which the wall time shows.

The write-back was synthesized and timed alone before and after the change
with ``syn/unit_timing.sh`` (``TOPS=mns_deparser_writeback``, full size)
at the ASAP7 slow corner after pre-placement buffering, the two runs one
after the other under the slot lock, each from a copy of its own tree. The
deparser unit was not synthesized again (``make synth``), so the unit
figures of the README are those of earlier RTL.

.. list-table:: ``mns_deparser_writeback`` alone, before and after the change
   :header-rows: 1

   * - figure
     - before
     - after
   * - cells
     - 185,513
     - 160,534
   * - area
     - 20,186 um2
     - 18,091 um2
   * - worst slack
     - +1,427.2 ps
     - +1,508.5 ps
   * - run, wall (CPU seconds)
     - 21 min 23 s (476)
     - 7 min 54 s (437)

The new masks take 13.5% fewer cells and 10.4% less area, and the worst
slack grew by 81.3 ps. The figures before the change are those given for
the byte select in Rewrites for the model.

Address checks of the RAM wrapper
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The address checks of ``mns_ram_1r1w`` skip the first two clock edges. They
were written with ``##2`` at the start of each property, for which
Verilator builds a ring of attempts per assertion, updates it in every
cycle and reads the assertion controls four more times per cycle. The NIC
model held such rings for 433 assertions, 423 of them the address checks of
RAM wrappers. Each wrapper that
has a check now counts its first two edges in a two-bit register of its
own, and each check reads that count instead of starting with ``##2``.
The register starts from zero through an ``initial`` block, as the first
attempt of a ``##2`` does, in a plain ``always`` block, since Verilator
stops on a variable that is set by ``initial`` and ``always_ff``. The
checks sit outside ``SYNTHESIS``, which Yosys defines, so neither the
netlists nor the proofs see the change.

A property ``(##2 a) |-> b`` fails in every cycle from the third edge on
in which ``a`` holds and ``b`` does not, and so does ``count == 2 && a |->
b`` with a count of the edges before the current one that stops at two.
Both forms were also run side by side in Verilator, the old and the new
wrapper on the same random ports for 100,000 cycles, at 40 rows of 46 bits
so that all three checks are built. About one address in sixteen was out
of range, and the first four edges carried out-of-range addresses. Every
check failed in exactly the same cycles in both wrappers (3,212, 3,153 and
1,556 failures, the first at the third edge). A second run at 100 rows of
64 bits gave the same result for the two address checks. The testbench is
not part of the repository.

The NIC model now holds rings for 10 assertions of other units. The NIC top with
both changes was built in the same way as the two builds of the byte masks
(392 CPU seconds, 769 s of wall time at 50% CPU use), and
``top_tb.random_traffic`` ran in pairs as before, against the build with
the byte masks alone and against the build from before both changes. Every
pair of simulator logs matched line for line apart from the wall-clock
columns. The third pair ran at a lower load than the others.

.. list-table:: ``top_tb.random_traffic``, 24,919 cycles, CPU seconds (cycles per CPU second)
   :header-rows: 1

   * - pair
     - first build
     - with the new address checks as well
   * - byte masks alone, first pair
     - 28.75 (867)
     - 25.08 (994)
   * - byte masks alone, cores swapped
     - 28.92 (862)
     - 26.54 (939)
   * - before both changes
     - 30.94 (805)
     - 26.55 (939)

The address checks took 12.8% and 8.2% off the test, and both changes
together 14.2%. Sampled again with ``record --ordinary``, assertion
control fell from 7.1% of the model's samples to 1.2%, so most of its
calls came from the ``##2`` rings and not from the checks themselves.

Because the CPU time of one test moves with the load, the build from
before both changes and the build with both also ran the test under
callgrind (``valgrind --tool=callgrind`` around the simulator, started by a
wrapper that is not part of the repository), whose instruction count does
not depend on the load. Both logs matched line for line apart from the
wall-clock columns.

.. list-table:: Instructions of ``top_tb.random_traffic`` under callgrind, simulator process
   :header-rows: 1

   * - function
     - before both changes
     - with both changes
   * - whole run
     - 86.05 billion
     - 69.74 billion
   * - ``_vl_insert_WW``
     - 8.75 billion (10.2%)
     - 0.56 billion (0.8%)
   * - ``VerilatedContext::assertOnMask``
     - 5.13 billion (6.0%)
     - 0.89 billion (1.3%)
   * - ``VerilatedContext::assertCtlGet``
     - 1.62 billion (1.9%)
     - 0.28 billion (0.4%)

The run took 19.0% fewer instructions, more than its CPU time fell in the
pairs above. If every top-level test gains as much, the tests and mutants step of a CI
run, of which the top-level simulations were taken as 85% in CI time with
the egress pipeline, takes about 12% less.

On the new RTL, ``make lint``, ``make elab``, the unit tests of
``dv/common_units``, ``dv/buffer``, ``dv/cfg``,
``dv/deparser``, ``dv/egress``, ``dv/ingress``, ``dv/landing``,
``dv/parser``, ``dv/stage`` and ``dv/switch_port`` (74 tests) passed, and
so did ``random_traffic``, ``egress_acl_and_marking``,
``window_length_after_ingress_edits`` and ``shares_with_egress_edits`` on
both tops (``pytest -n 2 dv/top dv/switch_top -k ...``, 8 tests). The
mutants, the proofs and a coverage run were not repeated, and the speed
of the switch top was not measured.

Build time of a top
~~~~~~~~~~~~~~~~~~~

Single files of the NIC top build above were compiled again by hand, one
at a time on one pinned core, to see where a cold build spends its time.
Every model file is compiled against the precompiled header, which holds
the declaration of the whole model and takes 110 MB on disk for each of
the two optimization levels. Loading it costs 0.31 CPU seconds per file,
or about 85 CPU seconds over the 273 files of the build. Without it, each
file parses the same declarations itself in about 3.7 CPU seconds. Two
files of per-cycle code took 3.5 and 2.9 CPU seconds with the header and
5.3 and 6.6 without it, so the header stays.

The run-time library (``verilated.cpp``, ``verilated_dpi.cpp``,
``verilated_vpi.cpp`` and ``verilated_threads.cpp``) took 19.3 CPU seconds
at ``-Os`` (``OPT_GLOBAL``), 19.6 at ``-O1`` and 10.9 at ``-O0``. Its files
do not read the precompiled header, so the compiler cache keeps them after
the first top of a run, and ``-O0`` would save about 8 seconds once per
cold run while slowing ``assertOnMask``, which runs in every cycle.
``OPT_GLOBAL`` was left at ``-Os``. The constructor files already compile
at ``-O0`` (``OPT_SLOW`` is empty), and the function split was measured in
Build cost of the top-level models. No build option was changed.

Python side of a top-level test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_tb.random_traffic`` was also run under cocotb's profiler
(``COCOTB_ENABLE_PROFILING=1``, which writes ``cocotb.pstat`` into the
run folder). Of the 46 seconds that the profiler counted, the clocked
monitor of ``top_env.py`` took 14.1 seconds with everything it calls, of
which 8.8 went to the receive path of the reference model
(``on_rx_beat``). The largest cost of any single function was the
admission tally of the reference model (``admission.py``, ``tally``), 2.7
seconds in 9,266 calls. The signal reads of the monitors and drivers took
2.3 seconds in 253,000 calls, and the rest was spread over cocotb's
scheduler, which resumed a task about 77,000 times. The profiler adds a fixed
cost to every call, so these shares overstate the many small calls (see
Testbench speed). The tally decides which open packets a request sees, and
a faster form would save about 3% of a run at most, so it was left as it
is.

CI time with the egress pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

No CI run of the egress tree was made, because its top-level tests do not
pass yet and the machine was shared. The figures below are computed from
the last release 1.0 runs (What ran) and the measurements above. The top
builds are scaled by 1.6, the growth of their C++. The top-level
simulations are taken as 85% of the tests and mutants step and scaled by
1.51 per cycle and by 1.03 for the two added top-level tests (62,000
cycles on top of about 2.3 million), while the unit tests and mutants are
kept as they were. That gives a factor of 1.47 for the step.

.. list-table:: ``bash .ci/run`` computed for the egress tree, seconds
   :header-rows: 1

   * - run it is computed from
     - top builds
     - tests and mutants
     - whole run
   * - eight cores, first release 1.0 run (1,177 s)
     - 456
     - 1,287
     - about 1,760 (29 minutes)
   * - eight cores, last release 1.0 run (1,641 s)
     - 696
     - 1,744
     - about 2,460 (41 minutes)
   * - two cores (3,213 s)
     - 1,634
     - 3,197
     - about 4,850 (81 minutes)

The two eight-core runs of release 1.0 differ by 40% with nothing else on
the machine, so the egress tree will most likely miss the 30-minute limit
on eight cores and stay inside 90 minutes on two. The checks in the
background grow as well (larger elaborations and lint), which matters on
two cores, where every step shares the same CPU. Each further top-level
test of about 34,000 cycles adds about 1.3% to the tests step. The
rewrites above take about 2% from a simulated cycle, which does not change
the estimate.

The full-size elaboration of the NIC top with the egress pipeline
(``make elab-nic``) was stopped by the kernel's out-of-memory killer at
8.75 GB resident, in Yosys' ``check`` pass after flattening, on the shared
machine. Release 1.0 took 5.9 GB. Two such elaborations beside the top
builds would not fit in the 24 GiB of a CI machine, so every ``elab-%``
target now takes a lock (``flock build/elab/lock``) and the elaborations
run one at a time, while the proofs and lint still run beside them. In
the two eight-core runs of release 1.0 the checks finished 740 and 980 s
before the builds and tests, which leaves room for the elaborations in
turn.

What was not measured: the coverage builds, the reduced-size tops, the
unit builds and tests, the mutants, the checks of the egress tree and
the peak memory of a whole elaboration, and a whole CI run.

Coverage
--------

The coverage target is 90% of the RTL's lines, 90% of its branches, and
every cover point of the test plan hit. You measure it by running the
tests with ``MNS_COVERAGE=1`` and then merging what they wrote with
``python -m dv.common.coverage report``. ``make coverage`` does both in
one go: it removes the counters of an earlier run, runs every test except
the mutants on one worker per core (``COVERAGE_JOBS``, by default the
output of ``nproc``) and reports.

With ``MNS_COVERAGE=1`` the harness adds ``--coverage-line`` and
``--coverage-user`` to every Verilator build, binds the cover modules of
``dv/cover/`` into every build that holds their target module, places the
builds in ``build/coverage/`` beside the ordinary ones. The model is
compiled with ``OPT_FAST=-O1``, as in every build. Each simulation writes its counters to a
file of its own in ``build/coverage/coverage_data/``, and a test whose
simulation wrote none fails. The mutant tests drop the switch, so the
faulty copies of ``rtl/`` build without counters and write none. A run of
``make tops`` and ``make test`` under the switch therefore builds every
unit and top once and leaves the counters of every test for one report.
This is how ``bash .ci/run`` runs the tests.

The report fails when any of these holds:

* lines or branches below 90%
* a cover point of ``dv/cover/`` in no build that ran, or missed and not
  listed with its reason in ``dv/cover/known_misses.txt``
* an exclusion without a reason, one that matches no point, or one that
  names a function the source lacks
* a counter file that cannot be parsed, or one older than the newest
  source under ``rtl/`` or ``dv/cover/``, whose lines may have moved
* totals that differ from ``verilator_coverage --report summary``

It writes these files to ``build/coverage/report/``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - file
     - content
   * - ``report.txt``
     - line and branch figures per unit and for the RTL, the files with
       the most points not reached, every cover point hit, missed or not
       run, and the verdict with the names of the cover points missed
   * - ``not_reached.txt``
     - every line and branch point that no test reached, by file and line
   * - ``annotated/``
     - the sources annotated by ``verilator_coverage --annotate``
   * - ``coverage.info``
     - the merged counts in lcov form

At Verilator's default ``-Os`` the C++ of the NIC top's coverage build
did not finish. One 1.2 MB model file had used 173 CPU seconds and was
still compiling, against 11.8 CPU seconds at ``-O1`` and 4.9 at ``-O0``,
and 54 files of 101 MB were left after 35 minutes. The constructor
files keep ``OPT_SLOW`` (``-O0``), because at ``-O1`` each of the two
largest ran past 1,080 CPU seconds.

What is counted
~~~~~~~~~~~~~~~

The figures use Verilator's own two kinds of point. A line point sits on
every block and on each arm of an ``if``, ``else`` or ``case``, and a
branch point on each arm of a conditional operator and of an ``if`` that
Verilator keeps as a branch. A point belongs to a module, not to an
instance, so a line of ``mns_stage`` counts once for the eight stages and
is reached when any of them runs it.

Verilator names each point by its file relative to the build folder, its
module with the parameter set of that build, and its instance path. The
report renames the file to its path in the repository and drops the
parameter suffix and the instance path before ``verilator_coverage``
merges the files, so that a line reached in a unit test and the same line
reached at the top level are one point.

Code in a generate branch that no build elaborates has no point and is
not in the figures, and concurrent assertions carry none. The simulation
models of the ASAP7 macros (``rtl/common/macros``) are reported on a row
of their own and left out of the RTL total, because they stand in for the
PDK and are not taped out.

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.txt`` lists code left out of the figures, each
entry with its reason. An entry names a line range or a function, and a
function entry follows the function when lines above it move. There are
four kinds:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - kind
     - entries
   * - constant functions
     - ``check_mask`` of the SECDED encoder and decoder, ``pick_macro`` of
       the single-port RAM wrapper, and ``ram_macro``, ``ram_tile_depth``
       and ``ecc_bits`` of the package. They are called only for
       localparams and port widths, so Verilator evaluates them as it
       elaborates and their points never run
   * - unreachable by design
     - the default arm of the scrubber's state machine, whose case lists
       every state of its state type. The flag of the stage's partition
       checker for a bucket read outside the partition, which the exact
       unit never issues because it reads base + (hash & (count - 1)) and
       nothing when that sum passes the table. The flag of the bank arbiter's
       ``a_most_free_first`` check, because the writers take the first
       ranks and a bank ranks behind every bank with more free cells. The
       arm of ``mns_cfg_counters`` for a read past index 26, because
       ``mns_cfg_regs`` sends a counter read only for the 27 mapped
       indices and answers the others itself
   * - reduced sizes only
     - the selector checks of the key extractor, because at full size a
       4-bit H selector and a 3-bit D selector cannot pass the last
       container
   * - out of reach of simulation
     - the saturation of the scrubber's pass timer, which needs a pass of
       more than 2\ :sup:`32` - 1 cycles

Functions are written with a result variable and one ``return`` at the
end, because Verilator 5.052 counts no ``if`` or ``case`` arm that ends in
``return`` and credits every call to the last ``return`` of the function.
A small module with one function written both ways was run under that
version, and every arm of the second form was counted and none of the
first.

No exclusion was added to reach the target, which the figures meet
without any of them.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in ``dv/cover/``,
bound into the design only in coverage builds, so the RTL carries none of
them. A unit build holds the points of the modules it contains, and the
two tops hold all of them. A point is hit when its property holds in some
cycle of some test, and the point of the same line in several builds is
one point.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - bound into
     - cover points
     - test plan item
   * - ``mns_core``
     - each drop reason from 1 to 17
     - ``drop_reasons``, ``cut_and_oversize_frames``, the isolation
       tests, and the invalid egress port of the switch build
   * - ``mns_core``
     - stateful ALU 0 and 1 of each of the eight stages used by a live
       packet (16 points)
     - ``random_traffic``, both stateful ALUs of every stage
   * - ``mns_core``
     - a bank flip while a packet of the same module is in a stage, drop
       mode on
     - ``commit_mid_pipeline``, ``drop_mode_around_reload``
   * - ``mns_core``
     - each admission answer (OK, quota, full), host ``tready`` low with
       a packet waiting, a credit taken
     - ``drop_reasons``, ``buffer_quota_and_threshold``,
       ``host_backpressure``, ``credits``
   * - ``mns_core``
     - a stateful write and a scrub in a maintenance slot, a single-bit
       and a double-bit error on any RAM, each seen by the scrubber
     - ``stateful_write_among_updates``, the scrubber tests,
       ``action_entry_double_bit_error``
   * - ``mns_core``
     - reset with packets in the stages, an AXI4-Lite read and an
       AXI4-Lite write taken in the first cycle after reset, and a
       management word and a credit taken in the first cycle that each
       stream is ready after reset, which comes after ``INIT_DONE``
     - ``reset_mid_traffic``, ``first_cycle_after_reset``
   * - ``mns_stage_stateful``
     - each operation (add, saturating add, min, max, conditional write
       true and false, read codes 6 and 7), a saturated add, an update
       not committed, forwarding from the previous and from an older
       update, a word written, scrubbed and corrected
     - ``same_word_line_rate``, ``segment_limit``,
       ``scrub_slot_races_stateful_updates``
   * - ``mns_stage``
     - a live packet hitting the exact table, the stash alone, the
       ternary table alone, or nothing
     - ``shadow_swap``, ``random_traffic``
   * - ``mns_cfg_sequencer``
     - each record opcode, and a write to each of the 20 resources
     - every test that loads an image, ``commit_mid_pipeline``,
       ``drop_mode_around_reload``
   * - ``mns_cfg_decoder``
     - each of the 11 malformed-record causes of the decoder, the egress
       stage past 3 included
     - ``drop_reasons`` (the record-error log),
       ``test_egress_malformed_records``
   * - ``mns_cfg_banks``
     - a held record refused at ``BANK_HOLD_LIMIT``
     - ``test_hold_limit_cycle_rule``, ``test_held_records_refused``
   * - ``mns_egress``
     - every landing slot of an output reserved, and an egress maintenance
       slot in the cycle in which a launch candidate waits
     - ``landing_slot_limit``, ``maintenance_slots``, the buffer fill
       tests of both builds
   * - ``mns_egress_dwrr``
     - a nonzero landing correction and an issue charged to the same
       deficit in one cycle
     - ``deficit_corrections``, ``mixed_traffic``
   * - ``mns_landing``
     - a read of the last slot of an output's ring, so that the ring wraps
     - ``ring_order``, ``slot_free_timing``, the longer top-level tests
   * - ``mns_landing_stream``
     - a payload cell of a dropped packet read and discarded
     - ``dropped_packets``, ``drop_output_time``

Results
~~~~~~~

The figures below come from one coverage run of the RTL of commit
d2e046f with the cover points of this page, on a machine shared with
other builds and a layout, at a load between 11 and 30 on its 8 cores.
The run used 3 cores. It was started as ``make coverage
COVERAGE_JOBS=3``, which builds both tops and runs the longest top-level
tests first. After the first 20 tests (10 top-level simulations and 10
quick tests) had passed, it was stopped, so that the unit figures would
come early. The rest ran in two pytest sessions under ``MNS_COVERAGE=1``
with ``-n 3``, and the counters already written were kept. The unit tests
ran first (74 tests, 63 of them simulations, 17.5 minutes, all passed),
then the remaining top-level and model tests (157 tests, 30.5 minutes, 2
failed). The whole took about 83 minutes of wall time, the coverage
builds of both tops included. The counters were then merged with
``make coverage-report``.

The RTL merged after that run adds two assertions (``a_count_no_overflow``
of ``mns_cfg_banks`` and the generate block around ``a_bypass_ahead`` of
``mns_stage``), which carry no points. They move the lines below them, so
the exclusion of the bucket check moved from line 886 to 888, and
``make coverage-report`` refuses the counters of this run as older than
the sources until the tests run again.

Two top-level tests failed, ``acceptance_tb.full_reload`` and
``reload_tb.full_reload``. Both ran to their end and wrote their counters,
and both failed only at the final check of the reloaded module's
counters, because the test did not yet count that module's drops at the
egress launch with its reloading drops. The test has since been changed
so, and the change was not part of this run.

.. list-table:: Unit tests alone
   :header-rows: 1
   :widths: 20 27 27 26

   * - unit
     - line points reached
     - branch points reached
     - points excluded
   * - buffer
     - 100.0% (119 of 119)
     - 99.5% (183 of 184)
     - 2
   * - cfg
     - 100.0% (283 of 283)
     - 100.0% (254 of 254)
     - 5
   * - common
     - 100.0% (36 of 36)
     - 100.0% (56 of 56)
     - 19
   * - deparser
     - 100.0% (149 of 149)
     - 100.0% (116 of 116)
     - 0
   * - egress
     - 100.0% (51 of 51)
     - 100.0% (108 of 108)
     - 0
   * - ingress
     - 100.0% (125 of 125)
     - 100.0% (200 of 200)
     - 0
   * - landing
     - 100.0% (64 of 64)
     - 100.0% (122 of 122)
     - 0
   * - parser
     - 100.0% (65 of 65)
     - 100.0% (88 of 88)
     - 0
   * - stage
     - 100.0% (166 of 166)
     - 100.0% (128 of 128)
     - 6
   * - RTL
     - 100.0% (1,058 of 1,058)
     - 99.9% (1,255 of 1,256)
     - 32
   * - macro models (not in the RTL total)
     - 100.0% (10 of 10)
     - 100.0% (28 of 28)
     - 0

.. list-table:: Unit and top-level tests
   :header-rows: 1
   :widths: 20 27 27 26

   * - unit
     - line points reached
     - branch points reached
     - points excluded
   * - buffer
     - 100.0% (119 of 119)
     - 100.0% (184 of 184)
     - 2
   * - cfg
     - 100.0% (283 of 283)
     - 100.0% (254 of 254)
     - 5
   * - common
     - 100.0% (36 of 36)
     - 100.0% (56 of 56)
     - 19
   * - deparser
     - 100.0% (149 of 149)
     - 100.0% (116 of 116)
     - 0
   * - egress
     - 100.0% (51 of 51)
     - 100.0% (108 of 108)
     - 0
   * - ingress
     - 100.0% (125 of 125)
     - 100.0% (200 of 200)
     - 0
   * - landing
     - 100.0% (64 of 64)
     - 100.0% (122 of 122)
     - 0
   * - parser
     - 100.0% (65 of 65)
     - 100.0% (88 of 88)
     - 0
   * - stage
     - 100.0% (166 of 166)
     - 100.0% (128 of 128)
     - 6
   * - top
     - 100.0% (5 of 5)
     - 100.0% (4 of 4)
     - 0
   * - RTL
     - 100.0% (1,063 of 1,063)
     - 100.0% (1,260 of 1,260)
     - 32
   * - macro models (not in the RTL total)
     - 100.0% (10 of 10)
     - 100.0% (28 of 28)
     - 0

The 13 exclusions matched 32 points. Without them the same counters
reach 98.9% of the line points (1,063 of 1,075) and 99.0% of the branch
points (1,267 of 1,280), so no exclusion was needed to reach the target.

The unit tests alone missed one branch point, the flag of
``mns_buffer_admission`` line 262 for a module's usage past the number of
cells, which feeds the assertion ``a_usage_matches``. The top-level tests
reach it while reset is asserted at their start and the usage registers
still hold their random initial values, because outside reset the
assertion would fail.

All 112 cover points were hit, and ``dv/cover/known_misses.txt`` lists
none. The 61 points of the units were hit by the unit tests alone, and
the 51 of ``mns_core`` by the top-level tests. The report, with 131
counter files and 13 exclusions, ended with "coverage target met".

The cost below was measured on the release 1.0 RTL and not again.

.. list-table:: Cost of the NIC top under coverage
   :header-rows: 1
   :widths: 40 30 30

   * - figure
     - normal build
     - coverage build
   * - C++ files and size
     - 90 files, 173 MB
     - 126 files, 222 MB
   * - build, 3 compile jobs, load 9 to 17
     - not measured here
     - about 26 min wall: Verilator 2.8 min, 124 model files at ``-O1``
       16.4 min, two constructor files at ``-O0`` about 1 min, the rest
       and the link about 6 min. Peak 2.37 GB summed over the build's
       processes
   * - ``top_tb.random_traffic``, both side by side at load 9 to 11
     - 46.1 CPU s, 53 s wall, 104 MB
     - 60.5 CPU s (1.31 times), 70 s wall, 139 MB

The switch top's coverage build took about 7.7 minutes of wall time
inside the pytest run (its memory was not measured). The same
``random_traffic`` run on the normal build at a load of 18 to 22 took
80.4 CPU seconds, so CPU seconds also depend on the load. The cost of
the whole CI under coverage has not been measured, because CI does not
run it.

Synthesized netlists
--------------------

Each unit's full-size netlist can stand in for its RTL in the NIC top, one
unit at a time:

.. code-block:: sh

   make synth SYNTH_UNITS=cfg
   MNS_BUILD_JOBS=2 make netlist-test UNIT=cfg

``make netlist-test`` takes the netlist that ``make synth`` wrote
(``build/unit_timing/<unit>/mns_<unit>.v``, for the parser
``build/timing/mns_parser.v``), or the one that ``UNIT_NETLIST`` names. ``syn/netlist_sim.tcl`` reads it in Yosys with the
functions of the ASAP7 cells from their Liberty files, flattens it into
plain gates and flops, and renames the module ``mns_<unit>_netlist``. The
``fakeram`` and ``fakeregfile`` macros stay as instances and are simulated
with the project's models in ``rtl/common/macros``. The unit's RTL module
is left out of the build, and ``dv/netlist/wrap/mns_<unit>.sv`` takes its
place. The wrapper has the RTL module's name, parameters and ports, and
connects every port to the netlist by name. The netlist already has the
RTL's port names, with every packed struct port as one vector of the same
width. Only the parameters are missing, because synthesis resolved them,
and a netlist synthesized with other values fails the build on a port
width. The NIC top is then built with Verilator in
``build/netlist_top/<unit>`` (``MNS_BUILD_ROOT``), and
``dv/netlist/netlist_top.py`` runs the random traffic of ``top_tb``, every
module's frames checked packet by packet against the model, with 300
frames (``MNS_NETLIST_PACKETS``). The drain, counter and cell audit checks
of the top-level testbench run at the end as usual.

The eight match-action stages differ in ``STAGE_ID``, which synthesis
builds into the netlist, so the stage netlist replaces one instance only.
``make synth`` synthesizes the stage with its default ``STAGE_ID`` of 0,
and the stage wrapper puts that netlist in ``g_stage[0].u_stage``. The
other seven instances run a copy of the stage RTL renamed
``mns_stage_rtl``, which ``netlist_top.py`` writes into the build folder.
Stage 0 was chosen because it is the netlist that ``make synth`` already
gives, and another ``STAGE_ID`` would cost a full-size synthesis of about
40 minutes. The tenant programs are placed in stage ``module % 8``, so stage
0 holds the programs of modules 0, 8, 16, 24 and 32: an exact-match L2
forward, an exact-match IPv4 router, two stateful trackers, whose
commands select their actions through ternary entries, and the
operator's pass-through. It also holds the ternary entries that mask the
frame length for the flow counters of stage 1 (modules 17 and 25), so
the netlist serves exact, ternary and stateful lookups. Every packet
passes through the netlist whatever its module. The stage run also fails
when no packet of the five modules left the top or no stateful update
of stage 0 took place.

The wrapper and these checks were run with the stage RTL, renamed
``mns_stage_netlist``, standing in for the netlist (``python -m
dv.netlist.netlist_top stage <renamed RTL>``). That run passed with 265
frames transmitted and 35 dropped, as for the other units. 44 of the
transmitted frames came from the five modules of stage 0, and stage 0
made 23 stateful updates. The run checks the wiring of the test only,
not a netlist.

.. list-table:: Netlist runs of the 300-frame random traffic
   :header-rows: 1
   :widths: 12 40 12 12 24

   * - unit
     - result
     - simulation
     - build and run
     - peak memory
   * - ``cfg``
     - passed. 265 frames transmitted, 32 program drops and 3
       stateful range drops, as the model predicted, and the counters
       and cell audit matched
     - 33 s
     - 12 min
     - 1.7 GB
   * - ``ingress``
     - passed, same outcomes
     - 44 s
     - 13 min
     - 2.7 GB
   * - ``egress``
     - passed, same outcomes
     - 45 s
     - 14 min
     - 2.2 GB
   * - ``buffer``
     - passed, same outcomes
     - 76 s
     - 26 min
     - 3.2 GB
   * - ``deparser``
     - not built. The Verilator build was stopped when it passed 9 GB
     -
     -
     - 9.1 GB when stopped
   * - ``parser``
     - not built. Flattening was stopped by hand
     -
     -
     - 5.9 GB when stopped
   * - ``stage``
     - not run, its netlist is a third larger than the deparser's
     -
     -
     -

The deparser's netlist of 659,404 cells was flattened by Yosys in 4.5
minutes with a peak of 7.8 GB. Verilator then read the 112 MB of gates
and grew steadily until it was stopped 6 minutes later at 9.1 GB
resident, the limit for one run on the shared machine, before any C++ was
compiled. The stage's netlist has 895,375 cells, a third more, so its run
was not tried. Reading a netlist unflattened, with each ASAP7 cell as a
small module written from its Liberty function, saves the flattening but
costs Verilator more. On a 37,152-cell netlist (``mns_fifo`` at 128 bits
by 64 words, synthesized with ``syn/synth.tcl``) Verilator took 0.43 GB
for the flattened gates and 0.94 GB for the cell instances, and Yosys
took 0.50 GB to flatten, so the flattened form was kept. The deparser's
build therefore needs more than 9 GB, and the stage's more again. The
parser's netlist (645,641 cells) was tried once before, when Yosys held
5.9 GB two minutes into flattening and the machine's available memory
fell to 3 GB, so that run was stopped. The buffer's 176,618 cells took
2.2 GB to flatten and 3.2 GB to build.

The netlists are those of the ``make synth`` run in :doc:`pnr`. The runs
shared the machine with a layout and other builds, at a load of 15 to 27
on 8 cores, with 2 compile jobs each. Build and run time includes the
Yosys flattening, which took 5.7 minutes and 2.2 GB for the buffer. The
``cfg``, ``ingress`` and ``egress`` netlists first passed with a
flattening script that kept the internal net names, in builds of 27 to
48 minutes. The ``buffer`` netlist with those names failed to build,
because Verilator refuses a line of more than 40,000 tokens and an
internal alias of a RAM read bus was written on one line, so the names
are now purged. The rows give the runs of the present script.

To see that the test can fail on a netlist, bit 0 of ``o_cfg`` (bit 0 of
the configuration data) was inverted in a copy of the flattened ``cfg``
netlist. That run failed. None of the 265 packets that the model expected
left the top, and the drain stopped after 40,000 cycles without progress.

A netlist build now splits the generated C++ functions at 2,000
statements (``--output-split-cfuncs``). The full-size runs above were made
before that change, without the split.

Netlists at the reduced sizes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The parser, the deparser and the stage do not fit a full-size netlist run
on the shared machine, so their netlists are run at the reduced sizes of
``MNS_LAYOUT_SMALL`` (:doc:`pnr`, "Blocks and sizes"):

.. code-block:: sh

   MNS_BUILD_JOBS=2 make netlist-test UNIT=parser SMALL=1 PNR_CORES=2

With ``SMALL=1`` the target synthesizes the unit itself with the flow's
synthesis step (``make pnr DESIGN=mns_<unit> PNR_SMALL=1
PNR_TARGET=synth``) in ``build/netlist_top/<unit>_small/pnr`` and takes its
``1_2_yosys.v``, unless ``UNIT_NETLIST`` names another. The flow skips the
synthesis when its result is newer than the RTL. ``syn/netlist_sim.tcl``
flattens the netlist as at full size. ``netlist_top.py`` then builds the
NIC top with ``+define+MNS_LAYOUT_SMALL`` in
``build/netlist_top/<unit>_small/top_nic``, without coverage counters, and
runs the random traffic of ``top_tb`` with ``MNS_LAYOUT_SMALL=1``, so the
model, the tenant programs, the image and the frame mix are those of
"Reduced sizes" above, with 300 frames. The stage netlist has the default
``STAGE_ID`` of 0 and takes stage 0, which holds the L2 forward of module
0 and the first stateful step of module 1's chain. The stage run fails
when no packet of module 0 left the top or stage 0 made no stateful
update.

.. list-table:: Netlist runs of the 300-frame random traffic at the reduced sizes
   :header-rows: 1
   :widths: 11 13 34 14 14 14

   * - unit
     - netlist cells
     - result
     - synthesis
     - build and run
     - peak memory of the build and run
   * - ``parser``
     - 80,153
     - passed. 300 frames transmitted and checked, 63 counters equal to
       the model, cell audit 1,024 free, 0 reserved, 0 held
     - 20 min, 0.5 GB
     - 10 min, simulation 4.4 s
     - 1.6 GB
   * - ``stage``
     - 81,871
     - passed, same outcomes. 106 packets of module 0 and 140 stateful
       updates in stage 0
     - 17 min, 0.5 GB
     - 6 min, simulation 4.8 s
     - 1.2 GB
   * - ``deparser``
     - 323,181
     - passed, same outcomes as the parser
     - 45 min, 1.5 GB
     - 21 min, simulation 8.2 s
     - 4.8 GB

The cell counts are those of the flow's synthesis report, macros
included. Synthesis ran with ``PNR_CORES=2`` and build and run with two
compile jobs, beside layouts and other builds at a load of 15 to 25 on 8
cores. Build and run time includes the flattening, which took 1.8 minutes
and 1.0 GB for the parser. The peak memory is that of the largest single
process. The first parser build, before the C++ functions were split, was
stopped by the kernel when one compiler process reached 7.9 GB on a
function of 10,763 lines. The deparser's peak was Verilator's own, before
any C++ was compiled.

No frame was dropped in these runs, as the traffic at the reduced sizes
intends (see "Reduced sizes" above). Its programs push and pop no header,
because the encapsulation and decapsulation programs are not among them,
so the deparser netlist's pop and push shifters only ran with no shift.
Push, pop and drops are checked on the deparser's RTL at full size.

