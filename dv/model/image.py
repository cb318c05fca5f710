"""Configuration image builder"""

import random
from dataclasses import dataclass
from pathlib import Path

from dv.model.mns_model import constants as c
from dv.model.mns_model import layouts as lay
from dv.model.mns_model.records import Record, row_words, write_image
from dv.model.mns_model.stage import EGRESS, INGRESS, bucket_numbers

CASES_DIR = Path(__file__).resolve().parents[1] / "tests" / "cases"

# ALU operations and stateful operations, doc/rows/stage.rst
ALU_OPS = {"set": 1, "add": 2, "sub": 3, "and": 4, "or": 5, "xor": 6, "shl": 7, "shr": 8}
STATEFUL_OPS = {"add": 1, "sat_add": 2, "min": 3, "max": 4, "cond_write": 5, "read": 6, "read_alt": 7}


# Operand codes, doc/rows/stage.rst "Operand"
def imm(value: int) -> int:
    if not 0 <= value < 64:
        raise ValueError(f"immediate {value} does not fit 6 bits")
    return 0x40 | value


def data_slice(number: int) -> int:
    return 0x20 | number


def source(name: str) -> int:
    """Container operand of the ALU's own width: 'H3', 'W2', 'D1', 'M1'."""
    kind, number = name[0].upper(), int(name[1:])
    if kind == "M":
        return c.SELECT_M + number
    return number


def container_number(name: str) -> int:
    """Container number 0 to 39 of 'H0'..'H15', 'W0'..'W15', 'D0'..'D7'."""
    kind, number = name[0].upper(), int(name[1:])
    return {"H": 0, "W": c.FIRST_W, "D": c.FIRST_D}[kind] + number


def word_number(name: str) -> int:
    """Word number 0 to 47 of the predicate and stateful index, 'M0'..'M7' included."""
    if name[0].upper() == "M":
        return c.FIRST_M + int(name[1:])
    return container_number(name)


def alu_number(name: str) -> int:
    kind, number = name[0].upper(), int(name[1:])
    if kind == "M":
        if not 1 <= number < c.N_M:
            raise ValueError(f"M{number} has no ALU")
        return c.FIRST_M + number - 1
    return container_number(name)


def vliw_row(alus: dict | None = None, stateful: tuple = (None, None)) -> int:
    """alus maps a target ('H0', 'M1') to (op, a, b), stateful holds dicts of the stateful instructions."""
    row = 0
    for target, (op, a, b) in (alus or {}).items():
        instruction = lay.ALU_INSTR.pack(op=ALU_OPS[op], a=a, b=b)
        row |= instruction << (18 * alu_number(target))
    for index, instruction in enumerate(stateful):
        if instruction is None:
            continue
        fields = dict(instruction)
        fields["op"] = STATEFUL_OPS[fields["op"]]
        row |= lay.STATEFUL_INSTR.pack(**fields) << lay.VLIW_STATEFUL_LSB[index]
    return row


def key_bits(h0=0, h1=0, w0=0, w1=0, d0=0, d1=0, predicate=0) -> int:
    """A 225-bit key from its parts, doc/rows/stage.rst "Key"."""
    return h0 | h1 << 16 | w0 << 32 | w1 << 64 | d0 << 96 | d1 << 160 | predicate << 224


