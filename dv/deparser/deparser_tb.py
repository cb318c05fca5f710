"""Deparser tests: write-back, checksums, pop and push, drops, reset."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge
from scapy.contrib.geneve import GENEVE
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1Q, Ether
from scapy.layers.vxlan import VXLAN
from scapy.packet import NoPayload, Raw

from dv.common.tb import parameter
from dv.deparser.deparser_env import (
    DeparserEnv,
    frame_bytes,
    make_packet,
    parsed_headers,
    read_container,
)
from dv.deparser.deparser_model import (
    DROP_ECC,
    DROP_INVALID_PORT,
    DROP_PROGRAM,
    M1_DROP,
    M1_EGRESS_PORT_LSB,
    M1_POP_EN,
    M1_POP_HDR_LSB,
    M1_PUSH_EN,
    Program,
)
from dv.parser import mns_types as t

H = lambda n: n  # noqa: E731
W = lambda n: t.FIRST_W + n  # noqa: E731
D = lambda n: t.FIRST_D + n  # noqa: E731

DROP_PARTITION = 13
MAC_A = "02:00:00:00:00:0a"
MAC_B = "02:00:00:00:00:0b"


def checksums_ok(raw):
    """True when scapy computes the same IPv4, TCP and UDP checksums."""
    packet = Ether(raw)
    rebuilt = packet.copy()
    layer = rebuilt
    while not isinstance(layer, NoPayload):
        if isinstance(layer, (IP, TCP)):
            del layer.chksum
        elif isinstance(layer, UDP) and layer.chksum != 0:
            del layer.chksum
        layer = layer.payload
    return bytes(rebuilt) == bytes(raw)


def without_checksums(packet):
    """Copy of a scapy packet whose checksums scapy recomputes, zero UDP kept."""
    copy = packet.copy()
    layer = copy
    while not isinstance(layer, NoPayload):
        if isinstance(layer, (IP, TCP)):
            del layer.chksum
        elif isinstance(layer, UDP) and layer.chksum != 0:
            del layer.chksum
        layer = layer.payload
    return copy


def rewrite(packet, frame, headers, swap_mac=True, new_dst=None, ttl=True, new_ports=None, layer_index=None):
    """Container loads and actions for the usual header rewrites.

    Returns (extract, actions, expected scapy packet). The IP and L4 headers
    edited are the first ones, or the ones after parse step layer_index.
    """
    extract = {}
    actions = {}
    expected = packet.copy()
    if swap_mac:
        extract.update({W(0): 0, H(0): 4, W(1): 6, H(1): 10})
        actions.update(
            {
                W(0): read_container(frame, 6, W(1)),
                H(0): read_container(frame, 10, H(1)),
                W(1): read_container(frame, 0, W(0)),
                H(1): read_container(frame, 4, H(0)),
            }
        )
        expected[Ether].dst, expected[Ether].src = packet[Ether].src, packet[Ether].dst
    first = layer_index or 0
    ip_step = next(i for i, h in enumerate(headers) if i >= first and h.kind in (t.HDR_IPV4, t.HDR_IPV6))
    ip = headers[ip_step]
    ip_layer = expected.getlayer(IP if ip.kind == t.HDR_IPV4 else IPv6, nb=1 + sum(
        1 for h in headers[:ip_step] if h.kind == ip.kind))
    if ip.kind == t.HDR_IPV4:
        if ttl:
            extract[H(2)] = ip.start + 8
            value = read_container(frame, ip.start + 8, H(2))
            actions[H(2)] = value - 0x100
            ip_layer.ttl -= 1
        if new_dst is not None:
            extract[W(2)] = ip.start + 16
            actions[W(2)] = int.from_bytes(bytes(int(x) for x in new_dst.split(".")), "big")
            ip_layer.dst = new_dst
    else:
        if ttl:
            extract[H(2)] = ip.start + 6
            value = read_container(frame, ip.start + 6, H(2))
            actions[H(2)] = value - 1
            ip_layer.hlim -= 1
        if new_dst is not None:
            extract[D(2)] = ip.start + 24
            extract[D(3)] = ip.start + 32
            raw = IPv6(dst=new_dst).dst
            address = bytes(IPv6(dst=raw))[24:40]
            actions[D(2)] = int.from_bytes(address[:8], "big")
            actions[D(3)] = int.from_bytes(address[8:], "big")
            ip_layer.dst = new_dst
    if new_ports is not None:
        l4_step = ip_step + 1
        l4 = headers[l4_step]
        extract[H(3)] = l4.start
        extract[H(4)] = l4.start + 2
        actions[H(3)], actions[H(4)] = new_ports
        layer = ip_layer.payload
        layer.sport, layer.dport = new_ports
    return extract, actions, expected


def base_packets():
    payload = Raw(bytes(range(40)))
    return {
        "ipv4_tcp": Ether(dst=MAC_A, src=MAC_B) / IP(src="10.1.1.1", dst="10.2.2.2") / TCP(sport=1000, dport=80) / payload,
        "vlan_ipv4_udp": Ether(dst=MAC_A, src=MAC_B)
        / Dot1Q(vlan=100)
        / IP(src="10.1.1.1", dst="10.2.2.2")
        / UDP(sport=5000, dport=53)
        / payload,
        "qinq_ipv4_options_tcp": Ether(dst=MAC_A, src=MAC_B)
        / Dot1Q(vlan=10)
        / Dot1Q(vlan=20)
        / IP(src="192.168.0.1", dst="192.168.0.2", options=b"\x94\x04\x00\x00\x01\x01\x01\x00")
        / TCP(sport=2000, dport=443, options=[("MSS", 1460)])
        / payload,
        "ipv6_tcp": Ether(dst=MAC_A, src=MAC_B) / IPv6(src="2001:db8::1", dst="2001:db8::2") / TCP(sport=3000, dport=22) / payload,
        "ipv6_udp": Ether(dst=MAC_A, src=MAC_B) / IPv6(src="2001:db8::1", dst="2001:db8::2") / UDP(sport=7, dport=9) / payload,
    }


def rewritten_dst(kind):
    return "172.16.5.9" if kind == t.HDR_IPV4 else "2001:db8:ffff::99"


def confirm(env, expected_bytes=None):
    """Check the last header with scapy and, when given, against scapy's bytes."""
    packet, result, data = env.results[-1]
    assert data is not None, "packet was released"
    full = data + packet.frame[packet.window_bytes :]
    assert checksums_ok(full), f"scapy disagrees with a checksum in {Ether(full).summary()}"
    if expected_bytes is not None:
        assert full == expected_bytes, f"header differs from scapy: {Ether(full).summary()}"


