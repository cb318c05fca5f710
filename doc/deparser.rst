Deparser and editor
===================

``mns_deparser`` turns the header vector that leaves stage 7 back into
packet bytes. It reads the packet's raw window and parse record from the
header cache, writes the modified containers back into the window,
updates the IPv4, TCP and UDP checksums, pops leading headers, pushes a
template from the module's deparser program, and hands the new header and
the descriptor to the buffer's header writer. It takes one vector per
cycle, never stalls, and every packet leaves exactly ``DEPARSER_LATENCY``
(7) cycles after its vector arrives, at ``L + 98``. The row layout of the
program is given in :doc:`rows/deparser`.

The egress pipeline uses a second instance with the parameter ``EGRESS``
set, whose headers and release requests go to ``mns_landing`` in ``K +
60``. It has its own programs and ignores the egress port, and it passes
bypassed packets unchanged, as `Egress mode`_ describes.

Ports
-----

.. list-table::
   :header-rows: 1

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
     - module and bank, ``T_AHEAD_STAGE`` (3) cycles before the vector
   * - ``i_hv``
     - ``hv_t``
     - header vector from stage 7
   * - ``i_side``
     - ``hv_side_t``
     - sideband of the vector
   * - ``i_cfg``
     - ``cfg_wr_t``
     - configuration bus, ``RES_DEPARSE`` records whose ``egress`` bit
       equals ``EGRESS``
   * - ``i_scrub``
     - ``scrub_req_t``
     - scrub bus request (see :doc:`units`, Scrub bus)
   * - ``o_scrub``
     - ``scrub_rsp_t``
     - scrub bus answer
   * - ``o_hc_rd_en``
     - ``logic``
     - header cache read, in the cycle the vector arrives
   * - ``o_hc_rd_slot``
     - ``hc_slot_t``
     - ``i_side.slot``
   * - ``i_hc_window``
     - ``logic [WINDOW_W-1:0]``
     - raw window, one cycle after the read
   * - ``i_hc_window_len``
     - ``window_len_t``
     - window length, with ``i_hc_window``
   * - ``i_hc_record``
     - ``parse_record_t``
     - parse record, one cycle after the read
   * - ``o_header_valid``
     - ``logic``
     - a header or a release request
   * - ``o_header_release``
     - ``logic``
     - the packet was dropped after launch
   * - ``o_header_data``
     - ``logic [HEADER_MAX_BYTES*8-1:0]``
     - new header, byte 0 at bits 7:0. Bytes at and past the header length
       are zero
   * - ``o_header_len``
     - ``logic [HEADER_LEN_W-1:0]``
     - header bytes, 1 to 320, and zero for a release request
   * - ``o_header_side``
     - ``hv_side_t``
     - ``i_side`` with ``drop`` and ``reason`` set for a release request.
       The descriptor is passed on unchanged
   * - ``o_header_port``
     - ``port_t``
     - output port, M1 bits 9:8 on the switch build and zero on the NIC
       and at egress
   * - ``o_header_bridged``
     - ``logic [31:0]``
     - bridged word, M7 of the vector as it arrived, with
       ``o_header_valid``. Zero at egress and under ``MNS_LAYOUT_SMALL``,
       whose vector has no M7
   * - ``o_drop_event``
     - ``drop_ev_t``
     - one event per release request, in the same cycle
   * - ``o_ecc``
     - ``ecc_ev_t``
     - corrected or uncorrectable program read
   * - ``o_init_done``
     - ``logic``
     - the program rows have been swept after reset

The parameter ``N_OUTPUTS`` is 1 for the NIC build and 4 for the switch
build. The parameter ``EGRESS`` is 0 for the ingress deparser and 1 for the
egress deparser.

Pipeline
--------

Cycle 0 is the cycle in which the vector arrives. ``i_ahead`` is
registered in cycle -3, the program row is read with the registered copy
in cycle -2 and is corrected by cycle 0. The program RAM is a macro, so
``i_ahead`` reaches it only through the register.

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - -2 to -1
     - program overlay read and SECDED correction
   * - 0
     - header cache read, M1 decode, overlay field sources
   * - 1
     - pop offset and drop decision, template overlay fields, header
       geometry
   * - 2
     - write-back, template length fields, checksum field tags
   * - 3
     - pop shift, checksum scan inputs, pushed IPv4 header sum
   * - 4
     - prefix sums, changed IPv4 headers, L4 regions
   * - 5
     - region sums in carry-save form, push shift with the template
   * - 6
     - end-around add and complement, checksum insertion, output register

Header
------

The header is built from the first window length (``i_hc_window_len``)
bytes of the window. The window length is ``min(frame length, 256)`` at
ingress and ``min(header_len, 256)`` at egress. You get the following
steps, in order:

