"""Reference model of one match-action stage.

Written from the stage's user guide and row layouts. Tables are kept with
the cycle from which each write is visible, so the model answers a lookup as
the row stood when the hardware read it.
"""

from dataclasses import dataclass, field
from functools import lru_cache

# Vector shape
N_H, N_W, N_D, N_M = 16, 16, 8, 8
N_CONTAINERS = N_H + N_W + N_D
N_MODULES = 33
MODULE_W = 6
STAGE_LATENCY = 10
T_AHEAD = 2
# The module reaches a stage one cycle earlier than it reaches the parser
T_AHEAD_STAGE = T_AHEAD + 1

# Key and tables
KEY_W = 225
LOOKUP_KEY_W = KEY_W + MODULE_W
HASH_W = 10
BUCKETS = 1024
SLOTS = 4
SLOT_W = LOOKUP_KEY_W + 1
STASH_DEPTH = 16
TERNARY_DEPTH = 256
ACTION_ROWS = 8464
ACTION_STASH_FIRST = 8192
ACTION_TERNARY_FIRST = 8208
N_ACTIONS = 16
STATEFUL_WORDS = 32768
STATEFUL_ADDR_W = 15
H3_SEEDS = (0x6D6E735F68335F30, 0x6D6E735F68335F31)



@dataclass(frozen=True)
class Sizes:
    """Table sizes of one stage, the parameters of mns_stage. The fields of
    the segment entry are as wide as the sizes need."""

    buckets: int = BUCKETS
    stash: int = STASH_DEPTH
    ternary: int = TERNARY_DEPTH
    stateful_words: int = STATEFUL_WORDS

    @property
    def hash_w(self):
        return self.buckets.bit_length() - 1

    @property
    def way_rows(self):
        return self.buckets * SLOTS

    @property
    def action_stash_first(self):
        return 2 * self.way_rows

    @property
    def action_ternary_first(self):
        return self.action_stash_first + self.stash

    @property
    def action_rows(self):
        return self.action_ternary_first + self.ternary

    @property
    def stateful_addr_w(self):
        return (self.stateful_words - 1).bit_length()

    @property
    def stash_w(self):
        return (self.stash - 1).bit_length()

    @property
    def ternary_w(self):
        return (self.ternary - 1).bit_length()

    @property
    def segment(self):
        return segment_layout(self)

    def parameters(self):
        return {
            "EXACT_BUCKETS": self.buckets,
            "STASH_ENTRIES": self.stash,
            "TERNARY_ENTRIES": self.ternary,
            "STATEFUL_DEPTH": self.stateful_words,
        }

    @classmethod
    def from_parameters(cls, values):
        return cls(
            values.get("EXACT_BUCKETS", BUCKETS),
            values.get("STASH_ENTRIES", STASH_DEPTH),
            values.get("TERNARY_ENTRIES", TERNARY_DEPTH),
            values.get("STATEFUL_DEPTH", STATEFUL_WORDS),
        )


INGRESS_SIZES = Sizes()
EGRESS_SIZES = Sizes(buckets=256, stash=16, ternary=64, stateful_words=8192)

# Configuration resources
RES_KEY_EXTRACT = 0x20
RES_KEY_MASK = 0x21
RES_SEGMENT = 0x22
RES_VLIW = 0x23
RES_EXACT_BUCKET = 0x24
RES_STASH = 0x25
RES_TERNARY = 0x26
RES_ACTION = 0x27

# Drop reasons
DROP_NONE = 0
DROP_PARTITION = 13
DROP_STATEFUL_RANGE = 14
DROP_ECC = 15

# ALU operations
ALU_NOP, ALU_SET, ALU_ADD, ALU_SUB, ALU_AND, ALU_OR, ALU_XOR, ALU_SHL, ALU_SHR = range(9)

# Predicate operations
PRED_FALSE, PRED_EQ, PRED_NE, PRED_LT, PRED_GE, PRED_GT, PRED_LE, PRED_TRUE = range(8)