async def setup(dut):
    env = DeparserEnv(dut, parameter("N_OUTPUTS", 1))
    await env.start()
    return env


async def run_one(env, packet):
    env.send(packet)
    await env.drain()


@cocotb.test()
async def test_header_rewrites(dut):
    """MAC swap, TTL, address and port rewrites with checksums, every L3/L4 mix."""
    env = await setup(dut)
    for name, packet in base_packets().items():
        frame = frame_bytes(packet)
        headers = parsed_headers(Ether(frame))
        kind = next(h.kind for h in headers if h.kind in (t.HDR_IPV4, t.HDR_IPV6))
        extract, actions, expected = rewrite(
            packet, frame, headers, new_dst=rewritten_dst(kind), new_ports=(4321, 8080)
        )
        await run_one(env, make_packet(frame, headers, extract, actions))
        confirm(env, frame_bytes(without_checksums(expected)))
        dut._log.info("%s rewritten, %d bytes, checksums confirmed by scapy", name, len(frame))


@cocotb.test()
async def test_address_only_rewrite(dut):
    """Changing only the pseudo-header address still updates TCP and UDP checksums."""
    env = await setup(dut)
    for name, packet in base_packets().items():
        frame = frame_bytes(packet)
        headers = parsed_headers(Ether(frame))
        kind = next(h.kind for h in headers if h.kind in (t.HDR_IPV4, t.HDR_IPV6))
        extract, actions, expected = rewrite(
            packet, frame, headers, swap_mac=False, ttl=False, new_dst=rewritten_dst(kind)
        )
        await run_one(env, make_packet(frame, headers, extract, actions))
        confirm(env, frame_bytes(without_checksums(expected)))
        dut._log.info("%s address rewrite confirmed", name)


