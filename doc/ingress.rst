Ingress front end
=================

The ingress front end takes frames from the receive ports, classifies each
one to a module, applies the admission checks and launches the first 256
bytes of every admitted frame into the parser. Bytes beyond the window go to
the packet buffer as payload words while the frame is still arriving. The
header path has a fixed latency: a frame is launched exactly five cycles after
its last beat is accepted, so a 60-byte frame launches five cycles after its
only beat.

The unit is split into a port stage and a port-agnostic core.

.. list-table::
   :header-rows: 1

   * - module
     - function
   * - ``mns_nic_port``
     - 1024-bit AXI4-Stream receive port of the NIC build, input register
   * - ``mns_ingress``
     - core: frame tracking, classification, checks, admission, launch
   * - ``mns_ingress_frame``
     - per-port frame state and the two held header words
   * - ``mns_ingress_classify``
     - first-word parsing and the VNI, VLAN and port-default lookups
   * - ``mns_ingress_tables``
     - configuration rows, VLAN map RAM and its init sweep
   * - ``mns_ingress_policer``, ``mns_ingress_bucket``
     - packet and byte token buckets of every module

The file list is ``rtl/ingress/ingress.f``, read after ``rtl/common/common.f``.
The row layouts of the ingress resources are in ``doc/rows/ingress.rst``.

Ports
-----

``mns_nic_port``:

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - clock, synchronous active-low reset
   * - ``i_init_done``
     - in
     - every unit has finished its init sweep
   * - ``i_rx_tvalid``, ``o_rx_tready``
     - in, out
     - stream handshake. ``o_rx_tready`` is ``i_rst_n`` AND ``i_init_done``,
       so it is low only in reset and during the sweep
   * - ``i_rx_tdata[1023:0]``
     - in
     - frame bytes, byte 0 at bits 7:0
   * - ``i_rx_tkeep[127:0]``
     - in
     - contiguous from byte 0, only the last beat may be partial
   * - ``i_rx_tlast``
     - in
     - last beat of a frame
   * - ``i_rx_tuser[1:0]``
     - in
     - bit 0 MAC error, sampled on the last beat. Bit 1 start of frame, set
       on the first beat
   * - ``o_word``
     - out
     - ``rx_word_t`` to the core, one cycle after acceptance
   * - ``o_next_head``
     - out
     - ``rx_head_t``, the head of the word that ``o_word`` carries in the
       next cycle: ``valid``, ``start``, ``bytes`` and bytes 12 to 15 of
       the beat in ``tag``. It is formed from the stream inputs of the
       accepting cycle

``mns_ingress`` (parameter ``N_PORTS``, 1 or 4):

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_word``
     - in
     - ``rx_word_t``, at most one word per cycle
   * - ``i_next_head``
     - in
     - ``rx_head_t``, the head of the word on ``i_word`` in the next cycle.
       Ingress registers it and reads the VLAN map with the registered
       copy, because the VLAN map is a macro and no input may reach its
       pins without a flop
   * - ``i_cfg``
     - in
     - configuration bus (``cfg_wr_t``)
   * - ``i_scrub``
     - in
     - scrub bus request (``scrub_req_t``, see :doc:`units`, Scrub bus)
   * - ``o_scrub``
     - out
     - scrub bus answer (``scrub_rsp_t``)
   * - ``i_active_bank[32:0]``, ``i_drop_mode[32:0]``
     - in
     - per-module bank and drop mode from ``mns_cfg``
   * - ``i_maint_valid``, ``i_maint``, ``o_maint_ready``
     - in, in, out
     - maintenance slot request (``maint_t``)
   * - ``o_ahead``, ``o_window``, ``o_side``
     - out
     - to the parser, see :doc:`units`
   * - ``o_window_len``
     - out
     - ``window_len_t``, ``min(frame length, 256)``, with ``o_window``
   * - ``o_admit_*``, ``i_admit_result``
     - out, in
     - buffer admission
   * - ``o_payload_*``
     - out
     - payload words
   * - ``o_end_*``, ``i_end_payload_head``, ``i_end_payload_cells``
     - out, in
     - end of a long frame
   * - ``o_rx_event``, ``o_drop_event``, ``o_ecc``
     - out
     - counter and error events
   * - ``o_init_done``
     - out
     - the VLAN map sweep is finished (4,096 cycles after reset)

