"""Parser and header cache tests, checked against parser_model."""

import random

import cocotb

from dv.parser import mns_types as t
from dv.parser.packets import frame_bytes, payload, protocol_frames, standard_fields
from dv.parser.parse_program import (
    HDR_IPV4,
    LengthField,
    Program,
    container_id,
    l2_program,
    standard_program,
    strict_ipv4_program,
)
from dv.parser.parser_env import ParserEnv, ahead_only_item, maint_item, packet_item
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether


async def started(dut):
    env = ParserEnv(dut)
    await env.start()
    return env


def check_widths(dut):
    for signal, layout in (("i_side", t.SIDE), ("o_hv", t.HV), ("i_cfg", t.CFG), ("o_rd_record", t.RECORD)):
        width = len(getattr(dut, signal))
        assert width == layout.width, f"{signal} is {width} bits, the model layout {layout.name} has {layout.width}"


def frame_with_bytes(size, seed):
    rng = random.Random(seed)
    return bytes(rng.randrange(256) for _ in range(size))


@cocotb.test()
async def protocols_back_to_back(dut):
    """Every protocol through several modules and both banks, one packet per cycle."""
    check_widths(dut)
    env = await started(dut)
    rng = random.Random(1)
    layout = [(1, 0, standard_program()), (1, 1, l2_program()), (7, 1, standard_program()), (2, 0, l2_program())]
    layout += [(3, 0, strict_ipv4_program()), (32, 0, standard_program())]
    for module, bank, program in layout:
        env.load(program, module, bank)
    await env.flush_cfg()
    dut._log.info("loaded %d programs", len(layout))

    frames = protocol_frames()
    for rounds in range(3):
        for name, packet in frames:
            module, bank, program = layout[rng.randrange(len(layout))]
            env.send(packet_item(module, bank, frame_bytes(packet), port=rng.randrange(4), name=name, rng=rng))
    await env.drain()

    # Cross-check the standard program against scapy's own field values
    standard = 0
    by_name = dict(frames)
    for item, hv, side in env.results:
        program = next(p for m, b, p in layout if m == item["module"] and b == item["bank"])
        if program.name != "standard":
            continue
        for name, value in standard_fields(by_name[item["name"]]).items():
            got = t.hv_container(hv, container_id(name))
            assert got == value, f"{item['name']}: {name} = {got:#x}, scapy says {value:#x}"
        assert not side["drop"], f"{item['name']} dropped by the standard program"
        standard += 1
    assert standard >= 10, f"only {standard} packets went through the standard program"
    assert env.checked["packets"] >= 30
    env.summary()