@cocotb.test()
async def test_udp_zero_checksum(dut):
    """A zero UDP checksum stays zero when the header and its addresses change."""
    env = await setup(dut)
    packet = Ether(dst=MAC_A, src=MAC_B) / IP(src="10.0.0.1", dst="10.0.0.2") / UDP(sport=1, dport=2, chksum=0) / Raw(b"x" * 30)
    frame = frame_bytes(packet)
    headers = parsed_headers(Ether(frame))
    extract, actions, expected = rewrite(packet, frame, headers, new_dst="10.9.9.9", new_ports=(11, 22))
    await run_one(env, make_packet(frame, headers, extract, actions))
    _, _, data = env.results[-1]
    assert Ether(data)[UDP].chksum == 0, "zero UDP checksum was filled in"
    confirm(env, frame_bytes(without_checksums(expected)))
    dut._log.info("zero UDP checksum left at zero")


@cocotb.test()
async def test_tunnels(dut):
    """Inner rewrites under VXLAN and Geneve update inner and outer checksums."""
    env = await setup(dut)
    inner = Ether(dst=MAC_A, src=MAC_B) / IP(src="10.7.0.1", dst="10.7.0.2") / TCP(sport=10, dport=20) / Raw(b"inner" * 6)
    tunnels = {
        "vxlan": Ether() / IP(src="1.1.1.1", dst="2.2.2.2") / UDP(sport=999, dport=4789, chksum=0) / VXLAN(vni=42) / inner,
        "geneve": Ether()
        / IP(src="1.1.1.1", dst="2.2.2.2")
        / UDP(sport=999, dport=6081)
        / GENEVE(vni=43, optionlen=2, options=b"\x01\x02\x03\x04\x00\x00\x00\x00")
        / inner,
    }
    for name, packet in tunnels.items():
        frame = frame_bytes(packet)
        headers = parsed_headers(Ether(frame))
        inner_eth = next(i for i, h in enumerate(headers) if i > 0 and h.kind == t.HDR_OTHER and headers[i - 1].kind == t.HDR_OTHER)
        extract, actions, expected = rewrite(
            packet, frame, headers, swap_mac=False, new_dst="10.7.9.9", new_ports=(30, 40), layer_index=inner_eth
        )
        await run_one(env, make_packet(frame, headers, extract, actions))
        confirm(env, frame_bytes(without_checksums(expected)))
        dut._log.info("%s inner rewrite confirmed, outer UDP checksum %s", name, "zero" if name == "vxlan" else "updated")


@cocotb.test()
async def test_vxlan_decapsulation(dut):
    """Pop to the inner Ethernet header of a VXLAN packet."""
    env = await setup(dut)
    inner = Ether(dst=MAC_A, src=MAC_B) / IP(src="10.7.0.1", dst="10.7.0.2") / UDP(sport=10, dport=20) / Raw(b"d" * 20)
    packet = Ether() / IP(src="1.1.1.1", dst="2.2.2.2") / UDP(sport=999, dport=4789, chksum=0) / VXLAN(vni=42) / inner
    frame = frame_bytes(packet)
    headers = parsed_headers(Ether(frame))
    assert headers[4].start == 50
    m1 = (1 << M1_POP_EN) | (4 << M1_POP_HDR_LSB)
    await run_one(env, make_packet(frame, headers, m1=m1))
    confirm(env, bytes(inner))
    dut._log.info("VXLAN popped, %d bytes left", len(bytes(inner)))


def vxlan_program():
    outer = (
        Ether(dst="02:00:00:00:01:01", src="02:00:00:00:01:02")
        / IP(src="192.0.2.1", dst="0.0.0.0", ttl=64, id=0x1234, flags="DF", len=0, chksum=0)
        / UDP(sport=49152, dport=4789, len=0, chksum=0)
        / VXLAN(vni=0)
    )
    template = bytes(outer)
    assert len(template) == 50
    # W4 is the outer destination, W5 the VNI shifted into the top three bytes
    return Program(
        template=template,
        push_len=50,
        ipv4_offset=14,
        udp_offset=34,
        fields=[(W(4), 30), (W(5), 46)],
    )


def vxlan_header(vni):
    # Dissect the template's own bytes, scapy would otherwise add GPE fields
    header = VXLAN(bytes(vxlan_program().template)[42:50])
    header.vni = vni
    return header


