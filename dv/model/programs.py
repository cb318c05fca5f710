"""Tenant programs"""

from dataclasses import dataclass, field

from dv.model.image import (
    ExactEntry,
    ExactTable,
    ImageBuilder,
    Partition,
    StageAllocator,
    data_slice,
    imm,
    key_bits,
    source,
    vliw_row,
)
from dv.model.mns_model import constants as c
from dv.model.mns_model import layouts as lay

# Parse states of the common graph
ETH, VLAN, IPV4, TCP, UDP, VXLAN, INNER_ETH, INNER_IPV4, INNER_TCP, INNER_UDP, IPV6 = range(11)

# Action indices shared by the programs
ACTION_NONE = 0
ACTION_DROP = 1
ACTION_HIT = 2

M1_OPERAND = source("M1")
VXLAN_PORT = 4789
VXLAN_HEADER_STEP = 4
BITS_16 = 0xFFFF
BITS_32 = 0xFFFFFFFF


def state_row(length=0, lookahead=None, kind=c.HDR_OTHER, length_field=None, extracts=()):
    """length_field is (offset, mask, shr, shl, add). extracts are (container name, offset)."""
    fields = {"kind": kind}
    if lookahead is not None:
        fields.update(lookahead_enable=1, lookahead_offset=lookahead)
    if length_field is None:
        fields["len_add"] = length
    else:
        offset, mask, shr, shl, add = length_field
        fields.update(len_field=1, len_offset=offset, len_mask=mask, len_shr=shr, len_shl=shl, len_add=add)
    for slot, (name, offset) in enumerate(extracts):
        kind_letter, number = name[0].upper(), int(name[1:])
        container = {"H": 0, "W": c.FIRST_W, "D": c.FIRST_D}[kind_letter] + number
        fields.update(
            {f"extract{slot}_enable": 1, f"extract{slot}_container": container, f"extract{slot}_offset": offset}
        )
    return lay.PARSE_STATE.pack(**fields)


def transition_row(state=0, state_mask=0xF, lookahead=0, lookahead_mask=0, accept=False, next_state=0):
    return lay.PARSE_TRANS.pack(
        valid=1,
        state_value=state,
        state_mask=state_mask,
        lookahead_value=lookahead,
        lookahead_mask=lookahead_mask,
        accept=int(accept),
        next_state=next_state,
    )


IPV4_LENGTH = (0, 0x0F, 0, 2, 0)
TCP_LENGTH = (12, 0xF0, 4, 2, 0)


