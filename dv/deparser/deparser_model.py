"""Reference model of the deparser, written from doc/deparser.rst."""

from dataclasses import dataclass, field

from dv.parser.mns_types import (
    FIRST_D,
    FIRST_W,
    HDR_IPV4,
    HDR_IPV6,
    HDR_TCP,
    HDR_UDP,
    N_CONTAINERS,
    N_PARSE_STEPS,
    WINDOW_BYTES,
    Packed,
    container_bytes,
)

TEMPLATE_BYTES = 64
HEADER_MAX_BYTES = WINDOW_BYTES + TEMPLATE_BYTES
N_FIELDS = 8

M1_DROP = 0
M1_POP_EN = 1
M1_POP_HDR_LSB = 2
M1_PUSH_EN = 5
M1_EGRESS_PORT_LSB = 8
M1_EGRESS_PORT_W = 8

DROP_ECC = 15
DROP_PROGRAM = 16
DROP_INVALID_PORT = 17

FIELD = Packed("field_t", [("offset", 6), ("source", 6), ("enable", 1)])

PROGRAM = Packed(
    "program_t",
    [
        ("field", 13, N_FIELDS),
        ("udp_offset", 6),
        ("udp_enable", 1),
        ("ipv4_offset", 6),
        ("ipv4_enable", 1),
        ("push_len", 7),
        ("template_bytes", 8, TEMPLATE_BYTES),
    ],
)

DROP_EV = Packed("drop_ev_t", [("valid", 1), ("module_id", 6), ("reason", 5)])


@dataclass
class Program:
    """One deparser program row."""

    template: bytes = b""
    push_len: int = 0
    ipv4_offset: int | None = None
    udp_offset: int | None = None
    fields: list = field(default_factory=list)  # (source container, template offset)

    def pack(self) -> int:
        template = bytes(self.template).ljust(TEMPLATE_BYTES, b"\0")
        words = [0] * N_FIELDS
        for index, (source, offset) in enumerate(self.fields):
            words[index] = FIELD.pack(offset=offset, source=source, enable=1)
        return PROGRAM.pack(
            field=words,
            udp_offset=self.udp_offset or 0,
            udp_enable=int(self.udp_offset is not None),
            ipv4_offset=self.ipv4_offset or 0,
            ipv4_enable=int(self.ipv4_offset is not None),
            push_len=self.push_len,
            template_bytes=list(template),
        )


@dataclass
class Header:
    start: int
    length: int
    kind: int


@dataclass
class Packet:
    """What the deparser sees of one packet: cache entry, vector and sideband."""

    frame: bytes
    headers: list  # Header per parse step, at most eight
    offsets: dict  # container -> recorded source offset
    values: dict  # container -> value in the vector
    extracted: set
    written: set
    m1: int = 0
    drop: bool = False
    reason: int = 0
    module_id: int = 0
    bank: int = 0
    window_len: int | None = None  # min(frame length, 256) unless given
    bypass: bool = False
    launch_drop: bool = False  # dropped at the egress launch, with drop and reason set
    m7: int | None = None  # random when None

    @property
    def ahead_bypass(self) -> bool:
        """The module ahead tells the unit to read no program."""
        return self.bypass or self.launch_drop

    @property
    def window_bytes(self) -> int:
        return min(len(self.frame), WINDOW_BYTES) if self.window_len is None else self.window_len


@dataclass
class Result:
    release: bool
    reason: int
    data: bytes
    length: int
    port: int
    bridged: int = 0


def container_byte_list(container: int, value: int) -> list:
    width = container_bytes(container)
    return list(value.to_bytes(width, "big"))


def ones_sum(words: int) -> int:
    while words >> 16:
        words = (words & 0xFFFF) + (words >> 16)
    return words


def word_sum(data, start: int, end: int) -> int:
    total = 0
    for position in range(start, end, 2):
        total += (data[position] << 8) | data[position + 1]
    return total


def weighted_delta(new, old, positions, base: int) -> int:
    """Change of a ones' complement sum for bytes at the given positions."""
    total = 0
    for position in positions:
        weight = 256 if (position - base) % 2 == 0 else 1
        total += weight * (new[position] - old[position])
    return total % 0xFFFF


def header_of(packet: Packet, index: int):
    return packet.headers[index] if index < len(packet.headers) else None


def check_offset(kind: int) -> int:
    return {HDR_TCP: 16, HDR_UDP: 6}.get(kind, 10)


def ipv4_eligible(header: Header) -> bool:
    return (
        header.kind == HDR_IPV4
        and header.start % 2 == 0
        and header.length >= 20
        and header.length % 2 == 0
        and header.start + header.length <= WINDOW_BYTES
    )


def l4_eligible(header: Header) -> bool:
    return (
        header.kind in (HDR_TCP, HDR_UDP)
        and header.start % 2 == 0
        and header.start + check_offset(header.kind) + 2 <= WINDOW_BYTES
    )


def address_positions(header: Header) -> range:
    if header.kind == HDR_IPV6:
        first, last = header.start + 8, header.start + 40
    else:
        first, last = header.start + 12, header.start + 20
    return range(min(first, WINDOW_BYTES), min(last, WINDOW_BYTES))


