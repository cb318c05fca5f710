Switch port stage
=================

The switch build (``mns_switch_top``) has four 256-bit receive ports. The
port stage ``mns_switch_port`` packs up to four beats of a port into one
1,024-bit ``rx_word_t`` word and hands the words to ``mns_ingress`` on one
word bus. The bus is time-shared in fixed slots: the port of a word is the
slot number of its cycle, so each port owns every fourth cycle and no port
waits for another. Behind the port stage the switch build is the same core
as the NIC build, ``mns_core`` with four ports, four outputs and 32-byte
output beats. The transmit ports are driven by the output join of
``mns_landing``, and output ``o`` owns the 32 landing slots ``32 * o`` to
``32 * o + 31``, so one output held by ``tready`` cannot take the slots of
another.

The stage is ``rtl/ingress/mns_switch_port.sv`` with its constants in
``rtl/ingress/mns_switch_pkg.sv``. The file list of the whole build is
``rtl/switch.f``. The stage has no configuration rows.

Ports
-----

.. list-table:: ``mns_switch_port``
   :header-rows: 1
   :widths: 30 10 60

   * - port
     - dir
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - clock, synchronous active-low reset
   * - ``i_init_done``
     - in
     - every unit has finished its init sweep
   * - ``i_rx_tvalid[3:0]``
     - in
     - one AXI4-Stream valid per port
   * - ``o_rx_tready[3:0]``
     - out
     - ready per port, low in reset, until ``i_init_done`` and while a
       first beat waits for its phase
   * - ``i_rx_tdata[1023:0]``
     - in
     - port ``p`` at bits ``[256p+255:256p]``, byte 0 of a beat at bits 7:0
   * - ``i_rx_tkeep[127:0]``
     - in
     - port ``p`` at bits ``[32p+31:32p]``, contiguous from bit 0
   * - ``i_rx_tlast[3:0]``
     - in
     - last beat of a frame
   * - ``i_rx_tuser[7:0]``
     - in
     - port ``p`` at bits ``[2p+1:2p]``. Bit 0 is the MAC error, sampled on
       the last beat. Bit 1 is the start, set on the first beat of every
       frame
   * - ``o_word``
     - out
     - ``rx_word_t`` to ``mns_ingress``, registered
   * - ``o_next_head``
     - out
     - ``rx_head_t``, the head of the word that ``o_word`` carries in the
       next cycle (see :doc:`ingress`), from the word being loaded

``mns_switch_top`` has the ports of the switch build listed in
:doc:`interface`. It ties the core's credit inputs to zero, because the
switch build has no host credits.

Slots
-----

Cycle 0 is the first cycle with ``i_rst_n`` high after a reset. In cycle
``n`` the word bus belongs to port ``n mod 4``, so ``o_word.port`` always
equals ``n mod 4`` when ``o_word.valid`` is set. A port's word is loaded
into the output register in the cycle before its slot.

Packing
-------

Each port packs its beats in arrival order. Beat ``k`` of a word lands in
bytes ``32k`` to ``32k+31`` of ``o_word.data``, and ``o_word.bytes`` counts
every byte of the word. A word is complete when one of these holds:

* it has four beats
* its beat has ``tlast`` set
* its beat has fewer than 32 bytes kept, which is allowed only on the last
  beat of a frame
* a start beat is waiting while the word holds beats of an open frame, so
  the frame is cut at the word

A word never holds bytes of two frames, and only the last word of a frame
can be short. The word's ``start`` is the start bit of its first beat,
``last`` is ``tlast`` of its final beat and ``error`` is the MAC error of
a last beat. Bytes past ``o_word.bytes`` are undefined, and ``mns_ingress``
zeroes them.

The port stage passes every beat on, also beats outside a frame. After a
reset every port is outside a frame, and the rest of a frame that the reset
cut arrives as words without ``start``. The ingress applies the start-bit
rules of :doc:`ingress` to the words exactly as it does on the NIC build.
It discards such a run and counts it once, and a word with ``start`` inside
an open frame cuts that frame. A short beat before the last ends its word
early, so the ingress sees a short word before the last and drops the
frame as a MAC error.

Phase rule
----------

A beat that can begin a word of a new frame is a first beat. It is a beat
with the start bit set, or the first beat after a reset or after a beat
with ``tlast`` set. The later beats of a run without a start bit are not
first beats, even though the ingress discards them. Port
``p`` accepts a first beat only in a cycle ``n`` with ``(n + 1) mod 4 = p``,
the cycle that loads the port's word for its next slot, and only when the
port holds no beat of an incomplete word and at most one complete word,
which leaves in that cycle. Other beats are accepted in any cycle in which
the port has a free word buffer.

When the beats of the first word arrive back to back, the fourth beat is
accepted in cycle ``A + 3`` and the word is in the port's slot in cycle
``A + 5``, where ``A`` is the cycle that accepted the first beat. A shorter
first word waits for the same slot. The latency from the first beat to the
first word is therefore always five cycles, and it does not depend on the
other ports.

