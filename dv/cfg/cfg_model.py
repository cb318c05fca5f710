"""Transaction model of the configuration controller, from doc/cfg.rst and doc/registers.rst."""

from dataclasses import dataclass, field

# Opcodes
OP_WRITE = 1
OP_COMMIT = 2
OP_DROP_ON = 3
OP_DROP_OFF = 4
OP_SYNC = 5
OPCODES = (OP_WRITE, OP_COMMIT, OP_DROP_ON, OP_DROP_OFF, OP_SYNC)

# Resource codes and their row counts
RES_VLAN_MAP = 0x01
RES_VNI_MAP = 0x02
RES_PORT_DEFAULT = 0x03
RES_MODULE_ENABLE = 0x04
RES_RESERVED_PORT = 0x05
RES_POLICER = 0x06
RES_BUFFER_QUOTA = 0x07
RES_DWRR_QUANTUM = 0x08
RES_PARSE_STATE = 0x10
RES_PARSE_TRANS = 0x11
RES_KEY_EXTRACT = 0x20
RES_KEY_MASK = 0x21
RES_SEGMENT = 0x22
RES_VLIW = 0x23
RES_EXACT_BUCKET = 0x24
RES_STASH = 0x25
RES_TERNARY = 0x26
RES_ACTION = 0x27
RES_STATEFUL = 0x28
RES_DEPARSE = 0x30

RESOURCE_ROWS = {
    RES_VLAN_MAP: 4096,
    RES_VNI_MAP: 64,
    RES_PORT_DEFAULT: 4,
    RES_MODULE_ENABLE: 1,
    RES_RESERVED_PORT: 1,
    RES_POLICER: 1,
    RES_BUFFER_QUOTA: 1,
    RES_DWRR_QUANTUM: 4,
    RES_PARSE_STATE: 16,
    RES_PARSE_TRANS: 32,
    RES_KEY_EXTRACT: 1,
    RES_KEY_MASK: 1,
    RES_SEGMENT: 1,
    RES_VLIW: 16,
    RES_EXACT_BUCKET: 2048,
    RES_STASH: 16,
    RES_TERNARY: 256,
    RES_ACTION: 8464,
    RES_STATEFUL: 65536,
    RES_DEPARSE: 1,
}

# Egress resources under the egress select (header bit 48)
EGRESS_RESOURCE_ROWS = {
    RES_MODULE_ENABLE: 1,
    RES_PARSE_STATE: 16,
    RES_PARSE_TRANS: 32,
    RES_KEY_EXTRACT: 1,
    RES_KEY_MASK: 1,
    RES_SEGMENT: 1,
    RES_VLIW: 16,
    RES_EXACT_BUCKET: 512,
    RES_STASH: 16,
    RES_TERNARY: 64,
    RES_ACTION: 2128,
    RES_STATEFUL: 16384,
    RES_DEPARSE: 1,
}
STAGE_RESOURCES = range(RES_KEY_EXTRACT, RES_STATEFUL + 1)
N_EGRESS_STAGES = 4
EGRESS_STATEFUL_WORDS = 8192

N_MODULES = 33
MAX_WORDS = 16

# Sequencing delays (doc/cfg.rst, Timing)
PIPE_DRAIN = 105
WRITE_TO_FLIP = 3
COUNTER_READ_LAG = 3

# Malformed record causes
ERR_BAD_OPCODE = 1
ERR_RESERVED_BITS = 2
ERR_BAD_MODULE = 3
ERR_BAD_RESOURCE = 4
ERR_BAD_LENGTH = 5
ERR_BAD_INDEX = 6
ERR_EARLY_LAST = 7
ERR_MISSING_LAST = 8
ERR_START_IN_RECORD = 9
ERR_MISSING_START = 10
ERR_EGRESS_STAGE = 11
ERR_BANK_BUSY = 12

# Bank hold limit (doc/egress_pipeline.rst, Banks, commit and drop mode)
BANK_HOLD_LIMIT_RESET = 4096

# Maintenance slot opcode
MAINT_WRITE = 1

MASK64 = (1 << 64) - 1