# RAM numbers in ECC events, the stage's first RAM and the egress flag
RAM_STAGE_FIRST = 0x40
RAM_EGRESS = 0x80
RAM_KEY_EXTRACT, RAM_KEY_MASK, RAM_SEGMENT = 0, 1, 2
RAM_BUCKET = (3, 4)
RAM_ACTION, RAM_VLIW, RAM_STATEFUL = 5, 6, 7

# Stateful operations and maintenance slots
SF_NONE, SF_ADD, SF_SAT_ADD, SF_MIN, SF_MAX, SF_COND_WRITE, SF_READ = range(7)
MAINT_NONE, MAINT_WRITE, MAINT_SCRUB = 0, 1, 2
# A slot arriving in cycle c writes its stateful word in cycle c + 9, and
# reads it in cycle c + 1
STATEFUL_WRITE_CYCLE = 9

# Cycle, relative to the vector's arrival, in which each table is read
READ_CYCLE = {
    "overlay": -2,
    "stash": 1,
    "ternary": 1,
    "bucket": 1,
    "action": 4,
    "vliw": 6,
}
# A write on the configuration bus in cycle t is seen by reads from t + 2 on
WRITE_VISIBLE_AFTER = 2


def mask(width):
    return (1 << width) - 1


class Layout:
    """Fields of a row, lowest bits first: (name, width) or (name, width, count)."""

    def __init__(self, fields):
        self.fields = []
        lsb = 0
        for entry in fields:
            name, width = entry[0], entry[1]
            count = entry[2] if len(entry) > 2 else 1
            self.fields.append((name, lsb, width, count))
            lsb += width * count
        self.width = lsb

    def pack(self, **values):
        names = {f[0] for f in self.fields}
        unknown = set(values) - names
        if unknown:
            raise KeyError(f"unknown fields {sorted(unknown)}")
        word = 0
        for name, lsb, width, count in self.fields:
            value = values.get(name, [0] * count if count > 1 else 0)
            elements = value if count > 1 else [value]
            for index, element in enumerate(elements):
                if element >> width:
                    raise ValueError(f"{name} = {element:#x} does not fit {width} bits")
                word |= element << (lsb + index * width)
        return word

    def unpack(self, word):
        out = {}
        for name, lsb, width, count in self.fields:
            elements = [(word >> (lsb + i * width)) & mask(width) for i in range(count)]
            out[name] = elements if count > 1 else elements[0]
        return out


# Row layouts of the stage's resources
KEY_EXTRACT = Layout(
    [
        ("h0_sel", 4),
        ("h1_sel", 4),
        ("w0_sel", 5),
        ("w1_sel", 5),
        ("d0_sel", 3),
        ("d1_sel", 3),
        ("pred_op", 3),
        ("pred_a", 6),
        ("pred_b", 6),
        ("pred_b_const", 1),
        ("pred_const", 64),
    ]
)


@lru_cache(maxsize=None)
def segment_layout(sizes):
    """Segment entry of a stage with the given sizes: 125 bits at the ingress
    sizes and 109 at the egress sizes."""
    return Layout(
        [
            ("exact_base", sizes.hash_w),
            ("exact_count", sizes.hash_w + 1),
            ("stash_base", sizes.stash_w),
            ("stash_count", sizes.stash_w + 1),
            ("ternary_base", sizes.ternary_w),
            ("ternary_count", sizes.ternary_w + 1),
            ("default_action", 4),
            ("sf0_offset", sizes.stateful_addr_w),
            ("sf0_range", sizes.stateful_addr_w + 1),
            ("sf0_container", 6),
            ("sf1_offset", sizes.stateful_addr_w),
            ("sf1_range", sizes.stateful_addr_w + 1),
            ("sf1_container", 6),
        ]
    )


SEGMENT = segment_layout(INGRESS_SIZES)
EGRESS_SEGMENT = segment_layout(EGRESS_SIZES)

SLOT = Layout([("valid", 1), ("key", KEY_W), ("module_id", MODULE_W)])
TERNARY = Layout([("valid", 1), ("key", KEY_W), ("module_id", MODULE_W), ("mask", KEY_W)])
ACTION = Layout([("data", 128), ("index", 4)])
ALU_INSTR = Layout([("op", 4), ("a", 7), ("b", 7)])
STATEFUL_INSTR = Layout([("op", 3), ("operand", 7), ("dst_en", 1), ("dst", 5), ("return_new", 1)])
N_ALUS = N_H + N_W + N_D + (N_M - 1)
VLIW = Layout([("alu", ALU_INSTR.width, N_ALUS), ("stateful", STATEFUL_INSTR.width, 2)])

