"""Configuration state applied from records"""

from dataclasses import dataclass, field

from . import constants as c
from . import layouts as lay
from .records import Record

ECC_NONE = 0
ECC_SINGLE = 1
ECC_DOUBLE = 2

# Resources held in RAMs with SECDED, where an injected error reaches a packet
ECC_RESOURCES = {
    c.RES_VLAN_MAP,
    c.RES_PARSE_STATE,
    c.RES_PARSE_TRANS,
    c.RES_KEY_EXTRACT,
    c.RES_KEY_MASK,
    c.RES_SEGMENT,
    c.RES_VLIW,
    c.RES_EXACT_BUCKET,
    c.RES_ACTION,
    c.RES_STATEFUL,
    c.RES_DEPARSE,
}


@dataclass
class StageTables:
    key_extract: dict = field(default_factory=dict)
    key_mask: dict = field(default_factory=dict)
    segment: dict = field(default_factory=dict)
    vliw: dict = field(default_factory=dict)
    bucket: dict = field(default_factory=dict)
    stash: dict = field(default_factory=dict)
    ternary: dict = field(default_factory=dict)
    action: dict = field(default_factory=dict)
    stateful: list = field(default_factory=lambda: [dict(), dict()])
    # Valid ternary entries of each module, rebuilt after a ternary write
    ternary_by_module: dict = field(default_factory=dict)


class EgressTables:
    """Overlays and partitions read by the egress parser, stages and deparser."""

    def __init__(self):
        self.enable = {}
        self.parse_state = {}
        self.parse_trans = {}
        self.parse_programs = {}
        self.deparse = {}
        self.stages = [StageTables() for _ in range(c.N_EGRESS_STAGES)]