Timing
------

Cycle ``A`` is the cycle in which a beat is accepted on the receive stream.
Every figure below is fixed and does not depend on other traffic.

.. list-table::
   :header-rows: 1

   * - cycle
     - event
   * - ``A``
     - the port stage passes the head of the word on ``o_next_head``, and
       ingress registers it
   * - ``A + 1``
     - first word: the VLAN map is read with the outer VID of the
       registered head
   * - ``A + 2``
     - first word: the VNI map, port default and reserved port are applied
   * - ``A + 2``
     - second word of a long frame: long admission request, module enable
       and drop mode sampled
   * - ``A + 3``
     - last word: ``o_ahead`` valid, the bank is ``i_active_bank`` of the
       module in this cycle. Module enable and drop mode sampled, policers
       checked, short admission request
   * - ``A + 3``
     - payload word on ``o_payload_*`` (third and later words)
   * - ``A + 3``
     - first word: ``o_ecc`` for a VLAN map read with an error
   * - ``A + 4``
     - last word: ``o_end_*`` of a long frame, ``i_admit_result`` of a short
       request
   * - ``A + 5``
     - last word: launch on ``o_window``, ``o_window_len`` and ``o_side``,
       ``o_rx_event`` and ``o_drop_event``

A configuration record driven on ``i_cfg`` in cycle ``c`` is seen by every
lookup and check from cycle ``c + 2``. Ingress takes only records with the
egress select clear, so an egress enable row (code 0x04 with the select set)
does not enable a module here. Scrub requests with the egress select get no
answer. A maintenance request taken in cycle
``m`` (``i_maint_valid`` and ``o_maint_ready``) drives ``o_ahead`` with module
32 in cycle ``m + 1`` and appears on ``o_side.maint`` in cycle ``m + 3``.

Frame boundaries
----------------

Streams carry no FCS. A minimum-size Ethernet frame (64 bytes on the wire)
arrives as 60 bytes, and the stream length of a frame is its wire size minus
four. Each port is idle, inside a frame or discarding.

* A beat with ``i_rx_tuser[1]`` (start) set begins a new frame. If the port
  was inside a frame, that frame is cut: it ends with the bytes received so
  far and is dropped with reason MAC error, counted against its module.
* A beat without start continues the open frame.
* A beat without start while the port is idle or discarding is discarded.
  The first beat of each such run produces one drop event for module 32
  with reason MAC error and no receive event. A run ends at a beat with
  ``tlast`` set or at the next start beat.
* After reset every port is idle, so the rest of a frame interrupted by the
  reset is discarded as one run.
* A beat other than the last with fewer than 128 bytes marks the frame as a
  MAC error.

Classification
--------------

Classification looks only at the first word (128 bytes) of a frame, with
bytes beyond the frame's length read as zero.

1. A type of 0x8100 or 0x88A8 at bytes 12 to 13 is a tag. A second tag may
   follow at bytes 16 to 17. The outer tag's VID is the VLAN ID. Either TPID
   is accepted in either position.
2. The network header follows the tags. It is IPv4 when its type is 0x0800,
   its version is 4 and its IHL is at least 5. It is IPv6 when its type is
   0x86DD and its version is 6.
3. UDP is found in IPv4 when the protocol is 17 and the fragment offset is
   zero, at the IHL's length. In IPv6 it is found when the next header is 17,
   40 bytes in. Extension headers are not followed. The whole UDP header must
   lie in the first word.
4. A UDP destination port of 4789 (VXLAN) or 6081 (Geneve) gives a VNI from
   bytes 4 to 6 of the 8-byte tunnel header that follows UDP, if the whole
   tunnel header lies in the first word. The flags are not checked.

The module is then chosen in this order:

1. the lowest VNI map entry that is valid and holds the VNI
2. for a tagged frame, the VLAN map row of the outer VID if it is valid
3. the port's default row if it is valid