class ImageBuilder:
    """Records for every resource, in the order they are added."""

    def __init__(self):
        self.records = []
        self.pipe = INGRESS

    @property
    def egress(self) -> bool:
        return self.pipe.egress

    def egress_view(self) -> "ImageBuilder":
        """A builder whose parser, stage and deparser writes set the egress select, adding to the same records."""
        view = ImageBuilder()
        view.records = self.records
        view.pipe = EGRESS
        return view

    def add(self, record: Record) -> Record:
        self.records.append(record)
        return record

    def write(self, resource, row, module=0, bank=0, index=0, stage=0, comment=""):
        width = (lay.EGRESS_ROW_BITS if self.egress else lay.ROW_BITS)[resource]
        if row >> width:
            raise ValueError(f"row of resource {resource:#x} is wider than {width} bits")
        data = row_words(row, width)
        return self.add(Record(c.OP_WRITE, resource, stage, module, bank, index, data, comment, int(self.egress)))

    # Control records
    def commit(self, module: int):
        return self.add(Record(c.OP_COMMIT, module=module, comment=f"commit module {module}"))

    def drop_mode(self, module: int, on: bool):
        return self.add(Record(c.OP_DROP_ON if on else c.OP_DROP_OFF, module=module))

    def sync(self):
        return self.add(Record(c.OP_SYNC, comment="sync"))

    # Ingress, doc/rows/ingress.rst
    def vlan_map(self, vid: int, module: int, valid: bool = True):
        row = lay.VLAN_MAP.pack(valid=int(valid), module_id=module)
        return self.write(c.RES_VLAN_MAP, row, index=vid, comment=f"VLAN {vid} to module {module}")

    def vni_map(self, entry: int, vni: int, module: int, valid: bool = True):
        row = lay.VNI_MAP.pack(valid=int(valid), module_id=module, vni=vni)
        return self.write(c.RES_VNI_MAP, row, index=entry, comment=f"VNI {vni} to module {module}")

    def port_default(self, port: int, module: int, valid: bool = True):
        row = lay.PORT_DEFAULT.pack(valid=int(valid), module_id=module)
        return self.write(c.RES_PORT_DEFAULT, row, index=port, comment=f"port {port} default module {module}")

    def module_enable(self, module: int, enable: bool = True):
        if self.egress:
            raise ValueError("code 0x04 under the egress select is the egress enable")
        return self.write(c.RES_MODULE_ENABLE, int(enable), module=module, comment=f"enable module {module}")

    # doc/egress_pipeline.rst "Management records"
    def egress_enable(self, module: int, bank: int, enable: bool = True):
        comment = f"egress program of module {module} bank {bank} {'on' if enable else 'off'}"
        return self.egress_view().write(c.RES_EGRESS_ENABLE, int(enable), module=module, bank=bank, comment=comment)

    def classify_modules(self, modules):
        """Tenant m on VLAN 100 + m, the operator module on port 0, each enabled."""
        for module in modules:
            if module < c.N_TENANTS:
                self.vlan_map(100 + module, module)
            else:
                self.port_default(0, module)
            self.module_enable(module)

    def reserved_port(self, port: int, enable: bool = True):
        row = lay.RESERVED_PORT.pack(enable=int(enable), port=port)
        return self.write(c.RES_RESERVED_PORT, row, comment=f"reserved UDP port {port}")

    def policer(self, module, packet_rate=0, packet_burst=0, byte_rate=0, byte_burst=0, packets=None, bytes_=None):
        """Rates in tokens per cycle times 65,536, bursts in whole tokens."""
        row = lay.POLICER.pack(
            packet_enable=int(packet_burst > 0 if packets is None else packets),
            packet_rate=packet_rate,
            packet_burst=packet_burst,
            byte_enable=int(byte_burst > 0 if bytes_ is None else bytes_),
            byte_rate=byte_rate,
            byte_burst=byte_burst,
        )
        return self.write(c.RES_POLICER, row, module=module, comment=f"policer of module {module}")

    # Buffer and egress, doc/rows/buffer.rst and doc/rows/egress.rst
    def buffer_quota(self, module: int, cells: int, alpha_shift: int = 7):
        row = lay.BUFFER_QUOTA.pack(cells=cells, alpha_shift=alpha_shift)
        return self.write(c.RES_BUFFER_QUOTA, row, module=module, comment=f"quota of module {module}")

    def dwrr_quantum(self, module: int, quantum: int, output: int = 0):
        return self.write(c.RES_DWRR_QUANTUM, quantum, module=module, index=output, comment=f"quantum {quantum}")

    # Parser, doc/rows/parser.rst
    def parse_state(self, module: int, bank: int, index: int, row: int):
        return self.write(c.RES_PARSE_STATE, row, module=module, bank=bank, index=index)

    def parse_transition(self, module: int, bank: int, index: int, row: int):
        return self.write(c.RES_PARSE_TRANS, row, module=module, bank=bank, index=index)

    # Stage, doc/rows/stage.rst
    def key_extract(self, stage: int, module: int, bank: int, **fields):
        return self.write(c.RES_KEY_EXTRACT, lay.KEY_EXTRACT.pack(**fields), module=module, bank=bank, stage=stage)

    def key_mask(self, stage: int, module: int, bank: int, mask: int):
        return self.write(c.RES_KEY_MASK, mask, module=module, bank=bank, stage=stage)

    def segment(self, stage: int, module: int, bank: int, **fields):
        row = self.pipe.segment.pack(**fields)
        return self.write(c.RES_SEGMENT, row, module=module, bank=bank, stage=stage)

    def vliw(self, stage: int, module: int, bank: int, index: int, row: int):
        return self.write(c.RES_VLIW, row, module=module, bank=bank, index=index, stage=stage)

    def exact_bucket(self, stage: int, way: int, bucket: int, slots):
        """slots: four (module, key) pairs or None."""
        row = 0
        for position, entry in enumerate(slots):
            if entry is not None:
                module, key = entry
                row |= lay.SLOT.pack(valid=1, key=key, module_id=module) << (232 * position)
        return self.write(c.RES_EXACT_BUCKET, row, stage=stage, index=way * self.pipe.sizes.exact_buckets + bucket)

    def stash(self, stage: int, index: int, module: int, key: int, valid: bool = True):
        row = lay.SLOT.pack(valid=int(valid), key=key, module_id=module)
        return self.write(c.RES_STASH, row, stage=stage, index=index)

    def ternary(self, stage: int, index: int, module: int, key: int, mask: int, valid: bool = True):
        row = lay.TERNARY.pack(valid=int(valid), key=key & mask, module_id=module, mask=mask)
        return self.write(c.RES_TERNARY, row, stage=stage, index=index)

    def action(self, stage: int, row: int, index: int, data: int = 0):
        return self.write(c.RES_ACTION, lay.ACTION.pack(data=data, index=index), stage=stage, index=row)

    def stateful_word(self, stage: int, alu: int, address: int, value: int, module: int = 0, bank: int = 0):
        """The ALU is index bit 15, or bit 13 at egress."""
        index = alu << (13 if self.egress else 15) | address
        return self.write(c.RES_STATEFUL, value, module=module, bank=bank, stage=stage, index=index)

    # Deparser, doc/rows/deparser.rst
    def deparse(self, module, bank, template=b"", push_len=0, ipv4_offset=None, udp_offset=None, fields=()):
        """fields: (container name, template offset) pairs laid over the template."""
        values = {
            "template": int.from_bytes(bytes(template).ljust(64, b"\0"), "little"),
            "push_len": push_len,
        }
        if ipv4_offset is not None:
            values.update(ipv4_enable=1, ipv4_offset=ipv4_offset)
        if udp_offset is not None:
            values.update(udp_enable=1, udp_offset=udp_offset)
        for index, (name, offset) in enumerate(fields):
            values.update(
                {
                    f"field{index}_enable": 1,
                    f"field{index}_source": container_number(name),
                    f"field{index}_offset": offset,
                }
            )
        return self.write(c.RES_DEPARSE, lay.DEPARSE.pack(**values), module=module, bank=bank)

    def save(self, path, title: str = "") -> Path:
        return write_image(path, self.records, title)

    def words(self):
        return [word for record in self.records for word in record.words()]


