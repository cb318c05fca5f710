"""Parse graph walk"""

from dataclasses import dataclass, field

from . import constants as c
from . import layouts as lay
from .config import ECC_DOUBLE, ConfigState

N_PARSE_STEPS = c.N_PARSE_STEPS
N_PROGRAM_STATES = c.N_PARSE_STATES
N_PROGRAM_TRANSITIONS = c.N_PARSE_TRANSITIONS
PROGRAM_ROW_STRIDE = 128
EXTRACT_FIELDS = tuple(
    (f"extract{slot}_enable", f"extract{slot}_container", f"extract{slot}_offset") for slot in range(lay.N_EXTRACTS)
)


def container_bytes(container: int) -> int:
    if container < c.FIRST_W:
        return 2
    if container < c.FIRST_D:
        return 4
    return 8


@dataclass
class ParsedHeader:
    start: int
    length: int
    kind: int


@dataclass
class ParseResult:
    drop: int | None
    containers: dict = field(default_factory=dict)
    offsets: dict = field(default_factory=dict)
    headers: list = field(default_factory=list)


def program(config: ConfigState, module: int, bank: int, egress: bool = False):
    """Unpacked rows of one program, kept until a row of it is written. Callers must not change them."""
    tables = config.egress if egress else config
    rows = tables.parse_programs.get((module, bank))
    if rows is None:
        states = [
            lay.PARSE_STATE.unpack(tables.parse_state.get((module, bank, index), 0))
            for index in range(N_PROGRAM_STATES)
        ]
        transitions = [
            lay.PARSE_TRANS.unpack(tables.parse_trans.get((module, bank, index), 0))
            for index in range(N_PROGRAM_TRANSITIONS)
        ]
        rows = tables.parse_programs[(module, bank)] = (states, transitions)
    return rows


# doc/parser.rst "ECC": state rows before transition rows, lowest index first
def program_ecc_double(config: ConfigState, module: int, bank: int, egress: bool = False):
    """RAM and row of the first program row with a double-bit error, or None. Egress RAMs have bit 7 set."""
    if not config.ecc:
        return None
    flag = c.EGRESS_RAM_FLAG if egress else 0
    keys = [(c.RES_PARSE_STATE | flag, index) for index in range(N_PROGRAM_STATES)]
    keys += [(c.RES_PARSE_TRANS | flag, index) for index in range(N_PROGRAM_TRANSITIONS)]
    for res, index in keys:
        if config.ecc_of(res, 0, (module, bank, index)) == ECC_DOUBLE:
            return res, index * PROGRAM_ROW_STRIDE + module * 2 + bank
    return None


# doc/parser.rst "The walk" and "Parse errors"
def walk(window: bytes, length: int, states, transitions) -> ParseResult:
    limit = min(length, c.WINDOW_BYTES)
    state, position = 0, 0
    headers, extractions = [], []
    error = ParseResult(c.DROP_PARSE_ERROR)

    for step in range(N_PARSE_STEPS):
        row = states[state]
        if position >= c.WINDOW_BYTES:
            return error

        # Lookahead
        lookahead = 0
        if row["lookahead_enable"]:
            offset = position + row["lookahead_offset"]
            if offset + 2 > limit:
                return error
            lookahead = window[offset] << 8 | window[offset + 1]

        # Header length
        if row["len_field"]:
            offset = position + row["len_offset"]
            if offset >= limit:
                return error
            scaled = ((window[offset] & row["len_mask"]) >> row["len_shr"]) << row["len_shl"]
            header_length = row["len_add"] + scaled
        else:
            header_length = row["len_add"]
        if position + header_length > limit:
            return error

        # Extractions of this header, higher slots later
        for enable, container_field, offset_field in EXTRACT_FIELDS:
            if not row[enable]:
                continue
            container = row[container_field]
            if container >= c.N_CONTAINERS:
                continue
            start = position + row[offset_field]
            if start + container_bytes(container) > limit:
                return error
            extractions.append((container, start))
        headers.append(ParsedHeader(position, header_length, row["kind"]))

        # Lowest matching transition
        taken = None
        for transition in transitions:
            if not transition["valid"]:
                continue
            if (state ^ transition["state_value"]) & transition["state_mask"]:
                continue
            if (lookahead ^ transition["lookahead_value"]) & transition["lookahead_mask"]:
                continue
            taken = transition
            break
        if taken is None:
            return error
        if taken["accept"]:
            break
        if step == N_PARSE_STEPS - 1:
            return error
        state = taken["next_state"]
        position += header_length

    # Extract after the walk, later extractions win
    result = ParseResult(None, headers=headers)
    for container, start in extractions:
        size = container_bytes(container)
        result.containers[container] = int.from_bytes(window[start : start + size], "big")
        result.offsets[container] = start
    return result