#. Write-back of the containers.
#. IPv4 header checksums, then TCP and UDP checksums.
#. Pop of the leading bytes.
#. Push of the template in front.

The header length is the window length minus the popped bytes plus the
pushed bytes. Frame bytes past the window length stay in the buffer and
are appended on output, so the frame length in the descriptor is not
changed.

Write-back
~~~~~~~~~~

A container is written into the window at its recorded offset
(``record.offset[c]``) only if it was both extracted (``side.extracted``)
and written by an action (``side.written``). A container that was only
extracted holds the bytes it was loaded from, so writing it back would
change nothing, and it may be stale where a narrower container covering
the same bytes was rewritten. A container that was written but never
extracted has no offset, and it is used only by the push template.

When two written-back containers cover the same byte, the container with
the higher number wins (H0 to H15 are 0 to 15, W0 to W15 are 16 to 31, D0
to D7 are 32 to 39). Bytes at or past the window length are never
written.

Checksums
~~~~~~~~~

Checksums are handled for parsed headers whose ``header_kind`` is
``HDR_IPV4``, ``HDR_TCP`` or ``HDR_UDP`` and that start at an even offset.
Every standard encapsulation keeps these headers at even offsets. A header
at an odd offset, an IPv4 header that extends past the window, and a TCP
or UDP header whose checksum field lies past the window keep the bytes
they have after write-back. So does an IPv4 header shorter than 20 bytes
(IHL below 5) or of odd length, stale checksum included, because RFC 791
makes 20 bytes the smallest correct header.

The IPv4 header checksum of a parsed IPv4 header of at least 20 bytes and
of even length is recomputed from scratch over ``header_len`` bytes when
any byte of the header differs from the raw window after write-back. An
unchanged header keeps its checksum, even a wrong one.

The TCP and UDP checksums are updated incrementally as in RFC 1624,
equation 3: the new checksum is ``~(~HC + D)`` in ones' complement
arithmetic, where ``HC`` is the checksum in the raw window and ``D`` is the
ones' complement sum of the changes of every 16-bit word it covers. A
ones' complement sum that is zero is taken as 0xFFFF. A TCP or UDP header
covers its own bytes to the end of the window (except its checksum field)
and the source and destination addresses of the preceding IP header. The
preceding IP header is the parsed ``HDR_IPV4`` or ``HDR_IPV6`` header with
the highest step number below the TCP or UDP header. The covered changes
include the new checksums of IPv4, TCP and UDP headers nested inside it,
so the checksums are settled from the innermost header outwards. The
result equals a full recomputation whenever the original checksum was
correct, including for frames longer than the window, because the bytes
past the window never change.

Note the following special cases:

- A UDP checksum of zero in the raw window stays zero. A computed UDP
  checksum of zero is sent as 0xFFFF.
- A TCP or UDP checksum field written by an action is ignored. The field
  always starts from its raw value.
- Changes of the protocol or length fields of an IP header are not carried
  into the pseudo-header part of a TCP or UDP checksum.
- Pushed headers are not covered by any inner checksum.

Pop and push
~~~~~~~~~~~~

M1 controls the editor (``mns_pkg`` field positions):

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - ``M1_DROP``
     - drop the packet (program drop)
   * - 1
     - ``M1_POP_EN``
     - pop the bytes before parsed header ``k``
   * - 4:2
     - ``M1_POP_HDR``
     - ``k``, 0 to 7
   * - 5
     - ``M1_PUSH_EN``
     - push the module's template
   * - 15:8
     - egress port
     - output port on the switch build

A pop removes the first ``record.header_start[k]`` bytes. Popping to a
header that was not parsed, or that starts at or past the window length,
drops the packet as a program drop. A push puts ``push_len`` template
bytes in front of the header, built as described in :doc:`rows/deparser`,
and the pushed IPv4 total length and UDP length count the new frame
length, which is the descriptor length minus the popped bytes plus the
pushed bytes. For a VXLAN encapsulation you push a 50-byte Ethernet,
IPv4, UDP and VXLAN template with ``ipv4_offset`` 14 and ``udp_offset``
34, and lay the outer destination address and the VNI over it from
containers written by an action.

Drops
-----

A packet dropped after launch leaves as a release request
(``o_header_valid`` and ``o_header_release``) with a drop event in the
same cycle. The first reason in the table below names the drop.

.. list-table::
   :header-rows: 1

   * - order
     - condition
     - reason
   * - 1
     - ``side.drop`` set by the parser or a stage
     - ``side.reason``
   * - 2
     - ``M1_DROP``
     - program drop (16)
   * - 3
     - double-bit error in the program row
     - ECC double-bit error (15)
   * - 4
     - pop to a header that was not parsed
     - program drop (16)
   * - 5
     - egress port of ``N_OUTPUTS`` or more, ingress switch build only
     - invalid egress port (17)