A frame that none of them classifies is unclassified and is counted against
module 32. A VLAN map row with an uncorrectable error drops the frame with
reason ECC against module 32, unless a VNI entry matched first.

Checks
------

At the end of a frame the checks below run in order, and the first failure
names the drop reason. A cut frame is the exception. It is always dropped
with reason MAC error, whatever checks 1 to 4 would find.

.. list-table::
   :header-rows: 1

   * - order
     - check
     - reason
   * - 1
     - classification
     - unclassified, or ECC
   * - 2
     - module enabled
     - module disabled
   * - 3
     - module not in drop mode
     - module reloading
   * - 4
     - outer UDP destination port differs from the reserved port, if enabled
     - reserved port
   * - 5
     - no MAC error (``i_rx_tuser[0]`` on the last beat)
     - MAC error
   * - 6
     - stream length at least 60 bytes and at most 9,212 bytes
     - runt, oversize
   * - 7
     - packet bucket
     - packet-rate policer
   * - 8
     - byte bucket
     - bit-rate policer
   * - 9
     - buffer admission
     - buffer quota, buffer full

For a long frame, module enable and drop mode are also sampled at its second
word, and a failure at either point names the reason. A long frame that is
refused at its second word sends no payload and reports the admission answer
at its end, unless an earlier check fails.

Every frame end, including a cut frame, produces one ``o_rx_event`` with its
module (32 when unclassified) and its stream length in bytes, saturated at
16,383. Every dropped frame produces one ``o_drop_event``. Only admitted
frames are launched. The events of a cut frame that ends in the same cycle
as another frame wait in a small queue for a cycle without events, so they
can appear a few cycles late.

Policers
--------

Each module has a packet bucket and a byte bucket. Tokens are kept with 16
fraction bits. Let ``E(t)`` be a bucket's tokens as seen by a check in cycle
``t``, ``R`` its rate and ``B`` its burst, both from the policer row. A frame
checked in cycle ``t`` (its last beat accepted in ``t - 3``) costs ``c = 1``
in the packet bucket and ``c =`` its stream length in the byte bucket. A
bucket passes when it is disabled or ``floor(E(t) / 65536) >= c``.

When checks 1 to 6 pass and both buckets pass, every enabled bucket of the
module is charged, whatever the buffer answers later:

``E(t + 1) = min(E(t) + R, 65536 * B) - 65536 * c``

Otherwise ``E(t + 1) = min(E(t) + R, 65536 * B)``. A policer row written by a
record in cycle ``w`` sets both buckets to ``65536 * B`` in cycle ``w + 2``,
and a frame checked in cycle ``w + 1`` still sees the old row. After reset
every bucket is disabled and empty. A frame longer than the burst never
passes the byte bucket.

Buffer boundary
---------------

A frame of at most 256 bytes asks for ``ceil((L + 64) / 256)`` cells at its
end (one cell up to 192 bytes, two above) after checks 1 to 8 have passed,
and is launched only on ``ADMIT_OK``. A frame that has a third word is long.
At its second word it asks for 37 cells if checks 1 to 4 pass, and only a
granted frame sends payload words. Payload stops at the first word that
makes the frame's running length exceed 9,212 bytes, and at the first word
that carries a MAC error (a short beat before the last, or the error bit on
the last beat). The frame is then dropped as oversize or MAC error.

Every granted long frame ends with one request on ``o_end_*``. ``o_end_keep``
is one when the frame is launched and zero when it is dropped or cut, so the
buffer returns its cells. For a launched long frame the buffer's answer
(``i_end_payload_head``, ``i_end_payload_cells``) arrives in the launch cycle
and is passed through to ``o_side.desc`` in that cycle. The payload of a cut
frame, and of a frame whose payload stopped early, ends without
``o_payload_last``. Its end request has ``o_end_keep`` low, and the buffer
closes the open chain of the port with it.

On one port the buffer can rely on this order:

* a payload word comes after the grant of its frame and at least one cycle
  before the frame's end request
* the payload words of a frame come after the end request of the port's
  previous frame
