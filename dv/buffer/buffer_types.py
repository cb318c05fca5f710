"""Packed layouts of the mns_pkg types at the buffer's ports.

Fields are listed as in SystemVerilog, most significant first.
"""

N_CELLS = 8192
N_BANKS = 4
BANK_ROWS = 2048
CELL_BYTES = 256
WORD_BYTES = 128
WINDOW_BYTES = 256
PUSH_MAX_BYTES = 64
HEADER_MAX_BYTES = WINDOW_BYTES + PUSH_MAX_BYTES
MAX_PAYLOAD_CELLS = 35
MAX_HEADER_CELLS = 2
LONG_RESERVE_CELLS = MAX_PAYLOAD_CELLS + MAX_HEADER_CELLS
N_MODULES = 33
BUFFER_READ_LATENCY = 2
N_READ_PORTS = 2
READ_PORT_LAUNCH = 0
READ_PORT_JOIN = 1
BRIDGED_W = 32

ADMIT_OK = 0
ADMIT_QUOTA = 1
ADMIT_FULL = 2

RES_BUFFER_QUOTA = 0x07
RES_VLAN_MAP = 0x01


class Layout:
    def __init__(self, name, fields):
        self.name = name
        self.fields = {}
        lsb = 0
        for field, width in reversed(fields):
            self.fields[field] = (lsb, width)
            lsb += width
        self.width = lsb

    def pack(self, **values):
        word = 0
        for field, value in values.items():
            lsb, width = self.fields[field]
            if value < 0 or value >> width:
                raise ValueError(f"{self.name}.{field} = {value} does not fit {width} bits")
            word |= value << lsb
        return word

    def unpack(self, word):
        return {field: (word >> lsb) & ((1 << width) - 1) for field, (lsb, width) in self.fields.items()}


CELL = Layout("cell_t", [("bank", 2), ("row", 11)])
DESC = Layout(
    "desc_t",
    [("payload_head", 13), ("payload_cells", 6), ("header_cells", 2), ("length", 14), ("in_port", 2)],
)
ENQ = Layout(
    "enq_t",
    [
        ("bank", 1),
        ("bridged", BRIDGED_W),
        ("module_id", 6),
        ("port", 2),
        ("header_cell1", 13),
        ("header_cell0", 13),
        ("header_len", 9),
        ("payload_head", 13),
        ("payload_cells", 6),
        ("length", 14),
    ],
)
MAINT_W = 2 + 3 + 1 + 15 + 32 + 1 + 1
EGRESS_DESC = Layout(
    "egress_desc_t",
    [("out_port", 2), ("slot", 7), ("header_len", 9), ("header_cell1", 13), ("credit_spent", 1)],
)
SIDE = Layout(
    "hv_side_t",
    [
        ("bypass", 1),
        ("egress_desc", EGRESS_DESC.width),
        ("valid", 1),
        ("module_id", 6),
        ("bank", 1),
        ("slot", 7),
        ("desc", DESC.width),
        ("drop", 1),
        ("reason", 5),
        ("extracted", 40),
        ("written", 40),
        ("maint", MAINT_W),
    ],
)
CFG = Layout(
    "cfg_wr_t",
    [
        ("egress", 1),
        ("valid", 1),
        ("res", 8),
        ("stage", 3),
        ("module_id", 6),
        ("bank", 1),
        ("index", 16),
        ("inject_single", 1),
        ("inject_double", 1),
        ("data", 1024),
    ],
)

# Quota row of RES_BUFFER_QUOTA
QUOTA_CELLS_LSB = 0
QUOTA_CELLS_W = 14
QUOTA_ALPHA_LSB = 16
QUOTA_ALPHA_W = 3
ALPHA_BIAS = 4


def cell_id(bank, row):
    return CELL.pack(bank=bank, row=row)


def cell_bank(cell):
    return cell >> 11


def quota_row(cells, alpha_shift):
    return (cells << QUOTA_CELLS_LSB) | (alpha_shift << QUOTA_ALPHA_LSB)