@cocotb.test()
async def parse_errors(dut):
    """A parse error for every rule, next to packets that parse."""
    env = await started(dut)
    rng = random.Random(2)

    # Module 1: a VLAN loop that never accepts
    loop = Program("vlan_loop")
    loop.state(0, length=14, lookahead=12, extracts=[("H0", 12)])
    loop.goto(0, 1, 0x8100)
    loop.accept(0)
    loop.state(1, length=4, lookahead=2, extracts=[("H1", 0)])
    loop.goto(1, 1, 0x8100)
    loop.accept(1)
    env.load(loop, 1, 0)

    # Module 2: strict IPv4 and UDP, no default transition
    env.load(strict_ipv4_program(), 2, 0)

    # Module 3: fixed 100-byte headers walk past 256 bytes
    long_walk = Program("long_walk")
    long_walk.state(0, length=100, extracts=[("W0", 96)])
    long_walk.goto(0, 0)
    env.load(long_walk, 3, 0)

    # Module 3 bank 1: a lookahead at bytes 254 and 255, or 255 and 256
    reach = Program("lookahead_reach")
    reach.state(0, length=200, lookahead=0)
    reach.goto(0, 1, 0x0000, 0x0001)
    reach.goto(0, 2, 0x0001, 0x0001)
    reach.state(1, length=4, lookahead=54)
    reach.accept(1)
    reach.state(2, length=4, lookahead=55)
    reach.accept(2)
    env.load(reach, 3, 1)

    # Module 4: one state per rule that reads past the frame, chosen by the first byte
    edge = Program("frame_edge")
    edge.state(0, length=1, lookahead=0)
    edge.goto(0, 1, 0x0100, 0xFF00)
    edge.goto(0, 2, 0x0200, 0xFF00)
    edge.goto(0, 3, 0x0300, 0xFF00)
    edge.goto(0, 4, 0x0400, 0xFF00)
    edge.goto(0, 5, 0x0500, 0xFF00)
    edge.state(1, length=59, extracts=[("H0", 0)])  # header ends exactly at byte 60
    edge.accept(1)
    edge.state(2, length=4, lookahead=57)  # lookahead bytes 58 and 59
    edge.accept(2)
    edge.state(3, length=4, extracts=[("D0", 51)])  # bytes 52 to 59
    edge.accept(3)
    edge.state(4, length=LengthField(offset=58, mask=0xFF), lookahead=None)  # length field at byte 59
    edge.accept(4)
    edge.state(5, length=4, extracts=[("W3", 0)])
    edge.goto(5, 6)
    edge.state(6, length=0, extracts=[("H3", 0)])
    edge.accept(6)
    env.load(edge, 4, 0)
    await env.flush_cfg()

    def eth(ethertype, tags=0, size=60):
        packet = Ether(dst="02:00:00:00:00:01", src="02:00:00:00:00:02")
        for _ in range(tags):
            packet = packet / Dot1Q(vlan=5)
        return frame_bytes(packet / payload(size), size)

    cases = [
        ("seven_vlan_tags_accept", 1, eth(0x8100, tags=7, size=64), False),
        ("eight_vlan_tags_no_accept", 1, eth(0x8100, tags=8, size=80), True),
        ("strict_ipv4_udp", 2, frame_bytes(Ether() / IP() / UDP()), False),
        ("strict_no_match_ethertype", 2, frame_bytes(Ether(type=0x86DD) / payload(50)), True),
        ("strict_no_match_protocol", 2, frame_bytes(Ether() / IP(proto=6) / payload(30)), True),
        ("walk_past_256", 3, frame_with_bytes(400, 3), True),
        ("walk_ends_at_frame", 3, frame_with_bytes(200, 4), True),
    ]
    # Frame-edge rules, each on a 60-byte frame that just fits and one byte short
    for selector, rule in ((1, "header"), (2, "lookahead"), (3, "extraction"), (4, "length_field")):
        for size, error in ((60, False), (59, True)):
            frame = bytes([selector]) + frame_with_bytes(size - 1, selector)
            if selector == 4:
                frame = frame[:59] + bytes([1]) if size == 60 else frame
            cases.append((f"{rule}_frame_{size}", 4, frame, error))
    cases.append(("zero_length_header", 4, bytes([5]) + frame_with_bytes(59, 9), False))

    cases_bank1 = [
        ("lookahead_to_byte_255", 3, bytes([0, 0]) + frame_with_bytes(398, 5), False),
        ("lookahead_past_byte_255", 3, bytes([0, 1]) + frame_with_bytes(398, 6), True),
    ]
    for name, module, frame, _ in cases:
        env.send(packet_item(module, 0, frame, garbage=rng, name=name, rng=rng))
    for name, module, frame, _ in cases_bank1:
        env.send(packet_item(module, 1, frame, name=name, rng=rng))
    cases += cases_bank1
    await env.drain()

    outcome = {item["name"]: side for item, hv, side in env.results}
    for name, module, frame, error in cases:
        side = outcome[name]
        want = t.DROP_PARSE_ERROR if error else t.DROP_NONE
        assert side["reason"] == want, f"{name}: reason {side['reason']} expected {want}"
        dut._log.info("%-28s %s", name, "parse error" if error else "accepted")
    env.summary()


