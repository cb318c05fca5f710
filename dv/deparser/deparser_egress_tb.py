"""Deparser tests of the window length, the egress mode and the bridged word."""

import random

import cocotb
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.l2 import Ether
from scapy.packet import Raw

from dv.deparser.deparser_env import frame_bytes, make_packet, parsed_headers
from dv.deparser.deparser_model import (
    DROP_ECC,
    DROP_PROGRAM,
    M1_DROP,
    M1_EGRESS_PORT_LSB,
    M1_POP_EN,
    M1_POP_HDR_LSB,
    M1_PUSH_EN,
    Program,
)
from dv.deparser.deparser_tb import (
    MAC_A,
    MAC_B,
    base_packets,
    confirm,
    rewrite,
    rewritten_dst,
    run_one,
    setup,
    vxlan_program,
    without_checksums,
    W,
)
from dv.parser import mns_types as t

DROP_MODULE_RELOAD = 3
RES_DEPARSE = 0x30


def long_frame(name, payload_bytes):
    """A base packet with a payload that leaves the headers well inside the window."""
    packet = base_packets()[name] / Raw(bytes((5 * i + 1) & 0xFF for i in range(payload_bytes)))
    return packet, bytes(packet)


@cocotb.test()
async def test_window_length(dut):
    """The header ends at the window length, not at the frame length or byte
    256: rewrites, checksums, pops and pushes of frames whose window holds
    only their headers, with the frame bytes behind them in the window."""
    env = await setup(dut)
    await env.write_program(8, 0, vxlan_program())
    for name, payload_bytes in (("ipv4_tcp", 300), ("vlan_ipv4_udp", 100), ("ipv6_tcp", 20)):
        packet, frame = long_frame(name, payload_bytes)
        headers = parsed_headers(Ether(frame))
        end = headers[-1].start + headers[-1].length
        kind = next(h.kind for h in headers if h.kind in (t.HDR_IPV4, t.HDR_IPV6))
        extract, actions, expected = rewrite(packet, frame, headers, new_dst=rewritten_dst(kind), new_ports=(11, 12))

        # Rewrite the headers only
        await run_one(env, make_packet(frame, headers, extract, actions, window_len=end))
        _, result, data = env.results[-1]
        assert len(data) == end, f"{name}: header of {len(data)} bytes, window length {end}"
        confirm(env, bytes(without_checksums(expected)))

        # Pop the Ethernet header and push the VXLAN template
        m1 = (1 << M1_POP_EN) | (1 << M1_POP_HDR_LSB) | (1 << M1_PUSH_EN)
        item = make_packet(frame, headers, actions={W(4): 0x0A000001}, m1=m1, module_id=8, window_len=end)
        await run_one(env, item)
        _, result, data = env.results[-1]
        assert len(data) == end - headers[1].start + 50, f"{name}: popped and pushed header of {len(data)} bytes"

        # A pop to the header that starts at the window length drops the packet
        short = headers[-1].start
        m1 = (1 << M1_POP_EN) | ((len(headers) - 1) << M1_POP_HDR_LSB)
        item = make_packet(frame, headers, m1=m1, window_len=short)
        await run_one(env, item)
        _, result, data = env.results[-1]
        assert data is None and result.reason == DROP_PROGRAM
        dut._log.info("%s: %d-byte frame, header cut at %d bytes", name, len(frame), end)
    assert env.checked == 6 and env.released == 3


@cocotb.test()
async def test_record_selection(dut):
    """Program records with the other pipeline's egress bit change nothing,
    also with an injected error."""
    env = await setup(dut)
    other = not env.egress
    packet = base_packets()["ipv4_tcp"]
    frame = frame_bytes(packet)
    headers = parsed_headers(Ether(frame))
    own = Program(template=bytes(range(100, 164)), push_len=12)
    await env.write_program(4, 1, own)
    await env.write_program(4, 1, Program(template=bytes(64), push_len=30), egress=other)
    await env.write_program(4, 1, own, inject_double=True, egress=other)
    await env.write_program(9, 0, Program(template=bytes(64), push_len=20), egress=other)
    env.ecc_events.clear()

    await run_one(env, make_packet(frame, headers, m1=1 << M1_PUSH_EN, module_id=4, bank=1))
    _, result, data = env.results[-1]
    assert data == bytes(range(100, 112)) + frame, "the unit's own program was not used"
    await run_one(env, make_packet(frame, headers, m1=1 << M1_PUSH_EN, module_id=9))
    _, result, data = env.results[-1]
    assert data == frame, "a program of the other pipeline was taken"
    assert not env.ecc_events, env.ecc_events
    dut._log.info("unit with EGRESS = %d ignored records with egress bit %d", int(env.egress), int(other))


