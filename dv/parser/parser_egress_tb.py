"""Parser tests of the egress mode and the window length, checked against parser_model."""

import random

import cocotb
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether

from dv.parser import mns_types as t
from dv.parser.packets import frame_bytes, payload, protocol_frames
from dv.parser.parse_program import LengthField, Program, l2_program, standard_program
from dv.parser.parser_env import ParserEnv, maint_item, packet_item


async def started(dut):
    env = ParserEnv(dut)
    await env.start()
    return env


def outcomes(env):
    """Reason of every packet by name, in output order."""
    result = {}
    for item, hv, side in env.results:
        result.setdefault(item["name"], []).append(side["reason"])
    return result


def edge_program():
    """One state per limit rule, chosen by the first byte, each reaching byte 59."""
    edge = Program("window_edge")
    edge.state(0, length=1, lookahead=0)
    edge.goto(0, 1, 0x0100, 0xFF00)
    edge.goto(0, 2, 0x0200, 0xFF00)
    edge.goto(0, 3, 0x0300, 0xFF00)
    edge.goto(0, 4, 0x0400, 0xFF00)
    edge.state(1, length=59, extracts=[("H0", 0)])
    edge.accept(1)
    edge.state(2, length=4, lookahead=57)
    edge.accept(2)
    edge.state(3, length=4, extracts=[("D0", 51)])
    edge.accept(3)
    edge.state(4, length=LengthField(offset=58, mask=0x0F), lookahead=None)
    edge.accept(4)
    return edge


@cocotb.test()
async def window_length_limit(dut):
    """The parse limits use the window length input, not the frame length:
    a header that ends at the window length is accepted and one that
    crosses it is a parse error, with the frame bytes behind it present."""
    env = await started(dut)
    rng = random.Random(11)
    env.load(edge_program(), 4, 0)
    env.load(standard_program(), 5, 1)
    await env.flush_cfg()

    cases = []
    for selector, rule in ((1, "header"), (2, "lookahead"), (3, "extraction"), (4, "length_field")):
        frame = bytes([selector]) + bytes(rng.randrange(1, 256) for _ in range(399))
        if selector == 4:
            frame = frame[:59] + bytes([1]) + frame[60:]
        for window_len, error in ((60, False), (59, True)):
            name = f"{rule}_window_{window_len}"
            cases.append((name, error))
            env.send(packet_item(4, 0, frame, window_len=window_len, garbage=rng, name=name, rng=rng))

    # Ethernet, IPv4 and UDP end at byte 42 of a 300-byte frame
    udp = frame_bytes(Ether() / IP() / UDP(sport=7, dport=9) / payload(258))
    for window_len, error in ((42, False), (41, True), (34, True), (256, False)):
        name = f"udp_window_{window_len}"
        cases.append((name, error))
        env.send(packet_item(5, 1, udp, window_len=window_len, garbage=rng, name=name, rng=rng))
    await env.drain()

    got = outcomes(env)
    for name, error in cases:
        want = t.DROP_PARSE_ERROR if error else t.DROP_NONE
        assert got[name] == [want], f"{name}: reasons {got[name]}, expected {want}"
        dut._log.info("%-24s %s", name, "parse error" if error else "accepted")
    assert env.checked["reads"] == len(cases)
    env.summary()


@cocotb.test()
async def record_selection(dut):
    """Records with the other pipeline's egress bit change nothing, also
    with an injected error, and records with the unit's own bit are taken."""
    env = await started(dut)
    rng = random.Random(12)
    other = not env.egress
    frame = frame_bytes(protocol_frames()[1][1])

    # A program of the other pipeline leaves module 3 without transitions
    env.load(standard_program(), 3, 0, egress=other)
    await env.flush_cfg()
    for index in range(4):
        env.send(packet_item(3, 0, frame, name="other_only", rng=rng))
    await env.drain()
    assert outcomes(env)["other_only"] == [t.DROP_PARSE_ERROR] * 4

    # The unit's own record is taken, and a later one of the other pipeline is not
    env.load(standard_program(), 3, 0)
    env.load(l2_program(), 3, 0, egress=other)
    rows = standard_program().transition_rows()
    env.write_row(t.RES_PARSE_TRANS, 3, 0, 0, rows[0], inject_double=1, egress=other)
    await env.flush_cfg()
    for index in range(4):
        env.send(packet_item(3, 0, frame, name="own", rng=rng))
    await env.drain()
    own = [side for item, hv, side in env.results if item["name"] == "own"]
    assert [side["reason"] for side in own] == [t.DROP_NONE] * 4
    assert all(side["extracted"].bit_count() > 3 for side in own), "the standard program did not run"
    assert env.checked["ecc"] == 0
    dut._log.info("records with egress bit %d ignored by a unit with EGRESS = %d", int(other), int(env.egress))
    env.summary()