@cocotb.test()
async def test_vxlan_encapsulation(dut):
    """Push a 50-byte Ethernet, IPv4, UDP and VXLAN template with lengths and checksum."""
    env = await setup(dut)
    await env.write_program(3, 1, vxlan_program())
    for size in (60, 120, 206):
        inner = Ether(dst=MAC_A, src=MAC_B) / IP(src="10.7.0.1", dst="10.7.0.2") / TCP(sport=10, dport=20)
        inner = inner / Raw(bytes(size - len(inner)))
        frame = frame_bytes(inner)
        headers = parsed_headers(Ether(frame))
        actions = {W(4): 0xC6336401, W(5): 0x00ABCD00}
        item = make_packet(frame, headers, actions=actions, m1=1 << M1_PUSH_EN, module_id=3, bank=1)
        await run_one(env, item)
        expected = (
            Ether(dst="02:00:00:00:01:01", src="02:00:00:00:01:02")
            / IP(src="192.0.2.1", dst="198.51.100.1", ttl=64, id=0x1234, flags="DF")
            / UDP(sport=49152, dport=4789, chksum=0)
            / vxlan_header(0xABCD)
            / Ether(frame)
        )
        confirm(env, bytes(expected))
        dut._log.info("%d-byte frame encapsulated to %d bytes", size, len(bytes(expected)))


@cocotb.test()
async def test_header_across_window_end(dut):
    """A parsed header that runs past the 256-byte window leaves the outer rewrites and checksums right."""
    env = await setup(dut)
    inner = Ether(dst=MAC_A, src=MAC_B) / IP(src="10.7.0.1", dst="10.7.0.2") / TCP(sport=10, dport=20) / Raw(b"i" * 40)
    packet = (
        Ether(dst=MAC_A, src=MAC_B)
        / IP(src="1.1.1.1", dst="2.2.2.2")
        / UDP(sport=999, dport=6081)
        / GENEVE(vni=44, optionlen=50, options=bytes(200))
        / inner
    )
    frame = frame_bytes(packet)

    # Stop at the inner Ethernet header, the last one that starts inside the window
    headers = parsed_headers(Ether(frame), limit=5)
    last = headers[-1]
    assert last.start < t.WINDOW_BYTES < last.start + last.length, f"inner Ethernet at {last.start}"
    extract, actions, expected = rewrite(packet, frame, headers, new_dst="2.2.9.9")
    await run_one(env, make_packet(frame, headers, extract, actions))
    confirm(env, frame_bytes(without_checksums(expected)))
    dut._log.info("header from %d to %d, outer rewrite confirmed", last.start, last.start + last.length)


@cocotb.test()
async def test_push_length_above_template(dut):
    """A push_len above the 64 template bytes pushes the whole template."""
    env = await setup(dut)
    template = bytes(range(0x40, 0x80))
    await env.write_program(5, 0, Program(template=template, push_len=100))
    frame = frame_bytes(base_packets()["ipv4_tcp"])
    headers = parsed_headers(Ether(frame))
    await run_one(env, make_packet(frame, headers, m1=1 << M1_PUSH_EN, module_id=5, bank=0))
    _, _, data = env.results[-1]
    assert data == template + frame, f"pushed header of {len(data or b'')} bytes, expected {64 + len(frame)}"
    dut._log.info("push_len 100 pushed the %d template bytes", len(template))


@cocotb.test()
async def test_written_not_extracted(dut):
    """A container written but never extracted changes no header byte."""
    env = await setup(dut)
    packet = base_packets()["ipv4_tcp"]
    frame = frame_bytes(packet)
    headers = parsed_headers(Ether(frame))
    actions = {H(6): 0xDEAD, W(7): 0xCAFEF00D, D(5): 0x0123456789ABCDEF}
    await run_one(env, make_packet(frame, headers, actions=actions))
    _, _, data = env.results[-1]
    assert data == frame, "a written container that was never extracted reached the header"
    dut._log.info("written-only containers left the header alone")


@cocotb.test()
async def test_overlap_priority(dut):
    """Where written-back containers overlap, the higher container number wins."""
    env = await setup(dut)
    packet = base_packets()["ipv4_tcp"]
    frame = frame_bytes(packet)
    headers = parsed_headers(Ether(frame))

    # W2 (18) over H7 (7): bytes 28-29 come from W2
    extract = {H(7): 28, W(2): 26}
    actions = {H(7): 0xAAAA, W(2): 0x0A0B0C0D}
    await run_one(env, make_packet(frame, headers, extract, actions))
    _, _, data = env.results[-1]
    assert data[26:30] == bytes([0x0A, 0x0B, 0x0C, 0x0D]), data[26:30].hex()
    confirm(env)

    # D4 (36) over W2 (18): bytes 24-31 come from D4, the IPv4 checksum then fixed
    extract = {W(2): 26, D(4): 24}
    actions = {W(2): 0x11111111, D(4): 0x0000C0A80102C0A8}
    await run_one(env, make_packet(frame, headers, extract, actions))
    _, _, data = env.results[-1]
    assert data[26:32] == bytes([0xC0, 0xA8, 0x01, 0x02, 0xC0, 0xA8]), data[26:32].hex()
    confirm(env)
    dut._log.info("overlap priority holds")