def parse_graph(extracts: dict | None = None, vxlan: bool = False):
    """States and transitions for Ethernet, VLAN tags, IPv4 or IPv6, TCP and UDP.

    With vxlan the walk continues through UDP port 4789 into the inner
    Ethernet, IPv4 and TCP or UDP headers.
    """
    extracts = extracts or {}
    states = {
        ETH: state_row(14, lookahead=12, extracts=extracts.get(ETH, ())),
        VLAN: state_row(4, lookahead=2, extracts=extracts.get(VLAN, ())),
        IPV4: state_row(lookahead=8, kind=c.HDR_IPV4, length_field=IPV4_LENGTH, extracts=extracts.get(IPV4, ())),
        TCP: state_row(kind=c.HDR_TCP, length_field=TCP_LENGTH, extracts=extracts.get(TCP, ())),
        UDP: state_row(8, lookahead=2, kind=c.HDR_UDP, extracts=extracts.get(UDP, ())),
        IPV6: state_row(40, lookahead=6, kind=c.HDR_IPV6, extracts=extracts.get(IPV6, ())),
    }
    transitions = [
        transition_row(ETH, lookahead=0x8100, lookahead_mask=BITS_16, next_state=VLAN),
        transition_row(ETH, lookahead=0x88A8, lookahead_mask=BITS_16, next_state=VLAN),
        transition_row(VLAN, lookahead=0x8100, lookahead_mask=BITS_16, next_state=VLAN),
        transition_row(VLAN, lookahead=0x88A8, lookahead_mask=BITS_16, next_state=VLAN),
        # Ethernet and VLAN differ in bit 0 of the state only
        transition_row(ETH, state_mask=0xE, lookahead=0x0800, lookahead_mask=BITS_16, next_state=IPV4),
        transition_row(ETH, state_mask=0xE, lookahead=0x86DD, lookahead_mask=BITS_16, next_state=IPV6),
        transition_row(IPV4, lookahead=6, lookahead_mask=0x00FF, next_state=TCP),
        transition_row(IPV4, lookahead=17, lookahead_mask=0x00FF, next_state=UDP),
        transition_row(IPV6, lookahead=6 << 8, lookahead_mask=0xFF00, next_state=TCP),
        transition_row(IPV6, lookahead=17 << 8, lookahead_mask=0xFF00, next_state=UDP),
    ]
    if vxlan:
        states[VXLAN] = state_row(8, extracts=extracts.get(VXLAN, ()))
        states[INNER_ETH] = state_row(14, lookahead=12, extracts=extracts.get(INNER_ETH, ()))
        states[INNER_IPV4] = state_row(
            lookahead=8, kind=c.HDR_IPV4, length_field=IPV4_LENGTH, extracts=extracts.get(INNER_IPV4, ())
        )
        states[INNER_TCP] = state_row(kind=c.HDR_TCP, length_field=TCP_LENGTH)
        states[INNER_UDP] = state_row(8, kind=c.HDR_UDP)
        transitions += [
            transition_row(UDP, lookahead=VXLAN_PORT, lookahead_mask=BITS_16, next_state=VXLAN),
            transition_row(VXLAN, lookahead_mask=0, next_state=INNER_ETH),
            transition_row(INNER_ETH, lookahead=0x0800, lookahead_mask=BITS_16, next_state=INNER_IPV4),
            transition_row(INNER_IPV4, lookahead=6, lookahead_mask=0x00FF, next_state=INNER_TCP),
            transition_row(INNER_IPV4, lookahead=17, lookahead_mask=0x00FF, next_state=INNER_UDP),
        ]
    # Accept after any header that no rule above continues
    transitions.append(transition_row(state_mask=0, lookahead_mask=0, accept=True))
    return states, transitions


def write_parse_graph(builder: ImageBuilder, module: int, bank: int, states: dict, transitions: list):
    for index, row in sorted(states.items()):
        builder.parse_state(module, bank, index, row)
    for index, row in enumerate(transitions):
        builder.parse_transition(module, bank, index, row)


def mac_key(mac: int) -> int:
    """Destination MAC as H0 (bytes 0 to 1) and W0 (bytes 2 to 5)."""
    return key_bits(h0=mac >> 32, w0=mac & BITS_32)


MAC_KEY_MASK = key_bits(h0=BITS_16, w0=BITS_32)
MAC_EXTRACTS = (("H0", 0), ("W0", 2))


@dataclass
class Program:
    """One tenant program on one module, bank and stage."""

    module: int
    stage: int
    bank: int = 0
    name: str = ""
    buckets: int = 0
    stash: int = 0
    ternary: int = 0
    partition: Partition = field(default_factory=Partition)

    def parse(self):
        return parse_graph()

    def configure(self, builder: ImageBuilder, exact: ExactTable):
        states, transitions = self.parse()
        write_parse_graph(builder, self.module, self.bank, states, transitions)
        self.tables(builder, exact)

    def tables(self, builder: ImageBuilder, exact: ExactTable):
        pass

    def segment(self, builder: ImageBuilder, default_action: int = ACTION_NONE):
        part = self.partition
        builder.segment(
            self.stage,
            self.module,
            self.bank,
            exact_base=part.exact_base,
            exact_count=part.exact_count,
            stash_base=part.stash_base,
            stash_count=part.stash_count,
            ternary_base=part.ternary_base,
            ternary_count=part.ternary_count,
            default_action=default_action,
        )

    def drop_action(self, builder: ImageBuilder):
        builder.vliw(self.stage, self.module, self.bank, ACTION_DROP, vliw_row({"M1": ("or", M1_OPERAND, imm(1))}))


class PassThrough(Program):
    """Parses Ethernet to TCP or UDP and leaves every byte as it is."""

    def parse(self):
        return parse_graph({ETH: (("H3", 12),), IPV4: (("W3", 12),)})