.. list-table:: Timing of a frame whose beats come back to back
   :header-rows: 1

   * - cycle
     - event
   * - ``A``
     - first beat accepted, ``(A + 1) mod 4`` is the port
   * - ``A + 1`` to ``A + 3``
     - beats 2 to 4 of the first word
   * - ``A + 5``
     - first word on ``o_word``
   * - ``A + 5 + 4k``
     - word ``k`` of the frame
   * - ``A + 4w``
     - earliest first beat of the next frame, for a frame of ``w`` words

In general a word that is completed by a beat accepted in cycle ``c`` (or
cut in cycle ``c``) appears in the first slot of its port at or after cycle
``c + 2``, behind the older words of the port.

Latency
-------

A 64-byte frame is 60 stream bytes, two beats and one word. Its first beat
is accepted in cycle ``A``, its word reaches ``mns_ingress`` in ``A + 5``
and the ingress launches it in ``A + 9``, four cycles later than on the NIC
build. With the rest of the header path it reaches egress enqueue in cycle
``A + 110``, the most the specification allows.

.. list-table:: Switch latency budget for a 64-byte frame
   :header-rows: 1

   * - section
     - cycles
   * - beat packing and slot phase
     - 4
   * - NIC header path from the first beat
     - 106
   * - total
     - 110

Line rate
---------

A port whose beats come back to back takes a frame of ``b`` beats in
``4 * ceil(b / 4)`` cycles, because a frame starts only at its phase and
each of its words takes one slot. One slot every four cycles carries a
word of up to 128 bytes, which is 100 M words/s per port. The table
compares this with the frame time at 50 Gb/s, which adds 24 bytes of FCS,
preamble and gap to each frame.

.. list-table:: Cycles per frame at 400 MHz
   :header-rows: 1

   * - stream bytes
     - beats
     - words
     - port stage
     - 50 Gb/s
   * - 60 to 64
     - 2
     - 1
     - 4
     - 5.4 to 5.6
   * - 125 to 128
     - 4
     - 1
     - 4
     - 9.5 to 9.7
   * - 129
     - 5
     - 2
     - 8
     - 9.8
   * - 257
     - 9
     - 3
     - 12
     - 18.0
   * - 9,212
     - 288
     - 72
     - 288
     - 591.1

The port stage is faster than the link for every size, so it holds
``tready`` low only in front of a frame, for at most three cycles. A MAC
that spreads the beats of a frame over its whole frame time must be able to
send the next beats back to back after those cycles, which a few beats of
FIFO in the MAC allow.

Special cases
-------------

Gaps inside a frame delay the word being filled. A complete word still
leaves in the next slot of its port, so the first word of a frame with a
gap is late by the gap rounded up to the slot. The port has two word
buffers, one being filled and one waiting for its slot, so it does not
hold ``tready`` low inside a frame because of such a gap. A first beat then
waits until the older words have left, which can take up to seven cycles.

When a frame is cut, or a short beat ends words early, more than one word
can complete within four cycles. The port then holds ``tready`` low for
the frame's next beat until a buffer is free.

``o_rx_tready`` depends on ``i_rx_tvalid`` and the start bit of the same
port within the cycle, because a start beat inside a frame must wait for
its phase. It also follows ``i_rst_n`` and ``i_init_done`` directly, so no
port accepts a beat while the logic behind it is in reset or sweeping. The
timing constraints of the top must budget this input-to-output path.

Reset clears the slot counter, every buffer and the frame state, and
``o_word`` stays invalid until words of new beats are complete. Words held
at the reset are lost with the frames they belong to.

The two word buffers of each port are 2,070 flops, 8,280 for the four
ports. They are written one 256-bit lane per beat, which the RAM wrappers
do not support without a write mask, and they are read every fourth cycle
as a whole word.

Verification
------------

``dv/switch_port/test_switch_port.py`` runs two simulations. The first
builds ``mns_switch_port`` alone, drives its four ports from MAC models
and compares ``o_rx_tready`` and ``o_word`` in every cycle with
``dv/switch_port/switch_port_model.py``, a cycle model written from this
page. It also rebuilds the frames of every port from the words, checks the
first-word latency and, with the MACs paced at 50 Gb/s, checks that no
port falls more than four cycles behind its line-rate schedule. The second
builds ``tb_switch_ingress``, the port stage feeding ``mns_ingress`` with
four ports. There the words predicted by the port model drive the ingress
model of ``dv/ingress``, and the launches, admissions, payload, end
requests and events of the ingress are compared with it.

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``first_transfer_after_init``
     - frames offered during reset, ``tready`` low in reset and the sweep,
       each port's first beat in the first cycle of its phase after init
   * - ``minimum_frames_back_to_back``
     - 60-byte frames on four ports, one frame every four cycles per port
   * - ``frame_sizes_at_line_rate``
     - every beat and word size class from 60 to 9,212 bytes at 50 Gb/s
   * - ``size_sweep_line_rate``
     - every size from 60 to 700 bytes and a sweep up to 9,212 at 50 Gb/s
   * - ``random_frames_line_rate``
     - random frames of 60 to 9,212 bytes at 50 Gb/s on four ports
   * - ``latency_independent_of_other_ports``
     - one port's acceptance cycles and latency with the others idle and
       loaded, which must be identical
   * - ``gaps_errors_and_cuts``
     - gaps inside frames, MAC errors, short beats, cut frames and stray
       runs at 50 Gb/s
   * - ``reset_in_mid_frame``
     - reset with frames open on every port, the rest arriving without
       start after init
   * - ``four_ports_into_ingress``
     - random frames with errors, cuts and strays through ``mns_ingress``,
       one-word frames launched nine cycles after their first beat
   * - ``short_beats_in_long_frames``
     - long frames with a short beat inside, whose payload stops at that
       beat, each followed by a long frame on the same port
   * - ``minimum_frames_all_ports``
     - 200 frames of 60 bytes on four ports launched on consecutive cycles