* the long admission of a frame can come in the same cycle as the end
  request of the port's previous frame, or one cycle before it when the
  previous frame was cut, so the buffer must keep the two apart

The ``desc`` of a launched frame holds its length, port and header cells (two
for a long frame). ``o_window_len`` of the launch is the stream length up to
256 and 256 for a longer frame. ``ahead_t.bypass``, ``hv_side_t.bypass`` and
``hv_side_t.egress_desc`` are always zero at ingress, because they belong to
the egress pipeline.

Maintenance slots
-----------------

A maintenance slot is taken in a cycle whose word slot has no frame end, so
``o_maint_ready`` is low only in those cycles and after reset until the sweep
is done. The slot travels with ``o_side.valid`` low and ``o_side.maint`` set,
and never shares a cycle with a launch.

Several ports
-------------

The core handles ``N_PORTS`` ports with per-port frame state, held words and
reservations. At most one word arrives per cycle across all ports. With more
than one port, two words of one port must be at least two cycles apart,
because a long admission request can then be delayed by one cycle behind a
short request of another port. The switch port stage gives each port every
fourth cycle.

Reset and errors
----------------

Reset clears every table except the VLAN map, which the init sweep writes
with zero rows (4,096 cycles). Until the sweep is done ``o_init_done`` is low,
words are ignored and no maintenance slot is taken. After reset every module
is disabled, no port has a default module, both maps are empty, the reserved
port is disabled and every policer is disabled.

A VLAN map lookup with a corrected error drives ``o_ecc`` with
``single_bit`` set, and an uncorrectable one with ``double_bit`` set. The RAM
number is 1 (the resource code), the row is the VID and ``module_valid`` is
zero. Corrected data is used, but the row is not rewritten.

Verification
------------

``dv/ingress/test_ingress.py`` builds ``tb_ingress`` (the NIC port stage and
the core) and runs the cocotb tests of ``dv/ingress/ingress_tb.py``. Frames
are built with scapy. A small buffer stub answers admission by a fixed
policy per module, collects payload per port and answers end requests. Every
output is compared with ``dv/ingress/ingress_model.py``, written from this
page: launch cycle and content (window length included), ahead,
admission, payload and end requests, receive, drop and ECC events. The
whole run takes about 30 seconds. The
assertion ``a_vlan_read_from_head`` of ``mns_ingress_classify`` checks in
every run, the top-level ones included, that the VLAN read made from the
registered head equals the read that the first word itself asks for.
``dv/ingress/test_ingress_scrub.py`` checks the scrub answers of the VLAN
map, and that a request with the egress select gets none.

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``classification_paths``
     - VNI over VXLAN and Geneve on IPv4 and IPv6, VLAN, QinQ, IPv4 options,
       port default, unclassified, invalid rows
   * - ``drop_reasons``
     - every reason above, check order, policers back to back and with a
       fractional rate, both admission refusals for short and long frames
   * - ``back_to_back_minimum_frames``
     - a transfer in the first cycle after init, 200 frames of 60 bytes at one
       per cycle, launched five cycles after acceptance
   * - ``window_zeroing``
     - zero window bytes beyond the length after longer frames
   * - ``window_length``
     - window length of frames from 60 to 9,212 bytes, around 256 bytes in
       single steps
   * - ``egress_records_ignored``
     - egress enable, VLAN, port default and reserved port records with the
       egress select leave the ingress tables unchanged
   * - ``start_bit_rules``
     - reset in mid-frame, cut frames of one to four beats, stray runs
   * - ``long_frames``
     - payload words and end requests from 257 to 9,212 bytes, and long
       frames with a MAC error on the last beat
   * - ``length_saturation``
     - frames of 16,383, 16,384, 16,511 and 20,000 bytes, each followed by
       a short frame, reported as 16,383 bytes and dropped as oversize
   * - ``maintenance_slots``
     - slots between frames, module ahead, no shared launch
   * - ``vlan_map_ecc``
     - corrected and uncorrectable VLAN rows
   * - ``random_traffic``
     - random mix with drop-mode and bank changes, reset in mid-traffic
