"""Switch top-level drop tests"""

import random

import cocotb
from cocotb.triggers import ClockCycles
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether

from dv.model.image import ImageBuilder, key_bits, vliw_row
from dv.model.mns_model import constants as c
from dv.model.mns_model.admission import RELEASE_BOUND
from dv.model.mns_model.records import Record
from dv.model.programs import L2Forward, build_image, parse_graph, write_parse_graph
from dv.model.traffic import pad
from dv.switch_top.buffer_full_tb import overlap_answers, watch_overlaps
from dv.switch_top.switch_env import BEAT_BYTES, N_PORTS, HeldQueuesEnv, SwitchEnv
from dv.switch_top.switch_tb import IMAGE_DIR, PortForward, classify_all, forward_image, tagged_frame, wire_cycles

# Port defaults of the drop test, ports 0 and 3 have none
PORT_DEFAULTS = {1: 18, 2: 19}
RESERVED_PORT = 7777
# Buffer fill: 60-byte frames of the fillers on four ports, then jumbo frames on one port
FILLERS = range(16)
FILL_CELLS = 7800
JUMBO_MODULES = range(16, 28)
THRESHOLD_MODULE = 28
FITS_MODULE = 29
THRESHOLD_FRAMES = 3
JUMBO_CELLS = c.LONG_RESERVE_CELLS
# Jumbo frames on all four ports: a one-cell fill, then rounds of a jumbo frame and one-cell frames on every port
OVERLAP_FILL_CELLS = 7600
OVERLAP_FILLERS = range(12)
OVERLAP_JUMBO_MODULES = range(12, 28)
OVERLAP_SHORT_MODULES = range(28, 32)
OVERLAP_ROUNDS = 4
OVERLAP_SHORT_FRAMES = 20
# Port p starts with p times this many one-cell frames, so that one port's one-cell frames end inside another's jumbo
OVERLAP_STAGGER_FRAMES = 18
# Beats of the cut frames, and stream lengths of the oversize frames
CUT_BEATS = (1, 2, 3, 4, 5, 8, 9, 72)
OVERSIZE = (9213, 9340, 9400)

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}


def outcomes_by_port(env: SwitchEnv) -> list:
    """Drop reasons the model gave to the frames of each port."""
    reasons = [set() for _ in range(N_PORTS)]
    for frame in env.rx_done:
        if frame.outcome is not None and frame.outcome.reason is not None:
            reasons[frame.port].add(frame.outcome.reason)
    return reasons


def reason_names(reasons) -> str:
    return ", ".join(c.DROP_NAMES[reason] for reason in sorted(reasons)) or "none"


def held_image(name: str, threshold: bool = True):
    """Every module forwards to output m mod 4 with its queue held, and one module may have alpha 1/16."""
    builder = ImageBuilder()
    classify_all(builder, range(c.N_MODULES))
    build_image([PortForward(module, module % c.N_STAGES, module % N_PORTS) for module in range(c.N_MODULES)], builder)
    if threshold:
        builder.buffer_quota(THRESHOLD_MODULE, c.N_CELLS, 0)
    for module in range(c.N_MODULES):
        builder.dwrr_quantum(module, 0, module % N_PORTS)
    title = "every queue held" + (", one module with alpha 1/16" if threshold else "")
    return builder.save(IMAGE_DIR / name, title)


class NumberedFrames:
    """One-cell frames of each module, told apart by their source address."""

    def __init__(self, modules, generator: random.Random):
        self.templates = {module: bytearray(tagged_frame(module, 60, generator)) for module in modules}

    def frame(self, module: int, index: int) -> bytes:
        frame = self.templates[module]
        frame[6:12] = (0x0200_0000_0000 | index).to_bytes(6, "big")
        return bytes(frame)