@cocotb.test()
async def test_bridged_word(dut):
    """o_header_bridged is M7 of the vector at ingress, also for a release
    request, and zero at egress."""
    env = await setup(dut)
    packet = base_packets()["ipv6_udp"]
    frame = frame_bytes(packet)
    headers = parsed_headers(Ether(frame))
    values = [0, 0xFFFFFFFF, 0x12345678, 0x80000000]
    for value in values:
        env.send(make_packet(frame, headers, m7=value))
    env.send(make_packet(frame, headers, m7=0xCAFEF00D, m1=1 << M1_DROP))
    await env.drain()
    got = [result.bridged for _, result, _ in env.results[-5:]]
    want = [0] * 5 if env.egress else values + [0xCAFEF00D]
    assert got == want, got
    dut._log.info("bridged words %s", ", ".join(f"{value:#x}" for value in got))


@cocotb.test()
async def test_bypass(dut):
    """A bypassed packet leaves with its window bytes up to the window length,
    whatever M1, the containers and the parse record say, reads no program
    and raises no ECC event, even from a row with a double-bit error."""
    env = await setup(dut)
    await env.write_program(5, 0, vxlan_program(), inject_double=True)
    await env.write_program(6, 1, vxlan_program())
    env.ecc_events.clear()
    rng = random.Random(77)
    count = 0
    for name in sorted(base_packets()):
        packet, frame = long_frame(name, rng.randrange(0, 400))
        headers = parsed_headers(Ether(frame))
        end = headers[-1].start + headers[-1].length
        kind = next(h.kind for h in headers if h.kind in (t.HDR_IPV4, t.HDR_IPV6))
        extract, actions, _ = rewrite(packet, frame, headers, new_dst=rewritten_dst(kind), new_ports=(1, 2))
        m1_values = (
            1 << M1_DROP,
            (1 << M1_POP_EN) | (7 << M1_POP_HDR_LSB),
            (1 << M1_POP_EN) | (1 << M1_POP_HDR_LSB) | (1 << M1_PUSH_EN),
            200 << M1_EGRESS_PORT_LSB,
        )
        for m1 in m1_values:
            for module, bank in ((5, 0), (6, 1)):
                window_len = rng.choice((end, min(len(frame), 256)))
                env.send(
                    make_packet(frame, headers, extract, actions, m1=m1, module_id=module, bank=bank, window_len=window_len, bypass=True)
                )
                count += 1
    await env.drain()
    for packet, result, data in env.results[-count:]:
        assert data is not None, "a bypassed packet was released"
        assert data == packet.frame[: packet.window_bytes], "a bypassed header changed"
    assert not env.ecc_events, env.ecc_events

    # The same module without bypass reads its bad row
    packet, frame = long_frame("ipv4_tcp", 10)
    await run_one(env, make_packet(frame, parsed_headers(Ether(frame)), module_id=5))
    _, result, data = env.results[-1]
    assert data is None and result.reason == DROP_ECC
    assert len(env.ecc_events) == 1 and env.ecc_events[0]["double_bit"]
    dut._log.info("%d bypassed packets left unchanged", count)


@cocotb.test()
async def test_dropped_at_launch(dut):
    """A packet dropped at the egress launch leaves as a release request with
    reason 3 in the deparser's fixed latency, reads no program and raises no
    ECC event."""
    env = await setup(dut)
    await env.write_program(12, 1, vxlan_program(), inject_double=True)
    env.ecc_events.clear()
    packet = base_packets()["vlan_ipv4_udp"]
    frame = frame_bytes(packet)
    headers = parsed_headers(Ether(frame))
    for index in range(20):
        m1 = (1 << M1_PUSH_EN) if index % 2 else 0
        env.send(
            make_packet(frame, headers, m1=m1, module_id=12, bank=1, drop=True, reason=DROP_MODULE_RELOAD, launch_drop=True)
        )
        if index % 5 == 4:
            env.send(make_packet(frame, headers, module_id=13))
    await env.drain()
    dropped = [result for packet, result, data in env.results if packet.launch_drop]
    assert len(dropped) == 20 and all(r.release and r.reason == DROP_MODULE_RELOAD for r in dropped)
    assert env.released == 20 and env.checked == 4
    assert not env.ecc_events, env.ecc_events
    dut._log.info("20 launch drops released with reason 3")


