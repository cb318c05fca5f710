Match-action stage
==================

``mns_stage`` looks up one header vector per cycle in an exact table and a
ternary table, reads the action that the lookup selects and applies it to
the vector with one ALU per container. It never stalls, and every vector
leaves exactly ``STAGE_LATENCY`` (10) cycles after it arrives. Eight
stages are chained in ``mns_core``, each with its own ``STAGE_ID``. The
egress pipeline of :doc:`egress_pipeline` chains four more with
``EGRESS`` set and smaller tables. The row layouts of the stage's tables
are given in :doc:`rows/stage`.

Every per-module table is either an overlay, addressed by the packet's
module ID and bank bit, or a partition of a shared table, described by the
module's segment entry. The overlays are the key extractor, the key mask,
the segment entry and the VLIW rows. The exact buckets, stash, ternary
entries and action rows are partitioned.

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
     - module, bank and ``bypass``, ``T_AHEAD_STAGE`` (3) cycles before
       the vector
   * - ``i_hv``
     - ``hv_t``
     - header vector
   * - ``i_side``
     - ``hv_side_t``
     - sideband of the vector
   * - ``i_cfg``
     - ``cfg_wr_t``
     - configuration bus
   * - ``i_scrub``
     - ``scrub_req_t``
     - scrub bus request (see :doc:`units`, Scrub bus)
   * - ``o_scrub``
     - ``scrub_rsp_t``
     - scrub bus answer
   * - ``o_ahead``
     - ``ahead_t``
     - ``i_ahead`` delayed by 10 cycles, so three cycles before ``o_hv``
   * - ``o_hv``
     - ``hv_t``
     - vector, 10 cycles after ``i_hv``
   * - ``o_side``
     - ``hv_side_t``
     - sideband, 10 cycles after ``i_side``
   * - ``o_ecc``
     - ``ecc_ev_t``
     - one event per packet or scrub that saw an ECC error, with
       ``o_side``
   * - ``o_init_done``
     - ``logic``
     - the init sweep has finished

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``STAGE_ID``
     - 0
     - stage number, matched against the stage of configuration records,
       scrub requests and maintenance slots
   * - ``EGRESS``
     - 0
     - 1 makes an egress stage, which takes the egress records and scrub
       requests, sets bit 7 of its RAM numbers, handles ``bypass`` and
       does not write M3 and M4
   * - ``EXACT_BUCKETS``
     - 1,024
     - buckets in each of the two exact ways, a power of two
   * - ``STASH_ENTRIES``
     - 16
     - stash entries
   * - ``TERNARY_ENTRIES``
     - 256
     - ternary entries, a power of two
   * - ``STATEFUL_DEPTH``
     - 32,768
     - words in each stateful array

The defaults are the ingress sizes that ``mns_stage_pkg`` gives. Under
``MNS_LAYOUT_SMALL`` they are the reduced sizes of the package: 256
buckets of two slots, 2 stash entries, 4 ternary entries and 1,024
stateful words. No size may exceed its default, and ``EXACT_BUCKETS`` and
``TERNARY_ENTRIES`` must be powers of two. The stage stops elaboration
with an error otherwise. The egress stages use 256 buckets, 16 stash
entries, 64 ternary entries and 8,192 stateful words, and under
``MNS_LAYOUT_SMALL`` the smaller of these and the reduced sizes.

The widths that follow from the sizes are derived inside ``mns_stage``
and passed to its submodules as parameters. Package constants are never
changed per instance.

.. list-table::
   :header-rows: 1

   * - derived size
     - rule
     - default
     - egress
   * - hash and bucket index width
     - ``log2(EXACT_BUCKETS)``
     - 10
     - 8
   * - stash index width
     - ``log2(STASH_ENTRIES)``
     - 4
     - 4
   * - ternary index width
     - ``log2(TERNARY_ENTRIES)``
     - 8
     - 6
   * - action rows
     - ``2 * EXACT_BUCKETS * 4 + STASH_ENTRIES + TERNARY_ENTRIES``
     - 8,464
     - 2,128
   * - action row address width
     - ``ceil(log2(action rows))``
     - 14
     - 12
   * - stateful address width
     - ``log2(STATEFUL_DEPTH)``, kept at 15 (13 with ``EGRESS``) under
       ``MNS_LAYOUT_SMALL``. With ``EGRESS`` the 13 bits are the address
       width only, and the segment offsets are 10 bits
     - 15
     - 13
   * - segment entry
     - the fields below
     - 125 bits
     - 109 bits