async def compare_held(env: SwitchEnv, label: str):
    """BUFFER_RESERVED and BUFFER_HELD against the model, within its open packets if it has any."""
    exact = env.model.buffer.totals(with_pending=False)
    pending = env.model.buffer.totals()
    seen = (await env.read(c.REG_BUFFER_RESERVED), await env.read(c.REG_BUFFER_HELD))
    env.log.info(
        "cycle %d: %s reserved %d, held %d, model %d, %d, %d packets open",
        env.cycle,
        label,
        *seen,
        *pending,
        env.model.undecided_count(),
    )
    if exact == pending:
        assert seen == exact, f"{label} the buffer holds {seen}, the model {exact}"
    else:
        assert all(low <= value <= high for value, low, high in zip(seen, exact, pending)), (
            f"{label} the buffer holds {seen}, the model {exact} to {pending}"
        )


def answers_by_note(env):
    """Group the answers of the frames by their note and log a count of each."""
    by_note = {}
    for frame in env.rx_done:
        reason = frame.outcome.reason if frame.outcome is not None else None
        by_note.setdefault(frame.note, []).append(c.DROP_NAMES.get(reason, "admitted"))
    for note, results in by_note.items():
        env.log.info("%s frames: %s", note, {name: results.count(name) for name in sorted(set(results))})
    return by_note