@dataclass
class Header:
    opcode: int = OP_WRITE
    res: int = 0
    stage: int = 0
    module: int = 0
    bank: int = 0
    index: int = 0
    length: int = 0
    reserved: int = 0  # OR-ed into the reserved bit positions as given
    egress: int = 0

    def pack(self) -> int:
        word = (self.opcode & 0xF) << 60
        word |= (self.egress & 1) << 48
        word |= (self.res & 0xFF) << 52
        word |= (self.stage & 0x7) << 45
        word |= (self.module & 0x3F) << 39
        word |= (self.bank & 1) << 38
        word |= (self.index & 0xFFFF) << 16
        word |= self.length & 0x1F
        return word | self.reserved

    @staticmethod
    def unpack(word: int) -> "Header":
        return Header(
            opcode=(word >> 60) & 0xF,
            res=(word >> 52) & 0xFF,
            stage=(word >> 45) & 0x7,
            module=(word >> 39) & 0x3F,
            bank=(word >> 38) & 1,
            index=(word >> 16) & 0xFFFF,
            length=word & 0x1F,
            reserved=word & RESERVED_MASK,
            egress=(word >> 48) & 1,
        )


RESERVED_MASK = (0x7 << 49) | (0x3F << 32) | (0x7FF << 5)


def resource_rows(header: "Header") -> dict:
    return EGRESS_RESOURCE_ROWS if header.egress else RESOURCE_ROWS


def header_error(word: int) -> int:
    """Cause of a malformed header word, 0 if its fields are valid."""
    header = Header.unpack(word)
    write = header.opcode == OP_WRITE
    if header.opcode not in OPCODES:
        return ERR_BAD_OPCODE
    if word & RESERVED_MASK:
        return ERR_RESERVED_BITS
    if header.module >= N_MODULES:
        return ERR_BAD_MODULE
    rows = resource_rows(header)
    if write and header.res not in rows:
        return ERR_BAD_RESOURCE
    if header.length > MAX_WORDS or (not write and header.length != 0):
        return ERR_BAD_LENGTH
    if write and header.index >= rows[header.res]:
        return ERR_BAD_INDEX
    return 0


def egress_stage_error(word: int) -> bool:
    """Cause 11, checked after the framing of the header word."""
    header = Header.unpack(word)
    return (header.opcode == OP_WRITE and bool(header.egress) and header.res in STAGE_RESOURCES
            and header.stage >= N_EGRESS_STAGES)


@dataclass
class Record:
    header_word: int
    words: list[int] = field(default_factory=list)

    @property
    def header(self) -> Header:
        return Header.unpack(self.header_word)

    @property
    def data(self) -> int:
        value = 0
        for position, word in enumerate(self.words):
            value |= word << (64 * position)
        return value


