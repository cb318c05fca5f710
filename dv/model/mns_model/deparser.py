"""Deparser and editor"""

from dataclasses import dataclass

from . import constants as c
from . import layouts as lay
from .config import ECC_DOUBLE, ConfigState
from .parser import ParseResult, container_bytes
from .stage import Vector

TEMPLATE_BYTES = 64
IPV4_HEADER_BYTES = 20
TCP_CHECKSUM_OFFSET = 16
UDP_CHECKSUM_OFFSET = 6


@dataclass
class DeparseResult:
    drop: int | None
    header: bytes = b""
    popped: int = 0
    pushed: int = 0
    ecc_double: bool = False
    port: int = 0


def ones_sum(words) -> int:
    total = 0
    for word in words:
        total += word
        total = (total & 0xFFFF) + (total >> 16)
    return total


def words16(data: bytes, start: int, end: int):
    """16-bit words of data[start:end] aligned to even offsets, zero padded."""
    for offset in range(start, end, 2):
        high = data[offset]
        low = data[offset + 1] if offset + 1 < end else 0
        yield high << 8 | low


def ipv4_checksum(header: bytes) -> int:
    total = ones_sum(words16(header, 0, len(header)))
    return ~total & 0xFFFF


# doc/deparser.rst "Write-back"
def write_back(window: bytearray, limit: int, vector: Vector, parse: ParseResult):
    for container in sorted(parse.offsets):
        if container not in vector.extracted or container not in vector.written:
            continue
        size = container_bytes(container)
        value = vector.container(container).to_bytes(size, "big")
        start = parse.offsets[container]
        for position in range(size):
            if start + position < limit:
                window[start + position] = value[position]


# doc/deparser.rst "Checksums"
def settle_checksums(raw: bytes, window: bytearray, limit: int, parse: ParseResult):
    headers = list(enumerate(parse.headers))

    # IPv4 header checksums of changed headers, from scratch
    for _, header in headers:
        if header.kind != c.HDR_IPV4 or header.start % 2:
            continue
        end = header.start + header.length
        if end > c.WINDOW_BYTES or end > limit:
            continue
        if window[header.start : end] == raw[header.start : end]:
            continue
        window[header.start + 10 : header.start + 12] = b"\0\0"
        checksum = ipv4_checksum(bytes(window[header.start : end]))
        window[header.start + 10 : header.start + 12] = checksum.to_bytes(2, "big")

    # TCP and UDP checksums, innermost first, RFC 1624 equation 3
    for step, header in reversed(headers):
        if header.kind not in (c.HDR_TCP, c.HDR_UDP) or header.start % 2:
            continue
        field = header.start + (TCP_CHECKSUM_OFFSET if header.kind == c.HDR_TCP else UDP_CHECKSUM_OFFSET)
        if field + 2 > limit:
            continue
        raw_checksum = raw[field] << 8 | raw[field + 1]
        window[field : field + 2] = raw[field : field + 2]
        if header.kind == c.HDR_UDP and raw_checksum == 0:
            continue

        # Covered regions: own bytes to the window end and the IP addresses
        regions = [(header.start, field), (field + 2, limit)]
        for _, ip in reversed(headers[:step]):
            if ip.kind == c.HDR_IPV4:
                regions.append((ip.start + 12, ip.start + 20))
                break
            if ip.kind == c.HDR_IPV6:
                regions.append((ip.start + 8, ip.start + 40))
                break
        change = 0
        for start, end in regions:
            end = min(end, limit)
            if start >= end or raw[start:end] == window[start:end]:
                continue
            old = list(words16(raw, start, end))
            new = list(words16(window, start, end))
            for before, after in zip(old, new):
                if before != after:
                    change = ones_sum([change, ~before & 0xFFFF, after])
        total = ones_sum([~raw_checksum & 0xFFFF, change])
        if total == 0:
            total = 0xFFFF
        checksum = ~total & 0xFFFF
        if header.kind == c.HDR_UDP and checksum == 0:
            checksum = 0xFFFF
        window[field : field + 2] = checksum.to_bytes(2, "big")


