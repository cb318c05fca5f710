# Minas-RMT

Minas-RMT is a multi-tenant match-action pipeline for a 200 Gb/s SmartNIC.
It serves 32 tenant modules and an operator module (module 32) with eight
match-action stages, a 192-byte header vector per cycle at 400 MHz, exact,
ternary and stateful tables partitioned per module, overlay tables indexed
by module ID and bank, and hitless per-module reconfiguration through a
dedicated management stream. One core (`mns_core`) is shipped in two
builds: `mns_nic_top` (one 1,024-bit MAC stream in, one 1,024-bit host
stream out with credits) and `mns_switch_top` (four 256-bit ports each way).

This is release 1.0 with the first feature after it, the egress
match-action pipeline (`doc/egress_pipeline.rst`), built into both builds:
a second parse, four egress stages and a deparser after the queues, with a
landing buffer in front of the outputs. Release 1.0 has every feature of
the specification, listed below with the tests that show each one. The
known issues at the end list the targets that it misses and the checks
that were not run, with the reason for each.

```
             +---------+   window    +--------+   +---------+     +---------+   +----------+
 rx ports -->| ingress |------------>| parser |-->| stage 0 |-...-| stage 7 |-->| deparser |
             | classify|  ahead ID   +--------+   +---------+     +---------+   +----------+
             | police  |                 |  header cache (raw window, parse record)  |   |
             | admit   |                 +-------------------------------------------+   |
             +---------+                                                                 | header
                  | payload words                                                        v
                  v                +--------------------------------------------------------+
             +---------------------| buffer: 4 banks x 2,048 cells of 256 B, free lists,    |
             |                     | payload writer, header writer, reader, release, quotas |
             |                     +--------------------------------------------------------+
             |                                     | descriptors          ^ cell reads
             v                                     v                      |
 mgmt stream --> cfg decoder --> configuration bus to every table    +--------+
 AXI4-Lite  <--> registers, counters, interrupts, scrubber           | egress |--> tx ports
                                                                     +--------+
```

The documentation is in `doc/` (reStructuredText). Start with
`doc/interface.rst` for the ports, the management record format, the
resources and the rules where requests meet, `doc/registers.rst` for the
AXI4-Lite map, and `doc/units.rst` for the signals between units. The C
register header is `sw/mns_regs.h`.

## Layout

| folder | content |
|---|---|
| `rtl/` | SystemVerilog, one folder per unit, `nic.f` and `switch.f` list each build |
| `dv/` | cocotb tests per unit, the reference model (`dv/model`), NIC top-level tests (`dv/top`), switch top-level tests (`dv/switch_top`), formal checkers and proofs (`dv/formal`), cover points bound in for coverage builds (`dv/cover`), the netlist reset check and netlist top-level test with its unit wrappers (`dv/netlist`), the mutant table and its CI tests |
| `doc/` | user guide and specification |
| `syn/` | Yosys elaboration and synthesis scripts, timing scripts, OpenROAD flow configuration |
| `sw/` | register header |
| `scripts/` | mutant draw and run, H3 constant table generator, profile of the Verilated NIC top |

## Running

The test command is `bash .ci/run`. It installs what is missing and
builds the Python virtual environment (`make venv`). It then starts `make
formal`, `make lint` and `make elab` in the background, builds the tops
with `make tops` and runs `make test`, which also runs the CI mutants,
while those checks finish. Once the checks are done it prints their log
and runs `make coverage-report`. Every job count is taken from the cores
that the run may use (`nproc`, so `taskset` limits the whole run). With
`MNS_COVERAGE=1` set for the whole run, every unit and top is built once
with coverage counters and every test writes its counter file, and the
mutants build without counters. It prints the elapsed time of each step.

| target | what it runs |
|---|---|
| `make lint` | Verible's format check on every RTL file, Verilator `-Wall` and slang on each build's top, at full size and at the reduced sizes of `MNS_LAYOUT_SMALL` (builds `nic_small` and `switch_small`), waivers in `rtl/lint_waivers.vlt` |
| `make elab` | Yosys with `read_slang` on each build, at full and reduced sizes, failing on latches, loops, undriven or multiply driven nets |
| `make tops` | one Verilator build of each top, and of each top at the reduced sizes without coverage counters, shared by all of its tests. The full-size tops are built first, two builds at a time with half the cores each |
| `make test` | every unit and top-level test with pytest and cocotb on Verilator, long runs first, and the CI mutants (`dv/test_mutants.py`) |
| `make formal` | SymbiYosys proofs and bounded checks at reduced sizes (`dv/formal`) |
| `make mutants` | every live row of `dv/mutants.tsv`, each on a copy of `rtl/` against the one test that catches it, recording rows that no longer build or whose line is gone |
| `make mutant-proofs` | the equivalence proofs of the two waived mutants, M012 and M112, each on a copy of its module (about 5 minutes, outside CI) |
| `make coverage` | every test except the mutants on coverage builds (`MNS_COVERAGE=1`), then the report |
| `make coverage-report` | merges the counter files of the tests, writes `build/coverage/report` and fails below 90% of lines or branches, on an exclusion without a reason, a stale or unreadable counter file, or a cover point missed that `dv/cover/known_misses.txt` does not list |
| `make unit-timing UNIT=...` | one unit at full size, Yosys and OpenROAD pre-placement buffering, OpenSTA at the slow corner (outside CI). `UNIT=core` joins the interface logic of every unit to time the paths between units. A unit whose instance takes other parameters in the switch build is also timed with them under its name with `_switch` (for example `UNIT=egress_switch` or `UNIT=core_switch`) |
| `make synth` | every unit at full size and the paths between units, one after the other through `make unit-timing` and `make parser-timing`, then one table of cells, area, worst slack, critical path, run time and peak memory read from their result files, failing on a missing or unparsed result or a negative slack (outside CI). `SYNTH_UNITS` picks the units to run again |
| `make model-profile` | the NIC top built with Verilator's `--prof-cfuncs` and `top_tb.random_traffic` sampled with perf, its model time charged to RTL modules, lines and Verilator functions, then `top_tb.latency` split into phases by CPU seconds and cycles (`scripts/model_profile.py`, outside CI) |
| `make model-speed` | the reference model alone on 20,000 frames of the tenant set, five passes, their CPU time and a digest of every outcome and counter, which must not change between commits (`MODEL_SPEED_ARGS="--launch"` also launches every packet at egress with every enable clear, outside CI) |
| `make soak SEEDS="11 12 13"` | the random-traffic, host backpressure and reset-under-traffic tests of both builds once per seed (`MNS_SEED`), one line per run with seed, test, outcome and packets checked, failing if any run fails (outside CI) |
| `make reset-probe` | resets of 1 to 3 cycles placed in 14 activities of both tops at the full and the reduced sizes, the readies, registers, counters, interrupt, cell audit and traffic checked after each, `PROBE_BUILD=nic` (or `switch`, `nic_small`, `switch_small`) for one build, failing if any placement fails (outside CI) |
| `make synth TOP=... FLIST=...` | one block, Yosys synthesis to ASAP7 and OpenSTA at the slow corner (outside CI) |
| `make pnr DESIGN=... FLIST=...` | the OpenROAD flow on one block, `PNR_SMALL=1` at reduced sizes, `PNR_TARGET=synth` to stop after synthesis (outside CI) |
| `make pnr-report DESIGN=...` | the figures of a routed block from its flow reports: unrouted nets, router DRC count, worst setup and hold slack at the slow (WC) and fast (BC) corners with extracted parasitics, cells, area and utilization, failing on a missing report, a missing or unparsed slack, or a missed target. `PNR_TARGET=grt` reads a block stopped after global routing, with wires estimated from its routing guides (outside CI) |
| `make netlist-test UNIT=... [SMALL=1]` | the NIC top with one unit's full-size netlist from `make synth` in place of its RTL, flattened to gates by Yosys with the ASAP7 Liberty functions and the project's macro models, under 300 frames of `top_tb`'s random traffic. With `SMALL=1` the unit is synthesized at the reduced sizes by the flow's synthesis step and runs in the reduced NIC top under the reduced-size traffic (outside CI) |
| `make macro-inputs` | every unit of both builds at full and reduced sizes read by Yosys with the RAM macros as black boxes, failing if an input other than the clock reaches a macro input pin without a flop (outside CI) |
| `make netlist-reset DESIGN=...` | the block's synthesized netlist from `make pnr` started from X in Icarus with its testbench in `dv/netlist`, failing if a control output is unknown after reset, and with `NO_RESET=1` a copy of the testbench that never asserts reset, failing if the check then passes (outside CI) |

A top-level testbench module marks a test that fails on a listed design or
testbench fault in its `KNOWN_FAILURES` dict. Such a test still runs and
is reported as an expected failure, so it does not fail CI.

## Features

Each row below is a feature of the specification with the tests that show
it. A test is named by its testbench file and its cocotb test (for example
`dv/top/stateful_tb.py::shadow_swap`), a model test by its pytest name, and
a proof by its SymbiYosys file and task (for example
`dv/formal/overlay_bank.sby::stage`). Every test named here runs under
`make test` and every proof under `make formal`. The cocotb tests of a unit
run together in one simulation of its pytest test (`pytest dv/stage`), and
you run one top-level test with `pytest dv/top -k stateful_tb.shadow_swap`.
Every top-level simulation ends with the cell audit and compares every
packet and counter with the reference model.

### Isolation