The two simulations take about 50 seconds together, builds included.

Top level
~~~~~~~~~

``dv/switch_top`` runs the whole switch build against the reference model
of :doc:`verification`. The wrapper ``tb_switch_top.sv`` splits the ports
of ``mns_switch_top`` into streams named ``rx0`` to ``rx3`` and ``tx0`` to
``tx3`` for cocotbext-axi, and ``tb_switch_top.vlt`` makes them and the
buffer's ``o_enq_valid`` and ``o_enq`` visible to the testbench. The
wrapper also shows the sideband and metadata that ``mns_egress`` sends to
the egress parser, so the monitor sees each egress launch with its output,
module, queueing delay and usage and hands it to the model, as on the NIC
build.
``switch_env.py`` extends the NIC environment of ``dv/top`` and shares its
image loading, counter checks and cell audit. The model is built with four
outputs, so it takes the output port from M1 bits 15:8 and drops a port of
4 or more as an invalid egress port.

The monitor follows the slots and the packing rules of this page from the
beats it sees, and hands each frame to the model once its last word has
reached the ingress. A long frame is handed over in parts: its admission
request when its second word reaches the ingress, each later word as it
arrives, and the rest of the frame at its last word. A frame cut by a
start beat ends at the first word of the frame that cuts it, because that
is where the ingress sees the cut.
The cycle it gives for each word is one less than the cycle of the word on
``o_word``, because that is when the NIC port would have accepted the same
beat. It also checks that every start beat is taken
in the cycle before its port's slot. Each output has its own scoreboard,
which compares every packet with the next packet the model expects for the
same module on that output, so the order between outputs and between
modules is free.

The model judges the admission requests of the four ports in the order
the ingress makes them. A long frame asks at its second word and a short
one at its last (:doc:`interface`, "Buffer admission"), so this is the
order in which those words reach the ingress. When the second word of a
long frame directly follows the last word of a short frame of another
port, both requests fall in the same cycle, and the long request is made
in the next cycle. The model moves it by that cycle. It
books the payload cells of a long frame as its words arrive, so every
request sees the reservations and cell writes of the long frames still
open on the other ports. Its buffer answers are therefore as exact with
long frames overlapping on all four ports as on the NIC build.

A test that goes to a limit holds its queues with a DWRR
quantum of zero instead of holding ``tready`` low. The model cannot tell
when a held output has read, and so freed, the cells of the packets that
wait in its FIFOs, while a queue with a zero quantum is never served. The
model treats such a queue as one without credit and knows every cell that
is held. The test restores the
quanta when it is done with the limits.