@dataclass
class ExactEntry:
    module: int
    key: int
    action_index: int
    action_data: int = 0


@dataclass
class Partition:
    exact_base: int = 0
    exact_count: int = 0
    stash_base: int = 0
    stash_count: int = 0
    ternary_base: int = 0
    ternary_count: int = 0
    stateful_offset: tuple = (0, 0)
    stateful_range: tuple = (0, 0)


class StageAllocator:
    """Space partitions of one stage: exact buckets, stash, ternary entries and stateful words."""

    def __init__(self, sizes: c.StageSizes = c.INGRESS_SIZES):
        self.sizes = sizes
        self.next_bucket = 0
        self.next_stash = 0
        self.next_ternary = 0
        self.next_word = [0, 0]

    def allocate(self, buckets: int = 0, stash: int = 0, ternary: int = 0, words=(0, 0)) -> Partition:
        partition = Partition()

        # Stateful words of each array
        offsets = []
        for array, count in enumerate(words):
            if self.next_word[array] + count > self.sizes.stateful_words:
                raise ValueError(f"stateful array {array} is full")
            offsets.append(self.next_word[array] if count else 0)
            self.next_word[array] += count
        partition.stateful_offset, partition.stateful_range = tuple(offsets), tuple(words)
        if buckets:
            if buckets & (buckets - 1):
                raise ValueError("the exact bucket count is a power of two")
            base = -(-self.next_bucket // buckets) * buckets
            if base + buckets > self.sizes.exact_buckets:
                raise ValueError("exact table is full")
            partition.exact_base, partition.exact_count = base, buckets
            self.next_bucket = base + buckets
        if stash:
            if self.next_stash + stash > self.sizes.stash_entries:
                raise ValueError("stash is full")
            partition.stash_base, partition.stash_count = self.next_stash, stash
            self.next_stash += stash
        if ternary:
            if self.next_ternary + ternary > self.sizes.ternary_entries:
                raise ValueError("ternary table is full")
            partition.ternary_base, partition.ternary_count = self.next_ternary, ternary
            self.next_ternary += ternary
        return partition


class ExactTable:
    """Cuckoo placement of one stage's exact entries, done in software.

    Each key has one bucket in each way (doc/stage.rst "Exact match"). A key
    goes to a free slot of either bucket, else entries are moved to their
    other bucket along a random walk, else to the module's stash range.
    """

    MAX_MOVES = 64

    def __init__(self, stage: int, seed: int = 1, pipe=INGRESS):
        self.stage = stage
        self.pipe = pipe
        self.slots = {}
        self.stash = {}
        self.random = random.Random(seed)

    def candidates(self, entry: ExactEntry, partition: Partition):
        key = entry.key | entry.module << c.KEY_BITS
        return list(enumerate(bucket_numbers(key, partition.exact_base, partition.exact_count, self.pipe)))

    def free_slot(self, way, bucket):
        for slot in range(c.EXACT_SLOTS):
            if (way, bucket, slot) not in self.slots:
                return slot
        return None

    def place(self, entry: ExactEntry, partition: Partition):
        """Returns ('exact', way, bucket, slot) or ('stash', index)."""
        if not partition.exact_count:
            raise ValueError(f"module {entry.module} has no exact partition in stage {self.stage}")
        current = entry
        for _ in range(self.MAX_MOVES):
            choices = self.candidates(current, partition)
            for way, bucket in choices:
                slot = self.free_slot(way, bucket)
                if slot is not None:
                    self.slots[(way, bucket, slot)] = (current, partition)
                    return self.location(entry)
            way, bucket = self.random.choice(choices)
            slot = self.random.randrange(c.EXACT_SLOTS)
            evicted, evicted_partition = self.slots[(way, bucket, slot)]
            self.slots[(way, bucket, slot)] = (current, partition)
            current, partition = evicted, evicted_partition

        # Overflow into the stash range of the entry left over
        for index in range(partition.stash_base, partition.stash_base + partition.stash_count):
            if index not in self.stash:
                self.stash[index] = (current, partition)
                return self.location(entry)
        raise ValueError(f"no room for a key of module {current.module} in stage {self.stage}")

    def location(self, entry: ExactEntry):
        for (way, bucket, slot), (placed, _) in self.slots.items():
            if placed is entry:
                return ("exact", way, bucket, slot)
        for index, (placed, _) in self.stash.items():
            if placed is entry:
                return ("stash", index)
        return None

    def emit(self, builder: ImageBuilder):
        """Action rows first, then the match entries that point at them."""
        sizes = self.pipe.sizes
        for (way, bucket, slot), (entry, _) in sorted(self.slots.items()):
            row = (way * sizes.exact_buckets + bucket) * sizes.exact_slots + slot
            builder.action(self.stage, row, entry.action_index, entry.action_data)
        for index, (entry, _) in sorted(self.stash.items()):
            builder.action(self.stage, sizes.action_stash_first + index, entry.action_index, entry.action_data)
        buckets = sorted({(way, bucket) for way, bucket, _ in self.slots})
        for way, bucket in buckets:
            slots = []
            for slot in range(c.EXACT_SLOTS):
                placed = self.slots.get((way, bucket, slot))
                slots.append(None if placed is None else (placed[0].module, placed[0].key))
            builder.exact_bucket(self.stage, way, bucket, slots)
        for index, (entry, _) in sorted(self.stash.items()):
            builder.stash(self.stage, index, entry.module, entry.key)