class L2Forward(Program):
    """Exact match on the destination MAC. A known MAC sets the port, an unknown one drops."""

    def __init__(self, module, stage, macs, bank=0):
        super().__init__(module, stage, bank, "L2 forwarding", buckets=16, stash=1)
        self.macs = dict(macs)

    def parse(self):
        return parse_graph({ETH: MAC_EXTRACTS})

    def tables(self, builder, exact):
        builder.key_extract(self.stage, self.module, self.bank, h0_sel=0, w0_sel=0)
        builder.key_mask(self.stage, self.module, self.bank, MAC_KEY_MASK)
        self.drop_action(builder)
        hit = vliw_row({"M1": ("or", M1_OPERAND, data_slice(0))})
        builder.vliw(self.stage, self.module, self.bank, ACTION_HIT, hit)
        for mac, port in self.macs.items():
            exact.place(ExactEntry(self.module, mac_key(mac), ACTION_HIT, port << c.M1_EGRESS_PORT_SHIFT), self.partition)
        self.segment(builder, ACTION_DROP)


class Acl(Program):
    """Ternary ACL on source, destination, protocol and destination port. Default permit."""

    def __init__(self, module, stage, rules, bank=0):
        super().__init__(module, stage, bank, "ACL", ternary=max(1, len(rules)))
        self.rules = list(rules)

    def parse(self):
        extracts = {
            IPV4: (("W0", 12), ("W1", 16), ("H1", 8)),
            TCP: (("H0", 2),),
            UDP: (("H0", 2),),
        }
        return parse_graph(extracts)

    @staticmethod
    def rule_key(source_ip=0, source_mask=0, destination_ip=0, destination_mask=0, protocol=None, port=None):
        """Key and mask of one rule. Unset fields are wildcards."""
        key = key_bits(h0=port or 0, h1=protocol or 0, w0=source_ip, w1=destination_ip)
        mask = key_bits(
            h0=BITS_16 if port is not None else 0,
            h1=0x00FF if protocol is not None else 0,
            w0=source_mask,
            w1=destination_mask,
        )
        return key, mask

    def tables(self, builder, exact):
        builder.key_extract(self.stage, self.module, self.bank, h0_sel=0, h1_sel=1, w0_sel=0, w1_sel=1)
        builder.key_mask(self.stage, self.module, self.bank, key_bits(h0=BITS_16, h1=0x00FF, w0=BITS_32, w1=BITS_32))
        self.drop_action(builder)
        part = self.partition
        for position, (rule, deny) in enumerate(self.rules):
            key, mask = self.rule_key(**rule)
            index = part.ternary_base + position
            builder.action(self.stage, c.ACTION_TERNARY_FIRST + index, ACTION_DROP if deny else ACTION_NONE)
            builder.ternary(self.stage, index, self.module, key, mask)
        self.segment(builder, ACTION_NONE)


class Ipv4Router(Program):
    """Exact match on the IPv4 destination: new MACs, TTL decrement, optional destination rewrite."""

    def __init__(self, module, stage, routes, bank=0):
        """routes maps a destination to (new destination MAC, new destination address)."""
        super().__init__(module, stage, bank, "IPv4 rewrite", buckets=16, stash=1)
        self.routes = dict(routes)

    def parse(self):
        return parse_graph({ETH: MAC_EXTRACTS, IPV4: (("H1", 8), ("W1", 16))})

    def tables(self, builder, exact):
        builder.key_extract(self.stage, self.module, self.bank, w1_sel=1)
        builder.key_mask(self.stage, self.module, self.bank, key_bits(w1=BITS_32))
        self.drop_action(builder)
        # Action data: H slice 0 MAC high, H slice 1 TTL step, W slice 1 MAC low, W slice 2 address
        rewrite = vliw_row(
            {
                "H0": ("set", data_slice(0), 0),
                "W0": ("set", data_slice(1), 0),
                "H1": ("sub", source("H1"), data_slice(1)),
                "W1": ("set", data_slice(2), 0),
            }
        )
        builder.vliw(self.stage, self.module, self.bank, ACTION_HIT, rewrite)
        for destination, (mac, new_destination) in self.routes.items():
            data = (mac >> 32) | 0x0100 << 16 | (mac & BITS_32) << 32 | new_destination << 64
            entry = ExactEntry(self.module, key_bits(w1=destination), ACTION_HIT, data)
            exact.place(entry, self.partition)
        self.segment(builder, ACTION_DROP)