The tests are in ``switch_tb.py``, ``drops_tb.py``, ``stateful_tb.py``,
``isolation_tb.py``, ``scrub_tb.py``, ``reload_tb.py``, ``egress_tb.py`` and
``buffer_full_tb.py``, the last described with its NIC form in
:doc:`verification`. ``isolation_tb.py``, ``scrub_tb.py``,
``reload_tb.py``, and ``segment_limit``, ``shadow_swap`` and
``stateful_write_among_updates`` of ``stateful_tb.py``, repeat NIC
scenarios of :doc:`verification` on the four ports and take their frames,
injected rows and records from the NIC tests. Most of them run the NIC
test's own sequence, a function of ``dv/top`` that takes the environment
and a port set (``dv/top/port_set.py``, with the switch's set in
``switch_ports.py``). The set deals the frames to its ports in turn at
50 Gb/s each, skips the host credits, and gives the model the cycles of a
frame's words. Every port starts in the same slot in every run, so that a
test that sends the same frames twice meets the ingress in the same order
both times. The tenant image names a port default on port 0 only, so
these tests also make module 32 the default of the other three ports.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - test
     - drives
     - checks
   * - ``first_cycle_after_reset``
     - an AXI4-Lite read and write for the first cycle after reset, a frame
       on every port and a sync record held from reset on
     - AXI4-Lite ready in the first cycle, every stream closed during the
       sweep, each port's start beat taken in the first cycle of its phase,
       the four frames unclassified, then frames on every port delivered
   * - ``random_traffic``
     - 1,000 random frames of 60 to 9,212 bytes from all 33 modules and
       every tenant program, 250 per port at about 42 Gb/s each
     - every packet, counter and the cell audit against the model, every
       output used
   * - ``latency``
     - 60-byte probe frames of modules 5, 11, 1 and 7 on ports 0 to 3,
       idle and between 60-byte frames of all other modules at 50 Gb/s on
       every port, with the ECN-marking egress program of every module
       loaded
     - first beat accepted to ``o_enq_valid`` of the buffer, constant and
       equal to 109 (linked one cycle later, at most 110), and a constant of
       at most 185 (76 after ``o_enq_valid``) to the last transmit beat
       when idle
   * - ``line_rate``
     - the sizes of the NIC ``line_rate`` test at 50 Gb/s on each port,
       200 Gb/s in all, from all 33 modules, module ``m`` forwarded to
       output ``m mod 4``, every module marking at egress
     - no drop, every frame delivered, processed at egress and checked,
       delivered rate, start
       beats held for at most three cycles and ``tready`` never low inside
       a frame
   * - ``line_rate_one_port``
     - the same sizes on one port back to back while the others are idle,
       a different port for each size
     - frames start every ``4 * ceil(b / 4)`` cycles for ``b`` beats, no
       drop, delivered rate equal to the offered rate
   * - ``output_backpressure``
     - 50 Gb/s on every port spread over the four outputs, output 2 held
       with ``tready`` low for 60% of the run, every module marking at
       egress
     - output 2 sends nothing during the stall. On the other outputs the
       latency of packets that arrive during the stall stays within two
       600-byte packets of the latency before it, and at least 97% of the
       bytes that arrive are sent within the stall. Every packet afterwards
   * - ``dwrr_per_output``
     - quanta of 128 bytes times 1:2:4:8 on output 1 and 8:4:2:1 on
       output 3, 180 frames of 60 to 128 bytes per weight unit (5,400 in
       all) queued while the quanta are zero, then the quanta restored.
       Every module marks at egress
     - nothing sent while held, and each module's share of its output's
       bytes from the restore until the first queue of the output runs
       empty, within 3% of its weighted share
   * - ``reset_mid_traffic``
     - reset with a frame open on every receive port, a packet open on
       every output and records in flight, then the rest of a frame on
       every port and a leftover record word held from reset on
     - no packet after the reset, each port takes its held beat in its
       first ready cycle, each rest is one MAC error drop of module 32 and
       no frame, reset values and the cell audit, traffic afterwards
   * - ``egress_acl_and_marking`` (``egress_tb.py``)
     - 320 frames of 60 to 1,500 bytes on all four ports from modules 7,
       13, 14 and 20, each forwarded to output ``m mod 4``. Module 7 runs an
       egress ACL that drops one destination, module 13 an egress program
       that sets ECN, module 14 has an egress program loaded with its
       enable clear and module 20 has none
     - every launch seen on its module's output and handed to the model,
       every packet and counter and the cell audit against the model, the
       ACL drops counted at index 26 and the other modules processed or
       passed through as programmed
   * - ``invalid_egress_port``
     - modules forwarding to outputs 4, 5 and 63 by action, and by exact
       match to 255, 4, 2 and 8, on every port
     - drop reason 17 counted against each module, the valid outputs
       delivered
   * - ``drop_reasons``
     - on every port: an untagged frame, frames of a disabled module, of a
       module in drop mode, to the reserved port, with a MAC error (short
       and long), runts, oversize frames, policed frames, frames over a
       quota of zero, and frames that meet a double-bit error, a parse
       error, a partition violation, a stateful range violation and a
       program drop. Ports 1 and 2 have a port default
     - every reason on every port against the model, unclassified only on
       the ports without a default, the policer counts, the ECC flag, log
       and interrupt, every counter of the modules used
   * - ``buffer_full``
     - every queue held by a zero quantum, 7,800 frames of 60 bytes on
       four ports, then jumbo frames of new modules on one port, a frame of
       a module with alpha 1/16 and a frame that still fits
     - held and reserved cells against the model after the fill and at
       the limit, the last jumbo frames refused as buffer full, the alpha
       1/16 frame refused as buffer quota, then every packet and the cell
       audit once the quanta are restored
   * - ``jumbo_frames_on_four_ports``
     - every queue held by a zero quantum, 7,600 frames of 60 bytes on
       four ports, then on every port four rounds of a jumbo frame of a new
       module and 20 frames of 60 bytes, port ``p`` starting with ``18p``
       frames of 60 bytes so that each port's short frames end inside the
       other ports' jumbo frames
     - held and reserved cells against the model after the fill and at
       the limit, the jumbo frames of the first round admitted and those of
       the last refused as buffer full, jumbo frames that asked while one
       of another port was open both admitted and refused as full, short
       frames near the limit refused while a granted jumbo frame of
       another port was open, then every packet, counter and the cell
       audit once the quanta are restored
   * - ``cut_and_oversize_frames``
     - on every port side by side: frames cut after 1, 2, 3, 4, 5, 8, 9
       and 72 beats, frames of 9,213, 9,340 and 9,400 bytes and long frames
       with a MAC error, each followed by a frame. Then the same cases of
       module 5 among other modules' frames at 50 Gb/s on every port
     - each cut and error frame dropped as a MAC error, each oversize frame
       as oversize, every frame after them delivered, the cell audit after
       the first part and at the end
   * - ``same_word_across_ports``
     - a flow counter and a tracker updating one word each from 60-byte
       frames of all four ports, one per cycle at the ingress, then mixed
       sizes up to 9,212 bytes at 50 Gb/s per port, then read frames
     - every result against an independent sequential reference in the
       order the frames reach the ingress, at least 250 updates of the
       counter word and 500 of the tracker word on consecutive cycles from
       two ports, saturation and the words read back
   * - ``commit_mid_pipeline``
     - the marker program's other bank written while its frames arrive on
       every port, then two commits with frames of the module in flight on
       all four ports between other modules' frames
     - each frame on one bank as a whole, no old-bank frame after a
       new-bank one, old-bank frames still in flight at the flip, frames
       of every port on both sides of it, the first new-bank frame at most
       150 cycles after the commit, ``COMMIT_DONE`` and the active bank
   * - ``segment_limit``
     - the limit cases of the NIC test (module 22's flow counter with
       arrays of 16 and 8 words, module 23's tracker with ranges that end
       at the array end or run past it) one at a time on ports 0 to 3 in
       turn, then 600 of them back to back over the four ports
     - each case dropped as a stateful range violation exactly where the
       NIC test expects it, every packet and counter against the model,
       the last word of both arrays written
   * - ``shadow_swap``
     - module 11's exact, stash and ternary entries written into a shadow
       partition above and then below the active one while its frames and
       two background modules' frames arrive on the four ports, each load
       flipped by a commit with frames of the three modules on every port
     - every packet of module 11 hitting the generation of its own bank,
       generations 0, 1 and 2 in order, each flip between two frames with
       old-bank frames in flight and frames of every port on both sides,
       the first new-bank frame at most 150 cycles after the commit
   * - ``stateful_write_among_updates``
     - 600 counter frames of modules 29 and 30 on word 5 of one stage,
       dealt to the four ports at 50 Gb/s each, and a stateful write of
       module 29's word among them
     - module 29's counts following the model until one packet returns the
       written value plus one, no packet seeing the write before its record
       was taken, module 30's counts 1 to 300, both words read back
   * - ``reserved_port_frames``
     - the reserved-port frames of the NIC test (modules 0, 6, 13, 20, 27
       and 32, over IPv4, IPv6 and two tags, 60 to 1,500 bytes, each
       carrying records that would remap, disable, commit and sync its
       module) on each of the four ports, two frames of other modules
       around each. The same probe frames of every stateless module before
       and after them, then the port as UDP source and after it is disabled
       on every port
     - every reserved-port frame dropped as reserved port on every port and
       counted against its module alone, no packet of those modules and
       the other modules' packets against the model, no record decoded
       (sync and error counts, bank, drop mode and commit registers
       unchanged), the probes leaving with the same bytes on the same
       outputs and the same counts
   * - ``action_entry_double_bit_error``
     - the 1,200 frames of the NIC test dealt to the four ports, twice, with
       a double-bit error injected through ``ERR_INJECT`` into the action
       row of one exact entry of module 12 between the two runs
     - the entry's frames dropped as ECC on every port and no other frame,
       module 12's other packets unchanged on each output, every stateless
       module's packets the same in both runs and every module other than
       12 the same as a model run without the error, ``ECC_DOUBLE`` of
       module 12 alone, ``ECC_LOG`` equal to the model's and to the RAM
       numbers of :doc:`stage`, the interrupt and its clear
   * - ``drop_mode_around_reload``
     - the phases of the NIC test at 50 Gb/s on every port: every module's
       traffic, a burst of module 6's short frames, drop mode on with the
       reload of module 6 from L2 forwarding to IPv4 routing right behind
       it while its frames keep arriving, drop mode off, then its frames on
       the new program
     - the burst's frames still in the pipeline finishing on the old
       program, the module's frames in drop mode on every port counted as
       module reloading and shown by ``DROP_MODE_LO``, the new program
       rewriting packets, and every frame of the other modules equal to a
       model run of the same frames on the same ports without drop mode
       and reload
   * - ``parser_double_bit_error``
     - the phases of the NIC test with every module's frames dealt to the
       four ports: a clean run, a double-bit error in transition row 20 and
       then in state row 7 of module 2's parse program, then both rows
       written clean
     - every frame of module 2 dropped as ECC while a row is in error and
       none before or after, ``ECC_LOG`` equal to the model's and to the
       row numbers of :doc:`parser`, ``ECC_DOUBLE`` of module 2 alone, the
       interrupt and its clear, every other packet and counter against the
       model
   * - ``stateful_word_double_bit_error``
     - the phases of the NIC test on the four ports: a clean run, a
       double-bit error in word 2 of array 0 of module 17's flow counter,
       then the word written clean, with the counter's commands on words
       0, 2 and 5 among every module's frames
     - only the frames that run ALU 0 on that word dropped as ECC, the
       byte-only command on it still counting, ``ECC_LOG`` and
       ``ECC_DOUBLE`` of module 17 alone, no drop after the rewrite
   * - ``policers_at_line_rate``
     - the policers and frames of the NIC test, a packet bucket on module 3
       and a byte bucket on module 20 below their load, in periods of ten
       frames with frame ``k`` of period ``p`` on port ``(k + p) mod 4``,
       every module forwarded to output ``m mod 4``
     - 50 Gb/s offered on every port, each policed module's frames on
       every port, its admitted packets and bytes within the token-bucket
       bound of :doc:`verification`, every frame of the other modules
       delivered, every packet and counter against the model
   * - ``scrub_under_line_rate``
     - 60-byte frames of every module except the decapsulation tenants at
       50 Gb/s on every port, single-bit errors in four idle rows, and two
       scrub passes over rows 0 to 3 of every RAM class in stages 0 and 3
       started under the traffic
     - 200 Gb/s offered, start beats held for at most three cycles and
       ``tready`` never low inside a frame, first beat to ``o_enq_valid``
       equal to 109 for every delivered frame, every packet against the
       model, the four errors corrected and counted in their classes
   * - ``single_bit_errors_corrected``
     - the eleven single-bit errors of the NIC test in rows that no frame
       reads, one in each RAM class of stages 0 and 5 and two stateful
       words, the scrubber over rows 0 to 15 of those stages, and sparse
       frames of every module dealt to the four ports
     - every error corrected and counted once in its class within the
       first pass, none found again in the second, ``ECC_CORRECTED``,
       ``SCRUB_LAST`` and both interrupt causes, every packet against the
       model
   * - ``double_bit_error_flags_owner``
     - the six double-bit errors of the NIC test in idle rows owned by
       modules 0, 1, 3, 8, 24 and 32, and sparse frames of the modules
       other than 8 and 24 on the four ports, through several passes
     - ``ECC_DOUBLE`` of the rows' owners alone after the first pass and
       again after a clear, the counts per class, ``SCRUB_LAST`` naming an
       injected row, no frame dropped
   * - ``correction_races_configuration_write``
     - the 24 rounds of the NIC test on module 2's first action row, the
       scrub walk on that row alone, a single-bit error written, then new
       data written at an offset of -40 to -17 cycles from the next scrub
       read, and one frame of module 2 a round on the next port in turn
     - each packet carrying the data of the last write, the error counted
       from one offset on and in every later round, and in at least three
       rounds at or after the read
   * - ``scrub_slot_races_stateful_updates``
     - the 12 rounds of the NIC test: word 0 of module 17's counter written
       with a single-bit error after a pass end, then the counter's 60-byte
       frames on word 0 dealt to the four ports from before the word's
       scrub slot until after it
     - exactly one slot a round, a vector of module 17 in the cycle before
       it and as the next vector, at most four cycles after it, the same
       number of frames ahead of it every round, one correction a round,
       every returned count against the model. The four ports start a
       cycle apart at the same rate, so they miss their slots in the same
       round and the ingress sees four idle cycles in a row, where the NIC
       port leaves one
   * - ``full_reload``
     - the schedule of the NIC ``full_reload`` at 50 Gb/s on each port,
       module 2 in every fourth slot of every port with 60-byte frames and
       its queues held by a zero quantum on every output. Two runs from
       reset, starting on the same cycle after it, every module marking
       at egress, the second with the reload of module 2 (3,262 words,
       its egress program included) 1,000 cycles in, which restores
       module 2's quanta first because its commit and drop mode off wait
       until its old-bank packets have landed. The quanta are restored
       after each run
     - each other module's packets identical in both runs on each output
       and in the same order, module 2's packets on every port first on its old
       bank, then dropped as reloading, then on its new bank and never a
       mix, the first new-bank frame launched at most 150 cycles after the
       commit record is accepted, the 60-byte probes of module 5 at 109
       cycles in both runs, counters and the cell audit of both runs