def build_template(program: Program, packet: Packet, frame_len: int) -> list:
    template = list(bytes(program.template).ljust(TEMPLATE_BYTES, b"\0"))
    valid = packet.extracted | packet.written
    for source, offset in program.fields:
        if source >= N_CONTAINERS or source not in valid:
            continue
        for index, byte in enumerate(container_byte_list(source, packet.values.get(source, 0))):
            if offset + index < TEMPLATE_BYTES:
                template[offset + index] = byte

    def put16(position, value):
        if position + 1 < TEMPLATE_BYTES:
            template[position] = (value >> 8) & 0xFF
            template[position + 1] = value & 0xFF

    if program.ipv4_offset is not None:
        put16(program.ipv4_offset + 2, frame_len - program.ipv4_offset)
    if program.udp_offset is not None:
        put16(program.udp_offset + 4, frame_len - program.udp_offset)
    if program.ipv4_offset is not None:
        padded = template + [0] * 20
        start = program.ipv4_offset
        total = word_sum(padded, start, start + 20) - word_sum(padded, start + 10, start + 12)
        put16(start + 10, ~ones_sum(total) & 0xFFFF)
    return template


def deparse(
    packet: Packet, program: Program, n_outputs: int = 1, ecc_double: bool = False, egress: bool = False
) -> Result:
    """The deparser's output for one packet. At egress there is no egress
    port and no bridged word, and a bypassed packet reads no program."""
    length = len(packet.frame)
    frame_bytes = packet.window_bytes
    old = list(packet.frame[:frame_bytes]) + [0] * (WINDOW_BYTES - frame_bytes)
    bridged = 0 if egress else packet.m7 or 0
    if egress:
        n_outputs = 1

    # A bypassed packet leaves with its window bytes, or released if the launch dropped it
    if packet.bypass:
        if packet.drop:
            return Result(True, packet.reason, b"", 0, 0, bridged)
        data = bytes(old[:frame_bytes])
        return Result(False, 0, data.ljust(HEADER_MAX_BYTES, b"\0"), frame_bytes, 0, bridged)

    # Write back containers both extracted and written, the higher number wins
    new = list(old)
    for container in range(N_CONTAINERS):
        if container in packet.extracted and container in packet.written:
            offset = packet.offsets.get(container, 0)
            for index, byte in enumerate(container_byte_list(container, packet.values[container])):
                if offset + index < frame_bytes:
                    new[offset + index] = byte

    # IPv4 header checksums of changed headers
    final = list(new)
    for header in packet.headers:
        if ipv4_eligible(header):
            start, end = header.start, header.start + header.length
            if new[start:end] != old[start:end]:
                total = word_sum(new, start, end) - word_sum(new, start + 10, start + 12)
                checksum = ~ones_sum(total) & 0xFFFF
                final[start + 10] = checksum >> 8
                final[start + 11] = checksum & 0xFF

    # L4 checksum fields start from their original value, then innermost first
    for header in packet.headers:
        if l4_eligible(header):
            position = header.start + check_offset(header.kind)
            final[position : position + 2] = old[position : position + 2]
    for index in reversed(range(len(packet.headers))):
        header = packet.headers[index]
        if not l4_eligible(header):
            continue
        position = header.start + check_offset(header.kind)
        checksum = (old[position] << 8) | old[position + 1]
        if header.kind == HDR_UDP and checksum == 0:
            continue
        covered = [p for p in range(header.start, WINDOW_BYTES) if p not in (position, position + 1)]
        delta = weighted_delta(final, old, covered, header.start)
        for before in reversed(range(index)):
            ip_header = packet.headers[before]
            if ip_header.kind in (HDR_IPV4, HDR_IPV6):
                if ip_header.start % 2 == 0:
                    delta += weighted_delta(final, old, address_positions(ip_header), ip_header.start)
                break
        residue = ((~checksum & 0xFFFF) + delta) % 0xFFFF
        if residue == 0:
            residue = 0xFFFF
        checksum = ~residue & 0xFFFF
        if header.kind == HDR_UDP and checksum == 0:
            checksum = 0xFFFF
        final[position] = checksum >> 8
        final[position + 1] = checksum & 0xFF

    # Pop, push and drop decisions
    m1 = packet.m1
    pop = 0
    pop_invalid = False
    if (m1 >> M1_POP_EN) & 1:
        target = header_of(packet, (m1 >> M1_POP_HDR_LSB) & 7)
        if target is None or target.start >= frame_bytes:
            pop_invalid = True
        else:
            pop = target.start
    push = min(program.push_len, TEMPLATE_BYTES) if (m1 >> M1_PUSH_EN) & 1 else 0
    port = (m1 >> M1_EGRESS_PORT_LSB) & ((1 << M1_EGRESS_PORT_W) - 1)

    reason = 0
    if packet.drop:
        reason = packet.reason
    elif m1 & (1 << M1_DROP):
        reason = DROP_PROGRAM
    elif ecc_double:
        reason = DROP_ECC
    elif pop_invalid:
        reason = DROP_PROGRAM
    elif n_outputs > 1 and port >= n_outputs:
        reason = DROP_INVALID_PORT
    if reason:
        return Result(True, reason, b"", 0, port & 3 if n_outputs > 1 else 0, bridged)

    new_frame_len = length - pop + push
    template = build_template(program, packet, new_frame_len)
    data = bytes(template[:push]) + bytes(final[pop:frame_bytes])
    return Result(
        False,
        0,
        data.ljust(HEADER_MAX_BYTES, b"\0"),
        len(data),
        port & 3 if n_outputs > 1 else 0,
        bridged,
    )


def check_header_count(packet: Packet) -> None:
    if len(packet.headers) > N_PARSE_STEPS:
        raise ValueError("a parse record holds at most eight headers")


__all__ = [
    "DROP_EV",
    "DROP_ECC",
    "DROP_INVALID_PORT",
    "DROP_PROGRAM",
    "FIRST_D",
    "FIRST_W",
    "Header",
    "Packet",
    "Program",
    "PROGRAM",
    "Result",
    "check_header_count",
    "deparse",
]