| feature | shown by |
|---|---|
| module ID sent ahead of the header vector (`T_AHEAD`, 2 cycles, into the parser and `T_AHEAD_STAGE`, 3 cycles, into each stage and the deparser, which register it first), so that every overlay read overlaps the vector's transfer | `dv/formal/overlay_bank.sby::ingress`, `dv/formal/overlay_bank.sby::parser`, `dv/formal/overlay_bank.sby::stage`, `dv/formal/overlay_bank.sby::deparser`, `dv/ingress/ingress_tb.py::maintenance_slots` |
| parser, key extractor, key mask, VLIW, segment and deparser tables indexed by module ID and bank | `dv/top/stateful_tb.py::commit_mid_pipeline` (every overlay of one module's other bank written and used), `dv/parser/parser_tb.py::bank_update_under_traffic`, `dv/formal/overlay_bank.sby::parser`, `dv/formal/overlay_bank.sby::stage`, `dv/formal/overlay_bank.sby::deparser` |
| module ID in every match key, compared in every exact slot, stash entry and ternary entry whatever the entry's mask | `dv/stage/stage_tb.py::module_id_compare`, `dv/stage/stage_tb.py::precedence`, `dv/stage/stage_tb.py::random_traffic` |
| every table index and stateful address range-checked against the module's partition, a violation dropped as `DROP_PARTITION` or `DROP_STATEFUL_RANGE`, partition assertions on every bucket, stash, ternary, action and stateful access | `dv/stage/stage_tb.py::partitions`, `dv/top/stateful_tb.py::segment_limit`, `dv/top/top_tb.py::drop_reasons`, `dv/model/test_model.py::test_pipeline_drop_reasons` |
| header vector zeroed for every packet, window bytes past the frame end zero | `dv/ingress/ingress_tb.py::window_zeroing`, `dv/parser/parser_tb.py::short_frame_after_long` |

### Line rate

| feature | shown by |
|---|---|
| one header vector per cycle without a stall, frames of 64 to 9,216 bytes at 200 Gb/s with all 33 modules active | `dv/top/top_tb.py::line_rate`, `dv/switch_top/switch_tb.py::line_rate`, `dv/ingress/ingress_tb.py::back_to_back_minimum_frames`, `dv/stage/stage_tb.py::random_traffic` |
| one 400 MHz clock (`i_clk`) for the pipeline, its streams and the AXI4-Lite port | no test. The units and the paths between them are timed at 2,500 ps before placement (`make unit-timing`, `make parser-timing`), with the parameters of the NIC build and, for the units whose parameters differ, of the switch build, and the NIC port stage after routing (`make pnr`), as listed under Measured results and Place and route. The switch port stage has no timing run before placement |

### Performance isolation

| feature | shown by |
|---|---|
| packet-rate and bit-rate token buckets per module at ingress | `dv/ingress/ingress_tb.py::drop_reasons`, `dv/top/isolation_tb.py::policers_at_line_rate`, `dv/top/isolation_tb.py::jumbo_bit_rate_policer`, `dv/switch_top/isolation_tb.py::policers_at_line_rate`, `dv/model/test_model.py::test_policer_fractional_rate` |
| buffer admission with a static cell quota and a dynamic threshold per module, so that everything admitted is enqueued and the pipeline never waits on egress | `dv/buffer/buffer_tb.py::admission_at_the_limit`, `dv/top/acceptance_tb.py::buffer_quota_and_threshold`, `dv/top/buffer_full_tb.py::no_credit_during_fill`, `dv/top/buffer_full_tb.py::credit_trickle_during_fill`, `dv/switch_top/buffer_full_tb.py::outputs_held_during_fill`, `dv/switch_top/buffer_full_tb.py::long_frames_held_during_fill`, `dv/switch_top/drops_tb.py::jumbo_frames_on_four_ports`, `dv/formal/buffer_admission.sby::banks4` |
| per-module queues on every output served by DWRR, a module without credit stalling only its own queues | `dv/egress/egress_tb.py::dwrr_weights`, `dv/egress/egress_tb.py::credits`, `dv/top/top_tb.py::credits`, `dv/top/acceptance_tb.py::dwrr_shares`, `dv/top/acceptance_tb.py::dwrr_backpressured_tenant`, `dv/switch_top/switch_tb.py::dwrr_per_output`, `dv/switch_top/switch_tb.py::output_backpressure`, `dv/formal/egress_dwrr.sby::turns3`, `dv/formal/egress_dwrr.sby::bound3` |

### Hitless reconfiguration

| feature | shown by |
|---|---|
| configuration from the management stream only, data frames to the reserved UDP port dropped and counted, their records never decoded | `dv/top/isolation_tb.py::reserved_port_frames`, `dv/switch_top/isolation_tb.py::reserved_port_frames`, `dv/ingress/ingress_tb.py::drop_reasons` |
| overlays double-banked per module and flipped by a commit at a packet boundary, never a mix of banks in one packet | `dv/top/stateful_tb.py::commit_mid_pipeline`, `dv/switch_top/stateful_tb.py::commit_mid_pipeline`, `dv/cfg/cfg_tb.py::test_commit_sequencing`, `dv/formal/overlay_bank.sby::ingress`, `dv/formal/cfg_sequencer.sby::modules33`, `dv/formal/cfg_rtl_asserts.sby::sequencer` |
| shadow partition of exact, stash and ternary entries swapped atomically by the same flip | `dv/stage/stage_tb.py::shadow_swap`, `dv/top/stateful_tb.py::shadow_swap`, `dv/switch_top/stateful_tb.py::shadow_swap` |
| drop mode for a full reload | `dv/cfg/cfg_tb.py::test_drop_mode`, `dv/top/isolation_tb.py::drop_mode_around_reload`, `dv/top/acceptance_tb.py::full_reload`, `dv/switch_top/reload_tb.py::full_reload` |

### Units

| unit | shown by |
|---|---|
| ingress: classification by VXLAN or Geneve VNI, VLAN (outer tag of QinQ) or port default, drop reasons in order, cut and oversize frames closed | `dv/ingress/ingress_tb.py::classification_paths`, `dv/ingress/ingress_tb.py::drop_reasons`, `dv/ingress/ingress_tb.py::long_frames`, `dv/model/test_model.py::test_classification_paths`, `dv/top/top_tb.py::cut_and_oversize_frames` |
| switch port arbiter: four 256-bit ports, each owning every fourth cycle of the internal bus with a fixed first-beat phase | `dv/switch_port/switch_port_tb.py::latency_independent_of_other_ports`, `dv/switch_port/switch_port_tb.py::random_frames_line_rate`, `dv/switch_port/switch_ingress_tb.py::four_ports_into_ingress` |
| packet buffer: 8,192 cells of 256 bytes (2 MiB) in four banks, free lists, quotas, header and payload cells apart | `dv/buffer/buffer_tb.py::random_traffic`, `dv/buffer/buffer_tb.py::two_cell_header_then_short`, `dv/egress/egress_tb.py::long_packets`, `dv/top/top_tb.py::jumbo_drops_in_last_stage`, `dv/formal/free_list.sby::rows4` |
| parser: 256-byte parse depth, parse graph walked as a state machine with a ternary transition table per module, 16 two-byte, 16 four-byte and 8 eight-byte containers and 32 bytes of metadata | `dv/parser/parser_tb.py::protocols_back_to_back`, `dv/parser/parser_tb.py::random_programs`, `dv/parser/parser_tb.py::parse_errors` |
| key extractor and mask: two containers of each width and a predicate bit, 225 bits | `dv/stage/stage_tb.py::random_traffic` |
| exact match: 8,192 entries per stage in two H3 ways of 1,024 four-slot buckets, and a 16-entry stash. Cuckoo placement is done by the software that builds the image | `dv/stage/stage_tb.py::precedence`, `dv/stage/stage_tb.py::random_traffic`, `dv/model/test_model.py::test_cuckoo_placement_fills_a_partition` |
| ternary match: 256 entries per stage with a priority encoder and per-module ranges | `dv/stage/stage_tb.py::precedence`, `dv/stage/stage_tb.py::shadow_swap`, `dv/common_units/tcam_tb.py::random_entries_and_keys` |
| action engine: operand crossbar and one ALU per container, 16 VLIW rows per module and stage, action rows of an action index and 128 bits of data | `dv/stage/stage_tb.py::random_traffic`, `dv/top/top_tb.py::random_traffic` |
| stateful ALUs: two per stage, 32,768 words of 32 bits each, add, saturating add, min, max, conditional write and read, forwarding for back-to-back updates of one word | `dv/stage/stage_tb.py::stateful`, `dv/top/stateful_tb.py::same_word_line_rate`, `dv/model/test_model.py::test_tracker_operations`, `dv/formal/stage_stateful.sby::words4` |
| deparser and editor: header rewrite, push and pop, IPv4 checksum, incremental TCP and UDP checksums | `dv/deparser/deparser_tb.py::test_header_rewrites`, `dv/deparser/deparser_tb.py::test_tunnels`, `dv/deparser/deparser_tb.py::test_vxlan_encapsulation`, `dv/deparser/deparser_tb.py::test_vxlan_decapsulation`, `dv/deparser/deparser_tb.py::test_random_rewrites_confirmed` |
| egress scheduler: 33 queues per output as two interleaved lists, one packet a cycle from one queue, header and payload cells realigned | `dv/egress/egress_tb.py::single_queue_rate`, `dv/egress/egress_tb.py::mixed_traffic`, `dv/egress/egress_tb.py::long_packets`, `dv/formal/egress_queues.sby::queues2` |
| configuration controller: management-stream decoder, commit, AXI4-Lite registers, 64-bit counters per module, interrupts | `dv/cfg/cfg_tb.py::test_every_record_type`, `dv/cfg/cfg_tb.py::test_malformed_records`, `dv/cfg/cfg_tb.py::test_register_access`, `dv/cfg/cfg_tb.py::test_counters`, `dv/cfg/cfg_tb.py::test_interrupts_and_ecc`, `dv/formal/cfg_decoder.sby::words2`, `dv/formal/cfg_rtl_asserts.sby::irq` |
| malformed management records discarded and logged (count wrapping at 2^32, last cause and logged word, record-error interrupt), busy while a record is received or waits | `dv/cfg/cfg_tb.py::test_malformed_records`, `dv/cfg/cfg_tb.py::test_reset_mid_record`, `dv/formal/cfg_decoder.sby::words2`, `dv/formal/cfg_decoder.sby::cover` |
| SECDED on every table and stateful RAM with a scrubber, a double-bit error dropping the packet and flagging only its module. Stash and ternary entries are flops without check bits (see known issues) | `dv/common_units/ecc_ram_tb.py::scrub_corrects_single_errors`, `dv/cfg/scrub_tb.py::test_scrub_errors_and_owners`, `dv/top/scrub_tb.py::single_bit_errors_corrected`, `dv/top/scrub_tb.py::double_bit_error_flags_owner`, `dv/top/isolation_tb.py::action_entry_double_bit_error`, `dv/top/isolation_tb.py::parser_double_bit_error`, `dv/top/isolation_tb.py::stateful_word_double_bit_error`, `dv/top/isolation_tb.py::stateful_array_1_ecc_row` (also at the reduced sizes), `dv/top/scrub_tb.py::egress_stateful_word_owner` and its switch twin (both also at the reduced sizes), `dv/cfg/scrub_tb.py::test_scrub_egress_stateful_owners_at_build_size` |

### Builds

| build | shown by |
|---|---|
| NIC: one 1,024-bit receive stream from the MAC, one 1,024-bit stream to host DMA with `tdest` per module queue and credit return | `dv/top/top_tb.py::random_traffic`, `dv/top/top_tb.py::credits`, `dv/top/top_tb.py::host_backpressure` |
| switch: four 256-bit receive and four 256-bit transmit ports | `dv/switch_top/switch_tb.py::random_traffic`, `dv/switch_top/switch_tb.py::line_rate`, `dv/switch_top/switch_tb.py::output_backpressure`, `dv/switch_top/switch_tb.py::invalid_egress_port` |

### Correctness rules and corner cases

| rule or case | shown by |
|---|---|
| the reference model reads the same configuration image as the block | `dv/model/test_model.py::test_image_round_trip`, `dv/model/test_model.py::test_tenant_image_is_current` |
| no packet reads or writes an entry, word or container field outside its module's partitions | the stage's partition assertions (`a_bucket_partition`, `a_index_partition`, `a_action_partition`, `a_stateful_read_partition`, `a_stateful_write_partition`) and the buffer's booking assertions (`a_end_books_own_module`, `a_takes_within_own_reservation`, `a_release_read_by_owner`) in every test that builds those units, `dv/stage/stage_tb.py::partitions`, `dv/parser/parser_tb.py::short_frame_after_long` |
| every admitted packet leaves once or is counted dropped with a reason, in per-module order | `dv/top/test_scoreboard.py::test_duplicate_fails`, `dv/top/test_scoreboard.py::test_reordered_fails`, `dv/top/test_scoreboard.py::test_lost_fails`, `dv/top/top_tb.py::random_traffic`, `dv/formal/egress_queues.sby::queues2` |
| stateful results equal sequential execution in arrival order | `dv/top/stateful_tb.py::same_word_line_rate`, `dv/model/test_model.py::test_stateful_same_word_in_sequence`, `dv/formal/stage_stateful.sby::words4` |
| updates of one word by one module on consecutive cycles | `dv/top/stateful_tb.py::same_word_line_rate`, `dv/switch_top/stateful_tb.py::same_word_across_ports` |
| a commit while the module's packets are mid-pipeline | `dv/top/stateful_tb.py::commit_mid_pipeline`, `dv/switch_top/stateful_tb.py::commit_mid_pipeline` |
| a data-port packet carrying the reserved configuration port | `dv/top/isolation_tb.py::reserved_port_frames`, `dv/switch_top/isolation_tb.py::reserved_port_frames` |
| a stateful index exactly on the segment limit | `dv/top/stateful_tb.py::segment_limit`, `dv/switch_top/stateful_tb.py::segment_limit`, `dv/stage/stage_tb.py::partitions` |
| a double-bit error in an action entry | `dv/top/isolation_tb.py::action_entry_double_bit_error`, `dv/switch_top/isolation_tb.py::action_entry_double_bit_error` |
| reset in mid-traffic, and a transfer on every port in the first cycle after reset | `dv/top/top_tb.py::reset_mid_traffic`, `dv/top/top_tb.py::first_cycle_after_reset`, `dv/switch_top/switch_tb.py::reset_mid_traffic`, `dv/switch_top/switch_tb.py::first_cycle_after_reset`, each unit's reset test (for example `dv/cfg/cfg_tb.py::test_reset_mid_traffic`) |
| every ready low in every cycle of a reset of 1 to 5 cycles while each stream offers a transfer, and resets of 1 to 5 cycles under line-rate traffic, the shortest at the full and the reduced sizes, also with an interrupt raised and with configuration writes issuing, the RTL assertions holding through each | `dv/top/reset_tb.py::readies_low_in_reset`, `dv/switch_top/reset_tb.py::readies_low_in_reset`, `dv/top/reset_tb.py::short_resets_under_traffic`, `dv/switch_top/reset_tb.py::short_resets_under_traffic`, `dv/top/test_top_small.py::test_top_small[reset_tb.short_resets_under_traffic]`, `dv/switch_top/test_switch_top_small.py::test_switch_top_small[reset_tb.short_resets_under_traffic]`, and for one-cycle resets `dv/top/reset_tb.py::one_cycle_reset_with_irq_raised`, `dv/top/reset_tb.py::one_cycle_reset_during_writes`, their switch twins and their reduced-size runs in `dv/top/test_top_small.py` and `dv/switch_top/test_switch_top_small.py`, and the units' own tests `dv/parser/parser_tb.py::one_cycle_reset_in_traffic`, `dv/stage/stage_tb.py::one_cycle_reset_in_traffic`, `dv/cfg/cfg_tb.py::test_one_cycle_reset_with_irq_raised` and `dv/cfg/cfg_tb.py::test_one_cycle_reset_during_writes`, the controller's own assertions after a one-cycle reset from any state in `dv/formal/cfg_rtl_asserts.sby`, and resets of 1 to 3 cycles in 14 activities of both tops at both sizes in `make reset-probe` (outside CI) |
| AXI4-Lite responses withdrawn in reset, and ECC drops of the ingress and the pipeline counted together in counter 18, also in the same cycle | `dv/cfg/cfg_tb.py::test_responses_withdrawn_in_reset`, `dv/cfg/cfg_tb.py::test_counters`, `dv/top/isolation_tb.py::vlan_map_double_bit_error` on both builds and at the reduced sizes |
| a transmit packet cut by a reset of 1 to 5 cycles after 3 to 10 beats, with a receiver that is not reset: `o_tx_tvalid` low in every cycle of the reset, the start bit on the first beat of every packet and on no other beat (checked on every packet of every top-level test), and the next packet on the output intact and alone once the receiver discards the cut one | `dv/top/reset_tb.py::reset_cuts_transmit_packet`, `dv/switch_top/reset_tb.py::reset_cuts_transmit_packet` and their reduced-size runs in `dv/top/test_top_small.py` and `dv/switch_top/test_switch_top_small.py`, `dv/landing/landing_tb.py::reset_cuts_packet` |
| a double-bit error in a VLAN map row, whose frames are counted as ECC drops of the operator module, with received packets equal to transmitted plus dropped on every module | `dv/top/isolation_tb.py::vlan_map_double_bit_error`, `dv/switch_top/isolation_tb.py::vlan_map_double_bit_error`, `dv/top/test_top_small.py::test_top_small[isolation_tb.vlan_map_double_bit_error]` |

### Deliverables and checks

| item | shown by |
|---|---|
| RAM wrappers with ASAP7 macro tiling, SECDED, TCAM and FIFO | `dv/common_units/ram_1r1w_tb.py::random_traffic`, `dv/common_units/ram_sp_tb.py::random_traffic`, `dv/common_units/secded_tb.py::every_single_flip_is_corrected`, `dv/common_units/tcam_tb.py::random_entries_and_keys`, `dv/common_units/fifo_tb.py::random_push_pop`, `dv/formal/fifo.sby::depth16` |
| C register header `sw/mns_regs.h` | `dv/cfg/test_regs_header.py::test_offsets_match_model`, `dv/cfg/test_regs_header.py::test_fields_match_model`, `dv/cfg/test_regs_header.py::test_header_compiles` |
| both builds lint clean and elaborate without latches, loops, undriven or multiply driven nets | `make lint`, `make elab` |
| line, branch and cover-point coverage | `make coverage-report` after a run with `MNS_COVERAGE=1` |
| formal proofs at reduced sizes, each checker also run in simulation | `make formal` |
| mutants | `dv/test_mutants.py::test_mutant_is_killed` under `make test`, `make mutants` |
| the whole block at the reduced sizes of `MNS_LAYOUT_SMALL` (3 modules, 1,024 buffer cells, one container of each width, two parse steps, small stage tables, `doc/pnr.rst`, Blocks and sizes): both tops lint, elaborate and run random traffic against the model at the same sizes | `make lint`, `make elab`, `dv/top/test_top_small.py::test_top_small[top_tb.random_traffic]`, `dv/top/test_top_small.py::test_top_small[isolation_tb.stateful_array_1_ecc_row]`, `dv/switch_top/test_switch_top_small.py::test_switch_top_small[switch_tb.random_traffic]`, `dv/top/test_top_small.py::test_top_small[scrub_tb.egress_stateful_word_owner]`, `dv/switch_top/test_switch_top_small.py::test_switch_top_small[scrub_tb.egress_stateful_word_owner]`, `dv/cfg/test_cfg.py::test_scrub_small`, `dv/model/test_model.py::test_small_sizes_and_traffic`, `dv/model/test_model.py::test_small_tenant_image_is_current` |
| table RAMs swept after reset, the action RAM and stateful arrays one row of every macro tile per cycle | `dv/common_units/test_ecc_ram.py::test_ecc_ram[300x132_tile_sweep]`, `dv/common_units/test_ecc_ram.py::test_ecc_ram[300x132_macros_tile_sweep]`, `dv/top/top_tb.py::first_cycle_after_reset` |

### Egress match-action pipeline

| feature | tests |
|---|---|
| egress programs on all 33 modules at once after the queues: an ACL drop, ECN marking by queueing delay (M3) and by buffer usage (M4), a push at egress after an ingress pop, a pop at egress after an ingress push, a bridged word from ingress, an egress stateful counter on consecutive cycles, modules with their program off beside them, the other modules marking | `dv/top/egress_programs_tb.py::egress_programs`, `dv/switch_top/egress_programs_tb.py::egress_programs`, `dv/top/egress_tb.py::egress_acl_and_marking` on both builds |
| the release 1.0 acceptance runs with an egress program on all 33 modules: line rate at every release size, the 64-byte latency to enqueue (106 cycles on the NIC build, 110 on the switch build), DWRR 1:2:4:8, the backpressured module (NIC build only, because the switch build has no host credits) and the full reload with the other modules bit-identical | `dv/top/top_tb.py::line_rate`, `dv/top/top_tb.py::latency`, `dv/top/acceptance_tb.py::dwrr_shares`, `dv/top/acceptance_tb.py::dwrr_backpressured_tenant`, `dv/top/acceptance_tb.py::full_reload`, `dv/switch_top/switch_tb.py::line_rate`, `dv/switch_top/switch_tb.py::latency`, `dv/switch_top/switch_tb.py::dwrr_per_output`, `dv/switch_top/switch_tb.py::output_backpressure`, `dv/switch_top/reload_tb.py::full_reload` |
| a release 1.0 image, and egress tables loaded with every egress enable clear, give the bytes, drops and counters of release 1.0 | `dv/top/egress_programs_tb.py::release_image` and its switch twin, and every release 1.0 top-level test run with the egress pipeline in place |
| the egress window cut at the enqueued header length after an ingress pop or push | `dv/top/egress_programs_tb.py::window_length_after_ingress_edits` and its switch twin |
| egress partition violation, stateful index on an egress segment limit and on the end of the egress array, double-bit errors in an egress action row and stateful word, each flagging only its owner | `dv/top/egress_programs_tb.py::egress_errors` and its switch twin |
| a commit with the module's packets queued and in both pipelines, each packet on one bank in both, a shadow swap of egress tables, an old-bank write refused past `BANK_HOLD_LIMIT` while other modules' records pass | `dv/top/egress_programs_tb.py::commit_with_backlog` and its switch twin, `dv/cfg/test_cfg.py::test_egress`, `dv/formal/overlay_bank.sby` (egress parser, stage and deparser tasks) |
| drop mode and a full reload with a backlog queued, the other modules unchanged, also with about 7,000 cells queued | `dv/top/egress_programs_tb.py::drop_mode_with_backlog`, `::full_reload_with_backlog` and their switch twins, `dv/top/drop_backlog_tb.py::drop_mode_on_large_backlog` and its switch twin |
| DWRR with a signed deficit corrected at landing, shares within 3% with egress pushes and pops | `dv/top/egress_programs_tb.py::shares_with_egress_edits` and its switch twin, `dv/egress/test_egress.py` |
| landing buffer of 128 slots, reserved at issue, landed and freed in ring order per output, an output held by `tready` stopping only itself | `dv/landing/test_landing.py`, `dv/switch_top/egress_programs_tb.py::output_held_fills_its_slots`, `dv/formal/egress_launch.sby`, `dv/formal/landing_slots.sby` |
| the buffer at its limit behind a full landing buffer, every byte and owner checked (that no descriptor row is read after its header cell 0 is freed is not checked by a test, see known issues) | `dv/top/egress_programs_tb.py::buffer_limit_behind_landing` and its switch twin |
| one queue of 60-byte packets through an editing egress program at one packet per cycle on the NIC, with an egress program on every module, constant idle latency | `dv/top/egress_programs_tb.py::single_queue_rate` and its switch twin |
| queueing delay and buffer usage at issue in M3 and M4 | `dv/top/egress_programs_tb.py::usage_at_issue` and its switch twin, `dv/egress/test_egress.py` |
| egress stateful words beside configuration writes and scrub slots on the egress maintenance port | `dv/top/egress_programs_tb.py::stateful_with_maintenance` and its switch twin, `dv/cfg/test_cfg.py` |
| reset in mid-traffic with packets in every part of the egress path | `dv/top/egress_programs_tb.py::reset_mid_traffic` and its switch twin |
| the egress modes of the parser, stage and deparser, the window length, bypass, and record and scrub selection by the egress select | `dv/parser/test_parser.py`, `dv/stage/test_stage.py`, `dv/deparser/test_deparser.py`, `dv/ingress/test_ingress.py` |

Longest-prefix match in SRAM, a second pipeline for 400 Gb/s, telemetry
insertion and recirculation are later work and are not part of this
block.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| 64-byte frame (60 stream bytes), first beat accepted to descriptor linked into its queue, NIC build | constant, at most 110 cycles | 106 cycles (descriptor on the enqueue port at 105, linked one cycle later), the same idle, with the other modules loaded, during the DWRR run and during the full reload, each with an egress program on every module | `make test` (`dv/top/top_tb.py::latency`, `dv/top/acceptance_tb.py::dwrr_shares`, `dv/top/acceptance_tb.py::full_reload`) |
| the same on each of the four ports of the switch build | constant, at most 110 cycles | 110 cycles (descriptor at 109, linked at 110) on every port, idle and loaded, with an egress program on every module | `make test` (`dv/switch_top/switch_tb.py::latency`) |
| 60-byte packet through idle egress, descriptor on the enqueue port to its last transmit beat | constant, at most 75 cycles on the NIC build and 76 on the switch build | 71 cycles on the NIC build (176 from the first beat) and 72 on every port of the switch build (181), each a constant | `make test` (`dv/top/top_tb.py::latency`, `dv/switch_top/switch_tb.py::latency`) |
| line rate, NIC build, all 33 modules active | 200 Gb/s for every frame size from 64 to 9,216 bytes, one header vector per cycle, no stall | with an egress program on every module, 200.0 to 200.4 Gb/s offered and 199.8 to 200.9 Gb/s delivered at each of 11 sizes (64, 65, 128, 129, 132, 133, 256, 260, 261, 1,500 and 9,216 bytes), no drop, every packet processed at egress, `rx_tready` never low. The sizes between them were not run at the top level | `make test` (`dv/top/top_tb.py::line_rate`) |
| line rate, switch build, four ports at 50 Gb/s each, all 33 modules active | 200 Gb/s for every frame size from 64 to 9,216 bytes, one header vector per cycle, no stall | with an egress program on every module, 199.4 to 201.4 Gb/s offered and delivered at the same 11 sizes, each port 49.8 to 50.3 Gb/s, no drop. The port stage alone took every size from 64 to 704 bytes and every residue of 128 up to 9,216 bytes at 50 Gb/s per port (`dv/switch_port/switch_port_tb.py::size_sweep_line_rate`) | `make test` (`dv/switch_top/switch_tb.py::line_rate`) |
| DWRR shares, weights 1:2:4:8, 20,000 mixed packets at 200 Gb/s, each module offering 1.67 times its share of the host output and held at its quota | each within 3% of its share | with an egress program on every module, +0.01%, -0.07%, -0.02%, +0.02% over cycles 40,000 to 163,677 of the traffic, every queue holding at least 294, 190, 157 and 66 packets at each sample of that window | `make test` (`dv/top/acceptance_tb.py::dwrr_shares`) |
| the same run with a fifth module never given credit | no other module moves more than 1% | with an egress program on every module, -0.090%, -0.002%, -0.078% and +0.031% (0.000% for all four in release 1.0). The fifth module's 956 of 1,025 frames were dropped as buffer quota, its 69 admitted packets (128 cells) were enqueued, `rx_tready` never fell. The run without the fifth module is taken from `dwrr_shares` when both ran on the same build and testbench sources. In the last run it was simulated in the same test and gave the bytes of `dwrr_shares` | `make test` (`dv/top/acceptance_tb.py::dwrr_backpressured_tenant`) |
| DWRR per output, switch build, weights 1:2:4:8 and 8:4:2:1, 5,400 frames, an egress program on every module | each within 3% of its share | -0.98% to +0.34% | `dv/switch_top/switch_tb.py::dwrr_per_output`, one run with `pytest dv/switch_top`. `make test` runs the test with its 3% check, but its figures were not taken from that run |
| a module backpressured for the whole run, switch build | no other module moves more than 1% | not measured. The switch outputs have no per-module credit, and `tready` holds every module of an output, so `dv/switch_top/switch_tb.py::output_backpressure` checks the other outputs instead (at least 97% of their bytes sent during the stall, `doc/switch.rst`) | none |
| full reload of one module, the other 32 at line rate | bit-identical output of the others | with an egress program on every module and the reloaded module's written into its new bank, 1,074 packets, each module's identical and in its order. The reloaded module's backlog now drains as reloading drops during its drop mode, so the order between modules is not compared | `make test` (`dv/top/acceptance_tb.py::full_reload`) |
| the same on the switch build, four ports | bit-identical output of the others, first packet on the new bank at most 150 cycles after the commit | with an egress program on every module, each other module's packets identical on every output (1,124 packets), first new-bank packet 8 cycles after the commit, with the reloaded module's queues released at the reload | `make test` (`dv/switch_top/reload_tb.py::full_reload`) |
| commit record accepted to the first packet launched on the new bank | at most 150 cycles | 8 cycles in the full reload with egress programs loaded, 2 to 9 cycles in the commit tests | `make test` (`dv/top/acceptance_tb.py::full_reload`, `dv/top/stateful_tb.py::commit_mid_pipeline`, `dv/top/stateful_tb.py::shadow_swap`) |
| 60-byte packet through an editing egress program in idle egress, descriptor on the enqueue port (Q) to its last beat | constant, at most 75 cycles (NIC) and 76 (switch) | 71 cycles on the NIC build and 72 on the switch build, the same for each of 12 packets | `make test` (`dv/top/egress_programs_tb.py::single_queue_rate`, `dv/switch_top/egress_programs_tb.py::single_queue_rate`) |
| one queue of 60-byte packets through an editing egress program | one packet per cycle on the NIC output | 1.000 packets per cycle over a backlog of 240. A switch output took 0.446 per cycle (64-byte frames at 50 Gb/s need 0.19) | `make test` (the same tests) |
| DWRR shares, weights 1:2:4:8 on one output with a 50-byte push, a 50-byte pop and a 64-byte push at egress, 2,250 packets | each within 3% of its share | NIC +0.3%, +0.1%, +0.1%, -0.1%. Switch +1.6%, +0.5%, +0.2%, -0.4% | `make test` (`dv/top/egress_programs_tb.py::shares_with_egress_edits`, `dv/switch_top/egress_programs_tb.py::shares_with_egress_edits`) |
| full reload of a module with 120 frames of 1,500 bytes queued, three others at half the line rate, against a run without the reload | the others' bytes and latency within 1% | bytes equal (540,836), each module's packets identical. NIC build: mean latency 361.5 cycles and largest 1,597 in both runs, every packet with the same latency. Switch build: mean 214.2 and largest 331 in both, 57 packets a few cycles apart (at most 4) | `make test` (`egress_programs_tb.py::full_reload_with_backlog` of `dv/top` and `dv/switch_top`) |
| drop mode on a module with 359 frames of 1,500 to 9,212 bytes queued in 7,004 cells, three others at the line rate, against a run that sends the backlog | every queued packet dropped at the egress launch, the cell audit clean, the others' bytes and latency within 1% | NIC: all 359 dropped as module reloading (counter 21), the last landing 21,327 cycles after drop mode on, every cell free before the next frames, the others' 2,250 packets (1,007,132 bytes) equal, mean latency 2,941.6 cycles sent and 2,932.7 dropped (-0.3%), largest 5,270 in both. Switch: the same drops, the last landing after 26,100 cycles, the same packets, mean 5,935.0 and 5,964.7 (+0.5%), largest 8,720 in both. An early drop mode off was refused 4,101 cycles after its header on both builds | `make test` (`drop_backlog_tb.py::drop_mode_on_large_backlog` of `dv/top` and `dv/switch_top`) |
| buffer quota of 300 cells, dynamic threshold with alpha 1/16 | the specification's limits | 300 cells held and 52 refused, threshold 481 cells alone and 249 beside 3,960 held cells | `make test` (`dv/top/acceptance_tb.py::buffer_quota_and_threshold`) |
| buffer filled by all 33 modules at 200 Gb/s with no credit (NIC) or every queue held (switch), then one-cell frames 120 cycles apart | everything admitted enqueued and delivered, the pipeline never waiting on egress, as close to 8,192 cells as the buffer-full rule lets (8,189 held and 3 free for one-cell requests with nothing reserved) | NIC: 6,000 frames over 47,576 cycles, 8,184 cells held after the line-rate fill and 8,189 held, 0 reserved, 3 free at the limit, 2,334 frames refused as buffer quota and 290 as buffer full, equal to the counters and to offered less delivered, 3,394 packets delivered, `o_enq_valid` 105 cycles after the first beat for all 2,456 60-byte frames, `rx_tready` never low, 8,192 cells free after the drain. Switch: 10,400 frames over 25,464 cycles, 8,169 held after the fill, 8,189 held, 0 reserved, 3 free at the limit, 2,155 quota and 89 full refusals, 8,189 packets delivered, 109 cycles for all 5,896 60-byte frames, `tready` low only in front of a start beat and for at most 3 cycles | `make test` (`dv/top/buffer_full_tb.py::no_credit_during_fill`, `dv/switch_top/buffer_full_tb.py::outputs_held_during_fill`) |
| the same fill with one credit every 64 cycles (NIC) or transmit `tready` high in one cycle of 32 on every output (switch) | everything admitted enqueued and delivered, both refusal reasons reached, every cell free after the drain | NIC: 6,000 frames over 50,835 cycles, 8,161 held and 31 free after the fill, at most 8,169 reserved plus held in the samples, 1,510 quota and 215 full refusals, 4,316 packets delivered, 105 cycles for all 3,093 60-byte frames. Switch: 10,400 frames over 24,203 cycles, 8,159 held and 33 free after the fill, at most 8,184, 1,233 quota and 50 full refusals, 9,160 packets delivered, 109 cycles for all 6,643 60-byte frames. Nearly every drop reason is open here and is taken from the counters | `make test` (`dv/top/buffer_full_tb.py::credit_trickle_during_fill`, `dv/switch_top/buffer_full_tb.py::output_trickle_during_fill`) |
| switch build: jumbo and one-cell frames overlapping on all four ports up to the buffer limit, every queue held | the model judging each request in the block's order, exact where the specification makes the answer exact | 8,187 cells held at the limit in block and model with no open answer, jumbo frames 4, 4, 1 and 0 admitted in rounds 0 to 3 and 7 refused as buffer full, 15 jumbo frames that asked while another port's jumbo frame was open (8 admitted, 7 refused as full) | `pytest dv/switch_top -k drops_tb.jumbo_frames_on_four_ports` (single run, `doc/switch.rst`) |
| policers at line rate, a packet bucket of 6.00 Mpps and a byte bucket of 38.4 Gb/s | within the token-bucket bound | 172 packets admitted (bound 169 to 173), 138,000 bytes admitted (bound 135,156 to 138,156), no loss in the other 31 modules | `make test` (`dv/top/isolation_tb.py::policers_at_line_rate`) |
| scrub pass under 64-byte line rate | no change in latency, throughput or output | 4,652 frames at 200.0 Gb/s, `rx_tready` never low, 105 cycles to the enqueue port for every packet | `make test` (`dv/top/scrub_tb.py::scrub_under_line_rate`) |
| one egress queue of 60-byte packets | one packet per cycle | 1.0 packet per cycle | `make test` (`dv/egress/egress_tb.py::single_queue_rate`) |
| random traffic of both tops at the reduced sizes | every packet and counter equal to the model, every cell free after the drain | NIC 1,200 of 1,200 packets, all 16 stateful ALUs used. Switch 732 packets (327, 130, 135 and 140 per output). 1,024 cells free, none reserved or held, after each. Without pipeline drops and frames over 2,048 bytes (known issues) | `make test` (`dv/top/test_top_small.py`, `dv/switch_top/test_switch_top_small.py`) |
| full-size match-action stage at the ASAP7 slow corner, before placement, RAMs as macros | 2,500 ps | +236.6 ps (the row select register of the VLIW RAM, `u_vliw.u_ram.u_ram.g_macro.rd_row_r[2]`, through the tile read mux and SECDED correction to the operand register `operands[1112]`), -12,949.3 ps as mapped before buffering. 921,528 cells, 33 minutes, on `814b124`, with the outputs reset on a one-cycle reset. Before that change it gave +220.6 ps with 921,364 cells (`b4e5406`). Release 1.0 gave +302.1 ps. With the earlier carry-select ALU it missed by 13.3 ps on a 64-bit ALU add. The ALUs now build their carries on a Kogge-Stone tree, and the ALU array alone reads +950.6 ps | `make synth SYNTH_UNITS=stage`, and `syn/unit_timing.sh` with `TOPS=mns_stage_alu_array` for the array alone |
| egress match-action stage (`EGRESS` set, 256 buckets per way, 16 stash and 64 ternary entries, 8,192 stateful words), same method | 2,500 ps | +335.7 ps (the write address of stateful array 0, `g_stateful[0].u_stateful.u_ram.i_wr_addr`, through the forwarding compare to `hv_result[1514]`, 30 logic cells and 19 buffers), -2,402.2 ps before buffering. 444,601 cells with 53,294 flops and 412 macros, 12.5 minutes, 2.1 GB, on `9053b8a` | `make synth SYNTH_UNITS=stage_egress` (`make unit-timing UNIT=stage_egress`) |
| whole parser at the ASAP7 slow corner, before placement, after pre-placement buffering, with the window length input | 2,500 ps | +201.6 ps (a transition row read from its macro, `u_program.g_transition[27]`, to a flop of the program check), -481.5 ps as mapped before buffering. 646,879 cells, about 16 minutes, on `814b124`, with the idle vector cleared on a one-cycle reset. Before that change it gave +245.4 ps with 647,203 cells (`2a8f5cf`), and release 1.0 gave +261.6 ps | `make synth SYNTH_UNITS=parser` (`make parser-timing`) |
| egress parser (`EGRESS` set), same method | 2,500 ps | +235.2 ps (a transition row read from its macro through its SECDED syndrome to `program_ecc[7]`), -481.5 ps as mapped before buffering. 647,595 cells with 74,206 flops and 80 macros, 13.3 minutes, 2.8 GB, on `2a8f5cf`. The parse step has no `EGRESS` parameter, so the step figure covers both parsers | `make synth SYNTH_UNITS=parser_egress` (`make parser-timing PARSER_EGRESS=1`) |
| ingress, full size, same method, with the window length output | 2,500 ps | +522.6 ps (`i_word` to `u_classify.vni_r[4]`), +690.9 ps before buffering. 91,134 cells, 1.6 minutes, 0.6 GB, on `9053b8a`, with the VLAN read registered from the port stage's head. Release 1.0 gave +533.2 ps | `make synth SYNTH_UNITS=ingress` (`make unit-timing UNIT=ingress`) |
| ingress with the parameters of the switch build (`N_PORTS` 4), same method | 2,500 ps | +377.3 ps (`i_word` to `u_classify.dst_port_r[13]`), +139.8 ps before buffering. 120,973 cells, 2.2 minutes, 0.7 GB, on `848b598` | `make synth SYNTH_UNITS=ingress_switch` (`make unit-timing UNIT=ingress_switch`) |
| buffer, full size, same method, with the two read ports and the module usage | 2,500 ps | +350.9 ps (`i_admit_module` to `u_admission.usage_r`, the flops behind `o_module_usage`), -828.8 ps before buffering. 168,591 cells, 4.0 minutes, 1.2 GB, on `86543ed`. Release 1.0 gave +311.9 ps. It was -562.8 ps at first and met after the admission sums moved beside the decision | `make synth SYNTH_UNITS=buffer` (`make unit-timing UNIT=buffer`) |
| buffer with the parameters of the switch build (`N_PORTS` 4), same method | 2,500 ps | +397.1 ps (`i_admit_module` to the flops behind `o_module_usage`), -828.8 ps before buffering. 185,947 cells, 4.1 minutes, 1.3 GB, on `848b598` | `make synth SYNTH_UNITS=buffer_switch` (`make unit-timing UNIT=buffer_switch`) |
| egress, full size, same method, with the launch and its registered outputs | 2,500 ps | +241.7 ps (`g_output[0].u_queues.deq_list_r` through the DWRR decision to the host credit count `g_credits.u_credits.credit_r`, 32 logic cells and 27 buffers, the ten worst endpoints all at +241.7 ps), -1,008.7 ps before buffering. 94,541 cells, 3.5 minutes, 0.7 GB, on `848b598`. Release 1.0 gave +500.2 ps | `make synth SYNTH_UNITS=egress` (`make unit-timing UNIT=egress`) |
| egress with the parameters of the switch build (`N_OUTPUTS` 4), same method | 2,500 ps | +264.5 ps (`g_output[2].u_queues.head_r` through the DWRR decision to the signed deficit `g_output[2].u_dwrr.deficit_r`, 38 logic cells and 15 buffers, the ten worst endpoints within 27.1 ps), -1,839.1 ps before buffering. 293,444 cells, 12.5 minutes, 1.6 GB, on `848b598` | `make synth SYNTH_UNITS=egress_switch` (`make unit-timing UNIT=egress_switch`) |
| configuration controller, same method, with the ECC drop counts in flops | 2,500 ps | +424.6 ps (`u_irq.ecc_valid_r[15]` to the corrected-error count output `ecc_corrected_count[31]`), +616.3 ps before buffering. 52,912 cells, about 1 minute, on `6c8602a`. Before the ECC drop counts it gave +523.7 ps with 41,182 cells (`86543ed`), and release 1.0 gave +697.3 ps | `make synth SYNTH_UNITS=cfg` (`make unit-timing UNIT=cfg`) |
| landing buffer and output join, full size, same method | 2,500 ps | +1,175.2 ps (`land_egress_r` to the `o_land` output), -809.3 ps before buffering. 63,229 cells with 10,048 flops and 98 macros, 0.8 minutes, 0.5 GB, on `86543ed` | `make synth SYNTH_UNITS=landing` (`make unit-timing UNIT=landing`) |
| landing unit with the parameters of the switch build (`N_OUTPUTS` 4, `OUT_BYTES` 32), same method | 2,500 ps | +1,085.6 ps (`i_tx_tready` to the open packet count `open_r`), -1,247.7 ps before buffering. 101,093 cells with 13,003 flops and 266 macros, 1.4 minutes, 0.7 GB, on `848b598` | `make synth SYNTH_UNITS=landing_switch` (`make unit-timing UNIT=landing_switch`) |
| deparser, full size, same method, with the window length input | 2,500 ps | +445.5 ps (`u_checksum.u_delta_prefix.block_sum` to `delta_prefix`), +627.5 ps before buffering. 661,739 cells, 36.5 minutes, 3.5 GB, on `dcf5c98` (RTL of `86543ed`). Release 1.0 gave +417.0 ps. It was -510.3 ps at first and met after the checksum prefix selects were registered one-hot and the checksum sums moved to carry-save form | `make synth SYNTH_UNITS=deparser` (`make unit-timing UNIT=deparser`) |
| paths between units: the interface logic of every unit at full size joined in `mns_core`, egress pipeline and landing unit included, same method | 2,500 ps | +181.0 ps, +320.2 ps before buffering. 847,985 cells with 160,246 flops and 3,766 macros, 37.3 minutes, 4.8 GB, on `848b598`. The ten worst endpoints, from +181.0 to +183.9 ps, are host credit counts of `mns_egress` (`u_egress.g_credits.u_credits.credit_r`), on the path from a credit count through the DWRR decision back to the counts, kept whole in the egress model because the credit give-back and the landing correction of `i_land` feed the same logic. The worst path from one unit to another is not named. Release 1.0 gave +447.0 ps | `make synth SYNTH_UNITS=core` (`make unit-timing UNIT=core`) |
| the same with the parameters of the switch build (four ports each way, 32-byte output beats) | 2,500 ps | +273.6 ps (`u_egress.g_output[2].u_queues.deq_list_r` through the DWRR decision to the signed deficit `u_egress.g_output[2].u_dwrr.deficit_r`, the next nine endpoints in that output's issue FIFO (`u_issue.data_r`) from +301.6 to +303.4 ps), +463.1 ps before buffering. 980,831 cells with 185,244 flops and 3,766 macros, 42.0 minutes, 5.2 GB, on `848b598`. The worst path from one unit to another is not named | `make synth SYNTH_UNITS=core_switch` (`make unit-timing UNIT=core_switch`) |
| parser flops | as few as the macros allow | 72,954 flops and 80 `fakeregfile_128x64` macros at full size, three for each of the 16 state tables and one for each of the 32 transition tables. 19,071 of the flops carry the program beside the packet through the eight steps | `make synth SYNTH_UNITS=parser` |
| line and branch coverage, every unit and top-level test | 90% each, every exclusion with a reason, the test plan's cover points | 100.0% of lines (1,073 of 1,073) and 100.0% of branches (1,274 of 1,274) with 32 points excluded by 13 entries, each with its reason. 112 of 112 cover points hit, none listed as a known miss. The reduced-size tops are built without counters (reason in `dv/coverage_exclusions.txt`). From the counter files of the 8-core CI run below | `bash .ci/run` (`make test` under `MNS_COVERAGE=1`, then `make coverage-report`) |
| formal proofs at reduced sizes | each property proved, or checked to a stated depth | FIFO, buffer free list (4 rows), buffer admission (4 banks of 4 rows, writers cut out, 23 to 26 s), egress queue order (2 queues, 8 cells, 22 s), DWRR turns and wait bound (3 queues), stateful forwarding window with the SECDED code and injected errors (4 words, 39 s), configuration sequencer (33 modules, drain of 105 cycles, 64-bit record data) and management decoder with its error log and busy flag (records of up to 2 data words) proved by k-induction, the RTL's own assertions of the interrupt block (full size) and of the sequencer (3 modules, drain of 5 cycles) proved by k-induction with the reset free after the first cycle, 1 s each, and a cover task reaching every error cause. Each property failed on a broken copy of the RTL. The overlay bank of a packet (ingress, parser, stage, deparser, table RAMs free) proved by k-induction, 45, 25, 20 and 23 s for its four tasks. Times of single tasks at a load of about 28; the whole `make formal` time is in the CI row. Two full-size proofs for the waived mutants also run here (mutants row) | `make formal` |
| mutants run in CI | every one killed or proved equivalent, at most two waived, each with a reason | Of rows M001 to M032, 29 killed when last run (as tests of `dv/test_mutants.py`), M012 waived, M023 retired because its line is gone and M026 because it does not build. Two of the killed rows, M014 and M017, were retired since, because the egress pipeline removed their lines. Of the 13 egress pipeline rows M100 to M112, 11 killed, M112 waived and M110 retired because its line is gone (the refused header register has no reset now). The two waived rows are proved equivalent at full size, M112 by a SymbiYosys miter with k-induction (33 s) and M012 by a Yosys equivalence check (262 s) with a proof that the deparser clamps the push length (20 s). The older rows were not run again on the egress pipeline's RTL | `make test`, the egress rows with `pytest dv/test_mutants.py -k "M100 or ... or M112"`, the proofs with `make mutant-proofs` |
| every unit synthesized and timed at full size, ASAP7 slow corner, after pre-placement buffering | 2,500 ps, every result present | every unit and run listed above meets the clock. On today's RTL (`814b124`, or `848b598` with the same units): `stage` +236.6 ps, `parser` +201.6 ps, `cfg` +424.6 ps, `egress` +241.7 ps, `egress_switch` +264.5 ps, `core` +181.0 ps and `core_switch` +273.6 ps. The rows of `ingress`, `buffer`, `landing`, `deparser`, the egress stage, the egress parser and the other switch-parameter units are from the commits they name, whose RTL of that unit differs from today's at most by the one-cycle reset changes in the parser and stage and the transmit start bit in the landing unit, none of which was timed again there. The egress deparser and `deparser_switch` were not run (known issues), so no single `make synth` table has passed with every unit on today's RTL | `make synth` (`SYNTH_UNITS=<unit>` for one unit) |
| random traffic, host backpressure and reset under traffic with other seeds, both builds | every run passes | 30 of 30 runs passed with seeds 11 to 16 (five tests each), 251 to 1,069 packets checked per run, after a testbench fix in `reset_mid_traffic` (`doc/verification.rst`, Runs with other seeds) | `make soak SEEDS="11 12 13 14 15 16"` (outside CI) |
| unit netlist in place of its RTL in the NIC top, 300 frames of random traffic from all modules checked against the model | passes where the RTL passes | At full size `cfg`, `ingress`, `egress` and `buffer` passed, each with 265 frames transmitted and 35 dropped as the model predicted. At the reduced sizes the `parser` (80,153 cells), the `stage` in stage 0 (81,871 cells) and the `deparser` (323,181 cells) passed, each with 300 frames transmitted and checked, 63 counters equal to the model and every cell free after, at peaks of 1.6, 1.2 and 4.8 GB. The reduced traffic has no drops and no header push or pop, so the deparser netlist's shifters ran only with no shift. The full-size deparser, stage and parser were not run (known issues) | `make netlist-test UNIT=...` after `make synth`, `make netlist-test UNIT=... SMALL=1` (outside CI) |
| `bash .ci/run`, fresh clone, empty `HOME` | at most 30 minutes on 8 cores and at most 90 on 2 | 8 cores, on `6b4fa2b`, alone on the machine: passed whole in 786 s (13.1 minutes), 63 s top builds, 707 s tests and mutants (340 passed), checks in the background (593 s). 8 cores, on `d8cc329` (the same RTL and tests), beside a test run of 2 jobs: passed whole in 1,384 s (23.1 minutes), 265 s top builds, 1,100 s tests and mutants (340 passed), checks in the background (667 s), coverage 9 s. 2 cores (`taskset -c 6,7`), on the same commit, beside a test run of 5 jobs on other cores: passed whole in 2,985 s (49.8 minutes), 199 s top builds, 2,769 s tests and mutants (340 passed), checks in the background (1,097 s), coverage 10 s. Both top builds found the machine's compiler cache (`/var/tmp/minas-rmt-ccache`, outside `HOME`) warm, and with an empty cache they took 1,040 s on 2 cores in an earlier run | `bash .ci/run` under `taskset` |

The timing figures leave out placement, wire delay, the clock tree and the
fast corner. The other figures come from the last run of each test, as
listed in `doc/verification.rst`.

## Place and route

Each unit is laid out alone with `make pnr`, the stock OpenROAD flow on
ASAP7 with one configuration (`syn/orfs/config.mk`) and one SDC
(`syn/orfs/constraints.sdc`) for every block: a 2,500 ps clock and separate
minimum and maximum delays on every other port. A unit of more than 40,000
cells is laid out at reduced sizes with `PNR_SMALL=1`, which defines
`MNS_LAYOUT_SMALL`: 3 modules instead of 33, 1,024 buffer cells instead of
8,192, 4 VNI entries instead of 64, one header-vector container of each
size and two metadata containers, two parse steps, and a few entries in each
parse, push and match table. The bus widths (1,024-bit words, the 2,048-bit
header window, the 231-bit match key), the pipeline depth and the RAM macro
mapping stay as in the full build. `make pnr-report DESIGN=...` prints the
figures of a finished block, with the worst setup and hold slack at the
slow corner (WC) and at the fast corner (BC) after detailed routing with
extracted parasitics, and fails if any of these four slacks is negative or
missing. `doc/pnr.rst` has the details. The buffer, stage, parser and
deparser stay above 40,000 cells even at the reduced sizes, so they are
laid out one submodule, or one group of small submodules, at a time, with
the parameters that the unit gives each instance. The egress scheduler and
launch now holds 16,251 cells at the reduced sizes, because its cell reader
and output streams moved to the landing unit, so it is laid out whole. The
plan gives every block of the NIC build, egress-mode blocks of the egress
pipeline included, with its cells on today's RTL, its port bits, the core
utilization its pins need and the command that lays it out
(`doc/pnr.rst`, Layout by submodule), summarized here with the cells of
each block at the reduced sizes of the NIC build (flow synthesis, `make pnr
... PNR_SMALL=1 PNR_TARGET=synth`):

| unit | blocks to lay out, cells | left for abstract views or an RTL change |
|---|---|---|
| egress | `mns_egress` whole 16,251 | |
| landing | landing RAM 44, cell reader 9,168, body 3,978, and the output stream split into its piece store 58, beat FIFO 9,188, two tag FIFOs 1,400 and 515 and body 19,147 (switch: each of four streams 20,521 whole) | |
| stage | layout group 7,281, lookup group 10,153, table group (overlays, action RAM, one stateful ALU, delay RAM) 28,481, exact match 21,961, ALU array 8,764, VLIW RAM 1,836, and in egress mode the layout group 7,341, lookup group 10,160 and table group 28,051 | body 3,153 (3,142 in egress mode) |
| buffer | cell store 33,044, write group (payload and header writers, bank arbiter, one free list) 19,222, read group (cell reader, release, admission) 9,834 | body 222 |
| parser | walk group (program RAMs and both parse steps) 22,326, extractor 38,164, and the walk group in egress mode 21,485 | body 25,950 in each mode |
| deparser | program RAM 30,197, write-back 24,035, template 17,775, prefix units 35,340 and 37,308, and the program RAM in egress mode 30,017 | body 4,331 in each mode, checksum body 48,795 and editor 129,781 (earlier RTL, above 40,000 cells) |

In the results below, the rows of the whole egress, buffer, parser, stage
and deparser are from the earlier runs that
stopped at global routing or before it, and the egress row is of the
egress that still held the cell reader and output streams. The blocks of a
unit follow its row. They were laid out on the RTL of `1e16ae9` at 4
threads, and a block that stopped is given at its last finished step. Only
blocks of the stage have been started, and the layout group, lookup group
and ALU array have changed since their layout. The table gives the worst
setup and hold slack of each block at both corners, and "not recorded"
where a run did not take a figure. The fast-corner slacks of the
configuration controller, the two port stages and the ingress were timed
before the report script read the extracted wires at the fast corner, so
they were taken without wires there and are marked so (`doc/pnr.rst`,
Checking a run).

| block | sizes | cells after synthesis | area (um2), utilization | unrouted nets | router DRC | setup WNS, WC | setup WNS, BC | hold WNS, WC | hold WNS, BC | run time, peak memory | make target |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `mns_cfg` | full, `N_ECC_SOURCES=17 N_INIT_SOURCES=20` (today's RTL) | 58,955 (22 macros) | 43.9% after clock tree synthesis | not routed: global routing ended with congestion (overflow 56) | | +249.8 ps after clock tree synthesis, placement parasitics (best figure, not a global-route figure) | not recorded | +50.0 ps after clock tree synthesis, placement parasitics | not recorded | about 1 hour to the end of global routing at 6 threads, 1.8 GB | `make pnr DESIGN=mns_cfg FLIST=rtl/nic.f PARAMS="N_ECC_SOURCES=17 N_INIT_SOURCES=20"` (`doc/pnr.rst`, Results) |
| `mns_cfg`, earlier RTL | full, `N_ECC_SOURCES=11 N_INIT_SOURCES=13` | 27,851 (18 macros) | 9,903, 45% | 0 of 39,888 | 0 | +701.4 ps | +1,118.4 ps, without wires | +93.7 ps | +31.1 ps, without wires | 9,827 s at 6 threads, 15.5 GB | `make pnr DESIGN=mns_cfg FLIST=rtl/nic.f PARAMS="N_ECC_SOURCES=11 N_INIT_SOURCES=13"`, then `make pnr-report DESIGN=mns_cfg` |
| `mns_nic_port` | full | 3,729 | 820, 20% (`CORE_UTILIZATION=15`, because its pins need a die perimeter of about 211 um) | 0 of 6,977 | 0 | +762.8 ps | +1,046.2 ps | +104.1 ps | +52.0 ps | 1,432 s at 2 threads, 3.5 GB, on `934c00d` | `CORE_UTILIZATION=15 make pnr DESIGN=mns_nic_port FLIST=rtl/nic.f PARAMS=`, then `make pnr-report DESIGN=mns_nic_port` |
| `mns_switch_port` | full | 44,754 | 7,020, 43% | 0 of 47,492 | 0 | +845.9 ps | +1,094.8 ps, without wires | +101.7 ps | +49.8 ps, without wires | 3,821 s at 6 threads, 16.0 GB | `make pnr DESIGN=mns_switch_port FLIST=rtl/switch.f PARAMS=`, then `make pnr-report DESIGN=mns_switch_port` |
| `mns_ingress` | reduced | 41,833 (32 macros) as laid out, 41,759 at today's reduced sizes | 17,706, 44% | 0 of 60,271 | 0 | +396.2 ps | +1,028.2 ps, without wires | +96.5 ps | +31.5 ps, without wires | 6,680 s at 6 threads, 23.4 GB | `make pnr DESIGN=mns_ingress FLIST=rtl/nic.f PARAMS= PNR_SMALL=1`, then `make pnr-report DESIGN=mns_ingress` |
| `mns_egress`, with the cell reader and output streams | reduced, `HOLD_SLACK_MARGIN=-1000` | 52,525 (61 macros) | 15,979, 41% after clock tree synthesis | not routed: global routing ended after 91 minutes with overflow 1,317 | | +419.4 ps after clock tree synthesis, placement parasitics (not a global-route figure) | not recorded | -279.2 ps, hold not repaired | -180.1 ps, hold not repaired | 130 minutes to the end of global routing, 1.8 GB | `make pnr DESIGN=mns_egress FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_TARGET=grt HOLD_SLACK_MARGIN=-1000` |
| `mns_buffer` | reduced | 59,412 (56 macros) | 104,590, 40% at the floorplan | not routed, stopped in global placement. At the floorplan, with an ideal clock and both corners together: setup +527.8 ps, hold +1.9 ps | | not recorded | not recorded | not recorded | not recorded | 19 minutes, 0.8 GB | `make pnr DESIGN=mns_buffer FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_TARGET=grt` |
| `mns_parser` | reduced | 80,153 (flow synthesis for `make netlist-test UNIT=parser SMALL=1`) | not laid out | | | | | | | | `make pnr DESIGN=mns_parser FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_TARGET=grt` |
| `mns_stage` | reduced, `STAGE_ID=0` | 80,724 (89 macros) | 34,801, 40% at the floorplan | not routed, stopped in macro placement. At the floorplan, with an ideal clock and both corners together: setup +579.1 ps, hold +23.6 ps | | not recorded | not recorded | not recorded | not recorded | 7 minutes, 0.7 GB | `make pnr DESIGN=mns_stage FLIST=rtl/nic.f PARAMS="STAGE_ID=0" PNR_SMALL=1 PNR_TARGET=grt` |
| `mns_stage_layout_group` (stage: scrub, range check, stash, crossbar) | reduced, `STAGE_ID=0` | 7,365 | 1,114, 46% | 0 of 9,817 | 0 | +1,043.7 ps | +1,500.2 ps | +103.0 ps | +51.8 ps | 28.4 minutes at 4 threads, 3.9 GB | `make pnr DESIGN=mns_stage_layout_group FLIST=syn/orfs/groups/groups.f PARAMS="STAGE_ID=0" PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_stage_layout_group`, then `make pnr-report` with the same `DESIGN` and `PNR_WORK` |
| `mns_stage_exact` (stage: exact match) | reduced, `HOLD_SLACK_MARGIN=-1000` | 21,961 (32 macros) | 12,512, 41% after global routing | 0 without a global route, detailed routing not finished | | +0.9 ps after global routing | +843.8 ps after global routing | -58.4 ps after global routing, hold not repaired, from the `i_key` port | -6.7 ps after global routing, hold not repaired | 12 minutes and 1.3 GB through global routing, 13.0 GB in detailed routing | `make pnr DESIGN=mns_stage_exact FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_stage_exact HOLD_SLACK_MARGIN=-1000`, then `make pnr-report ... PNR_TARGET=grt` |
| `mns_stage_lookup_group` (stage: key extractor, ternary match, configuration decoder) | reduced, `STAGE_ID=0`, `CORE_UTILIZATION=25` | 10,156 | 1,941, 29% | 0 of 13,597 | 0 | +1,122.0 ps | +1,543.4 ps | +100.8 ps | +51.9 ps | 46.2 minutes at 4 threads, 6.2 GB | `make pnr DESIGN=mns_stage_lookup_group FLIST=syn/orfs/groups/groups.f PARAMS="STAGE_ID=0" PNR_SMALL=1 PNR_CORES=4 CORE_UTILIZATION=25 PNR_WORK=$PWD/build/pnr/mns_stage_lookup_group`, then `make pnr-report` with the same `DESIGN` and `PNR_WORK` |
| `mns_stage_alu_array` (stage: container ALUs) | reduced | 8,612 | 864, 40% | 0 of 8,409 | 0 | +1,023.0 ps | +1,466.3 ps | +195.1 ps | +112.2 ps | 17.0 minutes at 4 threads, 3.6 GB | `make pnr DESIGN=mns_stage_alu_array FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_stage_alu_array`, then `make pnr-report` with the same `DESIGN` and `PNR_WORK` |
| `mns_stage_vliw` (stage: VLIW RAM) | reduced | 1,836 (2 macros) | 862, 43% | 0 of 2,571 | 0 | +685.3 ps | +1,188.4 ps | +106.5 ps | +46.2 ps | 7.9 minutes at 4 threads, 2.5 GB | `make pnr DESIGN=mns_stage_vliw FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_CORES=4 PNR_WORK=$PWD/build/pnr/mns_stage_vliw`, then `make pnr-report` with the same `DESIGN` and `PNR_WORK` |
| `mns_deparser` | reduced | 323,181 (flow synthesis for `make netlist-test UNIT=deparser SMALL=1`) | not laid out | | | | | | | | `make pnr DESIGN=mns_deparser FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_TARGET=grt` |
| `mns_landing` | reduced, NIC and switch | 62,862 (98 macros) and 106,693 (266 macros) | not laid out, planned by submodule (`doc/pnr.rst`, Layout by submodule) | | | | | | | | `make pnr DESIGN=mns_landing_reader FLIST=rtl/nic.f PARAMS="N_OUTPUTS=1 RETURN_DEPTH=8" PNR_SMALL=1 PNR_CORES=2 PNR_TARGET=synth PNR_WORK=$PWD/build/pnr/mns_landing_reader` and the like for each block |

The configuration controller of the earlier RTL went through the whole
flow at full size, alone on the machine's layout slot at 6 threads, in
9,827 s (2.7 hours) with a peak of 15.5 GB during detailed routing. Today's
controller is not routed (known issues). The NIC port stage of today's RTL
took 1,432 s at 2 threads with a peak of 3.5 GB. The switch port stage took
3,821 s at 6 threads with a peak of 16.0 GB in detailed routing (9,359
violations after the first pass, none after the fifth). The ingress took
6,680 s, with 600 hold buffers in global routing and a peak of 23.4 GB in
detailed routing at 5 threads (13,197 violations after the first pass, none
after the seventh). It was laid out before the header-vector containers
were cut, so its sideband is 193 bits wide instead of 116 and it has 74
cells more than at today's reduced sizes. The slacks of a routed block are
from the final database with the extracted SPEF.

Judged on all four slacks, the stage's layout group, lookup group, ALU
array and VLIW RAM meet every target. The exact match unit misses hold at
both corners after global routing, and the egress of the earlier RTL missed
it at both after clock tree synthesis (known issues). The NIC port stage
of today's RTL meets all four. The switch port stage, the ingress and the
configuration controller of the earlier RTL cannot be judged on all four,
because their fast-corner slacks were taken without wires. Every
slow-corner slack on record for these three was taken with wires and is
met. The whole buffer and stage have only a slack over both corners
together at the floorplan, and the parser, deparser and landing unit have
not been laid out.

Cells are counted after the flow's synthesis (`make pnr ... PNR_TARGET=synth`,
with `PNR_SMALL=1` for the reduced sizes). The synthesized netlist of every
block in the table below leaves reset with every control output known when
started from X in Icarus (`make netlist-reset DESIGN=...`, with
`PNR_SMALL=1` for a netlist at reduced sizes and `EGRESS=1` for an
egress-mode block). With `NO_RESET=1` the same target runs a copy of the
testbench that never asserts reset and passes only if the check then
fails, which shows that the check can see the block's reset. The planned
blocks were run on the netlists of their flow synthesis on today's RTL,
the others on earlier netlists (`doc/pnr.rst`, Netlist out of reset).

| block | sizes | cycles checked | result |
|---|---|---|---|
| `mns_egress` | reduced, today's RTL | 500 | pass, and fails without reset |
| `mns_stage_layout_group`, also egress | reduced, today's RTL | 2,000 | pass, and fails without reset through the stash, which the testbench looks up in every cycle |
| `mns_stage_lookup_group`, also egress | reduced, today's RTL | 500 | pass, `o_init_done` 20 cycles after reset, and fails without reset |
| `mns_stage_table_group`, also egress | reduced, today's RTL | 2,000 | pass, every table swept 128 cycles after reset, and fails without reset |
| `mns_stage_exact` | reduced, today's RTL | 3,000 | pass, and fails without reset |
| `mns_stage_vliw` | reduced, today's RTL | 2,000 | pass, and fails without reset |
| `mns_buffer_write_group` | reduced, today's RTL | 1,000 | pass, and fails without reset, but only through the bank arbiter and free list. The payload and header writers' outputs stay known without reset |
| `mns_buffer_read_group` | reduced, today's RTL | 1,000 | pass, every cell free, and fails without reset, but not through the cell reader, whose outputs stay known without reset |
| `mns_parser_walk_group`, also egress | reduced, today's RTL | 1,000 | pass, and fails without reset through the program RAMs. The parse steps' outputs stay known without reset |
| `mns_deparser_program` | reduced, today's RTL | 1,000 | pass, and fails without reset |
| `mns_cfg` | full | 2,000 | pass, `o_init_done` 363 cycles after reset |
| `mns_nic_port` | full | 200 | pass |
| `mns_switch_port` | full | 200 | pass |
| `mns_ingress` | full and reduced | 6,000 | pass at both, `o_init_done` 4,095 cycles after reset |
| `mns_buffer` | full and reduced | 3,000 | pass at both, every cell free after the sweep (2,051 and 259 cycles) |
| `mns_egress`, with the cell reader and output streams | reduced | 500 | pass |
| `mns_stage` | reduced | 3,000 | pass, `o_init_done` 1,030 cycles after reset, run before the action RAM and stateful arrays swept all their tiles at once |
| `mns_stage_exact` | reduced, layout netlist | 3,000 | pass, `o_init_done` 256 cycles after reset |
| `mns_stage_layout_group` | reduced, layout netlist | 2,000 | pass with the earlier testbench, which kept the stash idle, so the check also passed without reset |
| `mns_stage_lookup_group` | reduced, layout netlist | 500 | pass, `o_init_done` 20 cycles after reset, after the table sweeps that the testbench reports done |
| `mns_stage_vliw` | reduced, layout netlist | 2,000 | pass, `o_init_done` 96 cycles after reset |
| `mns_stage_alu_array`, `mns_parser_extract`, the deparser's write-back, template, prefix units, checksum unit and editor | reduced | | no testbench, the blocks have no reset input |
| `mns_buffer_cell_store` | reduced | | no testbench, the block has a reset but no control output, and its reset flops are reloaded from its inputs in every cycle |

## Known issues

| issue | reason |
|---|---|
| stash and ternary entries are not scrubbed | they are flops without check bits (the TCAM and the 16-entry stash). Their action rows are SECDED-protected and scrubbed. Check bits and a scrub read would cost about 21,600 flops and 990,000 two-input muxes over the eight stages, mostly the 256-to-1 ternary read mux (computed, not built) |
| a scrub pass over every stateful word is long | 524,288 words at about 112 cycles or more each is about 59 M cycles at the fastest rate, computed and not measured. Tests shorten a pass with `SCRUB_SELECT` and `SCRUB_ROW_LIMIT` |
| whole `mns_nic_top` not synthesized | `make synth TOP=mns_nic_top FLIST=rtl/nic.f PARAMS=` ran for 48 minutes, reached Yosys `share` in the coarse part of `synth` (before techmap and ABC) at 9.2 GB resident, peaked at 6.0 GB earlier in `check`, and was stopped when the machine's free memory fell below 3 GiB with other runs on it. A hierarchical synthesis of the whole top (the OpenROAD flow's `SYNTH_HIERARCHICAL`, which synthesizes each unique module once) has not been tried, because it must run alone on the machine and a layout and other runs were on it. `make synth` instead synthesizes and times every unit and the paths between them one by one at full size (measured results above) |
| switch build: DWRR per output is shorter than the acceptance run | 5,400 frames of 60 to 128 bytes with the 3% limit. The 20,000 mixed-packet run is on the NIC build |
| switch build: the scrub slot race is looser than on the NIC build | the four ports start a cycle apart at 50 Gb/s each, miss their slots in the same round and leave four idle cycles in a row at the ingress, so the counter's update follows the scrub slot 4 cycles later instead of in the next cycle. The update in the cycle right after the slot is run on the NIC build only (`scrub_slot_races_stateful_updates`) |
| switch build: limit tests hold their queues with a zero quantum | the model cannot tell when an output held by `tready` low has read, and so freed, the cells of the packets in its FIFOs, so the tests that go to a buffer limit hold their queues with a DWRR quantum of zero instead. Open answers from cell frees are followed as on the NIC build |
| buffer answers left open near the limits | where a frame's admission depends on a cell free or a bank choice that the ports do not show (at a module's quota while its cells may be freed, or above about 1,950 held cells after a release), the model allows both outcomes and the scoreboard follows the one the block shows (`doc/interface.rst`, Buffer admission). Until a packet's outcome is shown its module's count is carried as a range capped at its static quota, so a later answer of that module can be open where an exact model would decide it. The model still stops when such a frame updates a stateful word or the ECC log. In the buffer-full runs with credit during the fill nearly every drop reason is open and is taken from the module's counters, so those runs check the split between quota and full refusals only through each module's total |
| formal checks that are bounded or reduced | egress queue order is proved at 2 queues and 8 cells (16 cells did not close within 7 minutes). The stateful forwarding window is proved at 4 words (8 words closed in 117 s by hand), and its check-bit errors enter only through the injection path of a maintenance write (code bit 0, or bits 0 and 1), so errors at other bit positions are not formally checked. The free list is proved at 4 rows (8 rows ran past 5 minutes). The buffer admission proof uses 4 banks of 4 rows with the writers, release path, reader and cell store cut out, so it assumes the writers' rules that the tests assert. 8 rows closed in 161 s by hand and is left out of `make formal` for time. The DWRR wait bound is proved for 3 queues with restricted lengths and quanta. The sequencer proof uses 64-bit record data and the decoder proof records of 2 data words. The 1,024-bit form closed in 80 s and the 16-word form, error log included, in 18 s (Bitwuzla) when run by hand and are left out of `make formal` for time. The overlay bank is proved unit by unit, each unit assuming the rule that the one before it proves, with the outputs of every table RAM free. The four-port ingress of the switch build runs its checker in the switch top-level tests only, and a stage's instruction read is checked for its row address whatever its read enable (`doc/verification.rst`, Overlay bank of a packet) |
| landing slot proofs split at the ports | the launch (`egress_launch`) and the landing buffer (`landing_slots`) are proved each with the other's rule assumed, the launch at 4 slots on one output and 2 slots on each of four outputs with its queues cut out, and the landing buffer with its output streams and cell reader cut out. That the egress pipeline carries each launch's `egress_desc` to the landing unchanged is not proved. Both checkers run in both top builds, where each asserts the rule that the other proof assumes (`doc/verification.rst`, Landing slots and the bank at the egress launch) |
| mutant M012 proved equivalent only with the push length clamped | The editor check holds while the push length stays within the 64-byte template. The deparser clamps it, which `deparser_push` proves, but the editor alone is not equivalent for longer pushes. The editor check takes about 5 minutes and runs under `make mutant-proofs`, outside CI |
| formal rules that run in one form only | the free list's rule that every row is on the list exactly once reads the ring RAM and prefetch flops and runs only in the proof, and so do the egress queue rules on the lists, prefetch slots and link RAM and the stateful rules on the RAM words, the reads in flight and the window. The properties that they support run in both forms. The buffer admission checker runs only in the proof, and its properties run in simulation as the RTL's own assertions. Proofs define `SYNTHESIS` because `read_slang` rejects the RTL's own concurrent assertions, so those assertions run only in Verilator, except those of `mns_cfg_irq` and `mns_cfg_sequencer`, which `dv/formal/cfg_rtl_asserts.sby` proves from rewritten copies. The checker files in `dv/formal` are not Verible-formatted, because Verible cannot parse their conditional port lists |
| busy flag and interrupt path after the decoder have no formal property | the sequencer's share of `STATUS.BUSY`, the OR that forms it, `IRQ_STATUS.MGMT_ERROR` and the register reads are checked only by the `dv/cfg` tests. The decoder proof lets the error log trail the stream by one word and leaves busy free in the cycle after each accepted word. The specification gives the log's cycle from the cycle in which the decoder checks a word, which a waiting record can delay, and no cycle for busy |
| long top-level runs | the Verilated NIC top takes about 0.7 ms of CPU per cycle on a quiet machine and 1.1 ms or more on a busy one. About 72% of a top-level test's CPU time is spent in the Verilated model and the rest mostly in Python (perf on `random_traffic`, `doc/verification.rst`, Model profile, Testbench speed and Reference model speed). A profile by RTL module (`make model-profile`) found the deparser's byte select (20.5% of the model) and the table RAMs' write port mux, which ran on every input change, as the largest costs. Their rewrite in forms that Verilator evaluates cheaply took about 25% off the CPU time of `top_tb.random_traffic` (21.05 to 15.86 s, 0.92 to 0.69 ms per cycle) and of `top_tb.latency`, and 19% off `switch_tb.random_traffic` (1.40 to 1.14 ms per cycle), with identical logs. The rest of the model's time is spread over the design, no RTL module holding more than about 9% of it. The init sweep and the image load are 46% of the cycles of a short test and are repeated by every top-level test, and the image load is bound by the management stream. A faster testbench and reference model left the CPU time of each measured test within about 5%. C++ optimization does not shorten a run: -O1 (used for every build) runs within about 5% of Verilator's default -Os and compiles in about half the CPU time, -O2 runs up to 14% slower, and `--threads 2` costs 88% more CPU for no gain in wall time (`doc/verification.rst`, Model optimization level). With the egress pipeline, the deparser's write-back builds its byte masks without shifting the whole window, and the RAM wrapper's address checks count their first two edges instead of starting with `##2`. Together they took 14.2% off the CPU time of `top_tb.random_traffic` in a pair of runs (30.94 to 26.55 s, 805 to 939 cycles per CPU second) with identical logs (`doc/verification.rst`, Byte masks of the write-back and Address checks of the RAM wrapper) |
| `dwrr_backpressured_tenant` depends on `dwrr_shares` | it takes its run without the backpressured module from `dwrr_shares` through a result file keyed by the build and the testbench sources, and waits up to 30 minutes for it. If `dwrr_shares` is killed hard, its marker can hold that wait. Run alone, the test simulates both runs. That order passed once, with egress programs on every module, when `dwrr_shares` had been given the same pytest worker after it |
| full-size netlist tests of the parser, deparser and stage not run | `make netlist-test` has run the configuration controller, ingress, egress and buffer netlists at full size, and the parser, deparser and stage at the reduced sizes only. The full-size deparser's Verilator build was stopped at 9.1 GB beside a layout after Yosys had flattened its netlist (7.8 GB, 4.5 minutes), the parser's flattening was stopped at 5.9 GB, and the stage's netlist is larger again. These ran before netlist builds split long C++ functions. Without the split one compiler process of the reduced-size parser build reached 7.9 GB and was killed, and with it the whole run peaked at 1.6 GB. The full-size builds have not been tried again with the split (`doc/verification.rst`, Synthesized netlists) |
| deparser not synthesized with the port registers | the registers that keep unit inputs off the macro pins (`doc/pnr.rst`, Ports and macros) changed the deparser, and its figure above is from `dcf5c98`. The deparser takes about 40 to 70 minutes on the machine's one synthesis slot. The parser, stage and paths between units have been timed since on today's RTL |
| four units not laid out to a routing figure, and the egress not laid out on today's RTL | the buffer, stage, parser and deparser do not fit detailed routing in 24 GiB at the reduced sizes as whole units (the ingress at 41,833 cells already took 23.4 GB), and their whole-unit runs stopped before a global-route figure (table above, `doc/pnr.rst`, Global-route figures). They are planned as 21 blocks, groups of small submodules among them, each with its make command (`doc/pnr.rst`, Layout by submodule). Of the stage's blocks, the group of scrub sequencer, range check, stash and crossbar, the group of key extractor, ternary match and configuration decoder, the container ALU array and the VLIW RAM met every target, but all of them except the VLIW RAM have changed since and are to be laid out again. The exact match unit stops short of routing: with the config's hold margin, clock tree synthesis stops when the hold repair reaches its buffer limit, because 231 key register bits loaded straight from `i_key` miss hold at the slow corner by up to 58.4 ps (the clock there arrives later than the 300 ps minimum input delay) and no register can go in front of them. Run without hold repair, it reaches global routing with +0.9 ps of setup slack and -6.7 ps of hold slack at the fast corner, on 11 macro write data pins driven by a flop of the RAM wrapper. Its detailed routing was killed once by the kernel at 13.0 GB when the machine ran out of memory and stopped once for time. No other block has been started. The egress, now 16,251 cells without the cell reader and output streams, is laid out whole and has not been started either. The logic in the module body of each unit and of the deparser's checksum unit is to be laid out as that module's top with its submodules as abstract views, which the config does not read yet. Several blocks take inputs to RAM macro pins without a flop (the stage's overlays, action, VLIW, stateful and exact RAMs, the buffer's link RAMs and free-list rings, the parser's program RAMs), which a block laid out alone must close with hold repair. The cell store and the egress now register every input before their macros (`doc/pnr.rst`, Inputs at macro pins) |
| fast-corner layout slacks of three blocks taken without wires | the report script once read the extracted SPEF without a corner, which annotated the slow corner only, so the fast-corner slacks of `mns_switch_port`, `mns_ingress` and the earlier `mns_cfg` (hold at BC among them) were timed with no wire capacitance. The script now reads the SPEF at each corner and fails when a net has no wires at either corner. The NIC port stage was laid out again on today's RTL and meets all four slacks. The switch port stage (about an hour at 16 GB) and the ingress (about two hours at 23.4 GB) were not laid out again, because the machine's one layout slot went to the configuration controller, so they cannot be judged on setup and hold at both corners. Their RTL is unchanged since their layout except the ingress sideband noted above (`doc/pnr.rst`, Checking a run) |
| configuration controller of today's RTL not routed | with the egress pipeline's ECC and init sources and the ECC drop counts in flops, `mns_cfg` holds 58,955 cells after the flow's synthesis at full size and 71,263 at the reduced sizes (`make pnr DESIGN=mns_cfg ... PNR_SMALL=1 PNR_TARGET=synth`), above the 40,000-cell rule. Two full-size runs stopped: at the default utilization global routing ended with congestion (total overflow 56) after clock tree synthesis at +249.8 ps setup and +50.0 ps hold (placement parasitics, 11,500 hold buffers), and at 30% clock tree synthesis hit the hold buffer limit with -71.1 ps left on the ECC event registers, which take their inputs straight from the ports. It is to be laid out by submodule, which was not started (`doc/pnr.rst`, Results). Its netlist reset check was not run on today's RTL |
| exact match unit misses hold at both corners | after global routing, run without hold repair, `mns_stage_exact` has a worst hold slack of -58.4 ps at WC (231 key register bits loaded straight from `i_key`) and -6.7 ps at BC (11 macro write data pins of way 1). It has not been detail-routed (`doc/pnr.rst`, Results by submodule) |
| egress of the earlier RTL missed hold at both corners | the whole egress, with its cell reader and output streams, had a worst hold slack of -279.2 ps at WC and -180.1 ps at BC after clock tree synthesis, run without hold repair, on the input paths to its cell macros. Those macros have since moved to the landing unit, and the egress of today's RTL has not been laid out (`doc/pnr.rst`, Global-route figures) |
| netlist reset check cannot see the reset of some blocks | a flop that idle inputs reload in every cycle becomes known without reset, so `make netlist-reset ... NO_RESET=1`, which runs a copy of the testbench that never asserts reset, finds that the outputs of the buffer's payload and header writers and cell reader, the two parse steps and the stage's scrub sequencer stay known without reset. Their groups' checks fail without reset only through other members. The stage layout group's testbench now looks up its empty stash in every cycle, so its check fails without reset as it must (`doc/pnr.rst`, Netlist out of reset) |
| reduced sizes above 40,000 cells | `MNS_LAYOUT_SMALL` brings the ingress to 41,759 cells, about the 40,000 the layout rule asks for, and the egress, without its cell reader and output streams, to 16,251, but leaves the buffer at 59,412, the stage at 80,724, the parser at 80,153 and the deparser at 323,181 on the RTL before the egress pipeline, which were not counted again because a synthesis that large needs the machine's heavy slot (`make pnr ... PNR_SMALL=1 PNR_TARGET=synth`). What is left is logic on the widths that the reduced sizes must keep (`doc/pnr.rst`, Blocks and sizes). Split by submodule or group, every block of these units is at most 38,164 cells on today's RTL except two of the deparser, counted on the RTL of `1e16ae9`: the editor (129,781 cells), whose pop and push shifters sit in one module body with no submodule, and the body of the checksum unit outside its two prefix units (48,795). Neither can be split further without an RTL change (`doc/pnr.rst`, Layout by submodule) |
| full-size egress stops in the flow's synthesis | Yosys infers the per-queue state arrays of 33 queues as memories of up to 6,912 bits, over the flow's `SYNTH_MEMORY_MAX_BITS` of 4,096. At the reduced sizes they have 4 rows and pass |
| area of the stateful arrays and the parser | each 32,768-word stateful array maps to 256 `fakeregfile_128x64` tiles. The parser holds 72,954 flops in 646,380 cells at full size (`make synth SYNTH_UNITS=parser`), and 19,071 of the flops carry its program beside the packet through the eight steps |
| reduced-size traffic has no pipeline drops and no frame over 2,048 bytes | after a pipeline drop the model leaves cell frees open for up to 1,200 cycles, as the specification allows, and with 1,024 cells its buffer answers then become open at line rate, so the model stops on the stateful tenant's frames (frame 228 of 1,200 with drops, 840 with jumbo frames and no drops). Drops, jumbo frames and the segment limit are checked at full size. A tighter bound on when a release frees its cells would let them back in at the reduced sizes |
| the reference model's egress pass takes some of its timing from the testbench | the launch order, M3, M4, the cycle of a commit's flip and the start of a record's hold are not visible at the ports or not predicted, so the testbench gives them. The model predicts whether an issue spent a credit from its own drop mode, and the testbench checks that against the bit seen at the launch, except while a drop mode record is on its way, when the model takes the bit. The model does not time the landing buffer, the output join, the launch arbitration, the egress maintenance slots or the egress enable's two-cycle delay, and it does not walk the egress scrub classes (`doc/verification.rst`, Egress pass). At the top level the testbench also gives the model the block's drop mode at a launch while a drop mode record that the model has already taken may not have reached the block, because the model applies a record when the test sends it |
| unit models | each unit's own test model was written by the unit's designer from the unit's document. The top-level model and the top-level tests were written by verifiers who did not read the RTL |
| M4 not always checked against the buffer counts | the top-level testbenches fail on an M4 outside the model's bound, on both builds. The bound comes from the module's counts one cycle either side of the issue, but only the static quota bounds it more than 1,024 cycles back, or behind the latest admission request while the module has a packet whose admission is still open. Of the 18,588 launches of `dwrr_shares`, 3,413 are of packets with a decided admission, and 3,079 of those are checked against the counts. The others, of modules at their quota with open admissions, are checked by the model mostly against the quota (`doc/verification.rst`, Egress pass) |
| egress pipeline timing runs not finished | `make unit-timing` ran at full size on the landing unit, configuration controller, buffer, egress, ingress, ingress deparser, ingress stage, egress stage, ingress and egress parser and the paths between units (`UNIT=core`), and with the parameters of the switch build on the egress, landing unit, ingress, buffer and paths between units (`egress_switch`, `landing_switch`, `ingress_switch`, `buffer_switch`, `core_switch`), and each meets 2,500 ps (Measured results). The ingress parser was timed whole (`make parser-timing`). The egress deparser and the ingress deparser with the switch parameters (`deparser_switch`) were not run, because each takes about 36 minutes and 3.5 GB on a machine shared with other runs. The deparser row predates the write-back byte mask rewrite, which was timed alone (`doc/verification.rst`, Byte masks of the write-back) |
| other modules wait behind a large backlog's landing slots | DWRR orders the issues of an output, but the output sends its landing slots in ring order, so a packet of another module waits behind every slot of its output reserved before it. In `drop_mode_on_large_backlog` the other modules' latency (first beat to last beat) was 183.7 cycles on average and at most 206 on the NIC build while the held backlog built up to 7,004 cells, and 2,932.7 and 5,270 while it drained, dropped or sent alike. On the switch build it was 204.3 and 273, then 5,964.7 and 8,720. No figure of the specification bounds this wait |
| switch build without the 20,000-packet DWRR run | the acceptance run of 20,000 packets at 1:2:4:8 runs on the NIC build only, with an egress program on every module. The switch build runs `switch_tb.py::dwrr_per_output` (5,400 frames on two outputs) with the same egress programs. `dwrr_per_output` took 159 s for its 5,400 frames and `dwrr_shares` 594 s on the NIC build, whose cycles cost less, so a 20,000-packet switch run would add more than 10 minutes to CI and was not written |
| descriptor row read after its header cell 0 is freed | design review 17 asks for a check that no descriptor row is read after its header cell 0 is freed. `buffer_limit_behind_landing` checks every byte and owner after the buffer's limit on both builds, but no top-level test observes the row reads, because they are not at the tops' ports |
| the top-level check that no stream accepts a transfer in reset is cleared by every reset | `NicEnv` counts transfers taken while `i_rst_n` is low, but `NicEnv.reset()` clears the count before it releases reset, so the check at the end of a test never fails for a reset made through `env.reset()`. `dv/top/reset_tb.py` and `dv/switch_top/reset_tb.py` keep their own counts through every reset and check every ready in every reset cycle, so the ports are checked there. The environment was left as it is, to keep every other test's behaviour unchanged |
| reference model's ingress scrub walk and owner rule of the full sizes only | `dv/model/mns_model/scrub.py` takes the full-size row count of every ingress RAM class and decodes the bucket of an exact action row as `(row >> 2) & 0x3FF`, which at the reduced sizes is `(row >> 1) & 0xFF`. No reduced-size test walks the ingress classes through the model, so no test is wrong today, but such a test would predict the wrong rows and owners. The egress owner tests compute the owner from the specification's rule in the test (`dv/top/scrub_tb.py::egress_stateful_word_owner`), and the model does not walk the egress classes (see above) |
| landing unit above 40,000 cells at the reduced sizes | the flow's synthesis gives 62,862 cells on the NIC build and 106,693 on the switch build, so it is planned submodule by submodule like the other large units, with no block above 20,521 cells (`doc/pnr.rst`, Layout by submodule). None of its blocks has been laid out, and the body of its NIC output stream, like the other module bodies, needs the abstract views that the config does not read yet. Counted whole, the NIC stream holds about 21,100 cells more than its parts counted apart, which has not been traced |