You run them with ``pytest dv/switch_top``. The switch top is built once
into ``build/top_switch`` and each test runs in its own simulation, as for
the NIC build. The simulation runs at about 250 to 750 cycles per second
of one core, depending on the load on the machine, and each test spends
4,099 cycles in the init sweep after each reset. The figures of the latency, line rate and
backpressure tables below come from ``make test``, which runs these tests
and logs each figure as it is measured.

.. list-table:: Latency of a 64-byte frame (60 stream bytes), ``latency``
   :header-rows: 1

   * - port
     - first beat to ``o_enq_valid``, idle
     - under load
     - linked into its queue
     - first beat to last transmit beat, idle
   * - 0 to 3
     - 109
     - 109
     - 110
     - 181

The 181 cycles are 72 after ``o_enq_valid``, within the 76 that the egress
pipeline allows on the switch build, and a constant.

.. list-table:: Line rate, ``line_rate`` and ``line_rate_one_port``
   :header-rows: 1

   * - stream bytes
     - four ports, offered and delivered (Gb/s)
     - one port alone, offered and delivered (Gb/s)
   * - 60
     - 199.4
     - 67.2
   * - 61
     - 199.8
     - 68.0
   * - 124
     - 200.3
     - 118.4
   * - 125
     - 199.4
     - 119.2
   * - 128
     - 200.0
     - 121.6
   * - 129
     - 200.3
     - 61.2
   * - 252
     - 200.4
     - 110.4
   * - 256
     - 199.8
     - 112.0
   * - 257
     - 200.0
     - 74.9
   * - 1,496
     - 200.3
     - 101.3
   * - 9,212
     - 200.0
     - 102.6