@cocotb.test()
async def egress_metadata(dut):
    """M0 carries the enqueued length, the output port and the module, and
    M2, M3 and M4 the bridged word, the delay and the usage."""
    env = await started(dut)
    rng = random.Random(13)
    for module in (0, 14, 32):
        env.load(standard_program(), module, 1)
    await env.flush_cfg()

    extremes = [
        {"bridged": 0xFFFFFFFF, "delay": 0xFFFFFFFF, "usage": 0x3FFF},
        {"bridged": 0, "delay": 2, "usage": 0},
        {"bridged": 0x80000001, "delay": 0x7FFFFFFF, "usage": 0x2000},
    ]
    frames = protocol_frames()
    for index in range(60):
        name, packet = frames[index % len(frames)]
        frame = frame_bytes(packet)
        meta = extremes[index] if index < len(extremes) else None
        extra = {"meta": meta} if meta else {}
        env.send(packet_item(rng.choice((0, 14, 32)), 1, frame, port=rng.randrange(4), name=f"m{index}", rng=rng, **extra))
        if rng.random() < 0.2:
            env.send(maint_item(rng))
    await env.drain()

    for item, hv, side in env.results:
        m0 = hv["m"][0]
        assert m0 >> t.M0_PORT_LSB & 3 == item["out_port"] != item["desc"]["in_port"]
        assert m0 & 0x3FFF == item["length"] and m0 >> t.M0_MODULE_LSB == item["module"]
        meta = item["meta"]
        assert hv["m"][t.M_BRIDGED : t.M_USAGE + 1] == [meta["bridged"], meta["delay"], meta["usage"]]
        assert hv["m"][1] == 0 and hv["m"][5:] == [0, 0, 0]
    assert env.checked["packets"] >= 50
    dut._log.info("metadata of %d packets matched", len(env.results))
    env.summary()


@cocotb.test()
async def dropped_at_entry(dut):
    """A packet dropped at the launch keeps its reason, is not walked, has an
    all-zero record and raises no ECC event, even with a bad program row."""
    env = await started(dut)
    rng = random.Random(14)
    program = standard_program()
    env.load(program, 6, 0)
    env.load(program, 7, 0)
    env.write_row(t.RES_PARSE_TRANS, 6, 0, 1, program.transition_rows()[1], inject_double=1)
    await env.flush_cfg()

    frames = [frame_bytes(p) for _, p in protocol_frames()]
    for index in range(40):
        frame = rng.choice(frames)
        module = 6 if index % 2 else 7
        if index % 4 < 2:
            env.send(packet_item(module, 0, frame, name=f"dropped_{module}", rng=rng, entry_drop=True))
        else:
            env.send(packet_item(module, 0, frame, name=f"walked_{module}", rng=rng))
    await env.drain()

    got = outcomes(env)
    assert set(got["dropped_6"]) == {t.DROP_MODULE_RELOAD} and set(got["dropped_7"]) == {t.DROP_MODULE_RELOAD}
    assert set(got["walked_6"]) == {t.DROP_ECC} and set(got["walked_7"]) == {t.DROP_NONE}
    assert env.checked["ecc"] == len(got["walked_6"]), "an ECC event for a packet that was not walked"
    for item, hv, side in env.results:
        if item.get("entry_drop"):
            assert side["extracted"] == 0 and all(t.hv_container(hv, c) == 0 for c in range(t.N_CONTAINERS))
    assert env.checked["reads"] == 40
    dut._log.info("%d launch drops passed unwalked", len(got["dropped_6"]) + len(got["dropped_7"]))
    env.summary()


@cocotb.test()
async def bypass_packets(dut):
    """A bypassed packet reads no program: no parse error without a program,
    no ECC event with a bad row, its window and an all-zero record cached."""
    env = await started(dut)
    rng = random.Random(15)
    program = standard_program()
    env.load(program, 6, 1)
    env.write_row(t.RES_PARSE_STATE, 6, 1, 0, program.state_rows()[0], inject_double=1)
    await env.flush_cfg()

    frames = [frame_bytes(p) for _, p in protocol_frames()]
    for index in range(30):
        frame = rng.choice(frames)
        module = (6, 9)[index % 2]
        bypass = index % 3 != 2
        name = f"{'bypass' if bypass else 'walked'}_{module}"
        env.send(packet_item(module, 1, frame, garbage=rng, name=name, rng=rng, bypass=bypass))
    await env.drain()

    got = outcomes(env)
    assert set(got["bypass_6"]) == {t.DROP_NONE} and set(got["bypass_9"]) == {t.DROP_NONE}
    assert set(got["walked_6"]) == {t.DROP_ECC} and set(got["walked_9"]) == {t.DROP_PARSE_ERROR}
    assert env.checked["ecc"] == len(got["walked_6"]), "an ECC event for a bypassed packet"
    for item, hv, side in env.results:
        if item.get("bypass"):
            assert side["extracted"] == 0 and not side["drop"]
    assert env.checked["reads"] == 30
    dut._log.info("%d bypassed packets, %d walked", len(got["bypass_6"]) + len(got["bypass_9"]), 10)
    env.summary()


@cocotb.test()
async def ecc_ram_numbers(dut):
    """ECC events of the egress parser name RAMs 0x90 and 0x91."""
    env = await started(dut)
    rng = random.Random(16)
    program = standard_program()
    env.load(program, 20, 0)
    env.load(program, 21, 1)
    env.write_row(t.RES_PARSE_STATE, 20, 0, 3, program.state_rows()[3], inject_single=1)
    env.write_row(t.RES_PARSE_TRANS, 21, 1, 7, program.transition_rows()[7], inject_double=1)
    await env.flush_cfg()
    frame = frame_bytes(protocol_frames()[1][1])
    for index in range(6):
        env.send(packet_item(20, 0, frame, name="single", rng=rng))
        env.send(packet_item(21, 1, frame, name="double", rng=rng))
    await env.drain()
    assert env.checked["ecc"] == 12
    assert outcomes(env) == {"single": [0] * 6, "double": [t.DROP_ECC] * 6}
    events = {(event["ram"], event["row"], event["single_bit"], event["double_bit"]) for event in env.ecc_seen}
    want = {(0x90, 3 << 7 | 20 << 1 | 0, 1, 0), (0x91, 7 << 7 | 21 << 1 | 1, 0, 1)}
    assert events == want, events
    dut._log.info("ECC events named RAMs %s", ", ".join(f"{event[0]:#x}" for event in sorted(want)))
    env.summary()
