"""Match-action stage"""

import operator
from dataclasses import dataclass, field
from functools import lru_cache

from . import constants as c
from . import layouts as lay
from .config import ECC_DOUBLE, ConfigState

MASK64 = (1 << 64) - 1
HASH_BITS = 10
WIDTH_H, WIDTH_W, WIDTH_D = 16, 32, 64

DATA_SLICES = {WIDTH_H: 8, WIDTH_W: 4, WIDTH_D: 2}
CONTAINER_BASE = {"H": 0, "W": c.FIRST_W, "D": c.FIRST_D}
ROW_CACHE_LIMIT = 65536
STATEFUL_FIELDS = tuple((f"sf{index}_container", f"sf{index}_offset", f"sf{index}_range") for index in range(2))

ALU_NONE, ALU_SET, ALU_ADD, ALU_SUB, ALU_AND, ALU_OR, ALU_XOR, ALU_SHL, ALU_SHR = range(9)
SF_NONE, SF_ADD, SF_SAT_ADD, SF_MIN, SF_MAX, SF_COND_WRITE, SF_READ, SF_READ_ALT = range(8)


@dataclass
class Vector:
    """Header vector: H, W, D containers and M words, with valid bits."""

    h: list = field(default_factory=lambda: [0] * c.N_H)
    w: list = field(default_factory=lambda: [0] * c.N_W)
    d: list = field(default_factory=lambda: [0] * c.N_D)
    m: list = field(default_factory=lambda: [0] * c.N_M)
    extracted: set = field(default_factory=set)
    written: set = field(default_factory=set)

    def container(self, number: int) -> int:
        if number < c.FIRST_W:
            return self.h[number]
        if number < c.FIRST_D:
            return self.w[number - c.FIRST_W]
        return self.d[number - c.FIRST_D]

    def set_container(self, number: int, value: int):
        if number < c.FIRST_W:
            self.h[number] = value
        elif number < c.FIRST_D:
            self.w[number - c.FIRST_W] = value
        else:
            self.d[number - c.FIRST_D] = value

    def copy(self):
        return Vector(list(self.h), list(self.w), list(self.d), list(self.m), set(self.extracted), set(self.written))

    # doc/rows/stage.rst "Word numbers"
    def word(self, number: int) -> int:
        if number < c.FIRST_M:
            return self.container(number)
        if number < c.N_WORDS:
            return self.m[number - c.FIRST_M]
        return 0


