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
    word_number,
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


def parse_graph(extracts: dict | None = None, vxlan: bool = False, tagged: bool = True):
    """States and transitions for Ethernet, VLAN tags, IPv4 or IPv6, TCP and UDP.

    With vxlan the walk continues through UDP port 4789 into the inner
    Ethernet, IPv4 and TCP or UDP headers. At the reduced sizes the graph
    is two_step_graph() instead.
    """
    extracts = extracts or {}
    if c.LAYOUT_SMALL:
        if vxlan:
            raise ValueError("two parse steps do not reach the inner headers")
        return two_step_graph(extracts, tagged)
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


def two_step_graph(extracts: dict, tagged: bool):
    """Ethernet with one VLAN tag, or without one, and then IPv4, for two parse steps.

    extracts are keyed by ETH and IPV4 as in parse_graph(), and the states
    are numbered 0 and 1.
    """
    unknown = set(extracts) - {ETH, IPV4}
    if unknown:
        raise ValueError(f"two parse steps have no states {sorted(unknown)}")
    ethernet = 18 if tagged else 14
    states = {
        0: state_row(ethernet, lookahead=ethernet - 2, extracts=extracts.get(ETH, ())),
        1: state_row(kind=c.HDR_IPV4, length_field=IPV4_LENGTH, extracts=extracts.get(IPV4, ())),
    }
    transitions = [
        transition_row(0, lookahead=0x0800, lookahead_mask=BITS_16, next_state=1),
        transition_row(state_mask=0, lookahead_mask=0, accept=True),
    ]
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
    words: tuple = (0, 0)
    stateful_container: int = 0
    partition: Partition = field(default_factory=Partition)

    def allocate(self, allocators):
        self.partition = allocators[self.stage].allocate(self.buckets, self.stash, self.ternary, self.words)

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
            sf0_offset=part.stateful_offset[0],
            sf0_range=part.stateful_range[0],
            sf0_container=self.stateful_container,
            sf1_offset=part.stateful_offset[1],
            sf1_range=part.stateful_range[1],
            sf1_container=self.stateful_container,
        )

    def drop_action(self, builder: ImageBuilder):
        builder.vliw(self.stage, self.module, self.bank, ACTION_DROP, vliw_row({"M1": ("or", M1_OPERAND, imm(1))}))


# Containers that a pass-through program extracts and leaves as they are
PASS_CONTAINERS = ("H0", "W0") if c.LAYOUT_SMALL else ("H3", "W3")


class PassThrough(Program):
    """Parses Ethernet to TCP or UDP and leaves every byte as it is."""

    def parse(self):
        extracts = {ETH: ((PASS_CONTAINERS[0], 12),), IPV4: ((PASS_CONTAINERS[1], 12),)}
        return parse_graph(extracts, tagged=self.module < c.N_TENANTS)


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


# Stats header after UDP to STATS_PORT: command (H8), index (H9), value (W9) and a second result (W10)
STATS = 11
STATS_PORT = 0x4D53
STATS_LENGTH = 12
STATS_EXTRACTS = (("H8", 0), ("H9", 2), ("W9", 4), ("W10", 8))
STATS_INDEX_WORD = word_number("H9")
STATS_VALUE = source("W9")
STATS_RESULT = (9, 10)
STATS_WORDS = 16
COMMAND_NONE = 0


def stats_parse_graph():
    """The common graph with the stats header after UDP to STATS_PORT."""
    states, transitions = parse_graph()
    states[STATS] = state_row(STATS_LENGTH, extracts=STATS_EXTRACTS)
    stats = transition_row(UDP, lookahead=STATS_PORT, lookahead_mask=BITS_16, next_state=STATS)
    return states, [*transitions[:-1], stats, transitions[-1]]


def stateful_op(op, operand, result=None, return_new=False):
    """One stateful instruction, returning into W9 or W10 when result is given."""
    fields = {"op": op, "operand": operand}
    if result is not None:
        fields.update(dst_en=1, dst=result, return_new=int(return_new))
    return fields