# ALU order in a VLIW row: H0-H15, W0-W15, D0-D7, M1-M7
ALU_TARGETS = (
    [("h", i) for i in range(N_H)]
    + [("w", i) for i in range(N_W)]
    + [("d", i) for i in range(N_D)]
    + [("m", i) for i in range(1, N_M)]
)
WIDTH = {"h": 16, "w": 32, "d": 64, "m": 32}

# Vector and sideband layouts, lowest bits first
HV = Layout([("h", 16, N_H), ("w", 32, N_W), ("d", 64, N_D), ("m", 32, N_M)])
MAINT = Layout(
    [
        ("inject_double", 1),
        ("inject_single", 1),
        ("data", 32),
        ("addr", 15),
        ("alu", 1),
        ("stage", 3),
        ("op", 2),
    ]
)
EGRESS_DESC = Layout(
    [
        ("credit_spent", 1),
        ("header_cell1", 13),
        ("header_len", 9),
        ("slot", 7),
        ("out_port", 2),
    ]
)
DESC = Layout(
    [
        ("in_port", 2),
        ("length", 14),
        ("header_cells", 2),
        ("payload_cells", 6),
        ("payload_head", 13),
    ]
)
SIDE = Layout(
    [
        ("maint", MAINT.width),
        ("written", N_CONTAINERS),
        ("extracted", N_CONTAINERS),
        ("reason", 5),
        ("drop", 1),
        ("desc", DESC.width),
        ("slot", 7),
        ("bank", 1),
        ("module_id", MODULE_W),
        ("valid", 1),
        ("egress_desc", EGRESS_DESC.width),
        ("bypass", 1),
    ]
)
AHEAD = Layout([("bank", 1), ("module_id", MODULE_W), ("valid", 1), ("bypass", 1)])
ECC_EV = Layout(
    [
        ("row", 16),
        ("ram", 8),
        ("module_valid", 1),
        ("module_id", MODULE_W),
        ("double_bit", 1),
        ("single_bit", 1),
    ]
)
CFG = Layout(
    [
        ("data", 1024),
        ("inject_double", 1),
        ("inject_single", 1),
        ("index", 16),
        ("bank", 1),
        ("module_id", MODULE_W),
        ("stage", 3),
        ("res", 8),
        ("valid", 1),
        ("egress", 1),
    ]
)


# H3 hash
def splitmix64(seed):
    state = seed
    while True:
        state = (state + 0x9E3779B97F4A7C15) & mask(64)
        z = state
        z = ((z ^ (z >> 30)) * 0xBF58476D1CE4E5B9) & mask(64)
        z = ((z ^ (z >> 27)) * 0x94D049BB133111EB) & mask(64)
        yield z ^ (z >> 31)


def h3_rows(way):
    stream = splitmix64(H3_SEEDS[way])
    return [next(stream) & mask(HASH_W) for _ in range(LOOKUP_KEY_W)]


H3_ROWS = (h3_rows(0), h3_rows(1))


def h3_hash(way, lookup_key):
    value = 0
    rows = H3_ROWS[way]
    for bit in range(LOOKUP_KEY_W):
        if (lookup_key >> bit) & 1:
            value ^= rows[bit]
    return value


def bucket_index(way, lookup_key, segment, sizes=INGRESS_SIZES):
    """Bucket of a way, one bit wider than a bucket number, so one at or past
    the table size is out of the table. A smaller table hashes to the low
    bits of the H3 function."""
    width = sizes.hash_w + 1
    count_mask = (segment["exact_count"] - 1) & mask(width)
    hash_value = h3_hash(way, lookup_key) & mask(sizes.hash_w)
    return (segment["exact_base"] + (hash_value & count_mask)) & mask(width)


