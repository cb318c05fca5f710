"""Packed layouts and constants seen at the ingress testbench ports.

Fields are listed in declaration order, so the first holds the most
significant bits, as in a SystemVerilog packed struct.
"""


class Packed:
    """A packed struct of (name, width) or (name, Packed) fields."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = []
        lsb = 0
        for field_name, kind in reversed(fields):
            width = kind.width if isinstance(kind, Packed) else kind
            self.fields.append((field_name, lsb, width, kind if isinstance(kind, Packed) else None))
            lsb += width
        self.fields.reverse()
        self.width = lsb

    def pack(self, **values):
        word = 0
        names = {field[0] for field in self.fields}
        unknown = set(values) - names
        if unknown:
            raise KeyError(f"{self.name} has no field {sorted(unknown)}")
        for name, lsb, width, sub in self.fields:
            if name not in values:
                continue
            value = values[name]
            if sub is not None and isinstance(value, dict):
                value = sub.pack(**value)
            if value < 0 or value >> width:
                raise ValueError(f"{self.name}.{name} = {value} does not fit {width} bits")
            word |= value << lsb
        return word

    def unpack(self, word):
        out = {}
        for name, lsb, width, sub in self.fields:
            value = (word >> lsb) & ((1 << width) - 1)
            out[name] = sub.unpack(value) if sub is not None else value
        return out


MODULE_W = 6
N_MODULES = 33
OPERATOR_MODULE = 32
WORD_BYTES = 128
WINDOW_BYTES = 256
CELL_BYTES = 256
MIN_STREAM_BYTES = 60
MAX_STREAM_BYTES = 9212
LEN_MAX = (1 << 14) - 1
LONG_RESERVE_CELLS = 37
INGRESS_LATENCY = 5
T_AHEAD = 2
VLAN_ROWS = 4096
VNI_ENTRIES = 64
TOKEN_FRAC_W = 16

# Drop reasons
DROP_NONE = 0
DROP_UNCLASSIFIED = 1
DROP_MODULE_DISABLED = 2
DROP_MODULE_RELOAD = 3
DROP_RESERVED_PORT = 4
DROP_MAC_ERROR = 5
DROP_RUNT = 6
DROP_OVERSIZE = 7
DROP_PPS_POLICER = 8
DROP_BPS_POLICER = 9
DROP_BUFFER_QUOTA = 10
DROP_BUFFER_FULL = 11
DROP_ECC = 15

REASON_NAMES = {
    DROP_NONE: "none",
    DROP_UNCLASSIFIED: "unclassified",
    DROP_MODULE_DISABLED: "module disabled",
    DROP_MODULE_RELOAD: "module reloading",
    DROP_RESERVED_PORT: "reserved port",
    DROP_MAC_ERROR: "MAC error",
    DROP_RUNT: "runt",
    DROP_OVERSIZE: "oversize",
    DROP_PPS_POLICER: "packet-rate policer",
    DROP_BPS_POLICER: "bit-rate policer",
    DROP_BUFFER_QUOTA: "buffer quota",
    DROP_BUFFER_FULL: "buffer full",
    DROP_ECC: "ECC",
}

ADMIT_OK = 0
ADMIT_QUOTA = 1
ADMIT_FULL = 2

MAINT_NONE, MAINT_WRITE, MAINT_SCRUB = 0, 1, 2

# Resources
RES_VLAN_MAP = 0x01
RES_VNI_MAP = 0x02
RES_PORT_DEFAULT = 0x03
RES_MODULE_ENABLE = 0x04
RES_RESERVED_PORT = 0x05
RES_POLICER = 0x06
RAM_ID_VLAN_MAP = 0x01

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
        ("extracted", 40),
        ("written", 40),
        ("maint", MAINT),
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
COUNT_EV = Packed("count_ev_t", [("valid", 1), ("module_id", MODULE_W), ("bytes", 14)])
DROP_EV = Packed("drop_ev_t", [("valid", 1), ("module_id", MODULE_W), ("reason", 5)])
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

# Row layouts of doc/rows/ingress.rst
MAP_ROW = Packed("map_row_t", [("module_id", MODULE_W), ("valid", 1)])
VNI_ROW = Packed("vni_row_t", [("vni", 24), ("reserved", 1), ("module_id", MODULE_W), ("valid", 1)])
RESERVED_ROW = Packed("reserved_row_t", [("port", 16), ("reserved", 7), ("enable", 1)])
BUCKET = Packed(
    "bucket_cfg_t",
    [("reserved_high", 8), ("burst", 24), ("rate", 24), ("reserved_low", 7), ("enable", 1)],
)
POLICER_ROW = Packed("policer_row_t", [("bytes", BUCKET), ("packets", BUCKET)])