class StatefulProgram(Program):
    """Commands in the stats header select one action each through ternary entries.

    A miss, and command 0, take action 0, which runs no stateful ALU. Both
    arrays are indexed by the stats header's index word.
    """

    commands: dict = {}
    threshold = 0

    def __init__(self, module, stage, bank=0, name="", words=(STATS_WORDS, STATS_WORDS), initial=()):
        super().__init__(module, stage, bank, name, ternary=len(self.commands), words=tuple(words))
        self.stateful_container = STATS_INDEX_WORD
        self.initial = list(initial)

    def parse(self):
        return stats_parse_graph()

    def tables(self, builder, exact):
        builder.key_extract(
            self.stage,
            self.module,
            self.bank,
            h0_sel=8,
            pred_op=5,
            pred_a=word_number("W9"),
            pred_b_const=1,
            pred_const=self.threshold,
        )
        builder.key_mask(self.stage, self.module, self.bank, key_bits(h0=BITS_16))
        for command, (first, second, alus) in self.commands.items():
            builder.vliw(self.stage, self.module, self.bank, command, vliw_row(alus, (first, second)))
        part = self.partition
        for position, command in enumerate(self.commands):
            index = part.ternary_base + position
            builder.action(self.stage, c.ACTION_TERNARY_FIRST + index, command)
            builder.ternary(self.stage, index, self.module, key_bits(h0=command), key_bits(h0=BITS_16))
        self.segment(builder, ACTION_NONE)

        # Initial words, through maintenance slots
        for array, index, value in self.initial:
            builder.stateful_word(
                self.stage, array, part.stateful_offset[array] + index, value, module=self.module, bank=self.bank
            )

    def address(self, array: int, index: int) -> int:
        return self.partition.stateful_offset[array] + index


# Tracker commands
TRACK_SATURATE = 1
TRACK_MIN_MAX = 2
TRACK_READ = 3
TRACK_SATURATE_ONLY = 4
TRACK_WRITE_ONLY = 5
TRACK_RETURN_ORDER = 6


class Tracker(StatefulProgram):
    """Saturating counter and minimum in array 0, conditional write and maximum in array 1.

    The predicate of the conditional write is value > 0x80000000.
    """

    threshold = 0x8000_0000
    commands = {
        TRACK_SATURATE: (
            stateful_op("sat_add", STATS_VALUE, 9, True),
            stateful_op("cond_write", STATS_VALUE, 10),
            {},
        ),
        TRACK_MIN_MAX: (stateful_op("min", STATS_VALUE, 9, True), stateful_op("max", STATS_VALUE, 10, True), {}),
        TRACK_READ: (stateful_op("read_alt", STATS_VALUE, 9), stateful_op("read", STATS_VALUE, 10, True), {}),
        TRACK_SATURATE_ONLY: (stateful_op("sat_add", STATS_VALUE, 9, True), None, {}),
        TRACK_WRITE_ONLY: (None, stateful_op("cond_write", STATS_VALUE, 10, True), {}),
        # Both returns and an ALU land on W9, ALU 1 last, and W10 keeps its ALU result
        TRACK_RETURN_ORDER: (
            stateful_op("read", STATS_VALUE, 9),
            stateful_op("read", STATS_VALUE, 9),
            {"W9": ("set", imm(5), 0), "W10": ("set", imm(7), 0)},
        ),
    }

    def __init__(self, module, stage, bank=0, words=(STATS_WORDS, STATS_WORDS), initial=()):
        super().__init__(module, stage, bank, "stateful tracker", words, initial)


# Counter commands
COUNT = 1
COUNT_READ = 2
COUNT_BYTES_ONLY = 3
COUNT_RETURN_OLD = 4
BYTES_OPERAND = source("M2")
LENGTH_MASK = 0x3FFF


class FlowCounter(StatefulProgram):
    """Per-flow packets in array 0 and bytes in array 1.

    The byte operand is the frame length, which the stage before masks out
    of M0 into M2 through a ternary entry that matches every packet of the
    module. The program therefore never sits in stage 0.
    """

    commands = {
        COUNT: (stateful_op("add", imm(1), 9, True), stateful_op("add", BYTES_OPERAND, 10, True), {}),
        COUNT_READ: (stateful_op("read", STATS_VALUE, 9), stateful_op("read_alt", STATS_VALUE, 10), {}),
        COUNT_BYTES_ONLY: (None, stateful_op("add", BYTES_OPERAND, 10, True), {}),
        COUNT_RETURN_OLD: (stateful_op("add", imm(1), 9), None, {}),
    }

    def __init__(self, module, stage, bank=0, words=(STATS_WORDS, STATS_WORDS), initial=()):
        if stage == 0:
            raise ValueError("the byte counter needs the stage before its own")
        super().__init__(module, stage, bank, "flow counter", words, initial)
        self.prepare = Partition()

    def allocate(self, allocators):
        super().allocate(allocators)
        self.prepare = allocators[self.stage - 1].allocate(ternary=1)

    def tables(self, builder, exact):
        super().tables(builder, exact)

        # Frame length into M2 in the stage before
        stage, index = self.stage - 1, self.prepare.ternary_base
        builder.vliw(stage, self.module, self.bank, COUNT, vliw_row({"M2": ("and", source("M0"), data_slice(0))}))
        builder.action(stage, c.ACTION_TERNARY_FIRST + index, COUNT, LENGTH_MASK)
        builder.ternary(stage, index, self.module, 0, 0)
        builder.segment(stage, self.module, self.bank, ternary_base=index, ternary_count=1)