class DecoderModel:
    """Frames stream words into records and malformed-record reports."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.state = "discard"
        self.header_word = 0
        self.words: list[int] = []
        self.length = 0

    def _open(self, word: int, last: bool, out: list):
        cause = header_error(word)
        header = Header.unpack(word)
        if cause:
            out.append(("error", cause, word))
            self.state = "discard"
        elif header.length == 0 and not last:
            out.append(("error", ERR_MISSING_LAST, word))
            self.state = "discard"
        elif header.length != 0 and last:
            out.append(("error", ERR_EARLY_LAST, word))
            self.state = "discard"
        elif egress_stage_error(word):
            out.append(("error", ERR_EGRESS_STAGE, word))
            self.state = "discard"
        elif header.length == 0:
            out.append(("record", Record(word, [])))
            self.state = "header"
        else:
            self.header_word = word
            self.words = []
            self.length = header.length
            self.state = "data"

    def feed(self, word: int, start: bool, last: bool) -> list:
        out: list = []
        if start:
            if self.state == "data":
                out.append(("error", ERR_START_IN_RECORD, self.header_word))
            self._open(word, last, out)
        elif self.state == "header":
            out.append(("error", ERR_MISSING_START, word))
            self.state = "discard"
        elif self.state == "data":
            self.words.append(word)
            if len(self.words) == self.length:
                if last:
                    out.append(("record", Record(self.header_word, self.words)))
                    self.state = "header"
                else:
                    out.append(("error", ERR_MISSING_LAST, self.header_word))
                    self.state = "discard"
            elif last:
                out.append(("error", ERR_EARLY_LAST, self.header_word))
                self.state = "discard"
        return out


@dataclass
class Injection:
    armed: bool = False
    res: int = 0
    stage: int = 0
    single: bool = False
    double: bool = False
    egress: bool = False

    def word(self) -> int:
        return (
            (self.res & 0xFF)
            | (self.stage & 7) << 8
            | int(self.egress) << 11
            | int(self.single) << 16
            | int(self.double) << 17
            | int(self.armed) << 31
        )

    @staticmethod
    def from_word(word: int) -> "Injection":
        return Injection(
            armed=bool(word >> 31 & 1),
            res=word & 0xFF,
            stage=word >> 8 & 7,
            single=bool(word >> 16 & 1),
            double=bool(word >> 17 & 1),
            egress=bool(word >> 11 & 1),
        )


class SequencerModel:
    """Applies records in order and lists what each output must show."""

    def __init__(self):
        self.cfg_writes: list[dict] = []
        self.maint_writes: list[dict] = []
        self.egress_maint_writes: list[dict] = []
        self.bank_flips: list[tuple[int, int]] = []
        self.drop_changes: list[tuple[int, int]] = []
        self.active_bank = [0] * N_MODULES
        self.drop_mode = [0] * N_MODULES
        self.sync_count = 0
        self.commits = 0
        self.injection = Injection()

    def _inject(self, header: Header) -> tuple[int, int]:
        inj = self.injection
        if inj.armed and header.res == inj.res and header.stage == inj.stage and header.egress == inj.egress:
            inj.armed = False
            return int(inj.single and not inj.double), int(inj.double)
        return 0, 0

    def apply(self, record: Record):
        header = record.header
        if header.opcode == OP_WRITE:
            single, double = self._inject(header)
            if header.res == RES_STATEFUL and header.egress:
                self.egress_maint_writes.append(
                    dict(
                        op=MAINT_WRITE,
                        stage=header.stage,
                        alu=header.index >> 13 & 1,
                        addr=header.index & 0x1FFF,
                        data=record.data & 0xFFFFFFFF,
                        inject_single=single,
                        inject_double=double,
                    )
                )
            elif header.res == RES_STATEFUL:
                self.maint_writes.append(
                    dict(
                        op=MAINT_WRITE,
                        stage=header.stage,
                        alu=header.index >> 15,
                        addr=header.index & 0x7FFF,
                        data=record.data & 0xFFFFFFFF,
                        inject_single=single,
                        inject_double=double,
                    )
                )
            else:
                self.cfg_writes.append(
                    dict(
                        egress=header.egress,
                        res=header.res,
                        stage=header.stage,
                        module=header.module,
                        bank=header.bank,
                        index=header.index,
                        inject_single=single,
                        inject_double=double,
                        data=record.data,
                    )
                )
        elif header.opcode == OP_COMMIT:
            self.active_bank[header.module] ^= 1
            self.bank_flips.append((header.module, self.active_bank[header.module]))
            self.commits += 1
        elif header.opcode in (OP_DROP_ON, OP_DROP_OFF):
            value = int(header.opcode == OP_DROP_ON)
            if self.drop_mode[header.module] != value:
                self.drop_changes.append((header.module, value))
            self.drop_mode[header.module] = value
        elif header.opcode == OP_SYNC:
            self.sync_count += 1


# Counter indices (doc/registers.rst, Counters)
CTR_RX_PACKETS = 0
CTR_RX_BYTES = 1
CTR_TX_PACKETS = 2
CTR_TX_BYTES = 3
N_COUNTERS = 27
INGRESS_REASONS = range(1, 12)
PIPE_REASONS = range(12, 18)
ECC_REASON = 15
# The ingress drop port also carries ECC drops of the ingress tables
INGRESS_PORT_REASONS = (*INGRESS_REASONS, ECC_REASON)
EGRESS_REASONS = (3, 12, 13, 14, 15, 16)


def drop_index(reason: int) -> int:
    return 3 + reason


def egress_drop_index(reason: int) -> int:
    return 21 + EGRESS_REASONS.index(reason)


class CounterModel:
    """64-bit counters with the cycle of every increment."""

    def __init__(self):
        self.history: dict[tuple[int, int], list[tuple[int, int]]] = {}
        self.preset: dict[tuple[int, int], int] = {}

    def add(self, cycle: int, module: int, index: int, amount: int):
        self.history.setdefault((module, index), []).append((cycle, amount))

    def rx(self, cycle, module, length):
        if module < N_MODULES:
            self.add(cycle, module, CTR_RX_PACKETS, 1)
            self.add(cycle, module, CTR_RX_BYTES, length)

    def tx(self, cycle, module, length):
        if module < N_MODULES:
            self.add(cycle, module, CTR_TX_PACKETS, 1)
            self.add(cycle, module, CTR_TX_BYTES, length)

    def drop(self, cycle, module, reason, reasons):
        if module < N_MODULES and reason in reasons:
            self.add(cycle, module, drop_index(reason), 1)

    def egress_drop(self, cycle, module, reason):
        if module < N_MODULES and reason in EGRESS_REASONS:
            self.add(cycle, module, egress_drop_index(reason), 1)

    def value(self, module: int, index: int, last_cycle: int | None = None) -> int:
        total = self.preset.get((module, index), 0)
        for cycle, amount in self.history.get((module, index), []):
            if last_cycle is None or cycle <= last_cycle:
                total += amount
        return total & MASK64


def counter_address(module: int, index: int, high: bool = False) -> int:
    return 0x1000 + module * 0x100 + index * 8 + (4 if high else 0)


# Register map (doc/registers.rst)
REG_ID = 0x000
REG_VERSION = 0x004
REG_CONTROL = 0x008
REG_STATUS = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_COMMIT_DONE_LO = 0x018
REG_COMMIT_DONE_HI = 0x01C
REG_ECC_DOUBLE_LO = 0x020
REG_ECC_DOUBLE_HI = 0x024
REG_ECC_CORRECTED = 0x028
REG_ECC_LOG = 0x02C
REG_ERR_INJECT = 0x030
REG_MGMT_ERROR_COUNT = 0x034
REG_MGMT_ERROR_HEADER_LO = 0x038
REG_MGMT_ERROR_HEADER_HI = 0x03C
REG_MGMT_ERROR_CAUSE = 0x040
REG_SYNC_COUNT = 0x044
REG_BUFFER_FREE = 0x048
REG_BUFFER_RESERVED = 0x04C
REG_BUFFER_HELD = 0x050
REG_ACTIVE_BANK_LO = 0x054
REG_ACTIVE_BANK_HI = 0x058
REG_DROP_MODE_LO = 0x05C
REG_DROP_MODE_HI = 0x060
REG_COMMIT_PENDING_LO = 0x064
REG_COMMIT_PENDING_HI = 0x068
REG_BANK_HOLD_LIMIT = 0x06C

IRQ_COMMIT_DONE = 1 << 0
IRQ_ECC_DOUBLE = 1 << 1
IRQ_ECC_CORRECTED = 1 << 2
IRQ_MGMT_ERROR = 1 << 3
IRQ_SYNC = 1 << 4
IRQ_SCRUB_PASS = 1 << 5
IRQ_ALL = 0x3F

STATUS_INIT_DONE = 1 << 0
STATUS_BUSY = 1 << 1
CONTROL_MGMT_PAUSE = 1 << 0

# Scrubber registers, classes in pass order and rows per class
REG_SCRUB_CONTROL = 0x080
REG_SCRUB_INTERVAL = 0x084
REG_SCRUB_SELECT = 0x088
REG_SCRUB_ROW_LIMIT = 0x08C
REG_SCRUB_STATUS = 0x090
REG_SCRUB_PASS_COUNT = 0x094
REG_SCRUB_PASS_CYCLES = 0x098
REG_SCRUB_LAST = 0x09C
REG_SCRUB_CORRECTED = 0x100
REG_SCRUB_UNCORRECTABLE = 0x140
REG_SCRUB_EGRESS_SELECT = 0x0A0
REG_SCRUB_EGRESS_CORRECTED = 0x180
REG_SCRUB_EGRESS_UNCORRECTABLE = 0x1C0
SCRUB_EGRESS_SELECT_RESET = 0x000F03FE
SCRUB_STATUS_EGRESS = 1 << 23
SCRUB_INTERVAL_RESET = 0x40
SCRUB_INTERVAL_MIN = 16
SCRUB_SELECT_RESET = 0x00FF03FF
SCRUB_STATUS_ACTIVE = 1 << 0
SCRUB_STATUS_OWNER = 1 << 1
(SCRUB_VLAN_MAP, SCRUB_PARSER, SCRUB_DEPARSER, SCRUB_KEY_EXTRACT, SCRUB_KEY_MASK, SCRUB_SEGMENT, SCRUB_VLIW,
 SCRUB_BUCKET, SCRUB_ACTION, SCRUB_STATEFUL) = range(10)
N_SCRUB_CLASSES = 10
SCRUB_STAGE_CLASSES = range(SCRUB_KEY_EXTRACT, N_SCRUB_CLASSES)
SCRUB_CLASS_ROWS = [4096, 66, 66, 66, 66, 66, 1056, 2048, 8464, 65536]
N_STAGES = 8
STATEFUL_WORDS = 32768
MAINT_SCRUB = 2
ACTION_STASH_FIRST = 8192
ACTION_TERNARY_FIRST = 8208
OPERATOR_MODULE = 32

# Egress walk (doc/egress_pipeline.rst, ECC, scrubbing and init). A test
# names an egress stage s as stage key s + EGRESS_STAGE_KEY.
EGRESS_SCRUB_CLASSES = range(1, N_SCRUB_CLASSES)
EGRESS_SCRUB_CLASS_ROWS = [0, 66, 66, 66, 66, 66, 1056, 512, 2128, 16384]
EGRESS_STAGE_KEY = 8
EGRESS_ACTION_STASH_FIRST = 2048
EGRESS_ACTION_TERNARY_FIRST = 2064
RAM_EGRESS = 0x80


def scrub_walk(class_select=(1 << N_SCRUB_CLASSES) - 1, stage_select=0xFF, row_limit=0xFFFF):
    """(class, stage, row) of every row read in one pass, in order."""
    walk = []
    for ram_class in range(N_SCRUB_CLASSES):
        if not class_select >> ram_class & 1:
            continue
        stages = range(N_STAGES) if ram_class in SCRUB_STAGE_CLASSES else [0]
        for stage in stages:
            if ram_class in SCRUB_STAGE_CLASSES and not stage_select >> stage & 1:
                continue
            if ram_class == SCRUB_STATEFUL:
                words = min(STATEFUL_WORDS, row_limit + 1)
                rows = [alu * STATEFUL_WORDS + word for alu in range(2) for word in range(words)]
            else:
                rows = range(min(SCRUB_CLASS_ROWS[ram_class], row_limit + 1))
            walk += [(ram_class, stage, row) for row in rows]
    return walk


def egress_scrub_walk(class_select=0x3FE, stage_select=0xF, row_limit=0xFFFF):
    """(class, stage key, row) of every egress row read in one pass, in order, after the ingress walk."""
    walk = []
    for ram_class in EGRESS_SCRUB_CLASSES:
        if not class_select >> ram_class & 1:
            continue
        stages = range(N_EGRESS_STAGES) if ram_class in SCRUB_STAGE_CLASSES else [0]
        for stage in stages:
            if ram_class in SCRUB_STAGE_CLASSES and not stage_select >> stage & 1:
                continue
            if ram_class == SCRUB_STATEFUL:
                words = min(EGRESS_STATEFUL_WORDS, row_limit + 1)
                rows = [alu * EGRESS_STATEFUL_WORDS + word for alu in range(2) for word in range(words)]
            else:
                rows = range(min(EGRESS_SCRUB_CLASS_ROWS[ram_class], row_limit + 1))
            walk += [(ram_class, stage + EGRESS_STAGE_KEY, row) for row in rows]
    return walk


def scrub_owner_from_row(ram_class, row):
    """Owner of a row that names its module, None for a partitioned class."""
    if ram_class == SCRUB_VLAN_MAP:
        return OPERATOR_MODULE
    if ram_class == SCRUB_VLIW:
        return row >> 5
    if ram_class in (SCRUB_BUCKET, SCRUB_ACTION, SCRUB_STATEFUL):
        return None
    return row >> 1


def segment_holds(ram_class, row, segment: dict) -> bool:
    """A segment entry (field names of the stage row layout) holds a row of a partitioned class."""
    def within(index, base, count):
        return base <= index < base + count

    if ram_class == SCRUB_BUCKET:
        return within(row % 1024, segment["exact_base"], segment["exact_count"])
    if ram_class == SCRUB_ACTION:
        if row < ACTION_STASH_FIRST:
            return within((row >> 2) % 1024, segment["exact_base"], segment["exact_count"])
        if row < ACTION_TERNARY_FIRST:
            return within(row - ACTION_STASH_FIRST, segment["stash_base"], segment["stash_count"])
        return within(row - ACTION_TERNARY_FIRST, segment["ternary_base"], segment["ternary_count"])
    alu, word = divmod(row, STATEFUL_WORDS)
    return within(word, segment[f"sf{alu}_offset"], segment[f"sf{alu}_range"])


def egress_segment_holds(ram_class, row, segment: dict) -> bool:
    """An egress segment entry holds a row of a partitioned egress class."""
    def within(index, base, count):
        return base <= index < base + count

    if ram_class == SCRUB_BUCKET:
        return within(row % 256, segment["exact_base"], segment["exact_count"])
    if ram_class == SCRUB_ACTION:
        if row < EGRESS_ACTION_STASH_FIRST:
            return within((row >> 2) % 256, segment["exact_base"], segment["exact_count"])
        if row < EGRESS_ACTION_TERNARY_FIRST:
            return within(row - EGRESS_ACTION_STASH_FIRST, segment["stash_base"], segment["stash_count"])
        return within(row - EGRESS_ACTION_TERNARY_FIRST, segment["ternary_base"], segment["ternary_count"])
    alu, word = divmod(row, EGRESS_STATEFUL_WORDS)
    return within(word, segment[f"sf{alu}_offset"], segment[f"sf{alu}_range"])


def scrub_last_word(ram_class, stage, row, module, double, egress=False) -> int:
    return (row | ram_class << 16 | stage << 20 | module << 23 | int(double) << 29 | int(egress) << 30
            | 1 << 31)


ID_VALUE = 0x4D4E5352
VERSION_VALUE = 0x00010000

# name, offset, access, reset value, writable bits
REGISTERS = [
    ("ID", REG_ID, "RO", ID_VALUE, 0),
    ("VERSION", REG_VERSION, "RO", VERSION_VALUE, 0),
    ("CONTROL", REG_CONTROL, "RW", 0, CONTROL_MGMT_PAUSE),
    ("STATUS", REG_STATUS, "RO", None, 0),
    ("IRQ_STATUS", REG_IRQ_STATUS, "W1C", 0, IRQ_ALL),
    ("IRQ_ENABLE", REG_IRQ_ENABLE, "RW", 0, IRQ_ALL),
    ("COMMIT_DONE_LO", REG_COMMIT_DONE_LO, "W1C", 0, 0xFFFFFFFF),
    ("COMMIT_DONE_HI", REG_COMMIT_DONE_HI, "W1C", 0, 0x1),
    ("ECC_DOUBLE_LO", REG_ECC_DOUBLE_LO, "W1C", 0, 0xFFFFFFFF),
    ("ECC_DOUBLE_HI", REG_ECC_DOUBLE_HI, "W1C", 0, 0x1),
    ("ECC_CORRECTED", REG_ECC_CORRECTED, "RO", 0, 0),
    ("ECC_LOG", REG_ECC_LOG, "RO", 0, 0),
    ("ERR_INJECT", REG_ERR_INJECT, "RW", 0, 0x80030FFF),
    ("MGMT_ERROR_COUNT", REG_MGMT_ERROR_COUNT, "RO", 0, 0),
    ("MGMT_ERROR_HEADER_LO", REG_MGMT_ERROR_HEADER_LO, "RO", 0, 0),
    ("MGMT_ERROR_HEADER_HI", REG_MGMT_ERROR_HEADER_HI, "RO", 0, 0),
    ("MGMT_ERROR_CAUSE", REG_MGMT_ERROR_CAUSE, "RO", 0, 0),
    ("SYNC_COUNT", REG_SYNC_COUNT, "RO", 0, 0),
    ("BUFFER_FREE", REG_BUFFER_FREE, "RO", None, 0),
    ("BUFFER_RESERVED", REG_BUFFER_RESERVED, "RO", None, 0),
    ("BUFFER_HELD", REG_BUFFER_HELD, "RO", None, 0),
    ("ACTIVE_BANK_LO", REG_ACTIVE_BANK_LO, "RO", 0, 0),
    ("ACTIVE_BANK_HI", REG_ACTIVE_BANK_HI, "RO", 0, 0),
    ("DROP_MODE_LO", REG_DROP_MODE_LO, "RO", 0, 0),
    ("DROP_MODE_HI", REG_DROP_MODE_HI, "RO", 0, 0),
    ("COMMIT_PENDING_LO", REG_COMMIT_PENDING_LO, "RO", 0, 0),
    ("COMMIT_PENDING_HI", REG_COMMIT_PENDING_HI, "RO", 0, 0),
    ("BANK_HOLD_LIMIT", REG_BANK_HOLD_LIMIT, "RW", BANK_HOLD_LIMIT_RESET, 0xFFFFF),
    ("SCRUB_CONTROL", REG_SCRUB_CONTROL, "RW", 0, 0x1),
    ("SCRUB_INTERVAL", REG_SCRUB_INTERVAL, "RW", SCRUB_INTERVAL_RESET, 0xFFFF),
    ("SCRUB_SELECT", REG_SCRUB_SELECT, "RW", SCRUB_SELECT_RESET, SCRUB_SELECT_RESET),
    ("SCRUB_ROW_LIMIT", REG_SCRUB_ROW_LIMIT, "RW", 0xFFFF, 0xFFFF),
    ("SCRUB_STATUS", REG_SCRUB_STATUS, "RO", 0, 0),
    ("SCRUB_PASS_COUNT", REG_SCRUB_PASS_COUNT, "RO", 0, 0),
    ("SCRUB_PASS_CYCLES", REG_SCRUB_PASS_CYCLES, "RO", 0, 0),
    ("SCRUB_LAST", REG_SCRUB_LAST, "RO", 0, 0),
    ("SCRUB_EGRESS_SELECT", REG_SCRUB_EGRESS_SELECT, "RW", SCRUB_EGRESS_SELECT_RESET, SCRUB_EGRESS_SELECT_RESET),
]

# Scrubber counters per RAM class, read-only and zero after reset
SCRUB_COUNTERS = [REG_SCRUB_CORRECTED + 4 * c for c in range(N_SCRUB_CLASSES)] + [
    REG_SCRUB_UNCORRECTABLE + 4 * c for c in range(N_SCRUB_CLASSES)
] + [REG_SCRUB_EGRESS_CORRECTED + 4 * c for c in EGRESS_SCRUB_CLASSES] + [
    REG_SCRUB_EGRESS_UNCORRECTABLE + 4 * c for c in EGRESS_SCRUB_CLASSES
]


def ecc_log_word(ram: int, row: int, module: int, module_valid: int) -> int:
    return (row & 0xFFFF) | (ram & 0xFF) << 16 | (module & 0x3F) << 24 | module_valid << 30 | 1 << 31


def is_counter_address(address: int) -> bool:
    if address < 0x1000:
        return False
    module = (address - 0x1000) >> 8
    index = (address & 0xFF) >> 3
    return module < N_MODULES and index < N_COUNTERS


def is_mapped(address: int) -> bool:
    word = address & ~3
    return (is_counter_address(word) or any(offset == word for _, offset, *_ in REGISTERS)
            or word in SCRUB_COUNTERS)
