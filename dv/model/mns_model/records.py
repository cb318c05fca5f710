"""Management records and the configuration image"""

import os
import tempfile
from dataclasses import dataclass, field
from pathlib import Path

from . import constants as c

MAX_DATA_WORDS = 16

# Malformed record causes
CAUSE_OPCODE = 1
CAUSE_ZERO_FIELD = 2
CAUSE_MODULE = 3
CAUSE_RESOURCE = 4
CAUSE_LENGTH = 5
CAUSE_INDEX = 6
CAUSE_EARLY_LAST = 7
CAUSE_MISSING_LAST = 8
CAUSE_START_INSIDE = 9
CAUSE_NO_START = 10
CAUSE_EGRESS_STAGE = 11
CAUSE_BANK_BUSY = 12

# Bit 48 is the egress select, a zero field in release 1.0
ZERO_FIELDS_MASK = (0x7 << 49) | (0x3F << 32) | (0x7FF << 5)


@dataclass
class Record:
    opcode: int
    resource: int = 0
    stage: int = 0
    module: int = 0
    bank: int = 0
    index: int = 0
    data: list = field(default_factory=list)
    comment: str = ""
    egress: int = 0

    @property
    def length(self) -> int:
        return len(self.data)

    def header(self) -> int:
        return encode_header(
            self.opcode, self.resource, self.stage, self.module, self.bank, self.index, self.length, self.egress
        )

    def row(self) -> int:
        value = 0
        for position, word in enumerate(self.data):
            value |= word << (64 * position)
        return value

    def words(self):
        """(word, start, last) of every stream word of the record."""
        words = [self.header(), *self.data]
        return [(word, position == 0, position == len(words) - 1) for position, word in enumerate(words)]


def encode_header(opcode, resource, stage, module, bank, index, length, egress=0) -> int:
    return (
        (opcode & 0xF) << 60
        | (resource & 0xFF) << 52
        | (egress & 1) << c.EGRESS_SELECT_BIT
        | (stage & 0x7) << 45
        | (module & 0x3F) << 39
        | (bank & 1) << 38
        | (index & 0xFFFF) << 16
        | (length & 0x1F)
    )


def decode_header(word: int) -> dict:
    return {
        "opcode": (word >> 60) & 0xF,
        "resource": (word >> 52) & 0xFF,
        "egress": (word >> c.EGRESS_SELECT_BIT) & 1,
        "stage": (word >> 45) & 0x7,
        "module": (word >> 39) & 0x3F,
        "bank": (word >> 38) & 1,
        "index": (word >> 16) & 0xFFFF,
        "length": word & 0x1F,
    }


def row_words(row: int, width: int) -> list:
    """Data words that carry a row of the given width."""
    count = (width + 63) // 64
    return [(row >> (64 * position)) & ((1 << 64) - 1) for position in range(count)]


# doc/interface.rst "Configuration image"
def format_image(records, title: str = "") -> str:
    lines = [f"# {title}"] if title else []
    for record in records:
        if record.comment:
            lines.append(f"# {record.comment}")
        for word, start, last in record.words():
            lines.append(f"{'S' if start else 'D'} {word:016X}{' L' if last else ''}")
    return "\n".join(lines) + "\n"


def write_image(path, records, title: str = "") -> Path:
    return write_whole(path, format_image(records, title))


def write_whole(path, text: str) -> Path:
    """Replace a file whole: tests run side by side and may write and read the same file name."""
    path = Path(path)
    path.parent.mkdir(parents=True, exist_ok=True)
    with tempfile.NamedTemporaryFile("w", dir=path.parent, prefix=path.name + ".", delete=False) as temporary:
        temporary.write(text)
    os.replace(temporary.name, path)
    return path


def parse_image(text: str):
    """Stream words (word, start, last) of an image."""
    words = []
    for number, line in enumerate(text.splitlines(), 1):
        line = line.split("#", 1)[0].split()
        if not line:
            continue
        if line[0] not in ("S", "D") or len(line) not in (2, 3) or (len(line) == 3 and line[2] != "L"):
            raise ValueError(f"image line {number}: cannot read {' '.join(line)!r}")
        if len(line[1]) != 16:
            raise ValueError(f"image line {number}: a word has 16 hexadecimal digits")
        words.append((int(line[1], 16), line[0] == "S", len(line) == 3))
    return words