# Stats header seen from the two steps of a tagged frame: the command, index
# and value in D0 from the IPv4 header, the index in H0 and the value in W0
CHAIN_EXTRACTS = {IPV4: (("D0", 28), ("H0", 30)), ETH: (("W0", 50),)}
CHAIN_COMMAND_MASK = BITS_16 << 48
CHAIN_VALUE = source("W0")
CHAIN_LENGTH = source("M0")


class StatefulChain(Program):
    """Stats commands run by both stateful ALUs of every stage, for the reduced sizes.

    With one container of each width every return lands in W0, the value,
    so each stage sees the value that the stage before returned. Even stages
    run the tracker's operations and odd stages the counter's, on 16 words
    of each array per stage. A miss, and command 0, take action 0. The last
    stage sends command c to output c % 4 of the switch build.
    """

    threshold = 0x8000_0000
    words = (STATS_WORDS, STATS_WORDS)
    even_commands = {
        1: (stateful_op("sat_add", CHAIN_VALUE, 0, True), stateful_op("cond_write", CHAIN_VALUE), {}),
        2: (stateful_op("min", CHAIN_VALUE), stateful_op("max", CHAIN_VALUE, 0, True), {}),
        3: (stateful_op("read_alt", CHAIN_VALUE, 0), stateful_op("read", CHAIN_VALUE, 0, True), {}),
        # Both returns and the W0 ALU meet on W0, ALU 1 last
        4: (stateful_op("read", CHAIN_VALUE, 0), stateful_op("read", CHAIN_VALUE, 0), {"W0": ("set", imm(5), 0)}),
    }
    odd_commands = {
        1: (stateful_op("add", imm(1), 0, True), stateful_op("add", CHAIN_LENGTH), {}),
        2: (stateful_op("read", CHAIN_VALUE, 0), stateful_op("read_alt", CHAIN_VALUE), {}),
        3: (None, stateful_op("add", CHAIN_LENGTH, 0, True), {}),
        4: (stateful_op("add", imm(1), 0), None, {}),
    }
    commands = even_commands

    def __init__(self, module, bank=0, initial=()):
        super().__init__(module, 0, bank, "stateful chain", ternary=len(self.commands), words=self.words)
        self.stateful_container = word_number("H0")
        self.initial = list(initial)
        self.partitions = []

    def allocate(self, allocators):
        self.partitions = [allocator.allocate(ternary=self.ternary, words=self.words) for allocator in allocators]

    def parse(self):
        return parse_graph(CHAIN_EXTRACTS, tagged=self.module < c.N_TENANTS)

    def tables(self, builder, exact):
        for stage, part in enumerate(self.partitions):
            self.stage, self.partition = stage, part
            builder.key_extract(
                stage,
                self.module,
                self.bank,
                d0_sel=0,
                pred_op=5,
                pred_a=word_number("W0"),
                pred_b_const=1,
                pred_const=self.threshold,
            )
            builder.key_mask(stage, self.module, self.bank, key_bits(d0=CHAIN_COMMAND_MASK))
            commands = self.odd_commands if stage % 2 else self.even_commands
            last = stage == c.N_STAGES - 1
            for command, (first, second, alus) in commands.items():
                if last:
                    alus = {**alus, "M1": ("or", M1_OPERAND, data_slice(0))}
                builder.vliw(stage, self.module, self.bank, command, vliw_row(alus, (first, second)))
            for position, command in enumerate(commands):
                index = part.ternary_base + position
                port = command % 4 << c.M1_EGRESS_PORT_SHIFT if last else 0
                builder.action(stage, c.ACTION_TERNARY_FIRST + index, command, port)
                builder.ternary(stage, index, self.module, key_bits(d0=command << 48), key_bits(d0=CHAIN_COMMAND_MASK))
            self.segment(builder, ACTION_NONE)
            for array, index, value in self.initial:
                builder.stateful_word(
                    stage, array, part.stateful_offset[array] + index, value, module=self.module, bank=self.bank
                )
        self.stage, self.partition = 0, self.partitions[0]


def build_image(programs, builder: ImageBuilder | None = None, seed: int = 1) -> ImageBuilder:
    """Partitions, placement and records of a set of programs, action rows ahead of match entries."""
    builder = builder or ImageBuilder()
    allocators = [StageAllocator() for _ in range(c.N_STAGES)]
    exact = [ExactTable(stage, seed + stage) for stage in range(c.N_STAGES)]
    for program in programs:
        program.allocate(allocators)
    for program in programs:
        program.configure(builder, exact[program.stage])
    for table in exact:
        table.emit(builder)
    return builder
