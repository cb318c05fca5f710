"""Scrubber walk and row owners"""

from . import constants as c
from . import layouts as lay
from .config import ECC_DOUBLE, ConfigState

# Registers, doc/registers.rst
REG_SCRUB_CONTROL = 0x0080
REG_SCRUB_INTERVAL = 0x0084
REG_SCRUB_SELECT = 0x0088
REG_SCRUB_ROW_LIMIT = 0x008C
REG_SCRUB_STATUS = 0x0090
REG_SCRUB_PASS_COUNT = 0x0094
REG_SCRUB_PASS_CYCLES = 0x0098
REG_SCRUB_LAST = 0x009C
SCRUB_ENABLE = 1 << 0
SCRUB_STATUS_ACTIVE = 1 << 0
IRQ_SCRUB_PASS = 1 << 5
INTERVAL_MIN = 16
STATEFUL_WAIT = 112


def reg_corrected(ram_class: int) -> int:
    return 0x0100 + 4 * ram_class


def reg_uncorrectable(ram_class: int) -> int:
    return 0x0140 + 4 * ram_class


# RAM classes, doc/interface.rst "ECC and scrubbing"
VLAN_MAP, PARSER, DEPARSER, KEY_EXTRACT, KEY_MASK, SEGMENT, VLIW, EXACT_BUCKET, ACTION, STATEFUL = range(10)
N_CLASSES = 10
CLASS_ROWS = (4096, 66, 66, 66, 66, 66, 1056, 2048, 8464, 65536)
STAGE_CLASSES = range(KEY_EXTRACT, STATEFUL + 1)
ALL_SELECT = 0x00FF03FF

CLASS_OF_RESOURCE = {
    c.RES_VLAN_MAP: VLAN_MAP,
    c.RES_PARSE_STATE: PARSER,
    c.RES_PARSE_TRANS: PARSER,
    c.RES_DEPARSE: DEPARSER,
    c.RES_KEY_EXTRACT: KEY_EXTRACT,
    c.RES_KEY_MASK: KEY_MASK,
    c.RES_SEGMENT: SEGMENT,
    c.RES_VLIW: VLIW,
    c.RES_EXACT_BUCKET: EXACT_BUCKET,
    c.RES_ACTION: ACTION,
    c.RES_STATEFUL: STATEFUL,
}


def select_value(classes, stages) -> int:
    value = 0
    for ram_class in classes:
        value |= 1 << ram_class
    for stage in stages:
        value |= 1 << (16 + stage)
    return value


def walk(select: int, row_limit: int):
    """(class, stage, row) of every row of one pass, in walk order."""
    for ram_class in range(N_CLASSES):
        if not (select >> ram_class) & 1:
            continue
        stages = [stage for stage in range(c.N_STAGES) if (select >> (16 + stage)) & 1]
        for stage in stages if ram_class in STAGE_CLASSES else [0]:
            if ram_class == STATEFUL:
                for alu in range(2):
                    for word in range(min(c.STATEFUL_WORDS, row_limit + 1)):
                        yield ram_class, stage, alu << 15 | word
            else:
                for row in range(min(CLASS_ROWS[ram_class], row_limit + 1)):
                    yield ram_class, stage, row


def pass_rows(select: int, row_limit: int) -> int:
    return sum(1 for _ in walk(select, row_limit))


def row_of_write(resource: int, module: int, bank: int, index: int):
    """Class and row that a configuration write lands in."""
    ram_class = CLASS_OF_RESOURCE[resource]
    if ram_class in (PARSER, DEPARSER, KEY_EXTRACT, KEY_MASK, SEGMENT):
        return ram_class, module * 2 + bank
    if ram_class == VLIW:
        return ram_class, (module * 2 + bank) * 16 + index
    return ram_class, index


def segment_holds(segment: dict, ram_class: int, row: int) -> bool:
    def within(value, base, count):
        return base <= value < base + count

    if ram_class == EXACT_BUCKET:
        return within(row % c.EXACT_BUCKETS, segment["exact_base"], segment["exact_count"])
    if ram_class == ACTION:
        if row < c.ACTION_STASH_FIRST:
            return within((row >> 2) & 0x3FF, segment["exact_base"], segment["exact_count"])
        if row < c.ACTION_TERNARY_FIRST:
            return within(row - c.ACTION_STASH_FIRST, segment["stash_base"], segment["stash_count"])
        return within(row - c.ACTION_TERNARY_FIRST, segment["ternary_base"], segment["ternary_count"])
    alu, word = row >> 15, row & 0x7FFF
    return within(word, segment[f"sf{alu}_offset"], segment[f"sf{alu}_range"])


def owner(config: ConfigState, ram_class: int, stage: int, row: int) -> int:
    """Module flagged for an error in a row, doc/interface.rst "ECC and scrubbing"."""
    if ram_class == VLAN_MAP:
        return c.OPERATOR_MODULE
    if ram_class == VLIW:
        return row // 32
    if ram_class < VLIW:
        return row // 2
    tables = config.stages[stage]
    for module in range(c.N_MODULES):
        for bank in range(2):
            if config.ecc_of(c.RES_SEGMENT, stage, (module, bank)) == ECC_DOUBLE:
                continue
            segment = lay.SEGMENT.unpack(tables.segment.get((module, bank), 0))
            if segment_holds(segment, ram_class, row):
                return module
    return c.OPERATOR_MODULE


def last_value(ram_class: int, stage: int, row: int, module: int, double: bool) -> int:
    """SCRUB_LAST of an error found in a row."""
    stage_field = stage if ram_class in STAGE_CLASSES else 0
    return 1 << 31 | int(double) << 29 | module << 23 | stage_field << 20 | ram_class << 16 | row
