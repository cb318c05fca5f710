"""Packed layouts of the mns_pkg structs seen at the parser's ports.

A field list is given in declaration order, as in SystemVerilog, so the first
field holds the most significant bits. A packed array field is element 0 at
its least significant bits.
"""


class Packed:
    """A packed struct: fields of (name, width) or (name, width, count) or
    (name, Packed)."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = []
        lsb = 0
        for field in reversed(fields):
            if isinstance(field[1], Packed):
                width, count, sub = field[1].width, 1, field[1]
            else:
                width = field[1]
                count = field[2] if len(field) > 2 else 1
                sub = None
            self.fields.append((field[0], lsb, width, count, sub))
            lsb += width * count
        self.fields.reverse()
        self.width = lsb

    def pack(self, values=None, **kwargs):
        values = dict(values or {}, **kwargs)
        unknown = set(values) - {f[0] for f in self.fields}
        if unknown:
            raise KeyError(f"{self.name} has no field {sorted(unknown)}")
        word = 0
        for name, lsb, width, count, sub in self.fields:
            if name not in values:
                continue
            value = values[name]
            if sub is not None:
                value = sub.pack(value) if isinstance(value, dict) else value
            if count > 1:
                for index, element in enumerate(value):
                    word |= (element & ((1 << width) - 1)) << (lsb + index * width)
            else:
                if value >> width:
                    raise ValueError(f"{self.name}.{name} = {value} does not fit {width} bits")
                word |= value << lsb
        return word

    def unpack(self, word):
        out = {}
        for name, lsb, width, count, sub in self.fields:
            mask = (1 << width) - 1
            if count > 1:
                out[name] = [(word >> (lsb + i * width)) & mask for i in range(count)]
            else:
                value = (word >> lsb) & mask
                out[name] = sub.unpack(value) if sub is not None else value
        return out

    def lsb(self, name):
        for field in self.fields:
            if field[0] == name:
                return field[1]
        raise KeyError(name)


MODULE_W = 6
N_H, N_W, N_D, N_M = 16, 16, 8, 8
N_CONTAINERS = N_H + N_W + N_D
FIRST_H, FIRST_W, FIRST_D = 0, 16, 32
WINDOW_BYTES = 256
N_PARSE_STEPS = 8
PARSER_LATENCY = 11
T_AHEAD = 2
# The module reaches the stages and the deparser one cycle earlier than the parser
T_AHEAD_STAGE = T_AHEAD + 1
HC_DEPTH = 128

M0_LEN_LSB = 0
M0_PORT_LSB = 16
M0_MODULE_LSB = 24

DROP_NONE = 0
DROP_MODULE_RELOAD = 3
DROP_PARSE_ERROR = 12
DROP_ECC = 15

MAINT_NONE, MAINT_WRITE, MAINT_SCRUB = 0, 1, 2

RES_PARSE_STATE = 0x10
RES_PARSE_TRANS = 0x11

# An egress RAM has the number of its ingress counterpart with bit 7 set
RAM_EGRESS = 0x80

# Metadata words of the egress parser
M_BRIDGED, M_DELAY, M_USAGE = 2, 3, 4
USAGE_BITS = 14

# Scrub request egress bit, above valid at bit 23
SCRUB_EGRESS = 1 << 24

HDR_OTHER, HDR_IPV4, HDR_IPV6, HDR_TCP, HDR_UDP = 0, 1, 2, 3, 4

AHEAD = Packed("ahead_t", [("bypass", 1), ("valid", 1), ("module_id", MODULE_W), ("bank", 1)])

CELL = Packed("cell_t", [("bank", 2), ("row", 11)])

DESC = Packed(
    "desc_t",
    [("payload_head", CELL), ("payload_cells", 6), ("header_cells", 2), ("length", 14), ("in_port", 2)],
)

MAINT = Packed(
    "maint_t",
    [
        ("op", 2),
        ("stage", 3),
        ("alu", 1),
        ("addr", 15),
        ("data", 32),
        ("inject_single", 1),
        ("inject_double", 1),
    ],
)

EGRESS_DESC = Packed(
    "egress_desc_t",
    [("out_port", 2), ("slot", 7), ("header_len", 9), ("header_cell1", CELL), ("credit_spent", 1)],
)

META = Packed("egress_meta_t", [("bridged", 32), ("delay", 32), ("usage", 14)])

SIDE = Packed(
    "hv_side_t",
    [
        ("bypass", 1),
        ("egress_desc", EGRESS_DESC),
        ("valid", 1),
        ("module_id", MODULE_W),
        ("bank", 1),
        ("slot", 7),
        ("desc", DESC),
        ("drop", 1),
        ("reason", 5),
        ("extracted", N_CONTAINERS),
        ("written", N_CONTAINERS),
        ("maint", MAINT),
    ],
)

HV = Packed("hv_t", [("m", 32, N_M), ("d", 64, N_D), ("w", 32, N_W), ("h", 16, N_H)])

RECORD = Packed(
    "parse_record_t",
    [
        ("offset", 8, N_CONTAINERS),
        ("header_valid", N_PARSE_STEPS),
        ("header_start", 8, N_PARSE_STEPS),
        ("header_len", 9, N_PARSE_STEPS),
        ("header_kind", 3, N_PARSE_STEPS),
    ],
)

CFG = Packed(
    "cfg_wr_t",
    [
        ("egress", 1),
        ("valid", 1),
        ("res", 8),
        ("stage", 3),
        ("module_id", MODULE_W),
        ("bank", 1),
        ("index", 16),
        ("inject_single", 1),
        ("inject_double", 1),
        ("data", 1024),
    ],
)

ECC_EV = Packed(
    "ecc_ev_t",
    [
        ("single_bit", 1),
        ("double_bit", 1),
        ("module_id", MODULE_W),
        ("module_valid", 1),
        ("ram", 8),
        ("row", 16),
    ],
)


def container_bytes(container):
    if container < FIRST_W:
        return 2
    if container < FIRST_D:
        return 4
    return 8


def container_name(container):
    if container < FIRST_W:
        return f"H{container}"
    if container < FIRST_D:
        return f"W{container - FIRST_W}"
    return f"D{container - FIRST_D}"


def hv_container(hv, container):
    """Value of container 0..39 in an unpacked hv_t."""
    if container < FIRST_W:
        return hv["h"][container]
    if container < FIRST_D:
        return hv["w"][container - FIRST_W]
    return hv["d"][container - FIRST_D]