The segment entry row follows the sizes. Each base field is as wide as an
index of its table and each count one bit wider, and each stateful offset
is ``log2(STATEFUL_DEPTH)`` bits wide with its range one bit wider. Under
``MNS_LAYOUT_SMALL`` an ingress stage keeps 15-bit stateful offsets, as
the package does, and an egress stage follows its reduced size.
:doc:`rows/stage` gives the ingress and the egress row. The stage widens
the row into its own segment fields, which are as wide as the default
sizes need, so the checks are the same at every size:

* The bucket number is computed one bit wider than a bucket index, from
  the low ``log2(EXACT_BUCKETS)`` bits of the H3 hashes. A bucket number
  of ``EXACT_BUCKETS`` or more drops the packet with ``DROP_PARTITION``.
* Stash and ternary ranges are compared on 5 and 9 bits, so an entry below
  the base is never in the range, and a range that runs past a smaller
  table matches no entry there.
* ``sfk_offset + index`` must lie below ``STATEFUL_DEPTH``.

The row numbers follow the sizes. Bucket way 1 starts at configuration
index ``EXACT_BUCKETS``, exact action rows are ``way * EXACT_BUCKETS * 4 +
bucket * 4 + slot``, the stash rows follow them and the ternary rows
follow the stash. A configuration record whose index is past the table is
ignored. The stage keeps only the low bits of a maintenance slot's
address, so the configuration controller must keep ``maint.addr`` below
``STATEFUL_DEPTH``.

At the default sizes the stage is the same hardware as before its sizes
became parameters, which was checked at the reduced sizes by elaborating
both versions with Yosys (``read_slang -D MNS_LAYOUT_SMALL
--keep-hierarchy``, ``hierarchy``, ``proc``) to the same ``stat`` for all
70 modules and the same width for every named signal and memory, and by
an equivalence check of the flattened designs (``equiv_make``,
``equiv_simple``, ``equiv_induct``) that proved all 84,435 ``$equiv``
cells in 6.5 minutes, with the RAM macros as black boxes. After
``EGRESS`` and the sized segment row were added, the stage with
``EGRESS`` clear was checked against the stage before them in the same
way (``read_slang -D MNS_LAYOUT_SMALL``, ``proc``, ``memory``,
``flatten``, then ``equiv_make``, ``equiv_simple`` and ``equiv_induct``),
with the ``egress`` bits of ``i_cfg`` and ``i_scrub`` held at zero and
``bypass`` left free. All 91,715 ``$equiv`` cells were proved in about two
minutes. Both checks were run by hand and have no make target.

Lookup
------

The key extractor row of the packet's module and bank selects two
containers of each width and a predicate. The predicate compares two words
of the vector, or a word and a constant, as unsigned 64-bit numbers. The
225-bit key is ANDed with the module's key mask, and the 6-bit module ID
is appended, so every lookup compares 231 bits and a module can never hit
another module's entry.

Exact match
~~~~~~~~~~~

The exact table has two ways of ``EXACT_BUCKETS`` (1,024) buckets with
four slots each. Each way hashes the 231-bit key with its own H3 function
to 10 bits (``log2(EXACT_BUCKETS)``), and the
bucket in way ``w`` is::

   bucket_w = exact_base + (hash_w AND (exact_count - 1))

computed on 11 bits, with base and count from the segment entry. Both
bucket rows are read and the eight slots are compared. The first hit in
the order way 0 slots 0 to 3, then way 1 slots 0 to 3 wins. A module whose
``exact_count`` is zero makes no bucket read. Placement of keys (cuckoo
moves, overflow into the stash) is done by the software that builds the
configuration image, and the stage only looks up.

Hash way ``w`` is the XOR of the rows of a 231 x 10 bit matrix selected by
the one bits of the key, where row ``r`` (key bit ``r``) is the low 10 bits
of the ``(r+1)``-th output of splitmix64 started from the way's seed.

.. list-table::
   :header-rows: 1

   * - way
     - seed
   * - 0
     - ``0x6D6E735F68335F30``
   * - 1
     - ``0x6D6E735F68335F31``

Splitmix64 adds ``0x9E3779B97F4A7C15`` to its state and returns the state
mixed by ``z ^= z >> 30; z *= 0xBF58476D1CE4E5B9; z ^= z >> 27; z *=
0x94D049BB133111EB; z ^= z >> 31``, all modulo 2\ :sup:`64`. The matrices
are kept in ``rtl/stage/mns_h3_pkg.sv``, which ``scripts/gen_h3.py``
writes. Run the script again after changing a seed, and you get the same
file for the same seeds.

