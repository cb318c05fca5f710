"""Scapy frames for the ingress tests, without FCS."""

from scapy.contrib.geneve import GENEVE
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.layers.vxlan import VXLAN
from scapy.packet import Raw

MAC_DST = "02:00:00:00:00:01"
MAC_SRC = "02:00:00:00:00:02"


def sized(packet, size, fill=0):
    """Pad the packet's innermost layer with a byte pattern to size bytes."""
    head = len(bytes(packet))
    if size < head:
        return bytes(packet)[:size]
    pattern = bytes((fill + index) & 0xFF for index in range(size - head))
    return bytes(packet / Raw(pattern))


def inner_frame():
    return Ether(dst="02:00:00:00:01:01", src="02:00:00:00:01:02") / IP(src="192.168.0.1", dst="192.168.0.2") / TCP()


def outer_l2(vlans=()):
    """Ethernet with tags, the first given tag outermost as (tpid, vid)."""
    frame = Ether(dst=MAC_DST, src=MAC_SRC)
    for tpid, vid in vlans:
        frame = frame / (Dot1AD(vlan=vid) if tpid == 0x88A8 else Dot1Q(vlan=vid))
    return frame


def vxlan_ipv4(vni, size, vlans=(), options=b"", fill=0):
    ip = IP(src="10.0.0.1", dst="10.0.0.2", options=options) if options else IP(src="10.0.0.1", dst="10.0.0.2")
    return sized(outer_l2(vlans) / ip / UDP(sport=1234, dport=4789) / VXLAN(vni=vni) / inner_frame(), size, fill)


def geneve_ipv4(vni, size, vlans=(), fill=0):
    ip = IP(src="10.0.0.1", dst="10.0.0.2")
    return sized(outer_l2(vlans) / ip / UDP(sport=1234, dport=6081) / GENEVE(vni=vni) / inner_frame(), size, fill)


def vxlan_ipv6(vni, size, vlans=(), fill=0):
    ip = IPv6(src="fd00::1", dst="fd00::2")
    return sized(outer_l2(vlans) / ip / UDP(sport=1234, dport=4789) / VXLAN(vni=vni) / inner_frame(), size, fill)


def geneve_ipv6(vni, size, vlans=(), fill=0):
    ip = IPv6(src="fd00::1", dst="fd00::2")
    return sized(outer_l2(vlans) / ip / UDP(sport=1234, dport=6081) / GENEVE(vni=vni) / inner_frame(), size, fill)


def udp_ipv4(dport, size, vlans=(), fill=0):
    return sized(outer_l2(vlans) / IP(src="10.0.0.1", dst="10.0.0.2") / UDP(sport=999, dport=dport), size, fill)


def udp_ipv6(dport, size, vlans=(), fill=0):
    return sized(outer_l2(vlans) / IPv6(src="fd00::1", dst="fd00::2") / UDP(sport=999, dport=dport), size, fill)


def tcp_ipv4(size, vlans=(), fill=0):
    return sized(outer_l2(vlans) / IP(src="10.0.0.1", dst="10.0.0.2") / TCP(), size, fill)
