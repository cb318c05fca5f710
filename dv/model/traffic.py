"""Tenant set-ups and scapy frames"""

import random
from dataclasses import dataclass, field
from functools import lru_cache
from itertools import chain

from scapy.base_classes import Gen

from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1Q, Ether
from scapy.layers.vxlan import VXLAN
from scapy.packet import NoPayload, Raw
from scapy.volatile import VolatileValue

from dv.model.image import ImageBuilder
from dv.model.mns_model import constants as c
from dv.model.programs import (
    COMMAND_NONE,
    STATS_PORT,
    Acl,
    FlowCounter,
    Ipv4Router,
    L2Forward,
    PassThrough,
    StatefulChain,
    Tracker,
    VxlanDecap,
    VxlanEncap,
    build_image,
)

KINDS = ("l2", "acl", "router", "decap", "encap", "pass")
STATEFUL_MODULES = range(16, 32)
# At the reduced sizes tenant 0 forwards by MAC and tenant 1 runs StatefulChain in every stage
SMALL_KINDS = ("l2", "tracker")
# At the reduced sizes no frame is dropped in the pipeline and none is longer
# than 2,048 bytes. A drop leaves the time of later cell frees open for up to
# 1,200 cycles, and with 1,024 cells the model's buffer answers would then be
# open at line rate.
SMALL_LONG_SIZES = (257, 300, 511, 1000, 1496, 2048)

# Committed image of tenant_set(1), in dv/tests/cases
TENANT_IMAGE_NAME = "tenants_small.img" if c.LAYOUT_SMALL else "tenants.img"
# Array 0 words 8 to 15 of a tracker start near the top, so that the minimum and saturation show
TRACKER_INITIAL = tuple((0, index, 0xFFFF_FF00 | index) for index in range(8, 16))
VLAN_BASE = 100
VNI_BASE = 5000
NETWORK = 0x0A_10_00_00


def mac_text(mac: int) -> str:
    return ":".join(f"{(mac >> shift) & 0xFF:02x}" for shift in range(40, -8, -8))


def ip_text(address: int) -> str:
    return ".".join(str((address >> shift) & 0xFF) for shift in (24, 16, 8, 0))


@dataclass
class Tenant:
    """One module: its program, its classification and what its frames look like."""

    module: int
    kind: str
    stage: int
    macs: list = field(default_factory=list)
    addresses: list = field(default_factory=list)
    vnis: list = field(default_factory=list)
    program: object = None

    @property
    def vlan(self):
        return VLAN_BASE + self.module if self.module < c.N_TENANTS else None


def tenant_set(seed: int = 1, modules=range(c.N_MODULES)) -> list:
    """A program on every module, placed in stage module % 8."""
    generator = random.Random(seed)
    tenants = []
    for module in modules:
        kind = "pass" if module == c.OPERATOR_MODULE else KINDS[module % len(KINDS)]
        if module in STATEFUL_MODULES:
            kind = "counter" if module % 2 else "tracker"
        if c.LAYOUT_SMALL and module != c.OPERATOR_MODULE:
            kind = SMALL_KINDS[module % len(SMALL_KINDS)]
        tenant = Tenant(module, kind, module % c.N_STAGES)
        tenant.macs = [0x02_00_00_00_00_00 | module << 16 | generator.randrange(1 << 16) for _ in range(6)]
        tenant.addresses = [NETWORK | module << 8 | host for host in generator.sample(range(1, 255), 6)]
        tenant.vnis = [VNI_BASE + 16 * module + index for index in range(3)]
        if kind == "l2":
            tenant.program = L2Forward(module, tenant.stage, {mac: index % 4 for index, mac in enumerate(tenant.macs)})
        elif kind == "acl":
            rules = [
                (dict(destination_ip=tenant.addresses[0], destination_mask=0xFFFFFFFF), True),
                (dict(protocol=17, port=53), True),
                (dict(source_ip=NETWORK | module << 8, source_mask=0xFFFFFF00, protocol=6), False),
                (dict(protocol=6, port=22), True),
            ]
            tenant.program = Acl(module, tenant.stage, rules)
        elif kind == "router":
            routes = {
                address: (0x02_AA_00_00_00_00 | index, address if index % 2 else address ^ 0x00_00_80_00)
                for index, address in enumerate(tenant.addresses)
            }
            tenant.program = Ipv4Router(module, tenant.stage, routes)
        elif kind == "decap":
            tenant.program = VxlanDecap(module, tenant.stage, tenant.vnis[:2])
        elif kind == "encap":
            tunnels = {
                mac: (0xC0_A8_00_00 | module << 8 | index, VNI_BASE + 100 * module + index)
                for index, mac in enumerate(tenant.macs[:4])
            }
            tenant.program = VxlanEncap(module, tenant.stage, tunnels)
        elif kind == "counter":
            tenant.program = FlowCounter(module, tenant.stage)
        elif kind == "tracker" and c.LAYOUT_SMALL:
            tenant.program = StatefulChain(module, initial=TRACKER_INITIAL)
        elif kind == "tracker":
            tenant.program = Tracker(module, tenant.stage, initial=TRACKER_INITIAL)
        else:
            tenant.program = PassThrough(module, tenant.stage)
        tenants.append(tenant)
    return tenants