@cocotb.test()
async def drop_reasons(dut):
    """Every drop reason of the ingress and of the pipeline on each of the four ports."""
    env = await SwitchEnv.create(dut)
    env.log_frames = True
    await env.start()
    generator = random.Random(41)
    builder = ImageBuilder()
    programs = []

    # Modules 1 to 17, one reason each, and a port default on ports 1 and 2
    for module in range(1, 18):
        builder.vlan_map(100 + module, module)
        if module != 2:
            builder.module_enable(module)
    for port, module in PORT_DEFAULTS.items():
        builder.port_default(port, module)
        builder.module_enable(module)
        programs.append(PortForward(module, module % c.N_STAGES, port))
    for module in (1, 3, 4, 6, 8, 9, 10, 11, 12, 13, 16):
        programs.append(PortForward(module, module % c.N_STAGES, module % N_PORTS))
    programs.append(L2Forward(17, 1, {0x020000000011: 2}))
    builder.reserved_port(RESERVED_PORT)
    builder.policer(4, packet_rate=0, packet_burst=3)
    builder.policer(6, byte_rate=0, byte_burst=1000)
    builder.buffer_quota(7, 0)
    write_parse_graph(builder, 7, 0, *parse_graph())

    # Module 15: a partition past the end of the exact table, module 16: a stateful ALU with no words
    write_parse_graph(builder, 15, 0, *parse_graph({0: (("H0", 0), ("W0", 2))}))
    builder.key_extract(0, 15, 0, h0_sel=0, w0_sel=0)
    builder.key_mask(0, 15, 0, key_bits(h0=0xFFFF, w0=0xFFFFFFFF))
    builder.segment(0, 15, 0, exact_base=1016, exact_count=16)
    build_image(programs, builder)
    builder.segment(4, 16, 0, default_action=5)
    builder.vliw(4, 16, 0, 5, vliw_row(stateful=({"op": "add", "operand": 0x41}, None)))
    await env.load_image(builder.save(IMAGE_DIR / "drop_reasons.img", "one module per drop reason"))

    # Module 13: a double-bit error injected into its deparser program
    await env.write(c.REG_ERR_INJECT, c.RES_DEPARSE | c.ERR_INJECT_DOUBLE | c.ERR_INJECT_ARM)
    env.model.arm_injection(c.RES_DEPARSE, 0, double=True)
    injected = ImageBuilder()
    injected.deparse(13, 0)
    await env.configure(injected)
    assert not await env.read(c.REG_ERR_INJECT) & c.ERR_INJECT_ARM, "ERR_INJECT still armed after the write"

    # Module 3 in drop mode
    await env.configure_words(Record(c.OP_DROP_ON, module=3).words())

    # Every case on every port, the ports running side by side
    def cases(port: int) -> list:
        frames = [
            (pad(Ether() / IP() / UDP(), 60 + 20 * port), False, "untagged"),
            (tagged_frame(2, 60, generator), False, "disabled"),
            (tagged_frame(3, 100, generator), False, "reloading"),
            (tagged_frame(1, 60, generator, dport=RESERVED_PORT), False, "reserved port"),
            (tagged_frame(1, 60, generator), True, "MAC error"),
            (tagged_frame(1, 1000 + 300 * port, generator), True, "MAC error on a long frame"),
            (tagged_frame(1, 59 - 4 * port, generator), False, "runt"),
            (tagged_frame(1, 9213 + 61 * port, generator), False, "oversize"),
            *[(tagged_frame(4, 60, generator), False, "packet policer") for _ in range(2)],
            *[(tagged_frame(6, 400, generator), False, "byte policer") for _ in range(2)],
            (tagged_frame(7, 60, generator), False, "quota"),
            (tagged_frame(7, 2000, generator), False, "quota on a long frame"),
            (tagged_frame(13, 60, generator), False, "ECC"),
            (tagged_frame(14, 60, generator), False, "parse error"),
            (tagged_frame(16, 60, generator), False, "stateful range"),
            (tagged_frame(17, 60, generator), False, "program drop"),
            (tagged_frame(1, 200, generator), False, "delivered"),
        ]
        for index in range(6):
            frame = bytearray(tagged_frame(15, 60, generator))
            frame[0:6] = ((port * 6 + index) << 40 | 0x0200_0000_0000).to_bytes(6, "big")
            frames.append((bytes(frame), False, "partition"))
        return frames

    for port in range(N_PORTS):
        for frame, mac_error, note in cases(port):
            env.send_nowait(frame, mac_error=mac_error, note=note, port=port)
    await env.drain()

    # Error flags and logs
    assert await env.read(c.REG_ECC_DOUBLE_LO) == 1 << 13
    log = await env.read(c.REG_ECC_LOG)
    expected_log = 1 << 31 | 1 << 30 | 13 << 24 | c.RES_DEPARSE << 16 | 13 * 2
    assert log == expected_log, f"ECC_LOG {log:#x}, expected {expected_log:#x}"
    assert await env.read(c.REG_IRQ_STATUS) & c.IRQ_ECC_DOUBLE
    await env.configure_words(Record(c.OP_DROP_OFF, module=3).words())
    await env.finish(modules=[*range(20), c.OPERATOR_MODULE])
    env.report_outcomes()

    # Each port reached every reason, the policers and the port defaults between them
    expected = set(range(1, c.N_DROP_REASONS)) - {c.DROP_PPS_POLICER, c.DROP_BPS_POLICER, c.DROP_BUFFER_FULL}
    reached = outcomes_by_port(env)
    for port in range(N_PORTS):
        dut._log.info("port %d: drop reasons %s", port, reason_names(reached[port]))
        wanted = expected - ({c.DROP_UNCLASSIFIED} if port in PORT_DEFAULTS else set())
        assert wanted <= reached[port], f"port {port} did not reach {reason_names(wanted - reached[port])}"
    for reason in (c.DROP_PPS_POLICER, c.DROP_BPS_POLICER):
        assert any(reason in port_reasons for port_reasons in reached), f"no frame dropped as {c.DROP_NAMES[reason]}"
    policed = {module: env.model.counters[module][3 + reason] for module, reason in ((4, 8), (6, 9))}
    assert policed == {4: 2 * N_PORTS - 3, 6: 2 * N_PORTS - 2}, f"policer drops {policed}"
    defaults = {module: len([o for o, _ in env.tx_checked if o.module == module]) for module in PORT_DEFAULTS.values()}
    assert defaults == {18: 1, 19: 1}, f"untagged frames delivered by port default {defaults}"