def in_range(index, base, count, width):
    """Index inside [base, base + count), computed as the hardware does."""
    return ((index - base) & mask(width)) < count


# Vector access
def word_read(hv, sel):
    """Word 0-47 of the vector (H, W, D, M), zero beyond."""
    if sel < 16:
        return hv["h"][sel]
    if sel < 32:
        return hv["w"][sel - 16]
    if sel < 40:
        return hv["d"][sel - 32]
    if sel < 48:
        return hv["m"][sel - 40]
    return 0


def wide_read(hv, sel):
    """32-bit source 0-23: W0-W15 then M0-M7, zero beyond."""
    if sel < 16:
        return hv["w"][sel]
    if sel < 24:
        return hv["m"][sel - 16]
    return 0


def predicate(hv, extract):
    a = word_read(hv, extract["pred_a"])
    b = extract["pred_const"] if extract["pred_b_const"] else word_read(hv, extract["pred_b"])
    op = extract["pred_op"]
    return int(
        {
            PRED_FALSE: False,
            PRED_EQ: a == b,
            PRED_NE: a != b,
            PRED_LT: a < b,
            PRED_GE: a >= b,
            PRED_GT: a > b,
            PRED_LE: a <= b,
            PRED_TRUE: True,
        }[op]
    )


def build_key(hv, extract, key_mask, module_id):
    """The 231-bit lookup key: masked 225-bit key with the module ID on top."""
    key = hv["h"][extract["h0_sel"]]
    key |= hv["h"][extract["h1_sel"]] << 16
    key |= wide_read(hv, extract["w0_sel"]) << 32
    key |= wide_read(hv, extract["w1_sel"]) << 64
    key |= hv["d"][extract["d0_sel"]] << 96
    key |= hv["d"][extract["d1_sel"]] << 160
    key |= predicate(hv, extract) << 224
    return (key & key_mask) | (module_id << KEY_W)


def stateful_violation(hv, segment, alu, sizes=INGRESS_SIZES):
    index = word_read(hv, segment[f"sf{alu}_container"])
    return index >= segment[f"sf{alu}_range"] or (
        segment[f"sf{alu}_offset"] + (index & mask(16)) >= sizes.stateful_words
    )


# Action engine
def operand(hv, target_class, sel, action_data):
    width = WIDTH[target_class]
    if sel & 0x40:
        return sel & 0x3F
    index = sel & 0x1F
    if sel & 0x20:
        if index < 128 // width:
            return (action_data >> (index * width)) & mask(width)
        return 0
    if target_class == "h":
        return hv["h"][index] if index < N_H else 0
    if target_class == "d":
        return hv["d"][index] if index < N_D else 0
    return wide_read(hv, index)


def alu(op, a, b, width):
    """Result and whether the container is written."""
    if op == ALU_SET:
        return a, True
    if op == ALU_ADD:
        return (a + b) & mask(width), True
    if op == ALU_SUB:
        return (a - b) & mask(width), True
    if op == ALU_AND:
        return a & b, True
    if op == ALU_OR:
        return a | b, True
    if op == ALU_XOR:
        return a ^ b, True
    if op == ALU_SHL:
        return ((a << b) & mask(width)) if b < width else 0, True
    if op == ALU_SHR:
        return (a >> b) if b < width else 0, True
    return a, False


def stateful_alu(op, old, operand, predicate):
    """New word value and whether the word is written."""
    if op == SF_ADD:
        return (old + operand) & mask(32), True
    if op == SF_SAT_ADD:
        return min(old + operand, mask(32)), True
    if op == SF_MIN:
        return min(old, operand), True
    if op == SF_MAX:
        return max(old, operand), True
    if op == SF_COND_WRITE:
        return (operand if predicate else old), True
    return old, False


# M words that an egress action leaves alone: queueing delay and buffer usage
EGRESS_READ_ONLY_M = (3, 4)


def stateful_return(hv, written, dst, value, read_only=()):
    """Return a stateful value to W0-W15 or M1-M7, except a read-only M word."""
    if dst < 16:
        hv["w"][dst] = value
        written |= 1 << (16 + dst)
    elif 17 <= dst < 24 and dst - 16 not in read_only:
        hv["m"][dst - 16] = value
    return written