On the NIC build and at egress the egress port field is ignored. A vector whose sideband
``valid`` is clear, such as a maintenance slot, produces no output.

Configuration and errors
------------------------

The program rows sit in one ``mns_ram_1r1w`` of 66 rows (module times two
plus bank) behind SECDED. A configuration write takes effect for the
packets whose program read starts at least one cycle after the write
reaches the RAM, which is two cycles after the record is on ``i_cfg``.
Software writes the bank that is not active and commits, so a packet never
sees a half-written program.

A single-bit error is corrected and reported on ``o_ecc``. A double-bit
error is reported and drops the packet. The event carries ``RAM_ID``
0x30 at ingress and 0xB0 at egress, and the row ``module * 2 + bank``. A
packet that arrives with ``drop`` set still reads its program row, unlike
a stage. An error in that row is reported in the same way, so a
single-bit error is counted in ``ECC_CORRECTED`` and a double-bit error
flags the packet's module. The packet keeps its earlier drop reason. A
packet whose ``i_ahead`` has ``bypass`` set reads no program row and
raises no event. A scrub request is answered only when its ``egress`` bit
equals ``EGRESS``, so each instance answers for its own program rows.

After reset the deparser writes zero to every program row, one row per
cycle, and then raises ``o_init_done``. No packet or configuration write
may arrive before that, which ``mns_cfg`` ensures by holding the streams.
A reset clears every packet in flight, and no header of a packet that
arrived before the reset leaves after it.

Egress mode
-----------

With ``EGRESS`` set the deparser takes only records with the egress
select, names its RAM 0xB0, never drives an output port and never drops
for reason 17. ``o_header_bridged`` is zero. ``side.egress_desc`` and
``side.bypass`` pass to ``o_header_side`` unchanged, as every other
sideband field of a header does.

The egress launch marks two kinds of packet with ``bypass`` in
``i_ahead``, so that no program row is read for them:

* A passed-through packet also has ``bypass`` set in ``i_side``. M1 and
  the containers are ignored, the parse record is not used for
  checksums, and the header is the first window length bytes of the
  window, unchanged. It is never dropped.
* A packet dropped at the launch has ``drop`` set in ``i_side`` with
  reason 3 (module reloading). It leaves as a release request with its
  drop event in the deparser's fixed latency, as any dropped packet does.

Timing
------

You time the whole deparser at the ASAP7 slow corner with ``make
unit-timing UNIT=deparser``. It runs the same flow as the stage: Yosys
with ``syn/synth_buffered.tcl``, then OpenROAD ``repair_design
-pre_placement`` and OpenSTA against the 2,500 ps clock, with the program
RAM as fakeregfile macros. Each column of the table below is one complete
run of that target's script and arguments, named by the commit whose
deparser RTL it timed.

.. list-table::
   :header-rows: 1

   * - result
     - 3aae686, binary prefix read index
     - 810f024, one-hot prefix read selects
     - c958f4a, carry-save checksum sums
     - dcf5c98, window length input
   * - worst setup slack
     - -510.3 ps, total -23,366.6 ps
     - -73.8 ps, total -293.4 ps
     - +389.2 ps
     - +445.5 ps
   * - before buffering
     - -49.5 ps
     - +219.4 ps
     - +584.7 ps
     - +627.5 ps
   * - worst path
     - a bit of ``low_word_c5_r`` through 1,470 ps of buffers on its
       fanout, the read mux and the 31-term sum to ``total_c6_r``
     - a bit of ``start_select_c5_r`` through the read mux and the 31-term
       sum, mapped with long carry chains, to ``total_c6_r``
     - ``u_template.ipv4_offset_c3_r`` through the shift of the pushed
       IPv4 header to ``u_template.ipv4_sum_c4_r``
     - ``u_checksum.u_delta_prefix.block_sum[0]`` to
       ``u_checksum.delta_prefix[3095]``
   * - cells
     - 725,335 after synthesis (85,072 um2), plus 103,514 buffers
     - 654,432 after synthesis (80,978 um2), plus 99,962 buffers
     - 660,041 after synthesis (81,232 um2), plus 101,754 buffers
     - 661,739 after synthesis (81,459 um2), plus 101,986 buffers
   * - run time and memory
     - synthesis 55 minutes and 2.8 GB, buffering and timing 14 minutes
       and 3.4 GB
     - 73 minutes in all (synthesis 60), 3.3 GB peak
     - 59 minutes in all (synthesis 46), 3.3 GB peak
     - 36.5 minutes in all (synthesis 29), 3.5 GB peak