# doc/stage.rst "Exact match": H3 matrices from splitmix64
@lru_cache(maxsize=None)
def h3_matrix(seed: int):
    rows, state = [], seed
    for _ in range(c.LOOKUP_KEY_BITS):
        state = (state + 0x9E3779B97F4A7C15) & MASK64
        z = state
        z = ((z ^ (z >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
        z = ((z ^ (z >> 27)) * 0x94D049BB133111EB) & MASK64
        z ^= z >> 31
        rows.append(z & ((1 << HASH_BITS) - 1))
    return tuple(rows)


def h3_hash_bits(way: int, key: int) -> int:
    matrix = h3_matrix(c.H3_SEEDS[way])
    value, bit = 0, 0
    while key:
        if key & 1:
            value ^= matrix[bit]
        key >>= 1
        bit += 1
    return value


# Hash one byte at a time, which the linear hash allows: one table of 256 XOR sums per key byte
@lru_cache(maxsize=None)
def h3_byte_tables(way: int):
    matrix = h3_matrix(c.H3_SEEDS[way])
    tables = []
    for first in range(0, len(matrix), 8):
        rows = matrix[first : first + 8]
        table = [0] * (1 << len(rows))
        for byte in range(1, len(table)):
            low = byte & -byte
            table[byte] = table[byte ^ low] ^ rows[low.bit_length() - 1]
        tables.append(table)
    return tables


def h3_hash(way: int, key: int) -> int:
    if key >> c.LOOKUP_KEY_BITS:
        return h3_hash_bits(way, key)
    tables = h3_byte_tables(way)
    value = 0
    for table, byte in zip(tables, key.to_bytes(len(tables), "little")):
        value ^= table[byte]
    return value


class Pipe:
    """Sizes, segment layout and RAM numbers of the stages of one pipeline."""

    def __init__(self, egress: bool, sizes: c.StageSizes, segment: lay.Layout, ram_base: int, hash_bits: int):
        self.egress = egress
        self.sizes = sizes
        self.segment = segment
        self.ram_base = ram_base
        self.ram_flag = c.EGRESS_RAM_FLAG if egress else 0
        self.hash_mask = (1 << hash_bits) - 1
        self.bucket_mask = 2 * sizes.exact_buckets - 1
        self.read_only_m = c.EGRESS_READ_ONLY_M if egress else ()


# doc/egress_pipeline.rst "Egress parser, stages and deparser": the low 8 bits of the same hashes
INGRESS = Pipe(False, c.INGRESS_SIZES, lay.SEGMENT, 0x40, HASH_BITS)
EGRESS = Pipe(True, c.EGRESS_SIZES, lay.EGRESS_SEGMENT, 0xC0, c.EGRESS_SIZES.bucket_bits)


def bucket_numbers(key: int, exact_base: int, exact_count: int, pipe: Pipe = INGRESS):
    """Bucket of each way, one bit wider than a bucket number."""
    mask = pipe.hash_mask & (exact_count - 1)
    return [(exact_base + (h3_hash(way, key) & mask)) & pipe.bucket_mask for way in range(2)]


# doc/rows/stage.rst "Key extractor"
PREDICATE_TESTS = (None, operator.eq, operator.ne, operator.lt, operator.ge, operator.gt, operator.le, None)


def predicate(vector: Vector, fields: dict) -> int:
    code = fields["pred_op"]
    if code == 0 or code == 7:
        return int(code == 7)
    a = vector.word(fields["pred_a"]) & MASK64
    b = fields["pred_const"] if fields["pred_b_const"] else vector.word(fields["pred_b"]) & MASK64
    return int(PREDICATE_TESTS[code](a, b))


def word_source(vector: Vector, select: int) -> int:
    if select < c.SELECT_M:
        return vector.w[select]
    if select < c.SELECT_M + c.N_M:
        return vector.m[select - c.SELECT_M]
    return 0


# A selector past the last container gives zero
def select(containers: list, number: int) -> int:
    return containers[number] if number < len(containers) else 0


def build_key(vector: Vector, fields: dict, key_mask: int, module: int) -> int:
    key = (
        select(vector.h, fields["h0_sel"])
        | select(vector.h, fields["h1_sel"]) << 16
        | word_source(vector, fields["w0_sel"]) << 32
        | word_source(vector, fields["w1_sel"]) << 64
        | select(vector.d, fields["d0_sel"]) << 96
        | select(vector.d, fields["d1_sel"]) << 160
        | predicate(vector, fields) << 224
    )
    return (key & key_mask) | module << c.KEY_BITS


# doc/rows/stage.rst "ALU instruction" and "Operand"
def operand(vector: Vector, code: int, width: int, action_data: int, kind: str) -> int:
    if code & 0x40:
        return code & 0x3F
    number = code & 0x1F
    if code & 0x20:
        if number >= DATA_SLICES[width]:
            return 0
        return (action_data >> (width * number)) & ((1 << width) - 1)
    if kind == "H":
        return vector.h[number] if number < c.N_H else 0
    if kind == "D":
        return vector.d[number] if number < c.N_D else 0
    return word_source(vector, number)


def alu(op: int, a: int, b: int, width: int):
    full = (1 << width) - 1
    if op == ALU_SET:
        return a
    if op == ALU_ADD:
        return (a + b) & full
    if op == ALU_SUB:
        return (a - b) & full
    if op == ALU_AND:
        return a & b
    if op == ALU_OR:
        return a | b
    if op == ALU_XOR:
        return a ^ b
    if op == ALU_SHL:
        return (a << b) & full if b < width else 0
    if op == ALU_SHR:
        return a >> b if b < width else 0
    return None


def alu_target(number: int):
    """Container kind, index and width written by ALU number 0 to 46."""
    if number < c.FIRST_W:
        return "H", number, WIDTH_H
    if number < c.FIRST_D:
        return "W", number - c.FIRST_W, WIDTH_W
    if number < c.FIRST_M:
        return "D", number - c.FIRST_D, WIDTH_D
    return "M", number - c.FIRST_M + 1, WIDTH_W


# Decoded rows, kept by row value
vliw_cache = {}
bucket_cache = {}


def vliw_program(row: int):
    """ALUs that write, as (op, a, b, kind, index, width), and both stateful instructions of a VLIW row."""
    program = vliw_cache.get(row)
    if program is None:
        alus = []
        for number in range(lay.N_ALUS):
            instruction = lay.alu_instruction(row, number)
            if ALU_SET <= instruction["op"] <= ALU_SHR:
                alus.append((instruction["op"], instruction["a"], instruction["b"], *alu_target(number)))
        stateful = tuple(lay.stateful_instruction(row, index) for index in range(2))
        program = (tuple(alus), stateful)
        if len(vliw_cache) < ROW_CACHE_LIMIT:
            vliw_cache[row] = program
    return program


def slot_keys(row: int):
    """Lookup key of each valid slot of a bucket row, None for an invalid one. Both pipelines have the same slots."""
    keys = bucket_cache.get(row)
    if keys is None:
        keys = []
        for slot in range(c.EXACT_SLOTS):
            fields = lay.bucket_slot(row, slot)
            keys.append(fields["key"] | fields["module_id"] << c.KEY_BITS if fields["valid"] else None)
        keys = tuple(keys)
        if len(bucket_cache) < ROW_CACHE_LIMIT:
            bucket_cache[row] = keys
    return keys


def ternary_entries(tables, module: int):
    """(index, key, mask) of the module's valid ternary entries in index order, kept until a ternary row is written."""
    entries = tables.ternary_by_module.get(module)
    if entries is None:
        entries = []
        for index in sorted(tables.ternary):
            fields = lay.TERNARY.unpack(tables.ternary[index])
            if fields["valid"] and fields["module_id"] == module:
                entries.append((index, fields["key"], fields["mask"]))
        tables.ternary_by_module[module] = entries
    return entries


# doc/interface.rst "Stateful operations"
def stateful_alu(op: int, old: int, value: int, predicate_bit: int) -> int:
    """Word after the packet. Codes 6 and 7 read."""
    if op == SF_ADD:
        return (old + value) & 0xFFFFFFFF
    if op == SF_SAT_ADD:
        return min(old + value, 0xFFFFFFFF)
    if op == SF_MIN:
        return min(old, value)
    if op == SF_MAX:
        return max(old, value)
    if op == SF_COND_WRITE:
        return value if predicate_bit else old
    return old


@dataclass
class StatefulUpdate:
    """One stateful operation of one packet, in the order the model ran it."""

    stage: int
    alu: int
    address: int
    op: int
    operand: int
    old: int
    new: int
    returned: int | None


@dataclass
class StageResult:
    drop: int | None
    hit: str = "miss"
    action_index: int = 0
    ecc_double: bool = False
    stateful: list = field(default_factory=list)
    ecc_ram: int = 0
    ecc_row: int = 0


def stage_runner(pipe: Pipe):
    """The stage of one pipeline, with its sizes, segment layout and RAM numbers bound."""
    egress = pipe.egress
    segment_layout = pipe.segment
    flag = pipe.ram_flag
    ram_first = pipe.ram_base
    read_only = pipe.read_only_m
    hash_mask, bucket_mask = pipe.hash_mask, pipe.bucket_mask
    sizes = pipe.sizes
    exact_buckets, exact_slots = sizes.exact_buckets, sizes.exact_slots
    stash_entries, ternary_limit = sizes.stash_entries, sizes.ternary_entries
    action_stash_first, action_ternary_first = sizes.action_stash_first, sizes.action_ternary_first
    stateful_words = sizes.stateful_words
    # Number stateful ECC rows on the full-size address width, also at the reduced sizes
    stateful_stride = 1 << (c.EGRESS_STATEFUL_ADDRESS_BITS if egress else c.STATEFUL_ADDRESS_BITS)

    # doc/stage.rst "Lookup", "Drops and range checks" and "Result and action"
    def run_stage(stage: int, vector: Vector, module: int, bank: int, config: ConfigState) -> StageResult:
        tables = (config.egress.stages if egress else config.stages)[stage]
        overlay = (module, bank)

        marked = bool(config.ecc)

        def ecc(resource, key):
            return marked and config.ecc_of(resource | flag, stage, key) == ECC_DOUBLE

        # Overlay rows, reported as in doc/stage.rst "RAM numbers"
        ram_base = ram_first + 8 * stage
        overlay_row = module * 2 + bank
        if marked:
            for offset, resource in enumerate((c.RES_KEY_EXTRACT, c.RES_KEY_MASK, c.RES_SEGMENT)):
                if ecc(resource, overlay):
                    return StageResult(c.DROP_ECC, ecc_double=True, ecc_ram=ram_base + offset, ecc_row=overlay_row)
        extract = lay.KEY_EXTRACT.unpack(tables.key_extract.get(overlay, 0))
        key_mask = tables.key_mask.get(overlay, 0)
        segment = segment_layout.unpack(tables.segment.get(overlay, 0))
        key = build_key(vector, extract, key_mask, module)

        # Stateful address range checks, applied only if the instruction uses the ALU
        stateful_address = []
        for container_field, offset_field, range_field in STATEFUL_FIELDS:
            value = vector.word(segment[container_field])
            offset, limit = segment[offset_field], segment[range_field]
            valid = value < limit and offset + value < stateful_words
            stateful_address.append(offset + value if valid else None)

        # Exact match over both ways
        hit, action_row = None, None
        if segment["exact_count"]:
            base, mask = segment["exact_base"], hash_mask & (segment["exact_count"] - 1)
            buckets = [(base + (h3_hash(way, key) & mask)) & bucket_mask for way in (0, 1)]
            if any(bucket >= exact_buckets for bucket in buckets):
                return StageResult(c.DROP_PARTITION)
            for way, bucket in enumerate(buckets):
                if ecc(c.RES_EXACT_BUCKET, way * exact_buckets + bucket):
                    return StageResult(c.DROP_ECC, ecc_double=True, ecc_ram=ram_base + 3 + way, ecc_row=bucket)
            for way, bucket in enumerate(buckets):
                row = tables.bucket.get(way * exact_buckets + bucket, 0)
                for slot, slot_key in enumerate(slot_keys(row)):
                    if slot_key == key:
                        hit = f"exact way {way} bucket {bucket} slot {slot}"
                        action_row = (way * exact_buckets + bucket) * exact_slots + slot
                        break
                if hit:
                    break

        # Stash, masked with the packet's own range
        if hit is None:
            first = segment["stash_base"]
            for index in range(first, min(first + segment["stash_count"], stash_entries)):
                if slot_keys(tables.stash.get(index, 0))[0] == key:
                    hit, action_row = f"stash {index}", action_stash_first + index
                    break

        # Ternary, masked with the packet's own range
        if hit is None:
            masked_key = key & ((1 << c.KEY_BITS) - 1)
            first = segment["ternary_base"]
            end = min(first + segment["ternary_count"], ternary_limit)
            for index, entry_key, mask in ternary_entries(tables, module):
                if index >= end:
                    break
                if index >= first and not (masked_key ^ entry_key) & mask:
                    hit, action_row = f"ternary {index}", action_ternary_first + index
                    break

        # Action row, or the default action with zero data on a miss
        if hit is None:
            action_index, action_data = segment["default_action"], 0
        else:
            if ecc(c.RES_ACTION, action_row):
                return StageResult(c.DROP_ECC, hit, ecc_double=True, ecc_ram=ram_base + 5, ecc_row=action_row)
            fields = lay.ACTION.unpack(tables.action.get(action_row, 0))
            action_index, action_data = fields["index"], fields["data"]

        # VLIW row
        vliw_key = (module, bank, action_index)
        if ecc(c.RES_VLIW, vliw_key):
            vliw_row = overlay_row * 16 + action_index
            return StageResult(
                c.DROP_ECC, hit or "miss", action_index, ecc_double=True, ecc_ram=ram_base + 6, ecc_row=vliw_row
            )
        alus, stateful = vliw_program(tables.vliw.get(vliw_key, 0))
        for index in range(2):
            if stateful[index]["op"] and stateful_address[index] is None:
                return StageResult(c.DROP_STATEFUL_RANGE, hit or "miss", action_index)

        # Stateful words in error, ALU 0 named first
        for index in range(2):
            address = stateful_address[index]
            if stateful[index]["op"] and ecc(c.RES_STATEFUL, (index, address)):
                stateful_row = index * stateful_stride + address
                return StageResult(
                    c.DROP_ECC, hit or "miss", action_index, ecc_double=True, ecc_ram=ram_base + 7, ecc_row=stateful_row
                )

        # Leave the vector alone when the row does nothing
        if not alus and not stateful[0]["op"] and not stateful[1]["op"]:
            return StageResult(None, hit or "miss", action_index)

        # ALUs read the vector as it arrived and write together, never a read-only M word
        before = Vector(list(vector.h), list(vector.w), list(vector.d), list(vector.m))
        for op, a, b, kind, index, width in alus:
            a_value = operand(before, a, width, action_data, kind)
            b_value = operand(before, b, width, action_data, kind)
            result = alu(op, a_value, b_value, width)
            if kind == "M":
                if index not in read_only:
                    vector.m[index] = result
                continue
            container = CONTAINER_BASE[kind] + index
            vector.set_container(container, result)
            vector.written.add(container)

        # Stateful ALUs in launch order, returns after the container ALUs and ALU 1 last
        updates = []
        predicate_bit = predicate(before, extract)
        for index in range(2):
            instruction = stateful[index]
            if not instruction["op"]:
                continue
            memory = tables.stateful[index]
            address = stateful_address[index]
            old = memory.get(address, 0)
            value = operand(before, instruction["operand"], WIDTH_W, action_data, "W")
            new = stateful_alu(instruction["op"], old, value, predicate_bit)
            memory[address] = new
            returned = None
            if instruction["dst_en"]:
                returned = new if instruction["return_new"] else old
                dst = instruction["dst"]
                if dst < c.N_W:
                    vector.w[dst] = returned
                    vector.written.add(c.FIRST_W + dst)
                elif c.SELECT_M + 1 <= dst < c.SELECT_M + c.N_M and dst - c.SELECT_M not in read_only:
                    vector.m[dst - c.SELECT_M] = returned
                else:
                    returned = None
            updates.append(StatefulUpdate(stage, index, address, instruction["op"], value, old, new, returned))
        return StageResult(None, hit or "miss", action_index, stateful=updates)

    return run_stage


run_stage = stage_runner(INGRESS)
run_egress_stage = stage_runner(EGRESS)