@cocotb.test()
async def short_frame_after_long(dut):
    """A 64-byte frame whose program reads past its end after a 256-byte frame
    of another module, and no field of one packet in the next packet's vector."""
    env = await started(dut)
    rng = random.Random(3)

    wide = Program("wide")
    wide.state(0, length=200, extracts=[(c, 4 + 5 * i) for i, c in enumerate(("D0", "D1", "W0", "W1", "H0", "H1", "D7", "W15"))])
    wide.goto(0, 1)
    wide.state(1, length=56, extracts=[("D2", 0), ("D3", 8), ("W2", 16), ("H2", 20), ("H15", 54)])
    wide.accept(1)
    env.load(wide, 1, 0)

    overreach = Program("overreach")
    overreach.state(0, length=128)
    overreach.goto(0, 1)
    overreach.state(1, length=2, extracts=[("D0", 0)])
    overreach.accept(1)
    env.load(overreach, 2, 0)

    narrow = Program("narrow")
    narrow.state(0, length=14, extracts=[("H0", 12)])
    narrow.accept(0)
    env.load(narrow, 5, 1)
    await env.flush_cfg()

    long_frame = bytes(0xA0 | (i & 0xF) for i in range(256))
    for round_ in range(4):
        env.send(packet_item(1, 0, long_frame, name=f"long_{round_}", rng=rng))
        # Leave the long frame's bytes past the short frame's end, as a stale window register would
        short = packet_item(2, 0, bytes(range(64)), name=f"overreach_{round_}", rng=rng)
        short["window"] = bytes(range(64)) + long_frame[64:]
        env.send(short)
        env.send(packet_item(1, 0, long_frame, name=f"long_b_{round_}", rng=rng))
        env.send(packet_item(5, 1, bytes(64), name=f"narrow_{round_}", rng=rng))
        env.idle(round_)
    await env.drain()

    long_bytes = {long_frame[i : i + 2] for i in range(255)}
    for item, hv, side in env.results:
        if item["name"].startswith("overreach"):
            assert side["drop"] and side["reason"] == t.DROP_PARSE_ERROR, f"{item['name']} not dropped"
            assert side["extracted"] == 0
            assert all(t.hv_container(hv, c) == 0 for c in range(t.N_CONTAINERS)), "dropped vector not zero"
        if item["name"].startswith("narrow"):
            assert side["extracted"] == 1 << container_id("H0"), f"{item['name']} extracted {side['extracted']:#x}"
            for c in range(1, t.N_CONTAINERS):
                assert t.hv_container(hv, c) == 0, f"{item['name']}: {t.container_name(c)} holds a stale field"
            # The egress parser also fills M2 to M4 from its metadata input
            meta = [0] * 7
            if env.egress:
                meta[1:4] = [item["meta"]["bridged"], item["meta"]["delay"], item["meta"]["usage"]]
            assert hv["m"][1:] == meta
            assert t.hv_container(hv, 0).to_bytes(2, "big") not in long_bytes
        if item["name"].startswith("long"):
            assert side["extracted"].bit_count() == 13
    dut._log.info("no stale field in %d packets", len(env.results))
    env.summary()


def random_program(rng, name):
    program = Program(name)
    for state in range(16):
        extracts = [(rng.randrange(40), rng.randrange(48)) for _ in range(rng.randrange(9))]
        if rng.random() < 0.05:
            extracts.append((40 + rng.randrange(24), 0))  # not a container, ignored
            extracts = extracts[-8:]
        if rng.random() < 0.5:
            length = rng.randrange(1, 48)
        else:
            length = LengthField(
                offset=rng.randrange(24),
                mask=rng.randrange(1, 256),
                shr=rng.randrange(8),
                shl=rng.randrange(4),
                add=rng.randrange(24),
            )
        lookahead = rng.randrange(48) if rng.random() < 0.85 else None
        program.state(state, length=length, lookahead=lookahead, kind=rng.randrange(5), extracts=extracts)
    for _ in range(rng.randrange(20, 33)):
        bits = rng.sample(range(16), rng.randrange(0, 3))
        mask = sum(1 << b for b in bits)
        state = rng.randrange(16)
        state_mask = 0xF if rng.random() < 0.8 else rng.randrange(16)
        if rng.random() < 0.2:
            program.accept(state, rng.randrange(1 << 16), mask, state_mask)
        else:
            program.goto(state, rng.randrange(16), rng.randrange(1 << 16), mask, state_mask)
    return program