@cocotb.test()
async def buffer_full(dut):
    """The buffer filled from four ports with every queue held, then refused as full and by a dynamic threshold."""
    env = await HeldQueuesEnv.create(dut)
    await env.start()
    await env.load_image(held_image("buffer_full.img"))
    generator = random.Random(42)

    # Fill at the ports' full rate with one-cell frames, far from every limit
    numbered = NumberedFrames([*FILLERS, THRESHOLD_MODULE], generator).frame
    for index in range(THRESHOLD_FRAMES):
        env.send_nowait(numbered(THRESHOLD_MODULE, index), note="threshold", port=index)
    for index in range(FILL_CELLS - THRESHOLD_FRAMES):
        module = FILLERS[index % len(FILLERS)]
        env.send_nowait(numbered(module, index), note="fill", port=index % N_PORTS)
    env.log.info("cycle %d: %d one-cell frames queued on four ports", env.cycle, FILL_CELLS)
    await env.wait_rx_idle()
    await ClockCycles(dut.clk, 200)
    reserved, held = env.model.buffer.totals()
    seen = (await env.read(c.REG_BUFFER_RESERVED), await env.read(c.REG_BUFFER_HELD))
    env.log.info("cycle %d: after the fill reserved %d, held %d, model %d, %d", env.cycle, *seen, reserved, held)
    assert seen == (reserved, held), f"after the fill the buffer holds {seen}, the model {reserved, held}"

    # Jumbo frames of fresh modules one after another on one port, until they no longer fit
    jumbos = (c.N_CELLS - held) // JUMBO_CELLS + 2
    for index in range(jumbos):
        module = JUMBO_MODULES[index % len(JUMBO_MODULES)]
        env.send_nowait(tagged_frame(module, c.MAX_STREAM_BYTES, generator), note="jumbo", port=0)
    await env.wait_rx_idle()
    await ClockCycles(dut.clk, 200)

    # A one-cell frame over the dynamic threshold, then one that still fits
    await env.send(numbered(THRESHOLD_MODULE, FILL_CELLS), note="over the threshold", port=1)
    await env.wait_rx_idle()
    await ClockCycles(dut.clk, 20)
    await env.send(tagged_frame(FITS_MODULE, 60, generator), note="fits", port=2)
    await env.wait_rx_idle()
    await ClockCycles(dut.clk, 200)
    reserved, held = env.model.buffer.totals()
    seen = (await env.read(c.REG_BUFFER_RESERVED), await env.read(c.REG_BUFFER_HELD))
    env.log.info("cycle %d: at the limit reserved %d, held %d, model %d, %d", env.cycle, *seen, reserved, held)
    assert seen == (reserved, held), f"at the limit the buffer holds {seen}, the model {reserved, held}"

    # Serve the queues again and check everything
    await env.restore_quanta({(module, module % N_PORTS): 2048 for module in range(c.N_MODULES)})
    await env.finish()
    env.report_outcomes()
    by_note = answers_by_note(env)
    assert by_note["fill"].count("admitted") == len(by_note["fill"]), "a fill frame was refused"
    assert by_note["jumbo"][-1] == c.DROP_NAMES[c.DROP_BUFFER_FULL], f"jumbo frames {by_note['jumbo']}"
    assert by_note["jumbo"][0] == "admitted", f"jumbo frames {by_note['jumbo']}"
    assert by_note["over the threshold"] == [c.DROP_NAMES[c.DROP_BUFFER_QUOTA]], by_note["over the threshold"]
    assert by_note["fits"] == ["admitted"], by_note["fits"]