def apply_action(hv, written, vliw, action_data, read_only=()):
    """Every ALU reads the vector as it arrived, then all results are written."""
    out = {name: list(values) for name, values in hv.items()}
    for slot, (target_class, index) in enumerate(ALU_TARGETS):
        instr = ALU_INSTR.unpack(vliw["alu"][slot])
        a = operand(hv, target_class, instr["a"], action_data)
        b = operand(hv, target_class, instr["b"], action_data)
        result, write = alu(instr["op"], a, b, WIDTH[target_class])
        if target_class == "m" and index in read_only:
            write = False
        if write:
            out[target_class][index] = result
            if target_class == "h":
                written |= 1 << index
            elif target_class == "w":
                written |= 1 << (16 + index)
            elif target_class == "d":
                written |= 1 << (32 + index)
    return out, written


# ECC error record of one packet
@dataclass
class EccRecord:
    single_bit: bool = False
    double_bit: bool = False
    ram: int = 0
    row: int = 0

    def merge(self, error, ram, row):
        if error is None:
            return
        if error == "double" and not self.double_bit:
            self.ram, self.row = ram, row
        elif error == "single" and not self.single_bit and not self.double_bit:
            self.ram, self.row = ram, row
        if error == "double":
            self.double_bit = True
        else:
            self.single_bit = True


@dataclass
class Row:
    value: int
    error: str | None = None


@dataclass
class Table:
    """Rows with the cycle from which each version is seen."""

    width: int
    history: dict = field(default_factory=dict)

    def write(self, index, value, cycle, error=None):
        self.history.setdefault(index, []).append((cycle, Row(value & mask(self.width), error)))

    def read(self, index, cycle):
        row = Row(0)
        for visible, version in self.history.get(index, []):
            if visible <= cycle:
                row = version
        return row


@dataclass
class Result:
    hv: dict
    side: dict
    ecc: EccRecord
    hit: str = "none"


