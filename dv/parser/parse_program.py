"""Parse program builder and row codec for the parser overlay.

The row layouts are those of doc/rows/parser.rst. A Program holds up to 16
states and 32 transitions and turns into RES_PARSE_STATE and RES_PARSE_TRANS
rows, configuration records or configuration image lines.
"""

from dataclasses import dataclass, field

N_STATES = 16
N_TRANSITIONS = 32
N_EXTRACTS = 8
N_CONTAINERS = 40

RES_PARSE_STATE = 0x10
RES_PARSE_TRANS = 0x11
OP_WRITE = 1

HDR_OTHER, HDR_IPV4, HDR_IPV6, HDR_TCP, HDR_UDP = 0, 1, 2, 3, 4

STATE_ROW_BITS = 164
TRANSITION_ROW_BITS = 46

# State row fields: name, lsb, width
STATE_FIELDS = (
    ("lookahead_enable", 0, 1),
    ("lookahead_offset", 1, 8),
    ("len_field", 9, 1),
    ("len_offset", 10, 8),
    ("len_mask", 18, 8),
    ("len_shr", 26, 3),
    ("len_shl", 29, 3),
    ("len_add", 32, 9),
    ("kind", 41, 3),
)
EXTRACT_LSB = 44
EXTRACT_BITS = 15
EXTRACT_FIELDS = (("enable", 0, 1), ("container", 1, 6), ("offset", 7, 8))

TRANSITION_FIELDS = (
    ("valid", 0, 1),
    ("state_value", 1, 4),
    ("state_mask", 5, 4),
    ("lookahead_value", 9, 16),
    ("lookahead_mask", 25, 16),
    ("accept", 41, 1),
    ("next_state", 42, 4),
)


def _put(word, lsb, width, value, name):
    if value < 0 or value >> width:
        raise ValueError(f"{name} = {value} does not fit {width} bits")
    return word | (value << lsb)