@cocotb.test()
async def test_drops(dut):
    """Drops after launch leave as release requests with the right reason."""
    env = await setup(dut)
    packet = base_packets()["ipv4_tcp"]
    frame = frame_bytes(packet)
    headers = parsed_headers(Ether(frame))
    cases = [
        ("stage drop", make_packet(frame, headers, drop=True, reason=DROP_PARTITION), DROP_PARTITION),
        ("program drop", make_packet(frame, headers, m1=1 << M1_DROP), DROP_PROGRAM),
        ("pop to unparsed header", make_packet(frame, headers, m1=(1 << M1_POP_EN) | (5 << M1_POP_HDR_LSB)), DROP_PROGRAM),
        ("stage drop before program drop", make_packet(frame, headers, m1=1, drop=True, reason=14), 14),
    ]
    for name, item, reason in cases:
        await run_one(env, item)
        _, result, data = env.results[-1]
        assert data is None and result.reason == reason, name
        dut._log.info("%s released with reason %d", name, reason)
    assert env.released == len(cases)

    # Double-bit error in the program row of module 5
    await env.write_program(5, 0, vxlan_program(), inject_double=True)
    env.ecc_events.clear()
    await run_one(env, make_packet(frame, headers, module_id=5))
    _, result, data = env.results[-1]
    assert data is None and result.reason == DROP_ECC
    assert any(e["double_bit"] and e["module_id"] == 5 and e["row"] == 10 for e in env.ecc_events), env.ecc_events
    dut._log.info("double-bit program error dropped the packet and flagged module 5")

    # Single-bit error is corrected
    await env.write_program(6, 1, vxlan_program(), inject_single=True)
    env.ecc_events.clear()
    inner = base_packets()["ipv4_tcp"]
    frame = frame_bytes(inner)
    item = make_packet(frame, parsed_headers(Ether(frame)), actions={W(4): 1, W(5): 0x100}, m1=1 << M1_PUSH_EN, module_id=6, bank=1)
    await run_one(env, item)
    _, result, data = env.results[-1]
    assert data is not None and len(data) == len(frame) + 50
    assert any(e["single_bit"] and e["module_id"] == 6 for e in env.ecc_events), env.ecc_events
    confirm(env)
    dut._log.info("single-bit program error corrected")


@cocotb.test()
async def test_egress_port(dut):
    """M1 names the output on the switch build, and a port past the last drops."""
    env = await setup(dut)
    packet = base_packets()["ipv6_udp"]
    frame = frame_bytes(packet)
    headers = parsed_headers(Ether(frame))
    ports = [0, 1, 2, 3, 4, 7, 200]
    for port in ports:
        env.send(make_packet(frame, headers, m1=port << M1_EGRESS_PORT_LSB))
    await env.drain()
    outcomes = env.results[-len(ports) :]
    for port, (_, result, data) in zip(ports, outcomes):
        if env.n_outputs > 1 and port >= env.n_outputs:
            assert data is None and result.reason == DROP_INVALID_PORT, port
        else:
            assert data is not None, port
    dut._log.info("egress ports checked on a build with %d outputs", env.n_outputs)


