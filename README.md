# Minas-RMT

Minas-RMT is a multi-tenant match-action pipeline for a 200 Gb/s SmartNIC.
It serves 32 tenant modules and an operator module (module 32) with eight
match-action stages, a 192-byte header vector per cycle at 400 MHz, exact,
ternary and stateful tables partitioned per module, overlay tables indexed
by module ID and bank, and hitless per-module reconfiguration through a
dedicated management stream. One core (`mns_core`) is shipped in two
builds: `mns_nic_top` (one 1,024-bit MAC stream in, one 1,024-bit host
stream out with credits) and `mns_switch_top` (four 256-bit ports each way).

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
 AXI4-Lite  <--> registers, counters, interrupts                     | egress |--> tx ports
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
| `dv/` | cocotb tests per unit, the reference model (`dv/model`), top-level tests (`dv/top`), the mutant table |
| `doc/` | user guide and specification |
| `syn/` | Yosys elaboration and synthesis scripts, OpenROAD flow configuration |
| `sw/` | register header |
| `scripts/` | mutant draw and run, H3 constant table generator |

## Running

The test command is `bash .ci/run`. It checks the tools, builds the Python
virtual environment (`make venv`) and runs `make ci`, which is
`make lint elab test` followed by the CI mutants.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build's top, waivers in `rtl/lint_waivers.vlt` |
| `make elab` | Yosys with `read_slang` on each build, failing on latches, loops, undriven or multiply driven nets |
| `make test` | every unit and top-level test with pytest and cocotb on Verilator |
| `make mutants` | the planted faults of `dv/mutants.tsv`, each on a copy of `rtl/` |
| `make synth TOP=... FLIST=...` | Yosys synthesis to ASAP7 and OpenSTA at the slow corner (outside CI) |
| `make pnr DESIGN=...` | the OpenROAD flow on one block (outside CI) |

## Features that work now

Each line names the tests that show it. Unit tests run under `make test`.

| feature | shown by |
|---|---|
| NIC port stage, start bit in `tuser`, classification by VNI (VXLAN, Geneve), VLAN (outer tag of QinQ) and port default, every ingress drop reason, packet and bit-rate policers, launch 5 cycles after a 60-byte frame's beat | `dv/ingress` |
| switch port stage, four 256-bit ports packed into slots, fixed first-beat phase, first word at a constant 5 cycles | `dv/switch_port` |
| packet buffer: four banks, greedy most-free bank choice for up to three writes a cycle, two-cell headers in one cycle, reservations, static quota and dynamic threshold, release path, cell audit | `dv/buffer` |
| parser: per-module parse programs in two banks, eight unrolled steps, parse errors including reads past the frame end, header cache | `dv/parser` |
| match-action stage: key extractor and mask, H3 exact match with stash, ternary match with range masking, action RAM, VLIW ALUs, segment ranges and partition drops, SECDED on every table RAM, two stateful ALUs with an eight-deep forwarding window and maintenance slots | `dv/stage` |
| deparser: write-back of extracted and written containers, pop and push with length fields, IPv4 checksum, incremental TCP and UDP checksums | `dv/deparser` |
| egress: 33 queues as interleaved lists, one packet a cycle from one queue, DWRR, host credits, realignment of header and payload cells | `dv/egress` |
| configuration: management records with start-bit framing, malformed-record log, commit and drop mode sequencing, sync, stateful writes as maintenance slots, AXI4-Lite registers, 64-bit counters, interrupts, error injection | `dv/cfg` |
| common library: 1R1W and single-port RAM wrappers with ASAP7 macro tiling, TCAM, SECDED, FIFO | `dv/common_units` |
| both builds lint clean and elaborate without latches, loops, undriven or multiply driven nets | `make lint`, `make elab` |
| NIC top level: random traffic from all 33 modules checked packet by packet against the reference model, host backpressure, credits, reset in mid-traffic, a transfer on every port in the first cycle after reset, free-cell audit | `dv/top` |

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| 64-byte frame (60 stream bytes), first beat accepted to descriptor linked into its queue, NIC build | constant, at most 110 cycles | 106 cycles (descriptor on the enqueue port at 105, linked one cycle later), the same idle and with the other modules loaded | `make test` (`dv/top` `latency`) |
| line rate at 200 Gb/s, all 33 modules active, frame sizes 64, 65, 128, 129, 132, 133, 256, 260, 261, 1,500 and 9,216 bytes | no drop, all delivered | 200.0 to 200.4 Gb/s offered and delivered at every size, no drop | `make test` (`dv/top` `line_rate`) |
| one egress queue of 60-byte packets | one packet per cycle | 1.0 packet per cycle | `make test` (`dv/egress` `single_queue_rate`) |
| first word of a 64-byte frame on the switch port stage | constant | 5 cycles on every port, with the other ports idle or loaded | `make test` (`dv/switch_port`) |
| full-size match-action stage at the ASAP7 slow corner, before placement, RAMs as macros | 2,500 ps | +87.8 ps worst setup slack (64-bit D ALU add into the cycle-8 vector register) | `make stage-timing` |
| whole parser at the ASAP7 slow corner, before placement, after pre-placement buffering | 2,500 ps | +411 ps worst setup slack (SECDED syndrome of a transition row to the ECC event register) | `make parser-timing` |
| mutants run in CI | every one killed, at most two waived | 29 killed, 1 waived as equivalent (M012), 1 retired because it does not build (M026) | `make mutants` |

The DWRR share and backpressured-tenant targets and the full-reload target
are not measured yet (see the known issues). The stage and parser figures
leave out placement, wire delay, the clock tree and the fast corner. The other units
have no closed timing figure yet, as listed below.

## Known issues

| issue | reason |
|---|---|
| top-level test `cut_and_oversize_frames` fails | a long frame cut after its third beat, or longer than 9,212 bytes, ends its payload without `o_payload_last` and trips the buffer assertion `a_end_finds_chain`. Marked as an expected failure in `dv/top/test_top.py` |
| scrubber not built | the configuration controller has no scrubber and the lookup-table RAMs have no scrubber read port. Stateful scrub slots exist in the stage and are tested there with slots made by the testbench |
| DWRR acceptance target not measured at the top level | weights 1:2:4:8 over 20,000 mixed packets and the backpressured-tenant case run only in the egress unit test (3,000 packets, shares within 0.1%) |
| full reload of one module not measured | the bit-identical output of the other modules and the 150-cycle commit figure have no top-level test yet |
| switch build not simulated end to end | `mns_switch_top` is linted and elaborated, and its port stage and ingress are tested, but no top-level test runs it. Its 110-cycle latency follows from the unit latencies and is not measured |
| buffer, deparser, egress and ingress not timed | no slow-corner run with buffered fanout has been made on them |
| coverage and formal targets not in CI | every unit now runs at the top level, so `make coverage` and `make formal` are due, and neither exists yet |
| `make pnr` not run on any unit | only the default RAM wrapper block has been through the flow |
| area | each 32,768-word stateful array maps to 256 `fakeregfile_128x64` tiles, and the parser is about 176,000 flops, of which about 113,000 hold its 32 transition RAMs (66 x 53 bits each, under the 4,096-bit macro limit) and about 32,000 carry its program beside the packet |
| CI time | `bash .ci/run` took about 40 minutes on a heavily loaded 8-core machine (22 minutes of tests, most of it the NIC top-level build and simulation, and 13 minutes of mutants), above the ten-minute aim |
| unit models | each unit's own test model was written by the unit's designer from the unit's document. Only the top-level model was written by a verifier who did not read the RTL |