@cocotb.test()
async def random_programs(dut):
    """Random programs on several modules and both banks, random frames with
    garbage past their end, maintenance and ahead-only slots between them."""
    env = await started(dut)
    rng = random.Random(4)
    slots = [(m, b) for m in (0, 4, 9, 17, 31, 32) for b in (0, 1)]
    for module, bank in slots:
        env.load(random_program(rng, f"random_{module}_{bank}"), module, bank)
    env.load(standard_program(), 4, 1)
    await env.flush_cfg()

    frames = [frame_bytes(p) for _, p in protocol_frames()]
    for index in range(1500):
        module, bank = rng.choice(slots)
        roll = rng.random()
        if roll < 0.03:
            env.send(maint_item(rng))
        elif roll < 0.05:
            env.send(ahead_only_item(module, bank))
        elif roll < 0.10:
            env.idle(rng.randrange(1, 4))
        else:
            if rng.random() < 0.3:
                frame = rng.choice(frames)
            else:
                frame = frame_with_bytes(rng.choice([60, 64, 100, 200, 255, 256, 257, 300, 1500]), rng.random())
                frame = bytes(b if rng.random() < 0.7 else 0 for b in frame)
            garbage = rng if rng.random() < 0.7 else None
            env.send(packet_item(module, bank, frame, port=rng.randrange(4), garbage=garbage, name=f"r{index}", rng=rng))
    await env.drain()

    accepted = env.checked["packets"]
    dropped = env.checked["drops"]
    deep = sum(1 for item, hv, side in env.results if not side["drop"] and side["extracted"].bit_count() > 8)
    dut._log.info("random traffic: %d accepted, %d parse errors, %d with over 8 containers", accepted, dropped, deep)
    assert accepted > 200 and dropped > 200 and deep > 20, "random traffic did not exercise both outcomes"
    assert env.checked["maint"] > 10 and env.checked["reads"] == accepted + dropped
    env.summary()