def configure(tenants, builder: ImageBuilder | None = None, seed: int = 1) -> ImageBuilder:
    """Classification, enables and the tenant programs."""
    builder = builder or ImageBuilder()
    vni_entry = 0
    for tenant in tenants:
        if tenant.vlan is not None:
            builder.vlan_map(tenant.vlan, tenant.module)
        if tenant.kind == "decap":
            for vni in tenant.vnis:
                builder.vni_map(vni_entry, vni, tenant.module)
                vni_entry += 1
        if tenant.module == c.OPERATOR_MODULE:
            builder.port_default(0, tenant.module)
        builder.module_enable(tenant.module)
    build_image([tenant.program for tenant in tenants], builder, seed)
    return builder


def tenant_image(seed: int = 1) -> str:
    """Text of the configuration image of tenant_set(seed)."""
    from dv.model.mns_model.records import format_image

    return format_image(
        configure(tenant_set(seed), seed=seed).records,
        f"tenant programs on all {c.N_MODULES} modules, seed {seed}, generated by tenant_image() in dv/model/traffic.py",
    )


def stack(*layers):
    """Layers joined as by "/", without the copy of the packet so far that each "/" makes."""
    packet = layers[0]
    for layer in layers[1:]:
        packet.add_payload(layer)
    return packet


@lru_cache(maxsize=None)
def padding(size: int, count: int) -> bytes:
    return random.Random(size).randbytes(count)


def fixed(layer) -> bool:
    """No field of the layer holds a random value or a set of values."""
    for name, value in chain(layer.default_fields.items(), layer.overloaded_fields.items(), layer.fields.items()):
        if isinstance(value, (VolatileValue, Gen)):
            return False
        if isinstance(value, (list, tuple)) and not layer.get_field(name).islist:
            return False
    return True


def pad(packet, size: int) -> bytes:
    # Mark fixed layers explicit, so that scapy builds them without first copying each layer
    layer = packet
    while not isinstance(layer, NoPayload):
        if fixed(layer):
            layer.explicit = 1
        layer = layer.payload
    data = bytes(packet)
    if len(data) > size:
        return data
    return data + padding(size, size - len(data))


def l4(generator: random.Random, protocol: str | None = None, port: int | None = None):
    protocol = protocol or generator.choice(("tcp", "udp"))
    port = port if port is not None else generator.choice((80, 443, 53, 22, 8080, generator.randrange(1024, 65535)))
    if protocol == "tcp":
        return TCP(sport=generator.randrange(1024, 65535), dport=port, flags="A", seq=generator.getrandbits(32))
    return UDP(sport=generator.randrange(1024, 65535), dport=port)


def inner_frame(generator: random.Random, tenant: Tenant):
    destination = generator.choice(tenant.addresses)
    return stack(
        Ether(dst=mac_text(generator.choice(tenant.macs)), src="02:00:00:00:01:01"),
        IP(src=ip_text(NETWORK | tenant.module << 8 | 7), dst=ip_text(destination), ttl=generator.randrange(2, 255)),
        l4(generator),
    )