Rates count the frame with its FCS, preamble and gap. With four ports every
port offered between 49.7 and 50.3 Gb/s, no frame was dropped and every
packet matched the model. The rates are taken between the first beats of
the first and last frames, so a short run can show slightly more or less
than 200 Gb/s where the schedule rounds start cycles. One port alone runs
at the rate of the port stage, which is above 50 Gb/s for every size.

.. list-table:: One output held, ``output_backpressure`` (output 2 held for 5,134 cycles)
   :header-rows: 1

   * - output
     - latency before the stall (cycles)
     - latency during the stall (cycles)
     - bytes sent of the bytes that arrived during the stall
   * - 0
     - 181 to 239
     - 181 to 239
     - 100.8%
   * - 1
     - 181 to 227
     - 181 to 233
     - 98.9%
   * - 2 (held)
     - 181 to 224
     - 2,782 to 5,324
     - 0
   * - 3
     - 181 to 218
     - 181 to 229
     - 99.6%

Both tables were measured on today's RTL, with the egress pipeline.

.. list-table:: Byte shares from the restore until the first queue runs empty, ``dwrr_per_output``
   :header-rows: 1

   * - output
     - weights
     - target shares
     - measured shares
     - deviation from the target
   * - 1
     - 1:2:4:8
     - 0.0667, 0.1333, 0.2667, 0.5333
     - 0.0664, 0.1334, 0.2668, 0.5334
     - -0.42%, +0.05%, +0.07%, +0.01%
   * - 3
     - 8:4:2:1
     - 0.5333, 0.2667, 0.1333, 0.0667
     - 0.5324, 0.2681, 0.1333, 0.0663
     - -0.18%, +0.53%, -0.03%, -0.60%