# doc/rows/deparser.rst "Template construction"
def build_template(row: dict, vector: Vector, new_length: int) -> bytes:
    template = bytearray(row["template"].to_bytes(TEMPLATE_BYTES, "little"))
    for index in range(lay.N_OVERLAY_FIELDS):
        if not row[f"field{index}_enable"]:
            continue
        source = row[f"field{index}_source"]
        if source >= c.N_CONTAINERS:
            continue
        if source not in vector.extracted and source not in vector.written:
            continue
        size = container_bytes(source)
        value = vector.container(source).to_bytes(size, "big")
        offset = row[f"field{index}_offset"]
        for position in range(size):
            if offset + position < TEMPLATE_BYTES:
                template[offset + position] = value[position]

    def put16(offset, value):
        if offset + 2 <= TEMPLATE_BYTES:
            template[offset : offset + 2] = (value & 0xFFFF).to_bytes(2, "big")

    if row["ipv4_enable"]:
        put16(row["ipv4_offset"] + 2, new_length - row["ipv4_offset"])
    if row["udp_enable"]:
        put16(row["udp_offset"] + 4, new_length - row["udp_offset"])
    if row["ipv4_enable"]:
        start = row["ipv4_offset"]
        if start + 12 <= TEMPLATE_BYTES:
            header = bytearray(template[start : start + IPV4_HEADER_BYTES].ljust(IPV4_HEADER_BYTES, b"\0"))
            header[10:12] = b"\0\0"
            put16(start + 10, ipv4_checksum(bytes(header)))
    return bytes(template)


def deparse(
    window: bytes,
    length: int,
    vector: Vector,
    parse: ParseResult,
    module: int,
    bank: int,
    config: ConfigState,
    outputs: int = 1,
    window_length: int | None = None,
    egress: bool = False,
) -> DeparseResult:
    """doc/deparser.rst "Header", "Pop and push" and "Drops". outputs is 1 on the NIC build, 4 on the switch.

    length is the frame length that pushed length fields are computed from,
    and window_length the header bytes in the window, min(length, 256)
    unless given. The egress deparser has one output and its own programs.
    """
    tables = config.egress if egress else config
    row = lay.DEPARSE.unpack(tables.deparse.get((module, bank), 0))
    control = vector.m[1]

    # Drops in order
    if control & c.M1_DROP:
        return DeparseResult(c.DROP_PROGRAM)
    flag = c.EGRESS_RAM_FLAG if egress else 0
    if config.ecc_of(c.RES_DEPARSE | flag, 0, (module, bank)) == ECC_DOUBLE:
        return DeparseResult(c.DROP_ECC, ecc_double=True)
    limit = min(length, c.WINDOW_BYTES) if window_length is None else window_length
    popped = 0
    if control & c.M1_POP_EN:
        # Only the bits that number a parse step are read
        target = (control >> c.M1_POP_HDR_SHIFT) & (c.N_PARSE_STEPS - 1)
        if target >= len(parse.headers) or parse.headers[target].start >= limit:
            return DeparseResult(c.DROP_PROGRAM)
        popped = parse.headers[target].start

    # Output port from M1, checked on the switch build only
    port = 0
    if outputs > 1:
        port = (control >> c.M1_EGRESS_PORT_SHIFT) & 0xFF
        if port >= outputs:
            return DeparseResult(c.DROP_INVALID_PORT)

    # Write-back and checksums on the window bytes
    raw = bytes(window[:limit])
    edited = bytearray(raw)
    write_back(edited, limit, vector, parse)
    settle_checksums(raw, edited, limit, parse)

    # Pop, then push the template in front
    header = bytes(edited[popped:])
    pushed = 0
    if control & c.M1_PUSH_EN:
        pushed = min(row["push_len"], c.PUSH_MAX_BYTES)
        new_length = length - popped + pushed
        template = build_template(row, vector, new_length)
        header = template[:pushed] + header
    return DeparseResult(None, header, popped, pushed, port=port)