@cocotb.test()
async def jumbo_frames_on_four_ports(dut):
    """The buffer filled with every queue held, then jumbo and one-cell frames overlapping on four ports up to the limit."""
    env = await HeldQueuesEnv.create(dut)
    await env.start()
    await env.load_image(held_image("buffer_full_four_ports.img", threshold=False))
    overlaps = watch_overlaps(env)
    generator = random.Random(43)
    numbered = NumberedFrames([*OVERLAP_FILLERS, *OVERLAP_SHORT_MODULES], generator).frame

    # Fill at the ports' full rate with one-cell frames, far from every limit
    for index in range(OVERLAP_FILL_CELLS):
        module = OVERLAP_FILLERS[index % len(OVERLAP_FILLERS)]
        env.send_nowait(numbered(module, index), note="fill", port=index % N_PORTS)
    env.log.info("cycle %d: %d one-cell frames queued on four ports", env.cycle, OVERLAP_FILL_CELLS)
    await env.wait_rx_idle()
    await ClockCycles(dut.clk, 200)
    await compare_held(env, "after the fill")

    # Rounds of a jumbo frame and one-cell frames on every port at once, each port a quarter jumbo behind the one before
    index = OVERLAP_FILL_CELLS
    for port in range(N_PORTS):
        for _ in range(port * OVERLAP_STAGGER_FRAMES):
            env.send_nowait(numbered(OVERLAP_SHORT_MODULES[port], index), note="one-cell", port=port)
            index += 1
    for round_number in range(OVERLAP_ROUNDS):
        for port in range(N_PORTS):
            module = OVERLAP_JUMBO_MODULES[round_number * N_PORTS + port]
            note = f"jumbo in round {round_number}"
            env.send_nowait(tagged_frame(module, c.MAX_STREAM_BYTES, generator), note=note, port=port)
            for _ in range(OVERLAP_SHORT_FRAMES):
                env.send_nowait(numbered(OVERLAP_SHORT_MODULES[port], index), note="one-cell", port=port)
                index += 1
    env.log.info(
        "cycle %d: %d rounds of a jumbo frame and %d one-cell frames queued on each port",
        env.cycle,
        OVERLAP_ROUNDS,
        OVERLAP_SHORT_FRAMES,
    )
    await env.wait_rx_idle()
    await ClockCycles(dut.clk, 200)
    await compare_held(env, "at the limit")

    # Serve the queues again and check everything
    await env.restore_quanta({(module, module % N_PORTS): 2048 for module in range(c.N_MODULES)})
    await env.finish()
    env.report_outcomes()
    by_note = answers_by_note(env)
    answers = overlap_answers(env, overlaps)
    full = c.DROP_NAMES[c.DROP_BUFFER_FULL]
    assert by_note["fill"].count("admitted") == len(by_note["fill"]), "a fill frame was refused"
    assert by_note["jumbo in round 0"] == ["admitted"] * N_PORTS, by_note["jumbo in round 0"]
    last_round = by_note[f"jumbo in round {OVERLAP_ROUNDS - 1}"]
    assert last_round == [full] * N_PORTS, last_round
    assert answers["long"].get("admitted") and answers["long"].get(full), f"overlapping jumbo frames {answers['long']}"
    assert set(answers["short"]) - {"admitted"}, f"one-cell frames near the limit {answers['short']}"


async def cuts_and_oversize_on_port(env: SwitchEnv, port: int, generator: random.Random):
    """Cut frames of every beat count, oversize frames and MAC errors on long frames, each followed by a frame."""
    for beats in CUT_BEATS:
        module = generator.randrange(c.N_MODULES)
        partial = tagged_frame(module, beats * BEAT_BYTES + 40, generator)[: beats * BEAT_BYTES]
        following = tagged_frame(generator.randrange(c.N_MODULES), generator.choice((60, 300)), generator)
        await env.send_cut(partial, following, note=f"cut after {beats} beats", port=port)
    for size in OVERSIZE:
        env.send_nowait(tagged_frame(generator.randrange(c.N_MODULES), size, generator), note="oversize", port=port)
        env.send_nowait(tagged_frame(generator.randrange(c.N_MODULES), 200, generator), note="after oversize", port=port)
    for size in (700, 9212):
        env.send_nowait(tagged_frame(generator.randrange(c.N_MODULES), size, generator), True, "MAC error", port=port)
    await env.rx_ports[port].wait()