Stash and ternary match
~~~~~~~~~~~~~~~~~~~~~~~

The ``STASH_ENTRIES`` (16) stash entries are compared in parallel with the
key like slots. The ``TERNARY_ENTRIES`` (256) ternary entries are compared
in ``mns_tcam``, with the module-ID bits
always compared, whatever the entry's mask. Before any priority is taken,
the stash hits are ANDed with the packet's stash range and the ternary
hits with its ternary range, both from the segment entry of the packet's
own module and bank. Entries of another bank's partition, such as a shadow
partition being loaded, are therefore never seen. The lowest index wins in
each table.

Result and action
~~~~~~~~~~~~~~~~~

An exact hit wins over a stash hit, and a stash hit over a ternary hit.
The winning entry selects its action row (see :doc:`rows/stage`), which
holds a 4-bit action index and 128 bits of action data. On a miss, the
module's ``default_action`` index is used with all-zero action data, and
no action row is read.

The action index selects one of the 16 VLIW rows of the packet's module
and bank. A row holds one instruction for each of the 47 writable words
(H0 to H15, W0 to W15, D0 to D7 and M1 to M7) and one for each stateful
ALU. Each ALU takes two operands through a crossbar from the containers of
its own width (M0 to M7 count as 32-bit containers), from a slice of the
action data, or from a 6-bit immediate. Every ALU reads the vector as it
arrived in the stage, and all results are written together. Writing a
container sets its bit in ``o_side.written``. M0 is read-only. In an
egress stage M3 and M4 (queueing delay and buffer usage) are read-only as
well, so an ALU instruction for them and a stateful return to ``dst`` 19
or 20 write nothing. The control requests in M1 (drop, pop, push, egress
port) are ordinary writes of M1, acted on by the deparser.

Pipeline
--------

Cycle 0 is the cycle in which the vector is on ``i_hv``. The vector is on
``o_hv`` in cycle 10.

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - -3
     - ``i_ahead`` registered
   * - -2
     - key extractor, key mask and segment rows read with the registered
       ``i_ahead``
   * - -1
     - ECC correction of the overlay rows
   * - 0
     - key extraction, predicate, mask, stateful address and range check
   * - 1
     - H3 hashes and bucket numbers, bucket rows read, stash compare,
       ternary search, range masks, stateful reads
   * - 2
     - bucket ECC correction, stash and ternary priority
   * - 3
     - slot compare, hit select, action row number
   * - 4
     - action row read
   * - 5
     - action ECC correction, action index and data
   * - 6
     - VLIW row read
   * - 7
     - VLIW ECC correction, stateful drop rule, operand crossbar
   * - 8
     - stateful ALUs with forwarding, container ALUs, vector update
   * - 9
     - stateful write-back, vector registered to the outputs

The vector and its sideband are registered in cycle 0 and wait in an
eight-row ``mns_ram_1r1w`` from cycle 1 to cycle 7, where the crossbar
reads them. The RAM is a macro, and the register keeps ``i_hv`` and
``i_side`` off its pins, as ``ahead_t`` is kept off the overlay pins (see
:doc:`pnr`, Ports and macros).

The stage takes a record on ``i_cfg`` only when its ``stage`` equals
``STAGE_ID`` and its ``egress`` bit equals ``EGRESS``. Egress records
carry the egress stage (0 to 3) in ``stage``. A record in cycle ``t`` is
registered in cycle ``t`` and written to its table in cycle ``t + 1``. A
read issued in cycle ``t + 2`` or later sees the new row, and a read
issued earlier sees the old one,
because every table RAM returns the old row when a row is read and written
in the same cycle. The table below gives the cycle of each read, relative
to the vector's arrival, so a packet arriving in cycle ``c`` sees a
record of cycle ``t`` if ``c + read cycle >= t + 2``.

.. list-table::
   :header-rows: 1

   * - table
     - read cycle
   * - key extractor, key mask, segment
     - -2
   * - stash, ternary, exact buckets
     - 1
   * - action rows
     - 4
   * - VLIW rows
     - 6

Software writes an action row before the match entry that points at it,
and a bucket row is written whole, so every entry write is atomic.

Drops and range checks
----------------------