def random_item(rng, programs):
    """A random packet with random rewrites, pops and pushes."""
    packets = base_packets()
    inner = Ether(dst=MAC_A, src=MAC_B) / IP(src="10.7.0.1", dst="10.7.0.2") / UDP(sport=10, dport=20)
    packets["vxlan"] = Ether() / IP() / UDP(sport=9, dport=4789) / VXLAN(vni=1) / inner / Raw(b"v" * 20)
    packets["geneve"] = Ether() / IP() / UDP(sport=9, dport=6081) / GENEVE(vni=2) / inner / Raw(b"g" * 10)
    name = rng.choice(sorted(packets))
    packet = packets[name]
    size = rng.choice([0, 0, 20, 100, 200, 600])
    packet = packet / Raw(bytes(rng.randrange(256) for _ in range(size)))
    frame = frame_bytes(packet)
    headers = parsed_headers(Ether(frame))
    extract = {}
    actions = {}
    for _ in range(rng.randrange(6)):
        container = rng.randrange(t.N_CONTAINERS)
        width = t.container_bytes(container)
        if rng.random() < 0.8:
            extract[container] = rng.randrange(0, min(len(frame), 200) - width)
        if rng.random() < 0.8:
            actions[container] = rng.getrandbits(8 * width)
    m1 = 0
    if rng.random() < 0.3:
        m1 |= (1 << M1_POP_EN) | (rng.randrange(len(headers) + 1) << M1_POP_HDR_LSB)
    if rng.random() < 0.3:
        m1 |= 1 << M1_PUSH_EN
    if rng.random() < 0.05:
        m1 |= 1 << M1_DROP
    m1 |= rng.randrange(6) << M1_EGRESS_PORT_LSB
    module, bank = rng.choice(programs)
    return make_packet(frame, headers, extract, actions, m1=m1, module_id=module, bank=bank)


@cocotb.test()
async def test_back_to_back(dut):
    """One packet per cycle with random edits, idle cycles and maintenance slots."""
    env = await setup(dut)
    rng = random.Random(4242)
    programs = [(3, 0), (3, 1), (17, 0), (32, 1)]
    await env.write_program(3, 0, vxlan_program())
    await env.write_program(3, 1, Program(template=bytes(range(64)), push_len=64, fields=[(W(1), 60), (D(0), 3)]))
    await env.write_program(17, 0, Program(template=bytes(20), push_len=7, udp_offset=0, fields=[(H(1), 5)]))
    count = 400
    for index in range(count):
        env.send(random_item(rng, programs))
        if rng.random() < 0.05:
            env.send(None)
        if rng.random() < 0.05:
            env.send("maint")
        if index % 100 == 99:
            await env.wait_sent()
            dut._log.info("%d packets checked, %d released", env.checked, env.released)
    await env.drain()
    assert env.checked + env.released == count
    complete = [data for packet, _, data in env.results if data is not None and len(packet.frame) <= 256]
    dut._log.info("%d headers matched the model, %d complete", env.checked, len(complete))