def read_image(path):
    return parse_image(Path(path).read_text())


@dataclass
class MalformedRecord:
    cause: int
    logged_word: int


class RecordDecoder:
    """doc/cfg.rst "Management records" and "Malformed records"."""

    def __init__(self):
        self.errors = []
        self.reset()

    def reset(self):
        # After reset, words are discarded silently until a start word
        self.header = None
        self.words = []
        self.expected = 0
        self.discarding = True

    def header_cause(self, word: int):
        fields = decode_header(word)
        opcode, length = fields["opcode"], fields["length"]
        if opcode not in (c.OP_WRITE, c.OP_COMMIT, c.OP_DROP_ON, c.OP_DROP_OFF, c.OP_SYNC):
            return CAUSE_OPCODE
        if word & ZERO_FIELDS_MASK:
            return CAUSE_ZERO_FIELD
        if fields["module"] > c.OPERATOR_MODULE:
            return CAUSE_MODULE
        egress = opcode == c.OP_WRITE and fields["egress"]
        depths = c.EGRESS_RESOURCE_DEPTH if egress else c.RESOURCE_DEPTH
        if opcode == c.OP_WRITE and fields["resource"] not in depths:
            return CAUSE_RESOURCE
        if length > MAX_DATA_WORDS or (opcode != c.OP_WRITE and length != 0):
            return CAUSE_LENGTH
        if opcode == c.OP_WRITE and fields["index"] >= depths[fields["resource"]]:
            return CAUSE_INDEX
        # A stateful index names the ALU in bit 15 and the word below it, bit 13 at egress
        if opcode == c.OP_WRITE and fields["resource"] == c.RES_STATEFUL:
            words = c.EGRESS_SIZES.stateful_words if egress else c.STATEFUL_WORDS
            if fields["index"] & (0x1FFF if egress else 0x7FFF) >= words:
                return CAUSE_INDEX
        if egress and fields["resource"] in c.STAGE_RESOURCES and fields["stage"] >= c.N_EGRESS_STAGES:
            return CAUSE_EGRESS_STAGE
        return None

    def push(self, word: int, start: bool, last: bool):
        """Take one stream word. Returns a finished Record or None."""
        if start:
            if self.header is not None:
                self.errors.append(MalformedRecord(CAUSE_START_INSIDE, self.header))
            self.header = None
            self.discarding = False
            cause = self.header_cause(word)
            # The framing causes are lower than the egress stage cause, so they win over it
            if cause is None or cause == CAUSE_EGRESS_STAGE:
                fields = decode_header(word)
                if fields["length"] > 0 and last:
                    cause = CAUSE_EARLY_LAST
                elif fields["length"] == 0 and not last:
                    cause = CAUSE_MISSING_LAST
            if cause is not None:
                self.errors.append(MalformedRecord(cause, word))
                self.discarding = True
                return None
            fields = decode_header(word)
            if fields["length"] == 0:
                return self.finish(word, [])
            self.header = word
            self.words = []
            self.expected = fields["length"]
            return None

        if self.discarding:
            return None
        if self.header is None:
            self.errors.append(MalformedRecord(CAUSE_NO_START, word))
            self.discarding = True
            return None
        self.words.append(word)
        final = len(self.words) == self.expected
        if last and not final:
            self.errors.append(MalformedRecord(CAUSE_EARLY_LAST, self.header))
        elif final and not last:
            self.errors.append(MalformedRecord(CAUSE_MISSING_LAST, self.header))
        else:
            if final:
                header, words = self.header, self.words
                self.header = None
                return self.finish(header, words)
            return None
        self.header = None
        self.discarding = True
        return None

    @staticmethod
    def finish(header: int, words) -> Record:
        fields = decode_header(header)
        return Record(
            opcode=fields["opcode"],
            resource=fields["resource"],
            stage=fields["stage"],
            module=fields["module"],
            bank=fields["bank"],
            index=fields["index"],
            data=list(words),
            egress=fields["egress"],
        )