The DWRR run sends 5,400 frames of 60 to 128 bytes, and each module of
weight 1 delivers about 15,000 bytes in the measured part. Its quanta are
128 bytes per weight, the longest packet, so a share can differ from its
target by at most one quantum and one packet at either end of the part.
The run is shorter than the 20,000 mixed packets of the acceptance
target, which is measured on the NIC build, and its limit is the same 3%.

The figures of ``drop_reasons``, ``buffer_full``,
``jumbo_frames_on_four_ports``, ``cut_and_oversize_frames``,
``same_word_across_ports``, ``commit_mid_pipeline``, ``dwrr_per_output``, ``reserved_port_frames``,
``action_entry_double_bit_error``, ``drop_mode_around_reload``,
``policers_at_line_rate``, ``scrub_under_line_rate`` and ``full_reload``
come from single runs of each test with ``pytest dv/switch_top``, not
from a ``make test`` run.

.. list-table:: Buffer limits, ``buffer_full``
   :header-rows: 1

   * - point
     - reserved and held cells, block and model
     - answers
   * - after 7,800 frames of 60 bytes on four ports
     - 0 and 7,800
     - every frame admitted
   * - after 12 jumbo frames of 9,212 bytes on port 0
     - 0 and 8,161
     - 10 admitted, the last 2 refused as buffer full
   * - one frame of the module with alpha 1/16 and 3 cells held
     - 0 and 8,161
     - refused as buffer quota, and a frame of a new module admitted

.. list-table:: Jumbo frames on four ports, ``jumbo_frames_on_four_ports``
   :header-rows: 1

   * - point
     - reserved and held cells, block and model
     - answers
   * - after 7,600 frames of 60 bytes on four ports
     - 0 and 7,600
     - every frame admitted
   * - after four rounds of jumbo frames on every port
     - 0 and 8,187, no open answer
     - jumbo frames 4, 4, 1 and 0 admitted in rounds 0 to 3 and the other
       7 refused as buffer full. 263 of the 428 frames of 60 bytes
       admitted and 165 refused as buffer quota
   * - requests with a long frame of another port open
     - during the rounds
     - 15 jumbo frames, 8 admitted and 7 refused as buffer full. 177
       frames of 60 bytes below 400 unreserved free cells, 12 of them
       refused as buffer quota

The test took 56 s on a machine with a load average of about 13 on eight
cores. It was also run once with the monitor changed, for
that run only, to hand every frame to the model whole at its last word,
so that the model judged each long request after the short frames of
other ports that ended inside it. That run failed at the limit, where the
block held 8,187 cells and the model 8,185.

.. list-table:: Same word and commit, ``same_word_across_ports`` and ``commit_mid_pipeline``
   :header-rows: 1

   * - figure
     - measured
   * - updates of the counter word on consecutive cycles, all from two ports
     - 318 (461 counter packets checked)
   * - updates of the tracker words on consecutive cycles, all from two ports
     - 599 (602 tracker packets checked)
   * - commit record taken to the first new-bank frame at the ingress
     - 0 and 9 cycles for the two commits, with the last old-bank frames 14
       and 5 cycles before the commit
   * - wall time of each new test on a machine with a load average of
       about 37 on eight cores
     - 111 s (``drop_reasons``), 176 s (``buffer_full``), 74 s
       (``cut_and_oversize_frames``, on a lighter load), 215 s
       (``dwrr_per_output``), 177 s (``same_word_across_ports``), 174 s
       (``commit_mid_pipeline``). On a lightly loaded machine each took 37
       to 91 s, with the same figures