A packet that arrives with ``drop`` set, or with ``valid`` clear, passes
unchanged. The stage makes no table read for it and reports no event. In
an egress stage a packet with ``bypass`` set passes the same way and is
never dropped, and its ``ahead_t``, which has ``bypass`` set too, reads
no overlay row. A packet dropped at the egress launch has ``bypass`` set
in its ``ahead_t`` and ``drop`` in its sideband, and passes as a dropped
packet. The assertion ``a_bypass_ahead`` fails on a sideband with
``bypass`` behind an ``ahead_t`` without it, and on an ``ahead_t`` with
``bypass`` ahead of a vector with neither ``bypass`` nor ``drop``. An
ingress stage ignores ``bypass``, which is zero there. A maintenance slot (``valid`` clear, ``maint.op`` not ``MAINT_NONE``) passes
with the same latency and acts on its stateful word as described below.

A stage drops a packet by setting ``drop`` and ``reason`` in its
sideband. It then makes no further table read for it and applies no
action, so a dropped vector passes unchanged. The first failing check
names the reason, in pipeline order:

.. list-table::
   :header-rows: 1

   * - cycle
     - check
     - reason
   * - 0
     - double-bit error in the key extractor, key mask or segment row
     - ``DROP_ECC``
   * - 2
     - either bucket number is ``EXACT_BUCKETS`` (1,024, at egress 256)
       or more (``exact_count`` not zero)
     - ``DROP_PARTITION``
   * - 3
     - double-bit error in either bucket row
     - ``DROP_ECC``
   * - 3
     - the winning stash or ternary index lies outside the packet's range
     - ``DROP_PARTITION``
   * - 5
     - double-bit error in the action row
     - ``DROP_ECC``
   * - 7
     - double-bit error in the VLIW row
     - ``DROP_ECC``
   * - 7
     - the VLIW row uses a stateful ALU whose address is out of range
     - ``DROP_STATEFUL_RANGE``
   * - 8
     - double-bit error in a stateful word that the VLIW row uses
     - ``DROP_ECC``

Bucket numbers always fall inside ``[exact_base, exact_base +
exact_count)`` by construction, so the bucket check catches a partition
that runs past the end of the table. The stash and ternary checks repeat
the range masks on the winning index to catch an upset in the mask
pipeline, and cannot fire otherwise. An action row is derived from a
checked bucket, stash or ternary index, so it always lies inside the
module's partition of the action RAM.

Stateful addresses
~~~~~~~~~~~~~~~~~~

The index for stateful ALU ``k`` is the word named by ``sfk_container``
in the segment entry. At cycle 0 it is checked: the index must be below
``sfk_range`` and ``sfk_offset + index`` below ``STATEFUL_DEPTH``
(32,768, at egress 8,192). The address is
``sfk_offset + index``. Only the VLIW instruction, read at cycle 7, tells
whether the stateful ALU runs, so the violation flag of each stateful ALU
travels with the packet to cycle 7. The packet is dropped with
``DROP_STATEFUL_RANGE`` only if its instruction uses that ALU (``op`` not
zero). A module whose ``sfk_range`` is zero therefore drops only the
packets whose instruction uses ALU ``k``. An out-of-range address is never
read or written. A double-bit error in a stateful word follows the same
rule: its flag is carried to cycle 8 and drops the packet with ``DROP_ECC``
only if the instruction uses that ALU and the forwarding window does not
supersede the word.

Stateful ALUs
-------------

Each of the two stateful ALUs owns an array of ``STATEFUL_DEPTH``
(32,768, at egress 8,192) words of 32 bits.
The word of a packet is read at cycle 1, updated at cycle 8 and written
back at cycle 9. The operations are below, with ``old`` the word as left
by every earlier packet and maintenance slot, ``operand`` the 32-bit
operand chosen by the instruction from the vector as it arrived in the
stage, and all comparisons unsigned.

.. list-table::
   :header-rows: 1

   * - ``op``
     - operation
     - new word
   * - 1
     - add
     - ``old + operand``, wrapping
   * - 2
     - saturating add
     - ``old + operand``, or ``0xFFFFFFFF`` on overflow
   * - 3
     - min
     - the smaller of ``old`` and ``operand``
   * - 4
     - max
     - the larger of ``old`` and ``operand``
   * - 5
     - conditional write
     - ``operand`` if the packet's predicate is true, else ``old``
   * - 6, 7
     - read
     - ``old``, and the word is not written

The predicate of a conditional write is the one that the key extractor
row of the packet's module and bank computes for key bit 224 (see
:doc:`rows/stage`), taken before the key mask. A mask that clears bit 224
therefore changes the lookup but not the conditional write. A read never
writes its word, so a single-bit error that it corrects stays in the array
until a scrub or a write replaces the word.

With ``dst_en`` set, the instruction returns ``old``, or the new word with
``return_new``, to the 32-bit word named by ``dst``. For a read both are
``old``. This write lands after the container ALUs, so it wins over an ALU
that writes the same word, and ALU 1 wins over ALU 0. A packet that is
dropped in the stage, at cycle 8 included, writes neither stateful word
and returns nothing.

