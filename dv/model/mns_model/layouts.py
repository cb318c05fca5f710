"""Row layouts of the configuration resources"""

from . import constants as c


def bits(width: int) -> int:
    return (1 << width) - 1


class Layout:
    """Named fields of a row, given as (name, lsb, width)."""

    def __init__(self, name: str, width: int, fields):
        self.name = name
        self.width = width
        self.fields = {field: (lsb, size) for field, lsb, size in fields}
        self.cache = {}
        for field, (lsb, size) in self.fields.items():
            if lsb + size > width:
                raise ValueError(f"{name}.{field} runs past bit {width}")

    def pack(self, **values) -> int:
        row = 0
        for field, value in values.items():
            if field not in self.fields:
                raise KeyError(f"{self.name} has no field {field}")
            lsb, size = self.fields[field]
            if value < 0 or value > bits(size):
                raise ValueError(f"{self.name}.{field} = {value:#x} does not fit {size} bits")
            row |= value << lsb
        return row

    def unpack(self, row: int) -> dict:
        """Fields of a row. The dictionary is shared, so callers must not change it."""
        fields = self.cache.get(row)
        if fields is None:
            fields = {field: (row >> lsb) & bits(size) for field, (lsb, size) in self.fields.items()}
            if len(self.cache) < 65536:
                self.cache[row] = fields
        return fields

    def get(self, row: int, field: str) -> int:
        lsb, size = self.fields[field]
        return (row >> lsb) & bits(size)


# Ingress rows
VLAN_MAP = Layout("vlan_map", 7, [("valid", 0, 1), ("module_id", 1, 6)])
VNI_MAP = Layout("vni_map", 32, [("valid", 0, 1), ("module_id", 1, 6), ("vni", 8, 24)])
PORT_DEFAULT = Layout("port_default", 7, [("valid", 0, 1), ("module_id", 1, 6)])
MODULE_ENABLE = Layout("module_enable", 1, [("enable", 0, 1)])
RESERVED_PORT = Layout("reserved_port", 24, [("enable", 0, 1), ("port", 8, 16)])
POLICER = Layout(
    "policer",
    128,
    [
        ("packet_enable", 0, 1),
        ("packet_rate", 8, 24),
        ("packet_burst", 32, 24),
        ("byte_enable", 64, 1),
        ("byte_rate", 72, 24),
        ("byte_burst", 96, 24),
    ],
)

# Buffer and egress rows
BUFFER_QUOTA = Layout("buffer_quota", 19, [("cells", 0, 14), ("alpha_shift", 16, 3)])
DWRR_QUANTUM = Layout("dwrr_quantum", 16, [("quantum", 0, 16)])

# Parser rows
N_EXTRACTS = c.N_EXTRACTS
PARSE_STATE = Layout(
    "parse_state",
    44 + 15 * N_EXTRACTS,
    [
        ("lookahead_enable", 0, 1),
        ("lookahead_offset", 1, 8),
        ("len_field", 9, 1),
        ("len_offset", 10, 8),
        ("len_mask", 18, 8),
        ("len_shr", 26, 3),
        ("len_shl", 29, 3),
        ("len_add", 32, 9),
        ("kind", 41, 3),
    ]
    + [
        field
        for e in range(N_EXTRACTS)
        for field in (
            (f"extract{e}_enable", 44 + 15 * e, 1),
            (f"extract{e}_container", 45 + 15 * e, 6),
            (f"extract{e}_offset", 51 + 15 * e, 8),
        )
    ],
)
PARSE_TRANS = Layout(
    "parse_trans",
    46,
    [
        ("valid", 0, 1),
        ("state_value", 1, 4),
        ("state_mask", 5, 4),
        ("lookahead_value", 9, 16),
        ("lookahead_mask", 25, 16),
        ("accept", 41, 1),
        ("next_state", 42, 4),
    ],
)

# Stage rows
KEY_EXTRACT = Layout(
    "key_extract",
    104,
    [
        ("h0_sel", 0, 4),
        ("h1_sel", 4, 4),
        ("w0_sel", 8, 5),
        ("w1_sel", 13, 5),
        ("d0_sel", 18, 3),
        ("d1_sel", 21, 3),
        ("pred_op", 24, 3),
        ("pred_a", 27, 6),
        ("pred_b", 33, 6),
        ("pred_b_const", 39, 1),
        ("pred_const", 40, 64),
    ],
)
KEY_MASK = Layout("key_mask", 225, [("mask", 0, 225)])


def packed(name: str, fields) -> Layout:
    """Fields (name, width) placed one after the other from bit 0."""
    placed, lsb = [], 0
    for field, width in fields:
        placed.append((field, lsb, width))
        lsb += width
    return Layout(name, lsb, placed)