class VxlanDecap(Program):
    """Exact match on the VNI and a pop to the inner Ethernet header."""

    def __init__(self, module, stage, vnis, bank=0):
        super().__init__(module, stage, bank, "VXLAN decapsulation", buckets=16, stash=1)
        self.vnis = list(vnis)

    def parse(self):
        return parse_graph({VXLAN: (("W0", 4),)}, vxlan=True)

    def tables(self, builder, exact):
        builder.key_extract(self.stage, self.module, self.bank, w0_sel=0)
        builder.key_mask(self.stage, self.module, self.bank, key_bits(w0=0xFFFFFF00))
        self.drop_action(builder)
        pop = c.M1_POP_EN | VXLAN_HEADER_STEP << c.M1_POP_HDR_SHIFT
        builder.vliw(self.stage, self.module, self.bank, ACTION_HIT, vliw_row({"M1": ("or", M1_OPERAND, imm(pop))}))
        for vni in self.vnis:
            exact.place(ExactEntry(self.module, key_bits(w0=vni << 8), ACTION_HIT), self.partition)
        self.segment(builder, ACTION_DROP)


# Outer headers pushed by VxlanEncap: Ethernet, IPv4 (IHL 5), UDP to 4789 and VXLAN
ENCAP_OUTER_MAC = 0x02_00_5E_00_00_01
ENCAP_SOURCE_MAC = 0x02_00_5E_00_00_02
ENCAP_SOURCE_IP = 0x0A_00_00_01
ENCAP_SOURCE_PORT = 0xC000
ENCAP_TEMPLATE = (
    ENCAP_OUTER_MAC.to_bytes(6, "big")
    + ENCAP_SOURCE_MAC.to_bytes(6, "big")
    + b"\x08\x00"
    + bytes([0x45, 0, 0, 0, 0, 0, 0x40, 0, 64, 17, 0, 0])
    + ENCAP_SOURCE_IP.to_bytes(4, "big")
    + bytes(4)
    + ENCAP_SOURCE_PORT.to_bytes(2, "big")
    + VXLAN_PORT.to_bytes(2, "big")
    + bytes(4)
    + bytes([0x08, 0, 0, 0])
    + bytes(4)
)


class VxlanEncap(Program):
    """Exact match on the destination MAC and a 50-byte VXLAN push with the tunnel address and VNI."""

    def __init__(self, module, stage, tunnels, bank=0):
        """tunnels maps a destination MAC to (remote address, VNI)."""
        super().__init__(module, stage, bank, "VXLAN encapsulation", buckets=16, stash=1)
        self.tunnels = dict(tunnels)

    def parse(self):
        return parse_graph({ETH: MAC_EXTRACTS})

    def configure(self, builder, exact):
        super().configure(builder, exact)
        builder.deparse(
            self.module,
            self.bank,
            ENCAP_TEMPLATE,
            push_len=len(ENCAP_TEMPLATE),
            ipv4_offset=14,
            udp_offset=34,
            fields=(("W5", 30), ("W6", 46)),
        )

    def tables(self, builder, exact):
        builder.key_extract(self.stage, self.module, self.bank, h0_sel=0, w0_sel=0)
        builder.key_mask(self.stage, self.module, self.bank, MAC_KEY_MASK)
        push = vliw_row(
            {
                "W5": ("set", data_slice(0), 0),
                "W6": ("set", data_slice(1), 0),
                "M1": ("or", M1_OPERAND, imm(c.M1_PUSH_EN)),
            }
        )
        builder.vliw(self.stage, self.module, self.bank, ACTION_HIT, push)
        for mac, (remote, vni) in self.tunnels.items():
            exact.place(ExactEntry(self.module, mac_key(mac), ACTION_HIT, remote | (vni << 8) << 32), self.partition)
        self.segment(builder, ACTION_NONE)


def build_image(programs, builder: ImageBuilder | None = None, seed: int = 1) -> ImageBuilder:
    """Partitions, placement and records of a set of programs, action rows ahead of match entries."""
    builder = builder or ImageBuilder()
    allocators = [StageAllocator() for _ in range(c.N_STAGES)]
    exact = [ExactTable(stage, seed + stage) for stage in range(c.N_STAGES)]
    for program in programs:
        program.partition = allocators[program.stage].allocate(program.buckets, program.stash, program.ternary)
    for program in programs:
        program.configure(builder, exact[program.stage])
    for table in exact:
        table.emit(builder)
    return builder