class StageModel:
    """One stage. An egress stage takes only egress records, numbers its RAMs
    with bit 7 set, passes a bypassed packet untouched and never writes M3
    and M4."""

    def __init__(self, stage_id, sizes=INGRESS_SIZES, egress=False):
        self.stage_id = stage_id
        self.sizes = sizes
        self.egress = egress
        self.read_only = EGRESS_READ_ONLY_M if egress else ()
        self.segment_layout = segment_layout(sizes)
        self.key_extract = Table(KEY_EXTRACT.width)
        self.key_mask = Table(KEY_W)
        self.segment = Table(self.segment_layout.width)
        self.vliw = Table(VLIW.width)
        self.buckets = (Table(SLOTS * SLOT_W), Table(SLOTS * SLOT_W))
        self.stash = Table(SLOT_W)
        self.ternary = Table(TERNARY.width)
        self.action = Table(ACTION.width)
        # Stateful words: address -> (write cycle, value, error) of the last write
        self.stateful = ({}, {})

    def stateful_read(self, alu_index, address, cycle):
        """Word seen at cycle 8 of a slot arriving in the given cycle, and the
        error of the RAM copy if no younger write-back supersedes it."""
        write_cycle, value, error = self.stateful[alu_index].get(address, (-100, 0, None))
        if write_cycle > cycle:
            error = None
        return value, error

    def stateful_write(self, alu_index, address, cycle, value, error=None):
        self.stateful[alu_index][address] = (cycle + STATEFUL_WRITE_CYCLE, value, error)

    def maintenance(self, cycle, side):
        maint = MAINT.unpack(side["maint"])
        ecc = EccRecord()
        if maint["stage"] == self.stage_id:
            alu_index, address = maint["alu"], maint["addr"]
            if maint["op"] == MAINT_WRITE:
                error = "double" if maint["inject_double"] else "single" if maint["inject_single"] else None
                self.stateful_write(alu_index, address, cycle, maint["data"], error)
            elif maint["op"] == MAINT_SCRUB:
                value, error = self.stateful_read(alu_index, address, cycle)
                ecc.merge(error, RAM_STATEFUL, self.stateful_row(alu_index, address))
                if error == "single":
                    self.stateful_write(alu_index, address, cycle, value)
        return ecc

    def stateful_row(self, alu_index, address):
        return (alu_index << self.sizes.stateful_addr_w) | address

    # Configuration bus
    def cfg_write(self, cycle, res, module_id, bank, index, data, inject=None):
        """A record driven on i_cfg in the given cycle."""
        visible = cycle + WRITE_VISIBLE_AFTER
        overlay = module_id * 2 + bank
        if res == RES_KEY_EXTRACT:
            self.key_extract.write(overlay, data, visible, inject)
        elif res == RES_KEY_MASK:
            self.key_mask.write(overlay, data, visible, inject)
        elif res == RES_SEGMENT:
            self.segment.write(overlay, data, visible, inject)
        elif res == RES_VLIW:
            self.vliw.write(overlay * N_ACTIONS + index, data, visible, inject)
        elif res == RES_EXACT_BUCKET:
            self.buckets[index // self.sizes.buckets].write(index % self.sizes.buckets, data, visible, inject)
        elif res == RES_STASH:
            self.stash.write(index, data, visible)
        elif res == RES_TERNARY:
            self.ternary.write(index, data, visible)
        elif res == RES_ACTION:
            self.action.write(index, data, visible, inject)
        else:
            raise ValueError(f"resource {res:#x} is not a stage table")

    # One vector arriving in the given cycle
    def process(self, cycle, hv, side):
        side = dict(side)
        ecc = EccRecord()
        if not side["valid"]:
            if MAINT.unpack(side["maint"])["op"] != MAINT_NONE:
                ecc = self.maintenance(cycle, side)
            return Result(hv, side, ecc)
        if side["drop"] or (self.egress and side.get("bypass")):
            return Result(hv, side, ecc)

        module_id, bank = side["module_id"], side["bank"]
        overlay = module_id * 2 + bank

        def drop(reason, hit="none"):
            side["drop"] = 1
            side["reason"] = reason
            return Result(hv, side, ecc, hit)

        # Overlays, read with the ID ahead
        read_cycle = cycle + READ_CYCLE["overlay"]
        extract_row = self.key_extract.read(overlay, read_cycle)
        mask_row = self.key_mask.read(overlay, read_cycle)
        segment_row = self.segment.read(overlay, read_cycle)
        ecc.merge(extract_row.error, RAM_KEY_EXTRACT, overlay)
        ecc.merge(mask_row.error, RAM_KEY_MASK, overlay)
        ecc.merge(segment_row.error, RAM_SEGMENT, overlay)
        if ecc.double_bit:
            return drop(DROP_ECC)
        extract = KEY_EXTRACT.unpack(extract_row.value)
        segment = self.segment_layout.unpack(segment_row.value)
        key = build_key(hv, extract, mask_row.value, module_id)
        sizes = self.sizes
        stateful = [stateful_violation(hv, segment, alu_index, sizes) for alu_index in range(2)]
        addresses = [
            (segment[f"sf{k}_offset"] + word_read(hv, segment[f"sf{k}_container"])) & mask(sizes.stateful_addr_w)
            for k in range(2)
        ]
        raw_predicate = predicate(hv, extract)

        # Exact buckets
        exact_row = None
        if segment["exact_count"]:
            buckets = [bucket_index(way, key, segment, sizes) for way in range(2)]
            if any(b >= sizes.buckets for b in buckets):
                return drop(DROP_PARTITION)
            rows = []
            for way in range(2):
                row = self.buckets[way].read(buckets[way], cycle + READ_CYCLE["bucket"])
                ecc.merge(row.error, RAM_BUCKET[way], buckets[way])
                rows.append(row.value)
            if ecc.double_bit:
                return drop(DROP_ECC)
            for way in range(2):
                for slot in range(SLOTS):
                    entry = (rows[way] >> (slot * SLOT_W)) & mask(SLOT_W)
                    if exact_row is None and entry & 1 and entry >> 1 == key:
                        exact_row = way * sizes.way_rows + buckets[way] * SLOTS + slot

        # Stash, masked by the module's own range
        stash_index = None
        for index in range(sizes.stash):
            if not in_range(index, segment["stash_base"], segment["stash_count"], 5):
                continue
            entry = self.stash.read(index, cycle + READ_CYCLE["stash"]).value
            if entry & 1 and entry >> 1 == key:
                stash_index = index
                break

        # Ternary, masked the same way
        ternary_index = None
        for index in range(sizes.ternary):
            if not in_range(index, segment["ternary_base"], segment["ternary_count"], 9):
                continue
            entry = TERNARY.unpack(self.ternary.read(index, cycle + READ_CYCLE["ternary"]).value)
            if not entry["valid"] or entry["module_id"] != module_id:
                continue
            if ((key ^ entry["key"]) & entry["mask"] & mask(KEY_W)) == 0:
                ternary_index = index
                break

        # Exact, stash, ternary, then the default action
        if exact_row is not None:
            hit, action_row = "exact", exact_row
        elif stash_index is not None:
            hit, action_row = "stash", sizes.action_stash_first + stash_index
        elif ternary_index is not None:
            hit, action_row = "ternary", sizes.action_ternary_first + ternary_index
        else:
            hit, action_row = "miss", None

        if action_row is not None:
            row = self.action.read(action_row, cycle + READ_CYCLE["action"])
            ecc.merge(row.error, RAM_ACTION, action_row)
            if row.error == "double":
                return drop(DROP_ECC, hit)
            action = ACTION.unpack(row.value)
            action_index, action_data = action["index"], action["data"]
        else:
            action_index, action_data = segment["default_action"], 0

        vliw_address = overlay * N_ACTIONS + action_index
        vliw_row = self.vliw.read(vliw_address, cycle + READ_CYCLE["vliw"])
        ecc.merge(vliw_row.error, RAM_VLIW, vliw_address)
        if vliw_row.error == "double":
            return drop(DROP_ECC, hit)
        vliw = VLIW.unpack(vliw_row.value)

        # Stateful ALUs used with an out-of-range address
        instrs = [STATEFUL_INSTR.unpack(vliw["stateful"][k]) for k in range(2)]
        for alu_index in range(2):
            if instrs[alu_index]["op"] and stateful[alu_index]:
                return drop(DROP_STATEFUL_RANGE, hit)

        # Stateful words, each the result of every earlier slot
        words = []
        for alu_index, instr in enumerate(instrs):
            if not instr["op"]:
                words.append(None)
                continue
            value, error = self.stateful_read(alu_index, addresses[alu_index], cycle)
            ecc.merge(error, RAM_STATEFUL, self.stateful_row(alu_index, addresses[alu_index]))
            words.append((value, error))
        if any(word is not None and word[1] == "double" for word in words):
            return drop(DROP_ECC, hit)

        new_hv, written = apply_action(hv, side["written"], vliw, action_data, self.read_only)
        for alu_index, instr in enumerate(instrs):
            if words[alu_index] is None:
                continue
            old = words[alu_index][0]
            operand_value = operand(hv, "w", instr["operand"], action_data)
            new, write = stateful_alu(instr["op"], old, operand_value, raw_predicate)
            if write:
                self.stateful_write(alu_index, addresses[alu_index], cycle, new)
            if instr["dst_en"]:
                value = new if instr["return_new"] else old
                written = stateful_return(new_hv, written, instr["dst"], value, self.read_only)
        side["written"] = written
        return Result(new_hv, side, ecc, hit)

    def ram_number(self, ram):
        """RAM number of table ram of this stage in an ECC event."""
        return (RAM_EGRESS if self.egress else 0) | RAM_STAGE_FIRST | (self.stage_id << 3) | ram

    def ecc_event(self, result):
        """ecc_ev_t driven with the vector."""
        ecc = result.ecc
        if not (ecc.single_bit or ecc.double_bit):
            return 0
        valid = result.side["valid"]
        return ECC_EV.pack(
            single_bit=int(ecc.single_bit),
            double_bit=int(ecc.double_bit),
            module_id=result.side["module_id"] if valid else 0,
            module_valid=valid,
            ram=self.ram_number(ecc.ram),
            row=ecc.row,
        )