@cocotb.test()
async def cut_and_oversize_frames(dut):
    """Frames cut by a start beat and frames over 9,212 bytes on every port, alone and at line rate."""
    env = await SwitchEnv.create(dut)
    env.log_frames = True
    await env.start()
    await env.load_image(forward_image(IMAGE_DIR / "forward_cut.img"))

    # Each port on its own sequence, the four side by side
    senders = [
        cocotb.start_soon(cuts_and_oversize_on_port(env, port, random.Random(50 + port))) for port in range(N_PORTS)
    ]
    for sender in senders:
        await sender
    await env.drain()

    # Let the release path walk the chains of the last dropped frames before the audit
    await ClockCycles(dut.clk, RELEASE_BOUND)
    await env.audit_cells()
    reached = outcomes_by_port(env)
    for port in range(N_PORTS):
        dut._log.info("port %d alone: drop reasons %s", port, reason_names(reached[port]))

    # The same cases of one module between other modules' frames at 50 Gb/s on every port
    module = 5
    generator = random.Random(51)
    others = [other for other in range(c.N_MODULES) if other != module]
    first = len(env.rx_done)

    async def line_rate(port: int):
        cases = [("cut", beats) for beats in CUT_BEATS] + [("oversize", size) for size in OVERSIZE]
        cases += [("error", size) for size in (700, 3000)]
        generator.shuffle(cases)
        start = env.cycle + 10 + port
        offset = 0.0
        for index in range(12 * len(cases) + 6):
            await env.wait_until(start + int(offset) - 1)
            if index % 12 == 6:
                kind, value = cases.pop()
                if kind == "cut":
                    partial = tagged_frame(module, value * BEAT_BYTES + 40, generator)[: value * BEAT_BYTES]
                    following = tagged_frame(module, 300, generator)
                    await env.send_cut(partial, following, note=f"cut after {value} beats at line rate", port=port)
                    offset += wire_cycles(len(partial), N_PORTS) + wire_cycles(len(following), N_PORTS)
                else:
                    env.send_nowait(tagged_frame(module, value, generator), kind == "error", f"{kind} at line rate", port)
                    offset += wire_cycles(value, N_PORTS)
                continue
            size = generator.choice((60, 61, 128, 129, 256, 257, 600, 1500))
            env.send_nowait(tagged_frame(generator.choice(others), size, generator), port=port)
            offset += wire_cycles(size, N_PORTS)

    senders = [cocotb.start_soon(line_rate(port)) for port in range(N_PORTS)]
    for sender in senders:
        await sender
    await env.finish()
    env.report_outcomes()

    # Every cut and oversize frame dropped with its reason, on every port, and everything else delivered
    failures = []
    for frame in env.rx_done:
        reason = None if frame.outcome is None else frame.outcome.reason
        if frame.note.startswith("cut after") or frame.note.startswith("MAC error") or frame.note.startswith("error"):
            wanted = c.DROP_MAC_ERROR
        elif frame.note.startswith("oversize"):
            wanted = c.DROP_OVERSIZE
        else:
            wanted = None
        if reason != wanted:
            failures.append(f"'{frame.note}' on port {frame.port}: {c.DROP_NAMES.get(reason, 'admitted')}")
    late = outcomes_by_port(env)
    for port in range(N_PORTS):
        counts = {
            kind: sum(1 for frame in env.rx_done[first:] if frame.port == port and frame.note.startswith(kind))
            for kind in ("cut", "oversize", "error")
        }
        dut._log.info("port %d at line rate: %s, drop reasons %s", port, counts, reason_names(late[port]))
        if counts != {"cut": len(CUT_BEATS), "oversize": len(OVERSIZE), "error": 2}:
            failures.append(f"port {port} at line rate: {counts}")
    assert not failures, "; ".join(failures[:8])