Between a word's read and its own write-back, up to eight older slots may
write the same word. The ALU therefore keeps the addresses and values of
the write-backs of the last eight cycles, including the one in progress,
and takes the youngest one that matches in place of the RAM word. Stateful
results are thus those of sequential execution in arrival order, also for
the same word updated in consecutive cycles.

Maintenance slots
~~~~~~~~~~~~~~~~~

A maintenance slot acts on the array ``maint.alu`` of the stage
``maint.stage`` at the same cycles as a packet, so it is ordered with
packets and enters the forwarding window. ``MAINT_WRITE`` writes
``maint.data`` to word ``maint.addr`` at cycle 9, with the check bits
flipped as ``maint.inject_single`` and ``maint.inject_double`` ask.
``MAINT_SCRUB`` reads the word at cycle 1. If the word was not superseded
by the window and has a single-bit error, the corrected word is written
back unchanged at cycle 9. A scrub reports its error in ``o_ecc`` with
``module_valid`` clear. Other stages pass the slot on unchanged. The
stage keeps only the low stateful address bits of ``maint.addr`` (13 at
egress). An egress stage gets its slots from the egress launch, with
``maint.stage`` 0 to 3, in the same sideband field.

ECC
---

Every table RAM (key extractor, key mask, segment, both bucket ways, action
rows and VLIW rows) and both stateful arrays store SECDED code words from
``mns_secded_enc``. A
single-bit error is corrected on the read and reported. A double-bit error
drops the packet with ``DROP_ECC`` and is reported with the packet's
module. The stash (16 entries) and the ternary entries are held in flops
and carry no check bits. A record with ``inject_single`` or
``inject_double`` flips bit 0, or bits 0 and 1, of the code word it
writes. These bits are ignored for the stash and ternary entries.

Each table RAM is an ``mns_ecc_ram``. A scrub request on ``i_scrub`` whose
``stage`` equals ``STAGE_ID`` and whose ``egress`` bit equals ``EGRESS``
is registered, read in the first cycle in which no packet reads
that RAM, and answered on ``o_scrub`` two cycles after the read. A
corrected row is written back as :doc:`units` (Scrub bus) describes.
Stateful words are scrubbed through maintenance slots instead.

A packet or scrub gets one ``o_ecc`` event, driven in the cycle its
vector leaves the stage. ``single_bit`` is set if any of its reads was corrected and
``double_bit`` if any had a double-bit error. ``ram`` and ``row`` name the
first read with a double-bit error, or without one the first corrected
read, in the order key extractor, key mask, segment, bucket way 0, bucket
way 1, action row, VLIW row, stateful array 0, stateful array 1.
``module_valid`` is set and ``module_id`` is the packet's module. A
stateful word counts only when the packet's instruction uses that ALU and
the word was not superseded by the forwarding window. In a cycle without an event, ``o_ecc`` is zero.
Because the event is per packet, a packet that sees corrected errors in
two RAMs is counted once.

.. list-table:: RAM numbers
   :header-rows: 1

   * - ``ram``
     - RAM
     - ``row``
   * - ``0x40 + 8 * STAGE_ID + 0``
     - key extractor
     - ``module * 2 + bank``
   * - ``0x40 + 8 * STAGE_ID + 1``
     - key mask
     - ``module * 2 + bank``
   * - ``0x40 + 8 * STAGE_ID + 2``
     - segment
     - ``module * 2 + bank``
   * - ``0x40 + 8 * STAGE_ID + 3``
     - bucket way 0
     - bucket
   * - ``0x40 + 8 * STAGE_ID + 4``
     - bucket way 1
     - bucket
   * - ``0x40 + 8 * STAGE_ID + 5``
     - action rows
     - action row
   * - ``0x40 + 8 * STAGE_ID + 6``
     - VLIW rows
     - ``(module * 2 + bank) * 16 + action index``
   * - ``0x40 + 8 * STAGE_ID + 7``
     - stateful words
     - ``alu * 2^w + address`` with ``w`` the stateful address width,
       so ``alu * 32768 + address`` at the default sizes and ``alu *
       8192 + address`` in an egress stage

An egress stage sets bit 7 of every number, so its RAMs are ``0xC0 + 8 *
STAGE_ID + k``. Its rows are numbered as above with the egress sizes, and
its stateful rows are ``alu * 8192 + address`` also under
``MNS_LAYOUT_SMALL``.