@cocotb.test()
async def test_egress_port_ignored(dut):
    """At egress the M1 port field is ignored: no reason 17, port 0."""
    env = await setup(dut)
    packet = base_packets()["ipv4_tcp"]
    frame = frame_bytes(packet)
    headers = parsed_headers(Ether(frame))
    ports = [0, 1, 3, 4, 7, 200, 255]
    for port in ports:
        env.send(make_packet(frame, headers, m1=port << M1_EGRESS_PORT_LSB))
    await env.drain()
    for port, (_, result, data) in zip(ports, env.results[-len(ports) :]):
        assert data is not None and result.port == 0, port
    assert int(dut.o_header_port.value) == 0
    dut._log.info("ports %s all passed on port 0", ports)


@cocotb.test()
async def test_ecc_ram_number(dut):
    """ECC events of the egress deparser name RAM 0xB0."""
    env = await setup(dut)
    await env.write_program(20, 1, vxlan_program(), inject_single=True)
    await env.write_program(21, 0, vxlan_program(), inject_double=True)
    env.ecc_events.clear()
    packet = base_packets()["ipv4_tcp"]
    frame = frame_bytes(packet)
    headers = parsed_headers(Ether(frame))
    await run_one(env, make_packet(frame, headers, m1=1 << M1_PUSH_EN, actions={W(4): 1}, module_id=20, bank=1))
    await run_one(env, make_packet(frame, headers, module_id=21))
    events = [(e["ram"], e["row"], e["single_bit"], e["double_bit"], e["module_id"]) for e in env.ecc_events]
    assert events == [(0xB0, 41, 1, 0, 20), (0xB0, 42, 0, 1, 21)], events
    assert env.results[-1][1].reason == DROP_ECC and env.results[-2][2] is not None
    dut._log.info("ECC events named RAM 0xb0")


@cocotb.test()
async def test_egress_random(dut):
    """Random egress packets one per cycle: processed, bypassed and dropped
    at the launch, with window lengths below the frame length."""
    env = await setup(dut)
    rng = random.Random(99)
    await env.write_program(3, 0, vxlan_program())
    await env.write_program(3, 1, Program(template=bytes(range(64)), push_len=64, fields=[(W(1), 60)]))
    count = 300
    for index in range(count):
        name = rng.choice(sorted(base_packets()))
        packet, frame = long_frame(name, rng.choice((0, 20, 200, 600)))
        headers = parsed_headers(Ether(frame))
        end = headers[-1].start + headers[-1].length
        window_len = rng.choice((end, min(len(frame), 256)))
        kind = next(h.kind for h in headers if h.kind in (t.HDR_IPV4, t.HDR_IPV6))
        extract, actions, _ = rewrite(packet, frame, headers, new_dst=rewritten_dst(kind), ttl=rng.random() < 0.5)
        m1 = 0
        if rng.random() < 0.3:
            m1 |= (1 << M1_POP_EN) | (rng.randrange(len(headers) + 1) << M1_POP_HDR_LSB)
        if rng.random() < 0.3:
            m1 |= 1 << M1_PUSH_EN
        if rng.random() < 0.05:
            m1 |= 1 << M1_DROP
        m1 |= rng.randrange(256) << M1_EGRESS_PORT_LSB
        roll = rng.random()
        extra = {}
        if roll < 0.15:
            extra = {"bypass": True}
        elif roll < 0.25:
            extra = {"drop": True, "reason": DROP_MODULE_RELOAD, "launch_drop": True}
        env.send(
            make_packet(frame, headers, extract, actions, m1=m1, module_id=3, bank=rng.randrange(2), window_len=window_len, **extra)
        )
        if rng.random() < 0.05:
            env.send(None)
        if rng.random() < 0.05:
            env.send("maint")
    await env.drain()
    assert env.checked + env.released == count
    bypassed = sum(1 for packet, _, _ in env.results if packet.bypass)
    dut._log.info("%d headers and %d releases matched the model, %d bypassed", env.checked, env.released, bypassed)