class ConfigState:
    """Every table after the init sweep, and the records applied since."""

    def __init__(self):
        # doc/interface.rst "Clock and reset": sweep writes zero rows
        self.vlan_map = {}
        self.vni_map = {}
        self.port_default = {}
        self.module_enable = [0] * c.N_MODULES
        self.reserved_port = 0
        self.policer = [0] * c.N_MODULES
        self.quota = [lay.BUFFER_QUOTA.pack(cells=c.QUOTA_RESET_CELLS % (1 << 14), alpha_shift=7)] * c.N_MODULES
        self.quota_cells = [c.QUOTA_RESET_CELLS] * c.N_MODULES
        self.quota_alpha = [c.QUOTA_RESET_ALPHA_SHIFT] * c.N_MODULES
        self.quantum = [c.QUANTUM_RESET] * c.N_MODULES
        self.parse_state = {}
        self.parse_trans = {}
        self.parse_programs = {}
        self.deparse = {}
        self.stages = [StageTables() for _ in range(c.N_STAGES)]
        self.egress = EgressTables()
        # Rows written with a flipped check bit, and nothing for clean rows
        self.ecc = {}
        self.active_bank = [0] * c.N_MODULES
        self.drop_mode = [0] * c.N_MODULES
        self.commit_done = [0] * c.N_MODULES
        self.sync_count = 0
        self.policer_writes = []
        self.injection = None

    # Error injection, doc/cfg.rst "Error injection"
    def arm_injection(self, resource: int, stage: int, single: bool, double: bool, egress: bool = False):
        flag = c.EGRESS_RAM_FLAG if egress else 0
        self.injection = (resource | flag, stage, ECC_DOUBLE if double else ECC_SINGLE if single else ECC_NONE)

    def ecc_of(self, resource, stage, key) -> int:
        return self.ecc.get((resource, stage, key), ECC_NONE)

    def mark(self, resource, stage, key, mark: int):
        if mark == ECC_NONE:
            self.ecc.pop((resource, stage, key), None)
        else:
            self.ecc[(resource, stage, key)] = mark

    def apply(self, record: Record):
        """Apply one well-formed record in stream order."""
        if record.opcode == c.OP_WRITE:
            self.write(record)
        elif record.opcode == c.OP_COMMIT:
            self.active_bank[record.module] ^= 1
            self.commit_done[record.module] = 1
        elif record.opcode == c.OP_DROP_ON:
            self.drop_mode[record.module] = 1
        elif record.opcode == c.OP_DROP_OFF:
            self.drop_mode[record.module] = 0
        elif record.opcode == c.OP_SYNC:
            self.sync_count += 1

    def write(self, record: Record):
        if record.egress:
            self.write_egress(record)
            return
        res, stage, module, bank, index = record.resource, record.stage, record.module, record.bank, record.index
        width = lay.ROW_BITS[res]
        row = record.row() & lay.bits(width)

        # Mark the first write that matches an armed injection
        mark = ECC_NONE
        if self.injection is not None and self.injection[0] == res and self.injection[1] == stage:
            mark = self.injection[2]
            self.injection = None

        def store(table, key, ecc_key):
            table[key] = row
            if res in ECC_RESOURCES:
                self.mark(res, stage, ecc_key, mark)

        overlay = (module, bank)

        # doc/rows/ingress.rst
        if res == c.RES_VLAN_MAP:
            store(self.vlan_map, index, index)
            self.vlan_map[index] = clear_invalid_module(lay.VLAN_MAP, row)
        elif res == c.RES_VNI_MAP:
            self.vni_map[index] = clear_invalid_module(lay.VNI_MAP, row)
        elif res == c.RES_PORT_DEFAULT:
            self.port_default[index] = clear_invalid_module(lay.PORT_DEFAULT, row)
        elif res == c.RES_MODULE_ENABLE:
            self.module_enable[module] = row & 1
        elif res == c.RES_RESERVED_PORT:
            self.reserved_port = row
        elif res == c.RES_POLICER:
            self.policer[module] = row
            self.policer_writes.append(module)

        # doc/rows/buffer.rst: index 0 only
        elif res == c.RES_BUFFER_QUOTA:
            if index == 0:
                fields = lay.BUFFER_QUOTA.unpack(row)
                self.quota[module] = row
                self.quota_cells[module] = fields["cells"]
                self.quota_alpha[module] = fields["alpha_shift"]

        # doc/rows/egress.rst: index is the output, one on the NIC build
        elif res == c.RES_DWRR_QUANTUM:
            if index == 0:
                self.quantum[module] = row

        # doc/rows/parser.rst
        elif res == c.RES_PARSE_STATE:
            store(self.parse_state, (module, bank, index), (module, bank, index))
            self.parse_programs.pop(overlay, None)
        elif res == c.RES_PARSE_TRANS:
            store(self.parse_trans, (module, bank, index), (module, bank, index))
            self.parse_programs.pop(overlay, None)

        # doc/rows/stage.rst, where index bit 15 of a stateful word selects the ALU
        elif res in c.STAGE_RESOURCES:
            self.write_stage(self.stages[stage], record, row, res, mark, 15)

        # doc/rows/deparser.rst: index 0 only
        elif res == c.RES_DEPARSE:
            if index == 0:
                store(self.deparse, overlay, overlay)

    def write_egress(self, record: Record):
        """A write with the egress select. ECC marks carry the RAM flag in the resource."""
        res, stage, module, bank, index = record.resource, record.stage, record.module, record.bank, record.index
        row = record.row() & lay.bits(lay.EGRESS_ROW_BITS[res])
        flagged = res | c.EGRESS_RAM_FLAG

        # Mark the first write that matches an armed injection
        mark = ECC_NONE
        if self.injection is not None and self.injection[0] == flagged and self.injection[1] == stage:
            mark = self.injection[2]
            self.injection = None

        def store(table, key):
            table[key] = row
            if res in ECC_RESOURCES:
                self.mark(flagged, stage, key, mark)

        egress = self.egress
        overlay = (module, bank)
        if res == c.RES_EGRESS_ENABLE:
            egress.enable[overlay] = row & 1
        elif res == c.RES_PARSE_STATE:
            store(egress.parse_state, (module, bank, index))
            egress.parse_programs.pop(overlay, None)
        elif res == c.RES_PARSE_TRANS:
            store(egress.parse_trans, (module, bank, index))
            egress.parse_programs.pop(overlay, None)
        elif res == c.RES_DEPARSE:
            store(egress.deparse, overlay)
        else:
            self.write_stage(egress.stages[stage], record, row, flagged, mark, 13)

    def write_stage(self, tables: StageTables, record: Record, row: int, ram: int, mark: int, alu_bit: int):
        """A stage row. ram is the resource code that ECC marks are kept under, alu_bit the ALU bit of a word index."""
        res, stage, module, bank, index = record.resource, record.stage, record.module, record.bank, record.index
        overlay = (module, bank)

        def store(table, key):
            table[key] = row
            if res in ECC_RESOURCES:
                self.mark(ram, stage, key, mark)

        if res == c.RES_KEY_EXTRACT:
            store(tables.key_extract, overlay)
        elif res == c.RES_KEY_MASK:
            store(tables.key_mask, overlay)
        elif res == c.RES_SEGMENT:
            store(tables.segment, overlay)
        elif res == c.RES_VLIW:
            store(tables.vliw, (module, bank, index))
        elif res == c.RES_EXACT_BUCKET:
            store(tables.bucket, index)
        elif res == c.RES_STASH:
            tables.stash[index] = row
        elif res == c.RES_TERNARY:
            tables.ternary[index] = row
            tables.ternary_by_module.clear()
        elif res == c.RES_ACTION:
            store(tables.action, index)
        elif res == c.RES_STATEFUL:
            alu, address = (index >> alu_bit) & 1, index & ((1 << alu_bit) - 1)
            tables.stateful[alu][address] = row & 0xFFFFFFFF
            self.mark(ram, stage, (alu, address), mark)


def clear_invalid_module(layout, row: int) -> int:
    """doc/rows/ingress.rst: a row naming a module above 32 is stored invalid."""
    if layout.get(row, "module_id") > c.OPERATOR_MODULE:
        return row & ~1
    return row