Reset and init sweep
--------------------

Reset clears the control pipeline and the stash and ternary valid bits,
so no vector, maintenance slot, ahead or event leaves the stage in the
cycles after reset. This holds for a reset of a single cycle too, and the
assertion ``a_no_slot_after_reset`` fails otherwise.
The contents of the table RAMs and stateful arrays are not reset. When
reset is released, every table RAM and both stateful arrays write zero
data with valid check bits to each of their own rows, all starting
together. The action RAM and the stateful arrays write one row of each of
their 128-row macro tiles per cycle and finish after 128 cycles (see
``mns_ecc_ram`` in :doc:`units`). The other RAMs write one row per cycle,
and the VLIW RAM takes longest, at 1,056 cycles, in an egress stage too.
The stage testbench waits 1,058 cycles from the release of reset for
``o_init_done`` in both modes. ``o_init_done`` rises in
the cycle after the last one finishes, because the stage registers the AND
of the RAMs' own init flags. The stage must
see no vector and no configuration record for its stage before
``o_init_done``.
A zeroed table gives every module a segment entry with no partitions and
default action 0, and all-zero VLIW rows, which write nothing, so an
unconfigured module's packets pass unchanged.

Timing
------

The stage is timed against 2,500 ps (400 MHz) at the ASAP7 slow corner
before placement. You repeat the measurement with ``make stage-timing`` or
``make synth SYNTH_UNITS=stage``. Both run ``syn/unit_timing.sh`` on the
full-size stage (``STAGE_ID`` 0, RAMs as fakeregfile macros) and fail
when the worst slack is negative. The script synthesizes with ``syn/synth_buffered.tcl`` (Yosys with the slang
frontend, ABC mapping to the RVT slow-corner cells against a 2,500 ps
target with a driving cell and load, so fanout is buffered), then
``syn/unit_timing.tcl`` buffers the netlist again with OpenROAD
``repair_design -pre_placement`` and reports the worst paths with OpenSTA.
The second buffering pass is needed because ABC sees a net that drives
macro pins as one gate load. A bucket address, for example, drives 120
register file tiles from one gate, and before that pass the stage reads
-27.5 ns of slack.

The container ALUs add on a Kogge-Stone carry tree, six levels deep at 64
bits, in ``mns_stage_alu``, one vector expression per level. Its group
generate nets carry the Yosys ``keep`` attribute. Without it, ABC's area
recovery maps the carries back into a chain, because ABC rates the chain
inside its 2,500 ps target, and the chain misses the clock after
buffering. The carry-select adder on two 32-bit halves that came before
the tree was mapped that way: an earlier run on older RTL read +88 ps, and
the run in the table below missed the clock by 13.3 ps. The tree was
checked equal to the carry-select adder at 16, 32 and 64 bits with a Yosys
SAT miter (``miter -equiv`` and ``sat -prove-asserts``), run by hand.

The table below gives the last whole-stage run of ``make synth
SYNTH_UNITS=stage``, on the RTL with the carry-select adder. Its ten worst
endpoints were all D ALU results, from -13.3 to +71.8 ps, so no 32-bit or
16-bit ALU and no stateful ALU path came within 71.8 ps of the clock. The
whole stage has not been timed again with the carry tree, because a run
takes about 40 minutes and 4 GB and it could not finish on the shared
machine. The change is measured on the ALU array alone, in the block table
further below.

.. list-table::
   :header-rows: 1

   * - result
     - value
   * - worst setup slack
     - -13.3 ps, total -13.3 ps
   * - before buffering
     - -12,963.4 ps
   * - worst path
     - D4 operation register (``operands[2704]``) through the subtract
       inversion, the low-half carry chain and an incrementer on the high
       half, to bit 63 of D4 in the cycle 8 vector register
       (``hv_result[1087]``)
   * - cells
     - 895,375 after synthesis (424,527 um2), plus 141,006 buffers
   * - run time and memory
     - 37.9 minutes in all, 4.1 GB peak

The figure includes every path of the stage, the macros' library timing
(clock to output and setup) and the port budgets of
``syn/orfs/constraints.sdc`` (600 ps in and out). It leaves out
placement, wire delay (no wire load model is applied), the clock tree (the
clock is ideal), the reset net (a false path, because it is buffered at
placement), hold and the fast corner. The macros are black boxes.