def frame_for(tenant: Tenant, generator: random.Random, size: int, hit: bool = True) -> bytes:
    """A frame of the given stream length for the tenant, hitting its table or not."""
    if c.LAYOUT_SMALL and tenant.kind == "l2":
        hit = True
    tag = [Dot1Q(vlan=tenant.vlan)] if tenant.vlan is not None else []

    def tagged(*layers):
        return stack(Ether(dst="02:00:00:00:00:ff", src="02:00:00:00:00:fe"), *tag, *layers)

    if tenant.kind in ("l2", "encap"):
        mac = generator.choice(tenant.macs[:4]) if hit else 0x02_FF_00_00_00_00 | generator.getrandbits(16)
        packet = tagged(IP(src="10.1.1.1", dst="10.2.2.2"), l4(generator))
        packet[Ether].dst = mac_text(mac)
    elif tenant.kind == "router":
        destination = generator.choice(tenant.addresses) if hit else NETWORK | 0xFF00 | generator.randrange(256)
        options = generator.random() < 0.2
        source = ip_text(0x0A_20_00_00 | generator.getrandbits(16))
        ip = IP(src=source, dst=ip_text(destination), ttl=generator.randrange(2, 255))
        if options:
            ip.options = [b"\x01\x01\x01\x00"]
        packet = tagged(ip, l4(generator))
    elif tenant.kind == "acl":
        choice = generator.randrange(5)
        source = NETWORK | tenant.module << 8 | generator.randrange(1, 255) if choice == 2 else 0x0A_30_00_01
        destination = tenant.addresses[0] if choice == 0 else tenant.addresses[1]
        protocol, port = [(None, None), ("udp", 53), ("tcp", 22), ("tcp", 22), ("udp", 123)][choice]
        packet = tagged(IP(src=ip_text(source), dst=ip_text(destination)), l4(generator, protocol, port))
    elif tenant.kind == "decap":
        vni = generator.choice(tenant.vnis[:2]) if hit else tenant.vnis[2]
        packet = stack(
            Ether(dst="02:00:00:00:00:aa", src="02:00:00:00:00:bb"),
            IP(src="192.168.1.1", dst="192.168.1.2"),
            UDP(sport=generator.randrange(49152, 65535), dport=4789, chksum=0),
            VXLAN(vni=vni, flags=0x08),
            inner_frame(generator, tenant),
        )
    elif tenant.kind in ("counter", "tracker"):
        if generator.random() < 0.15:
            packet = tagged(IP(src="10.9.9.9", dst="10.8.8.8"), l4(generator, "tcp"))
        else:
            program = tenant.program
            words = max(program.words)
            if hit:
                command = generator.choice(list(program.commands))
                index = generator.randrange(words) if generator.random() < 0.95 else words + generator.randrange(3)
                if c.LAYOUT_SMALL:
                    index %= words
            else:
                command = generator.choice((COMMAND_NONE, 0x00FF, 0x7777))
                index = generator.choice((0, words - 1, words, 0xFFFF))
            value = generator.choice((generator.getrandbits(32), generator.getrandbits(8), 0xFFFF_FFF0))
            return stats_frame(tenant.vlan, command, index, value, size)
    else:
        if generator.random() < 0.2:
            packet = tagged(IPv6(src="2001:db8::1", dst="2001:db8::2"), l4(generator))
        else:
            packet = tagged(IP(src="10.9.9.9", dst="10.8.8.8"), l4(generator))
    return pad(packet, size)


def stats_header(command: int, index: int, value: int) -> bytes:
    """Command, index and value, and a zero second word."""
    return command.to_bytes(2, "big") + index.to_bytes(2, "big") + value.to_bytes(4, "big") + bytes(4)


def stats_frame(vlan, command, index, value, size=60, source_port=0xC001, extra=b"") -> bytes:
    """A UDP frame to STATS_PORT carrying one stats header and extra bytes, at least 58 bytes with a VLAN tag."""
    tag = [Dot1Q(vlan=vlan)] if vlan is not None else []
    packet = stack(
        Ether(dst="02:00:00:00:00:ff", src="02:00:00:00:00:fe"),
        *tag,
        IP(src="10.7.0.1", dst="10.7.0.2"),
        UDP(sport=source_port, dport=STATS_PORT),
        Raw(stats_header(command, index, value) + bytes(extra)),
    )
    return pad(packet, size)


def stats_fields(frame: bytes, vlan: bool = True):
    """(command, index, value or first result, second result) of a stats frame."""
    start = 14 + (4 if vlan else 0) + 20 + 8
    header = frame[start : start + 12]
    return (
        int.from_bytes(header[0:2], "big"),
        int.from_bytes(header[2:4], "big"),
        int.from_bytes(header[4:8], "big"),
        int.from_bytes(header[8:12], "big"),
    )


def random_size(generator: random.Random, long_share: float = 0.1) -> int:
    if generator.random() < long_share:
        return generator.choice(SMALL_LONG_SIZES if c.LAYOUT_SMALL else (257, 300, 511, 1000, 1496, 2048, 4000, 9212))
    return generator.choice((60, 61, 64, 100, 124, 127, 128, 129, 150, 192, 193, 200, 255, 256))


if __name__ == "__main__":
    import sys

    sys.stdout.write(tenant_image())