def _get(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def encode_state_row(fields):
    word = 0
    for name, lsb, width in STATE_FIELDS:
        word = _put(word, lsb, width, fields.get(name, 0), name)
    extracts = fields.get("extracts", [])
    if len(extracts) > N_EXTRACTS:
        raise ValueError("a state has at most eight extractions")
    for index, extract in enumerate(extracts):
        base = EXTRACT_LSB + index * EXTRACT_BITS
        for name, lsb, width in EXTRACT_FIELDS:
            word = _put(word, base + lsb, width, extract.get(name, 0), name)
    return word


def decode_state_row(word):
    fields = {name: _get(word, lsb, width) for name, lsb, width in STATE_FIELDS}
    fields["extracts"] = [
        {name: _get(word, EXTRACT_LSB + index * EXTRACT_BITS + lsb, width) for name, lsb, width in EXTRACT_FIELDS}
        for index in range(N_EXTRACTS)
    ]
    return fields


def encode_transition_row(fields):
    word = 0
    for name, lsb, width in TRANSITION_FIELDS:
        word = _put(word, lsb, width, fields.get(name, 0), name)
    return word


def decode_transition_row(word):
    return {name: _get(word, lsb, width) for name, lsb, width in TRANSITION_FIELDS}


def container_id(name):
    """Container number from 'H0'..'H15', 'W0'..'W15', 'D0'..'D7' or an int."""
    if isinstance(name, int):
        return name
    kind, index = name[0].upper(), int(name[1:])
    base, count = {"H": (0, 16), "W": (16, 16), "D": (32, 8)}[kind]
    if index >= count:
        raise ValueError(f"no container {name}")
    return base + index


@dataclass
class LengthField:
    """Header length ((byte & mask) >> shr << shl) + add from one header byte."""

    offset: int
    mask: int = 0xFF
    shr: int = 0
    shl: int = 0
    add: int = 0


@dataclass
class State:
    length: int | LengthField = 0
    lookahead: int | None = None
    kind: int = HDR_OTHER
    extracts: list = field(default_factory=list)

    def row(self):
        fields = {"kind": self.kind}
        if self.lookahead is not None:
            fields["lookahead_enable"] = 1
            fields["lookahead_offset"] = self.lookahead
        if isinstance(self.length, LengthField):
            fields.update(
                len_field=1,
                len_offset=self.length.offset,
                len_mask=self.length.mask,
                len_shr=self.length.shr,
                len_shl=self.length.shl,
                len_add=self.length.add,
            )
        else:
            fields["len_add"] = self.length
        fields["extracts"] = [
            {"enable": 1, "container": container_id(container), "offset": offset}
            for container, offset in self.extracts
        ]
        return encode_state_row(fields)


@dataclass
class Transition:
    state: int
    state_mask: int = 0xF
    lookahead: int = 0
    lookahead_mask: int = 0
    next_state: int = 0
    accept: bool = False

    def row(self):
        return encode_transition_row(
            {
                "valid": 1,
                "state_value": self.state,
                "state_mask": self.state_mask,
                "lookahead_value": self.lookahead,
                "lookahead_mask": self.lookahead_mask,
                "accept": int(self.accept),
                "next_state": self.next_state,
            }
        )


class Program:
    """A module's parse program for one bank."""

    def __init__(self, name="program"):
        self.name = name
        self.states = {}
        self.transitions = []

    def state(self, number, **kwargs):
        if not 0 <= number < N_STATES:
            raise ValueError(f"state {number} out of range")
        self.states[number] = State(**kwargs)
        return number

    def goto(self, state, next_state, lookahead=None, mask=0xFFFF, state_mask=0xF):
        """Move from state to next_state, on a lookahead value or always."""
        self._add(state, state_mask, lookahead, mask, next_state, False)

    def accept(self, state, lookahead=None, mask=0xFFFF, state_mask=0xF):
        """Accept in state, on a lookahead value or always."""
        self._add(state, state_mask, lookahead, mask, 0, True)

    def _add(self, state, state_mask, lookahead, mask, next_state, accept):
        if len(self.transitions) >= N_TRANSITIONS:
            raise ValueError(f"{self.name} has more than {N_TRANSITIONS} transitions")
        if lookahead is None:
            lookahead, mask = 0, 0
        self.transitions.append(Transition(state, state_mask, lookahead, mask, next_state, accept))

    def state_rows(self):
        return [self.states[n].row() if n in self.states else 0 for n in range(N_STATES)]

    def transition_rows(self):
        rows = [t.row() for t in self.transitions]
        return rows + [0] * (N_TRANSITIONS - len(rows))

    def records(self):
        """(resource, index, row) for every row of the program, zero rows included."""
        out = [(RES_PARSE_STATE, index, row) for index, row in enumerate(self.state_rows())]
        out += [(RES_PARSE_TRANS, index, row) for index, row in enumerate(self.transition_rows())]
        return out

    def image_lines(self, module, bank):
        """Configuration image lines that write the whole program."""
        lines = [f"# parse program {self.name}, module {module} bank {bank}"]
        for resource, index, row in self.records():
            width = STATE_ROW_BITS if resource == RES_PARSE_STATE else TRANSITION_ROW_BITS
            words = (width + 63) // 64
            header = (OP_WRITE << 60) | (resource << 52) | (module << 39) | (bank << 38) | (index << 16) | words
            lines.append(f"S {header:016X}")
            for word in range(words):
                last = " L" if word == words - 1 else ""
                lines.append(f"D {(row >> (64 * word)) & ((1 << 64) - 1):016X}{last}")
        return lines


# Ethertypes and IP protocols used by the standard programs
ETH_IPV4 = 0x0800
ETH_IPV6 = 0x86DD
ETH_VLAN = 0x8100
ETH_QINQ = 0x88A8
ETH_TEB = 0x6558
IP_TCP = 6
IP_UDP = 17
IP6_HOP = 0
IP6_ROUTING = 43
IP6_DEST = 60
UDP_VXLAN = 4789
UDP_GENEVE = 6081

S_ETH, S_VLAN, S_IPV4, S_IPV6, S_TCP, S_UDP, S_VXLAN, S_GENEVE = 0, 1, 2, 3, 4, 5, 6, 7
S_INNER_ETH, S_INNER_IPV4, S_IPV6_EXT = 8, 9, 11


def standard_program():
    """Ethernet, VLAN and QinQ, IPv4 with options, IPv6 with extension
    headers, TCP, UDP, VXLAN and Geneve with an inner Ethernet and IPv4."""
    p = Program("standard")
    p.state(S_ETH, length=14, lookahead=12, extracts=[("W0", 0), ("H0", 4), ("H1", 12)])
    for ethertype, target in ((ETH_VLAN, S_VLAN), (ETH_QINQ, S_VLAN), (ETH_IPV4, S_IPV4), (ETH_IPV6, S_IPV6)):
        p.goto(S_ETH, target, ethertype)
    p.accept(S_ETH)

    p.state(S_VLAN, length=4, lookahead=2, extracts=[("H2", 0)])
    for ethertype, target in ((ETH_VLAN, S_VLAN), (ETH_IPV4, S_IPV4), (ETH_IPV6, S_IPV6)):
        p.goto(S_VLAN, target, ethertype)
    p.accept(S_VLAN)

    # IPv4 length is IHL x 4, the lookahead is TTL and protocol
    p.state(
        S_IPV4,
        length=LengthField(offset=0, mask=0x0F, shl=2),
        lookahead=8,
        kind=HDR_IPV4,
        extracts=[("W1", 12), ("W2", 16), ("H3", 8), ("H7", 2)],
    )
    p.goto(S_IPV4, S_TCP, IP_TCP, 0x00FF)
    p.goto(S_IPV4, S_UDP, IP_UDP, 0x00FF)
    p.accept(S_IPV4)

    # IPv6 and its extension headers share transitions through state mask 0b0111
    p.state(
        S_IPV6,
        length=40,
        lookahead=6,
        kind=HDR_IPV6,
        extracts=[("D0", 8), ("D1", 16), ("D2", 24), ("D3", 32), ("H3", 6)],
    )
    p.state(S_IPV6_EXT, length=LengthField(offset=1, mask=0xFF, shl=3, add=8), lookahead=0, extracts=[("H8", 0)])
    p.goto(S_IPV6, S_TCP, IP_TCP << 8, 0xFF00, state_mask=0x7)
    p.goto(S_IPV6, S_UDP, IP_UDP << 8, 0xFF00, state_mask=0x7)
    for header in (IP6_HOP, IP6_ROUTING, IP6_DEST):
        p.goto(S_IPV6, S_IPV6_EXT, header << 8, 0xFF00, state_mask=0x7)
    p.accept(S_IPV6, state_mask=0x7)

    # TCP length is data offset x 4
    p.state(
        S_TCP,
        length=LengthField(offset=12, mask=0xF0, shr=4, shl=2),
        kind=HDR_TCP,
        extracts=[("H4", 0), ("H5", 2), ("W3", 4), ("W8", 8)],
    )
    p.accept(S_TCP)

    p.state(S_UDP, length=8, lookahead=2, kind=HDR_UDP, extracts=[("H4", 0), ("H5", 2), ("H9", 6)])
    p.goto(S_UDP, S_VXLAN, UDP_VXLAN)
    p.goto(S_UDP, S_GENEVE, UDP_GENEVE)
    p.accept(S_UDP)

    p.state(S_VXLAN, length=8, extracts=[("W4", 4)])
    p.goto(S_VXLAN, S_INNER_ETH)

    # Geneve length is option length x 4 + 8, the lookahead is the protocol type
    p.state(S_GENEVE, length=LengthField(offset=0, mask=0x3F, shl=2, add=8), lookahead=2, extracts=[("W5", 4)])
    p.goto(S_GENEVE, S_INNER_ETH, ETH_TEB)
    p.accept(S_GENEVE)

    p.state(S_INNER_ETH, length=14, lookahead=12, extracts=[("D4", 0), ("H6", 12)])
    p.goto(S_INNER_ETH, S_INNER_IPV4, ETH_IPV4)
    p.accept(S_INNER_ETH)

    p.state(
        S_INNER_IPV4,
        length=LengthField(offset=0, mask=0x0F, shl=2),
        kind=HDR_IPV4,
        extracts=[("W6", 12), ("W7", 16), ("H10", 8)],
    )
    p.accept(S_INNER_IPV4)
    return p


def l2_program():
    """Ethernet only: the two MAC addresses and the ethertype."""
    p = Program("l2")
    p.state(0, length=14, extracts=[("D0", 0), ("W0", 6), ("H1", 10), ("H0", 12)])
    p.accept(0)
    return p


def strict_ipv4_program():
    """Ethernet then IPv4 then UDP. Any other ethertype or protocol has no
    matching transition and is a parse error."""
    p = Program("strict_ipv4")
    p.state(0, length=14, lookahead=12, extracts=[("H0", 12)])
    p.goto(0, 1, ETH_IPV4)
    p.state(1, length=LengthField(offset=0, mask=0x0F, shl=2), lookahead=8, kind=HDR_IPV4, extracts=[("W0", 12)])
    p.goto(1, 2, IP_UDP, 0x00FF)
    p.state(2, length=8, kind=HDR_UDP, extracts=[("H1", 0), ("H2", 2)])
    p.accept(2)
    return p