The stage with its sizes as parameters and the ``bypass`` handling was
run again with ``make synth SYNTH_UNITS=stage`` on ``b4e5406``. It meets
the clock by +220.6 ps (-17,967.7 ps before buffering), with 921,364
cells after synthesis plus 155,042 buffers, in 32.9 minutes at 4.3 GB.
Its worst path runs from the row select register of the VLIW RAM
(``u_vliw.u_ram.u_ram.g_macro.rd_row_r``) through the tile read mux and
the SECDED correction to the operand register. You time the stage with
``EGRESS`` set and the egress sizes, as ``mns_core`` instantiates it,
with ``make unit-timing UNIT=stage_egress``.

The blocks were also timed alone with the same script (``TOPS`` set to
the block's module). A block alone gets 600 ps at each port, while inside
the stage the same signal starts or ends at a register, so a failing path
through a port does not fail in the stage. The ALU array row is from the
carry tree as it is now, and the other blocks were not run again. With
the carry-select adder the array read -468.9 ps, on a path from a D
operation port through the 64-bit add. The tree adds 11,374 cells (54,815
to 66,189) and 961 um2 to the array.

.. list-table::
   :header-rows: 1

   * - block
     - worst slack
     - worst path
   * - ``mns_stage_alu_array``
     - +950.6 ps
     - operand port through the carry tree to the vector register
   * - ``mns_stage_exact``
     - +656 ps
     - register to register
   * - ``mns_stage_ternary``
     - +1,170 ps
     - key port to the TCAM hit register
   * - ``mns_stage_stateful``
     - -183 ps
     - operand port to the new value port, +563 ps register to register
   * - ``mns_stage_crossbar``
     - +1,343 ps
     - stateful operand select port to the operand register
   * - ``mns_stage_vliw``
     - +234 ps
     - row select register to the instruction port

Verification
------------

Partition assertions
~~~~~~~~~~~~~~~~~~~~

``mns_stage`` keeps a simulation copy of the segment table, written by the
same row writes as the segment RAM and read with the registered
``i_ahead`` like the overlay, and checks each packet's table accesses against the copy of its
own module and bank. The assertions are built into every Verilator run
with ``--assert``, so they run in the unit tests and in every top-level
test.

.. list-table::
   :header-rows: 1

   * - assertion
     - fails when
   * - ``a_bucket_read_live``
     - a bucket row is read without a live packet in cycle 1
   * - ``a_bucket_partition``
     - a bucket row outside ``[exact_base, exact_base + exact_count)`` is
       read and the packet is not dropped with ``DROP_PARTITION`` in cycle 2
   * - ``a_index_partition``
     - a stash or ternary hit lies outside the module's range and the
       packet is not dropped in cycle 3, with ``DROP_PARTITION`` or by a
       bucket ``DROP_ECC`` of the same cycle
   * - ``a_action_partition``
     - an action row outside the rows of the module's buckets, stash range
       and ternary range is read
   * - ``a_outside_no_action_read``, ``a_outside_no_vliw_read``,
       ``a_outside_no_update``, ``a_outside_no_stateful_write``
     - a packet that made one of the accesses above still reads an action
       or VLIW row, applies an action, returns a stateful value, writes a
       stateful word or leaves without ``drop``
   * - ``a_stateful_read_partition``, ``a_stateful_write_partition``
     - a packet reads or writes a stateful word outside ``[sfk_offset,
       sfk_offset + sfk_range)``

Each assertion was run once against a copy of the RTL with a planted
fault and failed in the stage testbench: a bucket read for a packet that
arrived dropped, a bucket number without the count mask, stash and
ternary hits without the range mask and without the drop, a ternary hit
mapped to a stash action row, an action row read after a partition drop,
and, with bucket rows read past the table end, a lost drop, an action
applied and a stateful word written after the drop. A stateful range check
that lets the index equal the range, and a write-back redirected one word
past the range, failed the stateful assertions. A stash hit outside the
range that the stage drops with ``DROP_PARTITION`` fails none of them.

Testbench
~~~~~~~~~

The stage has its own cocotb testbench in ``dv/stage``, which you run with
``pytest dv/stage``. It checks every output cycle (``o_ahead``, ``o_hv``,
``o_side`` and ``o_ecc``) against a Python model of the stage,
``dv/stage/stage_model.py``, which is written from this page and
:doc:`rows/stage`. The model's functions for the key, the H3 hashes, the
lookup and the action are meant to be reused by the top-level reference
model. Every test uses a fixed seed. The model is sized and set to its
mode from the parameters of the build. Three builds run the tests:

.. list-table::
   :header-rows: 1

   * - pytest test
     - build
     - tests
   * - ``test_stage``
     - default sizes, ``STAGE_ID`` 3
     - all
   * - ``test_stage_egress_sizes``
     - egress sizes, ``EGRESS`` clear
     - ``random_traffic``, ``partitions``, ``segment_fields``
   * - ``test_stage_egress``
     - egress sizes, ``EGRESS`` set, ``STAGE_ID`` 2
     - ``random_traffic``, ``partitions``, ``ecc_errors``,
       ``reset_in_traffic``, ``one_cycle_reset_in_traffic``, ``stateful``,
       ``segment_fields``, ``pipeline_select``, ``bypass``, ``read_only_m``

The other tests hold entries at indices that the egress tables do not
have. ``dv/stage/stage_scrub_tb.py`` runs on its own build at the default
sizes (``test_stage_scrub``) and on one in egress mode
(``test_stage_scrub_egress``). ``pytest -n 2 dv/stage`` ran in 22
seconds with every Verilator object in the compiler cache. Without the
cache one build (``test_stage_scrub_egress``) took 27 seconds of CPU
time.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``random_traffic``
     - four modules with random key extractors, masks, entries and VLIW
       rows, 2,500 vectors back to back with idle cycles, ahead-only
       cycles, maintenance slots, vectors already dropped and records for
       other stages
   * - ``precedence``
     - way 0 over way 1 over stash over the lower and then the higher
       ternary index over the default action, with another module's
       entries at lower indices
   * - ``module_id_compare``
     - modules 0, 31 and 32 share their bank's one-bucket exact partition,
       stash range and ternary range with every module whose ID differs
       from theirs in one bit, so each ID bit is set and cleared against
       the packet's. Those modules' entries hold the packet's key bits and
       take the lowest slots and indices, with one ternary entry of each
       masking every key bit off. The packet's own ternary, stash and
       exact entries are added in turn, then the buckets and the stash are
       cleared. The packet hits only its own module's entries and misses
       while it has none, and the other modules' packets hit their own
   * - ``partitions``
     - a bucket range that runs past the last bucket with a stateful add
       that only the kept packets make, stateful indices on and around the
       range and the array end (8,192 at the egress sizes), and a stateful
       range of zero with and without an instruction that uses the ALU. At
       the egress sizes also a base on the last bucket with a count of two
   * - ``shadow_swap``
     - stash and ternary entries loaded into a shadow range under traffic
       on the active bank and then flipped, with the shadow range below
       and then above the active one. No packet of the module is dropped
       or sees the other bank's entries
   * - ``ecc_errors``
     - injected single and double errors on bucket, action, VLIW, key
       mask and segment rows
   * - ``cfg_race``
     - a bucket row, an action row and a stash entry written in the cycles
       around the lookups that read them, checked against the read cycles
       above
   * - ``stateful``
     - every stateful operation returning the old and the new word (both
       read codes, and at egress a return to M3 that writes nothing), a
       counter updated in 20 consecutive cycles, the same word updated
       around a maintenance write and a scrub in consecutive cycles,
       random same-word traffic with maintenance writes and
       scrubs, single, double and superseded double errors, a read that
       leaves its corrected error in place, and a scrub that follows a
       packet's add
   * - ``reset_in_traffic``
     - reset with vectors in flight, no output after it, a new sweep, and
       configuration and traffic from the first cycle after the sweep
   * - ``one_cycle_reset_in_traffic``
     - a reset of one cycle while maintenance writes for the next stage
       fill the pipeline, no vector or maintenance slot after it, a new
       sweep, and traffic after the sweep
   * - ``segment_fields``
     - the width of the segment entry (125 or 109 bits), and a module whose
       partitions end at the last bucket, stash entry, ternary entry and
       stateful word, with stash and ternary entries on both sides of its
       range edges and stateful indices at and past both ranges
   * - ``pipeline_select``
     - a module's overlay rows, two VLIW rows, a stash, a ternary and an
       action row and 16 bucket rows written again with the other
       pipeline's ``egress`` bit, and again for another stage, before
       traffic that would show any of them
   * - ``bypass``
     - packets with ``bypass`` set, and with ``bypass`` and ``drop`` set as
       after a drop at the egress launch, among packets of modules with a
       double-bit error in the segment row, a stateful range of zero,
       buckets past the table and a stateful counter. At egress they pass
       unchanged with no event and do not count, and an ingress stage
       processes them as any packet. The RAM number of the segment row
       is checked against ``0x40 + 8 * STAGE_ID + 2``, at egress ``0xC0 +
       8 * STAGE_ID + 2``
   * - ``read_only_m``
     - ALU instructions and stateful returns for every M word. At egress
       M3 and M4 keep their values and M1, M5 and M7 change