@cocotb.test()
async def test_jumbo_frames(dut):
    """A frame past the window: the first 256 bytes are edited, L4 checksum stays exact."""
    env = await setup(dut)
    for name in ("ipv4_tcp", "ipv6_udp", "qinq_ipv4_options_tcp"):
        packet = base_packets()[name] / Raw(bytes((7 * i) & 0xFF for i in range(1400)))
        frame = bytes(packet)
        headers = parsed_headers(Ether(frame))
        kind = next(h.kind for h in headers if h.kind in (t.HDR_IPV4, t.HDR_IPV6))
        extract, actions, expected = rewrite(packet, frame, headers, new_dst=rewritten_dst(kind), new_ports=(1, 2))
        await run_one(env, make_packet(frame, headers, extract, actions))
        _, _, data = env.results[-1]
        assert len(data) == 256
        confirm(env, bytes(without_checksums(expected)))
        dut._log.info("%s of %d bytes rewritten, checksum confirmed over the whole frame", name, len(frame))


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with packets in flight: nothing leaves, the sweep reruns, traffic resumes."""
    env = await setup(dut)
    rng = random.Random(77)
    await env.write_program(3, 0, vxlan_program())
    for _ in range(20):
        env.send(random_item(rng, [(3, 0)]))
    for _ in range(12):
        await FallingEdge(dut.i_clk)

    # Drop every packet in flight across the reset
    env.in_reset = True
    env.flush()
    dut.i_rst_n.value = 0
    await ClockCycles(dut.i_clk, 3)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    env.in_reset = False
    assert not int(dut.o_init_done.value), "init done held through reset"
    for _ in range(10):
        await FallingEdge(dut.i_clk)
        assert not int(dut.o_header_valid.value), "a packet launched before reset left after it"
    await env.wait_init()
    assert not env.errors, env.errors
    dut._log.info("no header left after reset, init sweep done again")

    # The sweep cleared the programs
    env.programs.clear()
    for _ in range(30):
        env.send(random_item(rng, [(3, 0)]))
    await env.drain()
    await env.write_program(3, 0, vxlan_program())
    for _ in range(30):
        env.send(random_item(rng, [(3, 0)]))
    await env.drain()
    dut._log.info("traffic after reset matched the model, %d headers", env.checked)


def safe_edits(rng, frame, headers):
    """Random container loads and writes that keep the packet well formed.

    Only addresses, ports, sequence numbers, IDs, TTLs and payload bytes
    change, so scapy can check every checksum of the result.
    """
    pools = {2: [H(n) for n in range(t.N_H)], 4: [W(n) for n in range(t.N_W)], 8: [D(n) for n in range(t.N_D)]}
    for pool in pools.values():
        rng.shuffle(pool)
    extract, actions = {}, {}

    def edit(width, offset, value=None):
        if offset + width > min(len(frame), t.WINDOW_BYTES) or not pools[width]:
            return
        container = pools[width].pop()
        extract[container] = offset
        actions[container] = rng.getrandbits(8 * width) if value is None else value

    if rng.random() < 0.5:
        edit(4, 0)
        edit(2, 4)
    for index, header in enumerate(headers):
        start = header.start
        if header.kind == t.HDR_IPV4:
            if rng.random() < 0.5:
                edit(2, start + 4)
            if rng.random() < 0.5:
                edit(2, start + 8, read_container(frame, start + 8, H(0)) ^ (rng.randrange(1, 256) << 8))
            if rng.random() < 0.6:
                edit(4, start + 12 + 4 * rng.randrange(2))
        elif header.kind == t.HDR_IPV6:
            if rng.random() < 0.4:
                edit(4, start, (6 << 28) | rng.getrandbits(28))
            for _ in range(rng.randrange(3)):
                edit(8, start + 8 + 8 * rng.randrange(4))
        elif header.kind in (t.HDR_TCP, t.HDR_UDP):
            if rng.random() < 0.6:
                edit(2, start + 2 * rng.randrange(2))
            if header.kind == t.HDR_TCP and rng.random() < 0.4:
                edit(4, start + 4)
            if index == len(headers) - 1:
                payload = start + header.length
                for _ in range(rng.randrange(3)):
                    if payload + 8 < min(len(frame), t.WINDOW_BYTES):
                        edit(8, rng.randrange(payload, min(len(frame), t.WINDOW_BYTES) - 8))
    return extract, actions


@cocotb.test()
async def test_random_rewrites_confirmed(dut):
    """Random well-formed rewrites back to back, every result confirmed by scapy."""
    env = await setup(dut)
    rng = random.Random(9090)
    inner_tcp = Ether(dst=MAC_A, src=MAC_B) / IP(src="10.7.0.1", dst="10.7.0.2") / TCP(sport=10, dport=20)
    inner_udp6 = Ether(dst=MAC_A, src=MAC_B) / IPv6(src="2001:db8::7", dst="2001:db8::8") / UDP(sport=10, dport=20)
    bases = list(base_packets().values()) + [
        Ether() / IP(src="1.1.1.1", dst="2.2.2.2") / UDP(sport=999, dport=4789, chksum=0) / VXLAN(vni=42) / inner_tcp,
        Ether() / IP(src="1.1.1.1", dst="2.2.2.2") / UDP(sport=999, dport=6081) / GENEVE(vni=43) / inner_udp6,
        Ether() / IPv6(src="2001:db8::1", dst="2001:db8::2") / UDP(sport=5, dport=4789) / VXLAN(vni=9) / inner_tcp,
    ]
    count = 150
    for _ in range(count):
        packet = rng.choice(bases) / Raw(bytes(rng.randrange(256) for _ in range(rng.choice([6, 30, 120, 300]))))
        frame = frame_bytes(packet)
        headers = parsed_headers(Ether(frame))
        extract, actions = safe_edits(rng, frame, headers)
        env.send(make_packet(frame, headers, extract, actions))
    await env.drain()
    assert env.checked == count
    for packet, _, data in env.results[-count:]:
        full = data + packet.frame[packet.window_bytes :]
        assert len(full) == len(packet.frame)
        assert checksums_ok(full), f"scapy disagrees with a checksum in {Ether(full).summary()}"
    dut._log.info("%d random rewrites matched the model and scapy", count)
