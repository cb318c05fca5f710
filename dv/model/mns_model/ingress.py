"""Ingress classification, checks and policers"""

from dataclasses import dataclass

from . import constants as c
from . import layouts as lay
from .config import ECC_DOUBLE, ConfigState

TPIDS = (0x8100, 0x88A8)
VXLAN_PORT = 4789
GENEVE_PORT = 6081
FRACTION_ONE = 1 << 16


@dataclass
class Classification:
    module: int | None
    vlan_id: int | None = None
    vni: int | None = None
    udp_port: int | None = None
    ecc_double: bool = False


def u16(data: bytes, offset: int) -> int:
    return data[offset] << 8 | data[offset + 1]


# doc/ingress.rst "Classification"
def parse_outer(frame: bytes):
    """Outer VID, UDP destination port and VNI from the first word."""
    word = frame[: c.WORD_BYTES].ljust(c.WORD_BYTES, b"\0")
    vlan_id = None
    offset = 12
    kind = u16(word, offset)
    if kind in TPIDS:
        vlan_id = u16(word, 14) & 0xFFF
        offset = 16
        kind = u16(word, offset)
        if kind in TPIDS:
            offset = 20
            kind = u16(word, offset)
    network = offset + 2

    # Find UDP behind IPv4 or IPv6
    udp = None
    if kind == 0x0800 and word[network] >> 4 == 4 and word[network] & 0xF >= 5:
        fragment_offset = u16(word, network + 6) & 0x1FFF
        if word[network + 9] == 17 and fragment_offset == 0:
            udp = network + 4 * (word[network] & 0xF)
    elif kind == 0x86DD and word[network] >> 4 == 6:
        if word[network + 6] == 17:
            udp = network + 40
    if udp is None or udp + 8 > c.WORD_BYTES:
        return vlan_id, None, None

    # Tunnel VNI after VXLAN or Geneve
    port = u16(word, udp + 2)
    vni = None
    if port in (VXLAN_PORT, GENEVE_PORT) and udp + 16 <= c.WORD_BYTES:
        tunnel = udp + 8
        vni = word[tunnel + 4] << 16 | word[tunnel + 5] << 8 | word[tunnel + 6]
    return vlan_id, port, vni


def classify(frame: bytes, config: ConfigState, port: int = 0) -> Classification:
    vlan_id, udp_port, vni = parse_outer(frame)

    # Lowest valid VNI entry first
    if vni is not None:
        for entry in range(c.VNI_ENTRIES):
            row = config.vni_map.get(entry, 0)
            fields = lay.VNI_MAP.unpack(row)
            if fields["valid"] and fields["vni"] == vni:
                return Classification(fields["module_id"], vlan_id, vni, udp_port)

    # VLAN map of the outer VID, then the port default
    if vlan_id is not None:
        if config.ecc_of(c.RES_VLAN_MAP, 0, vlan_id) == ECC_DOUBLE:
            return Classification(None, vlan_id, vni, udp_port, ecc_double=True)
        fields = lay.VLAN_MAP.unpack(config.vlan_map.get(vlan_id, 0))
        if fields["valid"]:
            return Classification(fields["module_id"], vlan_id, vni, udp_port)
    fields = lay.PORT_DEFAULT.unpack(config.port_default.get(port, 0))
    if fields["valid"]:
        return Classification(fields["module_id"], vlan_id, vni, udp_port)
    return Classification(None, vlan_id, vni, udp_port)


class Bucket:
    """One token bucket with 16 fraction bits, doc/ingress.rst "Policers"."""

    def __init__(self):
        self.enable = 0
        self.rate = 0
        self.burst = 0
        self.tokens = 0
        self.cycle = None

    def load(self, enable, rate, burst):
        self.enable, self.rate, self.burst = enable, rate, burst
        self.tokens = FRACTION_ONE * burst
        self.cycle = None

    def seen(self, cycle: int) -> int:
        """Tokens as seen by a check in this cycle."""
        limit = FRACTION_ONE * self.burst
        if self.cycle is None:
            return min(self.tokens, limit)
        return min(self.tokens + (cycle - self.cycle) * self.rate, limit)

    def passes(self, cycle: int, cost: int) -> bool:
        return not self.enable or self.seen(cycle) // FRACTION_ONE >= cost

    def charge(self, cycle: int, cost: int):
        """E(t + 1) = min(E(t) + R, 65536 * B) - 65536 * c"""
        if self.enable:
            limit = FRACTION_ONE * self.burst
            self.tokens = min(self.seen(cycle) + self.rate, limit) - FRACTION_ONE * cost
            self.cycle = cycle + 1


class Policers:
    def __init__(self):
        self.packet = [Bucket() for _ in range(c.N_MODULES)]
        self.byte = [Bucket() for _ in range(c.N_MODULES)]

    def load(self, module: int, row: int):
        fields = lay.POLICER.unpack(row)
        self.packet[module].load(fields["packet_enable"], fields["packet_rate"], fields["packet_burst"])
        self.byte[module].load(fields["byte_enable"], fields["byte_rate"], fields["byte_burst"])

    # doc/ingress.rst "Policers": check in cycle t, charge both when both pass
    def check(self, module: int, cycle: int, length: int):
        packet, byte = self.packet[module], self.byte[module]
        if not packet.passes(cycle, 1):
            return c.DROP_PPS_POLICER
        if not byte.passes(cycle, length):
            return c.DROP_BPS_POLICER
        packet.charge(cycle, 1)
        byte.charge(cycle, length)
        return None


# doc/ingress.rst "Checks", orders 1 to 6
def early_checks(frame: bytes, mac_error: bool, classification: Classification, config: ConfigState):
    """Module charged and the first failing reason of checks 1 to 6, or None."""
    if classification.ecc_double:
        return c.OPERATOR_MODULE, c.DROP_ECC
    if classification.module is None:
        return c.OPERATOR_MODULE, c.DROP_UNCLASSIFIED
    module = classification.module
    if not config.module_enable[module]:
        return module, c.DROP_MODULE_DISABLED
    if config.drop_mode[module]:
        return module, c.DROP_MODULE_RELOAD
    reserved = lay.RESERVED_PORT.unpack(config.reserved_port)
    if reserved["enable"] and classification.udp_port is not None and classification.udp_port == reserved["port"]:
        return module, c.DROP_RESERVED_PORT
    if mac_error:
        return module, c.DROP_MAC_ERROR
    if len(frame) < c.MIN_STREAM_BYTES:
        return module, c.DROP_RUNT
    if len(frame) > c.MAX_STREAM_BYTES:
        return module, c.DROP_OVERSIZE
    return module, None