# Base and count fields are as wide as their tables need
BUCKET_BITS = (c.EXACT_BUCKETS - 1).bit_length()
STASH_BITS = (c.STASH_ENTRIES - 1).bit_length()
TERNARY_BITS = (c.TERNARY_ENTRIES - 1).bit_length()


def segment_layout(name: str, sizes: c.StageSizes, stateful_bits: int) -> Layout:
    return packed(
        name,
        [
            ("exact_base", sizes.bucket_bits),
            ("exact_count", sizes.bucket_bits + 1),
            ("stash_base", sizes.stash_bits),
            ("stash_count", sizes.stash_bits + 1),
            ("ternary_base", sizes.ternary_bits),
            ("ternary_count", sizes.ternary_bits + 1),
            ("default_action", 4),
            ("sf0_offset", stateful_bits),
            ("sf0_range", stateful_bits + 1),
            ("sf0_container", 6),
            ("sf1_offset", stateful_bits),
            ("sf1_range", stateful_bits + 1),
            ("sf1_container", 6),
        ],
    )


# The ingress stateful fields keep their full-size width at the reduced sizes
SEGMENT = segment_layout("segment", c.INGRESS_SIZES, 15)
EGRESS_SEGMENT = segment_layout("egress_segment", c.EGRESS_SIZES, c.EGRESS_SIZES.stateful_bits)
ALU_INSTR = Layout("alu_instr", 18, [("op", 0, 4), ("a", 4, 7), ("b", 11, 7)])
STATEFUL_INSTR = Layout(
    "stateful_instr",
    17,
    [("op", 0, 3), ("operand", 3, 7), ("dst_en", 10, 1), ("dst", 11, 5), ("return_new", 16, 1)],
)
# One ALU per container and per M word but M0, then the two stateful ALUs
N_ALUS = c.N_CONTAINERS + c.N_M - 1
VLIW_STATEFUL_LSB = (18 * N_ALUS, 18 * N_ALUS + 17)
VLIW_ROW_BITS = 18 * N_ALUS + 34
SLOT = Layout("slot", 232, [("valid", 0, 1), ("key", 1, 225), ("module_id", 226, 6)])
BUCKET_ROW_BITS = 232 * c.EXACT_SLOTS
TERNARY = Layout(
    "ternary",
    457,
    [("valid", 0, 1), ("key", 1, 225), ("module_id", 226, 6), ("mask", 232, 225)],
)
ACTION = Layout("action", 132, [("data", 0, 128), ("index", 128, 4)])

# Deparser row
N_OVERLAY_FIELDS = c.N_DEPARSE_FIELDS
DEPARSE = Layout(
    "deparse",
    533 + 13 * N_OVERLAY_FIELDS,
    [
        ("template", 0, 512),
        ("push_len", 512, 7),
        ("ipv4_enable", 519, 1),
        ("ipv4_offset", 520, 6),
        ("udp_enable", 526, 1),
        ("udp_offset", 527, 6),
    ]
    + [
        field
        for f in range(N_OVERLAY_FIELDS)
        for field in (
            (f"field{f}_enable", 533 + 13 * f, 1),
            (f"field{f}_source", 534 + 13 * f, 6),
            (f"field{f}_offset", 540 + 13 * f, 6),
        )
    ],
)

# Row width of every resource that is written on the configuration bus
ROW_BITS = {
    0x01: VLAN_MAP.width,
    0x02: VNI_MAP.width,
    0x03: PORT_DEFAULT.width,
    0x04: MODULE_ENABLE.width,
    0x05: RESERVED_PORT.width,
    0x06: POLICER.width,
    0x07: BUFFER_QUOTA.width,
    0x08: DWRR_QUANTUM.width,
    0x10: PARSE_STATE.width,
    0x11: PARSE_TRANS.width,
    0x20: KEY_EXTRACT.width,
    0x21: KEY_MASK.width,
    0x22: SEGMENT.width,
    0x23: VLIW_ROW_BITS,
    0x24: BUCKET_ROW_BITS,
    0x25: SLOT.width,
    0x26: TERNARY.width,
    0x27: ACTION.width,
    0x28: 32,
    0x30: DEPARSE.width,
}

# Rows under the egress select, where code 0x04 is the egress enable
EGRESS_ROW_BITS = {res: ROW_BITS[res] for res in c.EGRESS_RESOURCE_DEPTH}
EGRESS_ROW_BITS[0x04] = 1
EGRESS_ROW_BITS[0x22] = EGRESS_SEGMENT.width


def alu_instruction(row: int, alu: int) -> dict:
    return ALU_INSTR.unpack((row >> (18 * alu)) & bits(18))


def stateful_instruction(row: int, alu: int) -> dict:
    return STATEFUL_INSTR.unpack((row >> VLIW_STATEFUL_LSB[alu]) & bits(17))


def bucket_slot(row: int, slot: int) -> dict:
    return SLOT.unpack((row >> (232 * slot)) & bits(232))