In the second run every endpoint within 300 ps of failing was in the
checksum unit, as listed by a report added to that run's OpenSTA session.
There were 60 endpoints of the cycle 5 sums, and the paths from
``total_c6_r`` to the output register had 299.6 ps of slack. The pop and
push shifters of ``mns_deparser_editor`` had more than 300 ps. The sums
were then kept in carry-save form with end-around carries, so cycle 5 has
no carry chain and cycle 6 adds one 16-bit pair, and the third run meets
the clock. The runs leave out placement, wire delay, the clock tree, hold and
the fast corner.

The fourth run times the deparser with ``EGRESS`` clear after the window
length input was added. The window length now comes from the header cache
output in cycle 1 instead of the descriptor length. OpenSTA, run by hand
on the buffered netlist of that run, gives +1,380.8 ps from
``i_hc_window_len`` (600 ps input delay) through the header length sum to
its cycle 2 register, and +1,052.6 ps from ``i_hc_record`` through the pop
check. The deparser with ``EGRESS`` set is timed with ``make unit-timing
UNIT=deparser_egress``.

Verification
------------

The testbench in ``dv/deparser`` drives the deparser directly, with a
behavioural header cache, and checks every output against a Python model
of this page (``deparser_model.py``). The model settles L4 checksums one
header at a time from the innermost, byte by byte, which is a different
method from the hardware's prefix sums. scapy builds the packets, gives
the expected bytes of the rewrites, pops and pushes, and confirms every
checksum of each complete packet, with the frame bytes past the window
appended for long frames.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``test_header_rewrites``
     - MAC swap, TTL or hop limit, destination address and ports over
       IPv4/TCP, VLAN/IPv4/UDP, QinQ/IPv4 with options/TCP with options,
       IPv6/TCP and IPv6/UDP
   * - ``test_address_only_rewrite``
     - pseudo-header address changes alone
   * - ``test_udp_zero_checksum``
     - a zero UDP checksum stays zero
   * - ``test_tunnels``
     - inner rewrites under VXLAN and under Geneve with options, inner and
       outer checksums
   * - ``test_vxlan_decapsulation``
     - pop to the inner Ethernet header
   * - ``test_vxlan_encapsulation``
     - 50-byte push with lengths, IPv4 checksum and overlay fields, frames
       of 60 to 206 bytes
   * - ``test_header_across_window_end``
     - a Geneve header with 200 option bytes puts the inner Ethernet
       header across the end of the 256-byte window, and the outer
       rewrites and checksums stay right
   * - ``test_push_length_above_template``
     - a ``push_len`` of 100 pushes the 64 template bytes
   * - ``test_written_not_extracted``
     - written-only containers change no header byte
   * - ``test_overlap_priority``
     - W over H and D over W where they overlap
   * - ``test_drops``
     - release requests and their reasons, double-bit and single-bit
       program errors
   * - ``test_egress_port``
     - ports 0 to 3 pass, 4 and above drop on the switch build
   * - ``test_back_to_back``
     - 400 random packets one per cycle with idle cycles and maintenance
       slots, random writes, pops and pushes
   * - ``test_random_rewrites_confirmed``
     - 150 random well-formed rewrites of plain, VXLAN and Geneve packets
       one per cycle, every result confirmed by scapy
   * - ``test_jumbo_frames``
     - rewrites of 1,400-byte frames, checksums over the whole frame
   * - ``test_reset_mid_traffic``
     - reset with packets in flight, the sweep, traffic afterwards
   * - ``test_window_length``
     - headers cut at a window length below the frame length, with the
       frame bytes behind it in the window: rewrites, checksums, pop and
       push, and a pop to the header at the window length
   * - ``test_record_selection``
     - records with the other pipeline's egress bit, one with a
       double-bit error, change nothing
   * - ``test_bridged_word``
     - ``o_header_bridged`` is M7, also for a release request, and zero
       at egress
   * - ``test_bypass``
     - bypassed packets with every M1 command and written containers
       leave unchanged, with no program read from a row with a
       double-bit error
   * - ``test_dropped_at_launch``
     - launch drops leave as release requests with reason 3 and no ECC
       event
   * - ``test_egress_port_ignored``
     - ports 0 to 255 in M1 pass on port 0 at egress
   * - ``test_ecc_ram_number``
     - single-bit and double-bit events name RAM 0xB0
   * - ``test_egress_random``
     - 300 random processed, bypassed and launch-dropped packets one per
       cycle, with window lengths below the frame length
   * - ``scrub_egress_select``
     - scrub requests and records with the other egress bit are ignored

Every test also checks the bridged word, ``side.bypass`` and
``side.egress_desc`` of each header against the model.
``dv/deparser/test_deparser.py`` and ``dv/deparser/test_deparser_scrub.py``
run the tests of ``deparser_tb`` on the NIC build, the port, drop and
random tests on the switch build, the window, selection and bridged word
tests on the NIC build, and every test of ``deparser_tb`` and of
``deparser_egress_tb`` on an egress build (``EGRESS = 1``, one output), in
about one minute.