.. list-table:: NIC scenarios on the four ports, ``stateful_tb.py``, ``isolation_tb.py``, ``scrub_tb.py`` and ``reload_tb.py``
   :header-rows: 1

   * - test
     - measured
     - CPU time of the run
   * - ``segment_limit``
     - every limit case dropped or passed as on the NIC build, 215 of the
       600 back-to-back frames dropped as stateful range violations, as on
       the NIC build
     - 85 s
   * - ``shadow_swap``
     - 210, 407 and 126 hits on generations 0, 1 and 2 in order, each on
       its own bank. The two commits were taken 11 and 5 cycles after the
       last old-bank frame reached the ingress, and the first new-bank
       frames followed 3 and 2 cycles after the commits, with window frames
       on all four ports on both sides
     - 106 s
   * - ``stateful_write_among_updates``
     - the write taken in cycle 33,986, the first count after it on a frame
       that reached the ingress in cycle 34,000, module 29's counts 110,
       111, 112, then 0x10000001 onwards, module 30's counts 1 to 300
     - 82 s
   * - ``parser_double_bit_error``
     - 53 and 59 frames of module 2 dropped as ECC with the transition row
       and then also the state row in error, none before and none of 59
       after the rewrite, ``ECC_LOG`` 0xC2110A04 and then 0xC2100384
     - 109 s
   * - ``stateful_word_double_bit_error``
     - 22 of module 17's 53 frames dropped as ECC with the word in error,
       none of 64 before and of 53 after the rewrite, ``ECC_LOG``
       0xD14F0002 (RAM 0x4F, word 2, module 17)
     - 97 s
   * - ``single_bit_errors_corrected``
     - the eleven errors corrected within the first pass of 304 rows
       (13,698 cycles) and counted once in their classes, the second pass
       clean
     - 180 s
   * - ``double_bit_error_flags_owner``
     - ``ECC_DOUBLE`` 0x1_0100_010B (modules 0, 1, 3, 8, 24 and 32) after
       the first pass and again after the clear, uncorrectable counts of
       one pass or two per class, no frame dropped
     - 227 s
   * - ``correction_races_configuration_write``
     - the new data's header 217 to 240 cycles after the pass interrupt,
       the error counted in every round from 227 on and in none before, as
       on the NIC build, every packet carrying the last data written
     - 87 s
   * - ``scrub_slot_races_stateful_updates``
     - the slot 302 or 304 cycles after the pass interrupt with 84 frames
       of module 17 ahead of it in every round, the next frame 4 cycles
       after the slot, one correction in each of the 12 rounds
     - 144 s
   * - ``reserved_port_frames``
     - 29 reserved-port frames on each port (20 of each tenant and 16 of
       module 32) among 232 frames of other modules, every one dropped and
       counted, no register changed, 91 probe packets identical before and
       after
     - 76 and 87 s
   * - ``action_entry_double_bit_error``
     - 23, 18, 23 and 15 entry frames on ports 0 to 3, all 79 dropped as
       ECC and no other frame, ``ECC_LOG`` 0xCC65006C (RAM 0x65, row 108,
       module 12), 920 packets of the other modules equal to a run without
       the error
     - 84 and 117 s
   * - ``drop_mode_around_reload``
     - 10 frames of module 6 on the four ports still in the pipeline when
       drop mode was sent, 56 frames dropped and counted as module
       reloading (13, 5, 13 and 25 on ports 0 to 3), 52 of 88 frames
       rewritten by the new program, 1,591 frames of other modules equal to
       a run without the reload. The run on the NIC test's own sequence
       gave the same figures
     - 80 and 116 s
   * - ``policers_at_line_rate``
     - 3,000 frames at 50.0 Gb/s on each port, 75 of each policed module on
       every port. Module 3 admitted 174 packets (bound 170.8 to 174.8),
       module 20 admitted 138,000 bytes (bound 135,684 to 138,684), with at
       most 114 cycles between two checks of one module. Every frame of the
       other 31 modules delivered
     - 133 and 81 s
   * - ``scrub_under_line_rate``
     - 4,970 frames offered at 200.0 Gb/s (50.0 on each port) through two
       passes of 76 rows, the last one 2,986 cycles long, 109 cycles from
       first beat to ``o_enq_valid`` for all 4,437 delivered frames, start
       beats held for at most three cycles, the four errors corrected
     - 93 and 100 s
   * - ``full_reload``
     - 1,568 frames a run. The other modules' 1,024, 36, 26 and 38 packets
       on outputs 0 to 3 identical with and without the reload. Module 2
       sent 354 frames on the four ports, 48 left on the old bank, 163 were
       dropped as reloading and 143 left on the new bank. The first
       new-bank frame was launched 11 cycles after the commit record was
       accepted. The 39 probes of each run took 109 cycles
     - 130 and 169 s

The CPU times are the user time of each ``pytest`` run on the switch
build, measured with ``/usr/bin/time`` on a machine with a load average of
10 to 23 on eight cores. Each test from ``reserved_port_frames`` on, except
``drop_mode_around_reload``, ran twice, on two versions of the RTL that
differ in the admission request and the core's scrub checks, and gave the
same figures both times. A quiet machine can take less time. The peak
resident size of every run was 105 to 121 MB. The rows from
``segment_limit`` to ``scrub_slot_races_stateful_updates`` and the second
time of ``drop_mode_around_reload`` come from one run each on the coverage
build (``MNS_COVERAGE=1``), at a load average of about 12 to 30, with a
peak resident size of 144 to 174 MB.
