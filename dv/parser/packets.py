"""Scapy frames for the parser tests and the container values the standard
parse program must extract from them, read from scapy's own fields."""

import ipaddress

from scapy.contrib.geneve import GENEVE, GeneveOptions
from scapy.layers.inet import IP, TCP, UDP, IPOption_NOP, IPOption_RR
from scapy.layers.inet6 import IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrHopByHop, IPv6ExtHdrRouting
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.layers.vxlan import VXLAN
from scapy.packet import Raw

MIN_STREAM_BYTES = 60

MAC_A = "02:11:22:33:44:55"
MAC_B = "02:66:77:88:99:aa"


def frame_bytes(packet, pad_to=MIN_STREAM_BYTES):
    """Stream bytes of a frame, padded to the minimum frame without FCS."""
    data = bytes(packet)
    return data.ljust(pad_to, b"\0")


def payload(size, seed=0):
    return Raw(bytes((seed + i * 7) & 0xFF for i in range(size)))


def protocol_frames():
    """(name, scapy packet) for every protocol the standard program parses."""
    eth = Ether(dst=MAC_A, src=MAC_B)
    inner_eth = Ether(dst="02:00:00:00:00:01", src="02:00:00:00:00:02")
    return [
        ("eth_only", Ether(dst=MAC_A, src=MAC_B, type=0x88B5) / payload(46)),
        ("ipv4_tcp", eth / IP(src="10.1.2.3", dst="192.168.7.9", ttl=17) / TCP(sport=1234, dport=80, seq=0x01020304)),
        ("ipv4_udp", eth / IP(src="10.9.8.7", dst="10.6.5.4") / UDP(sport=5353, dport=53) / payload(20, 3)),
        ("vlan_ipv4_udp", eth / Dot1Q(vlan=100, prio=5) / IP(src="1.2.3.4", dst="5.6.7.8") / UDP(sport=7, dport=9)),
        (
            "qinq_ipv4_tcp",
            eth / Dot1AD(vlan=300) / Dot1Q(vlan=42) / IP(src="172.16.0.1", dst="172.16.0.2") / TCP(sport=2, dport=3),
        ),
        (
            "ipv4_options_udp",
            eth
            / IP(src="8.8.4.4", dst="9.9.9.9", options=[IPOption_RR(routers=["1.1.1.1", "2.2.2.2"]), IPOption_NOP()])
            / UDP(sport=1000, dport=2000)
            / payload(16, 9),
        ),
        (
            "ipv4_tcp_options",
            eth
            / IP(src="3.3.3.3", dst="4.4.4.4")
            / TCP(sport=443, dport=50000, seq=77, ack=99, options=[("MSS", 1460), ("WScale", 7), ("NOP", None)]),
        ),
        ("ipv6_tcp", eth / IPv6(src="2001:db8::1", dst="2001:db8::2", hlim=9) / TCP(sport=22, dport=2222, seq=5)),
        ("ipv6_udp", eth / Dot1Q(vlan=7) / IPv6(src="fe80::1", dst="ff02::1") / UDP(sport=546, dport=547)),
        (
            "ipv6_ext_udp",
            eth
            / IPv6(src="2001:db8::a", dst="2001:db8::b")
            / IPv6ExtHdrHopByHop()
            / IPv6ExtHdrRouting(addresses=["2001:db8::c"])
            / IPv6ExtHdrDestOpt()
            / UDP(sport=4000, dport=4001),
        ),
        (
            "vxlan",
            eth
            / IP(src="10.0.0.1", dst="10.0.0.2")
            / UDP(sport=49152, dport=4789)
            / VXLAN(vni=0x123456)
            / inner_eth
            / IP(src="192.168.1.1", dst="192.168.1.2", ttl=3)
            / TCP(sport=1, dport=2),
        ),
        (
            "geneve",
            eth
            / IP(src="10.0.0.3", dst="10.0.0.4")
            / UDP(sport=49153, dport=6081)
            / GENEVE(vni=0xABCDEF, proto=0x6558, options=[GeneveOptions(classid=0x0102, type=0x80, data=b"\x01\x02\x03\x04")])
            / inner_eth
            / IP(src="192.168.2.1", dst="192.168.2.2")
            / UDP(sport=3, dport=4),
        ),
        (
            "qinq_vxlan",
            eth
            / Dot1AD(vlan=10)
            / Dot1Q(vlan=20)
            / IP(src="10.0.1.1", dst="10.0.1.2")
            / UDP(sport=1, dport=4789)
            / VXLAN(vni=77)
            / inner_eth
            / IP(src="10.0.2.1", dst="10.0.2.2")
            / UDP(sport=5, dport=6),
        ),
        ("ipv4_long", eth / IP(src="10.7.7.7", dst="10.8.8.8") / UDP(sport=9, dport=10) / payload(1400, 5)),
        ("arp_like", Ether(dst="ff:ff:ff:ff:ff:ff", src=MAC_B, type=0x0806) / payload(28, 1)),
    ]


def _ip4(address):
    return int(ipaddress.IPv4Address(address))


def _ip6(address):
    return int(ipaddress.IPv6Address(address))


def _mac(address):
    return int(address.replace(":", ""), 16)


def standard_fields(packet):
    """Containers (by name) and values that the standard program extracts,
    taken from the fields of the dissected frame."""
    packet = Ether(bytes(packet))
    fields = {}
    fields["W0"] = _mac(packet.dst) >> 16
    fields["H0"] = _mac(packet.dst) & 0xFFFF
    fields["H1"] = packet.type

    layer = packet.payload
    while isinstance(layer, (Dot1Q, Dot1AD)):
        fields["H2"] = (layer.prio << 13) | (layer.dei << 12) | layer.vlan
        layer = layer.payload

    if isinstance(layer, IP):
        fields["W1"] = _ip4(layer.src)
        fields["W2"] = _ip4(layer.dst)
        fields["H3"] = (layer.ttl << 8) | layer.proto
        fields["H7"] = layer.len
        layer = layer.payload
    elif isinstance(layer, IPv6):
        src, dst = _ip6(layer.src), _ip6(layer.dst)
        fields["D0"], fields["D1"] = src >> 64, src & ((1 << 64) - 1)
        fields["D2"], fields["D3"] = dst >> 64, dst & ((1 << 64) - 1)
        fields["H3"] = (layer.nh << 8) | layer.hlim
        layer = layer.payload
        while isinstance(layer, (IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, IPv6ExtHdrDestOpt)):
            fields["H8"] = (layer.nh << 8) | layer.len
            layer = layer.payload
    else:
        return fields

    if isinstance(layer, TCP):
        fields["H4"], fields["H5"] = layer.sport, layer.dport
        fields["W3"], fields["W8"] = layer.seq, layer.ack
    elif isinstance(layer, UDP):
        fields["H4"], fields["H5"] = layer.sport, layer.dport
        fields["H9"] = layer.chksum
        tunnel = layer.payload
        if isinstance(tunnel, (VXLAN, GENEVE)):
            fields["W4" if isinstance(tunnel, VXLAN) else "W5"] = tunnel.vni << 8
            inner = tunnel.payload
            fields["D4"] = int.from_bytes(bytes(inner)[:8], "big")
            fields["H6"] = inner.type
            if isinstance(inner.payload, IP):
                fields["W6"] = _ip4(inner.payload.src)
                fields["W7"] = _ip4(inner.payload.dst)
                fields["H10"] = (inner.payload.ttl << 8) | inner.payload.proto
    return fields