@cocotb.test()
async def ecc_errors(dut):
    """Single-bit errors are corrected and reported, double-bit errors drop the
    module's packets with reason ECC and report the row."""
    env = await started(dut)
    rng = random.Random(5)
    program = standard_program()
    for module, bank in ((6, 0), (6, 1), (8, 0)):
        env.load(program, module, bank)
    await env.flush_cfg()
    frame = frame_bytes(protocol_frames()[1][1])

    # Single-bit error in a state row, double-bit error in a transition row
    states = program.state_rows()
    transitions = program.transition_rows()
    env.write_row(t.RES_PARSE_STATE, 6, 0, 2, states[2], inject_single=1)
    env.write_row(t.RES_PARSE_TRANS, 6, 1, 9, transitions[9], inject_double=1)
    await env.flush_cfg()
    for _ in range(6):
        env.send(packet_item(6, 0, frame, name="single", rng=rng))
        env.send(packet_item(6, 1, frame, name="double", rng=rng))
        env.send(packet_item(8, 0, frame, name="clean", rng=rng))
    await env.drain()
    outcome = {}
    for item, hv, side in env.results:
        outcome.setdefault(item["name"], set()).add(side["reason"])
    assert outcome == {"single": {0}, "double": {t.DROP_ECC}, "clean": {0}}, outcome
    assert env.checked["ecc"] == 12

    # Rewrite the rows and the errors are gone
    env.write_row(t.RES_PARSE_STATE, 6, 0, 2, states[2])
    env.write_row(t.RES_PARSE_TRANS, 6, 1, 9, transitions[9])
    await env.flush_cfg()
    env.results.clear()
    for _ in range(4):
        env.send(packet_item(6, 1, frame, name="fixed", rng=rng))
    await env.drain()
    assert all(side["reason"] == 0 for _, _, side in env.results) and len(env.results) == 4
    assert env.checked["ecc"] == 12
    env.summary()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with packets in flight: outputs go quiet, the sweep clears the
    programs, and a packet can arrive in the first cycle after the sweep."""
    env = await started(dut)
    rng = random.Random(6)
    env.load(standard_program(), 10, 0)
    await env.flush_cfg()
    frames = [frame_bytes(p) for _, p in protocol_frames()]
    for index in range(30):
        env.send(packet_item(10, 0, rng.choice(frames), name=f"before_{index}", rng=rng))
    for _ in range(20):
        await env.tick()
    before = len(env.results)
    assert 0 < before < 30, f"{before} packets left before the reset"
    await env.reset(2)

    # The sweep cleared module 10, so its first packet has no transition
    env.send(packet_item(10, 0, frames[1], name="after_sweep", rng=rng))
    await env.drain()
    assert env.results[-1][0]["name"] == "after_sweep"
    assert env.results[-1][2]["reason"] == t.DROP_PARSE_ERROR

    env.load(standard_program(), 10, 0)
    await env.flush_cfg()
    for index in range(20):
        env.send(packet_item(10, 0, rng.choice(frames), name=f"after_{index}", rng=rng))
    await env.drain()
    after = [side for item, hv, side in env.results if item["name"].startswith("after_") and item["name"] != "after_sweep"]
    assert len(after) == 20 and not any(side["drop"] for side in after)
    env.summary()


@cocotb.test()
async def one_cycle_reset_in_traffic(dut):
    """A reset of one cycle with a packet in every slot: every idle slot after
    it carries a zero vector, and traffic parses again after the sweep."""
    env = await started(dut)
    rng = random.Random(9)
    env.load(standard_program(), 11, 0)
    await env.flush_cfg()
    frames = [frame_bytes(p) for _, p in protocol_frames()]
    for index in range(40):
        env.send(packet_item(11, 0, rng.choice(frames), name=f"before_{index}", rng=rng))
    for _ in range(t.PARSER_LATENCY + 8):
        await env.tick()
    before = len(env.results)
    assert 0 < before < 40, f"{before} packets left before the reset"
    quiet_checked = env.checked["quiet"]
    await env.reset(1)
    quiet = env.checked["quiet"] - quiet_checked
    assert quiet > t.PARSER_LATENCY, "no idle slot checked after the reset"
    dut._log.info("%d slots after the one-cycle reset carried a zero vector", quiet)

    env.load(standard_program(), 11, 0)
    await env.flush_cfg()
    for index in range(20):
        env.send(packet_item(11, 0, rng.choice(frames), name=f"after_{index}", rng=rng))
        env.idle(index % 3)
    await env.drain()
    after = [side for item, hv, side in env.results if item["name"].startswith("after_")]
    assert len(after) == 20 and not any(side["drop"] for side in after)
    env.summary()


@cocotb.test()
async def bank_update_under_traffic(dut):
    """Rewrite bank 1 while bank 0 carries traffic, then move the traffic over."""
    env = await started(dut)
    rng = random.Random(7)
    env.load(standard_program(), 12, 0)
    await env.flush_cfg()
    frames = [(name, frame_bytes(p)) for name, p in protocol_frames()]
    for index in range(120):
        name, frame = frames[index % len(frames)]
        env.send(packet_item(12, 0, frame, name=f"bank0_{name}", rng=rng))
    env.load(l2_program(), 12, 1)
    await env.drain()
    for index in range(40):
        name, frame = frames[index % len(frames)]
        env.send(packet_item(12, index % 2, frame, name=f"mixed_{name}", rng=rng))
    await env.drain()
    l2 = [side for item, hv, side in env.results if item["bank"] == 1]
    assert len(l2) == 20 and all(side["extracted"] == 0b11 | (1 << 16) | (1 << 32) for side in l2)
    env.summary()
