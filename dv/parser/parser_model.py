"""Transaction-level model of the parser, from doc/parser.rst and doc/rows/parser.rst."""

from dataclasses import dataclass, field

from dv.parser import mns_types as t
from dv.parser.parse_program import N_STATES, N_TRANSITIONS, decode_state_row, decode_transition_row

WINDOW_BYTES = 256
N_STEPS = 8


class ProgramStore:
    """Overlay contents per (module, bank), as rows. The init sweep leaves zero rows.

    egress is the unit's mode. A record whose egress bit differs is not
    taken, and write returns False for it.
    """

    def __init__(self, egress=False):
        self.egress = bool(egress)
        self.rows = {}

    def write(self, resource, module, bank, index, row, egress=None):
        if egress is not None and bool(egress) != self.egress:
            return False
        states, transitions = self.rows.setdefault((module, bank), ([0] * N_STATES, [0] * N_TRANSITIONS))
        if resource == t.RES_PARSE_STATE:
            states[index] = row
        elif resource == t.RES_PARSE_TRANS:
            transitions[index] = row
        else:
            raise ValueError(f"resource {resource:#x} is not the parser's")
        return True

    def clear(self):
        self.rows = {}

    def program(self, module, bank):
        states, transitions = self.rows.get((module, bank), ([0] * N_STATES, [0] * N_TRANSITIONS))
        return [decode_state_row(r) for r in states], [decode_transition_row(r) for r in transitions]


@dataclass
class ParseResult:
    error: bool
    why: str
    containers: dict = field(default_factory=dict)  # container -> (offset, value)
    headers: list = field(default_factory=list)  # (start, length, kind) per parse step


def _ternary(value, reference, mask):
    return (value ^ reference) & mask == 0


def parse(window, window_len, states, transitions):
    """Walk the program over a 256-byte window whose first window_len bytes
    may be read, min(frame length, 256) at ingress."""
    window = bytes(window).ljust(WINDOW_BYTES, b"\0")[:WINDOW_BYTES]
    limit = min(window_len, WINDOW_BYTES)
    state, start = 0, 0
    containers = {}
    headers = []
    for step in range(N_STEPS):
        row = states[state]
        if start >= WINDOW_BYTES:
            return ParseResult(True, f"step {step} starts at byte {start}")

        lookahead = 0
        if row["lookahead_enable"]:
            pos = start + row["lookahead_offset"]
            if pos + 2 > limit:
                return ParseResult(True, f"step {step} lookahead at {pos} past limit {limit}")
            lookahead = (window[pos] << 8) | window[pos + 1]

        header_len = row["len_add"]
        if row["len_field"]:
            pos = start + row["len_offset"]
            if pos >= limit:
                return ParseResult(True, f"step {step} length field at {pos} past limit {limit}")
            value = (window[pos] & row["len_mask"]) >> row["len_shr"]
            header_len += value << row["len_shl"]
        if start + header_len > limit:
            return ParseResult(True, f"step {step} header {start}+{header_len} past limit {limit}")

        moves = []
        for extract in row["extracts"]:
            if not extract["enable"] or extract["container"] >= t.N_CONTAINERS:
                continue
            pos = start + extract["offset"]
            width = t.container_bytes(extract["container"])
            if pos + width > limit:
                return ParseResult(True, f"step {step} extraction at {pos} past limit {limit}")
            moves.append((extract["container"], pos, int.from_bytes(window[pos : pos + width], "big")))

        chosen = None
        for transition in transitions:
            if (
                transition["valid"]
                and _ternary(state, transition["state_value"], transition["state_mask"])
                and _ternary(lookahead, transition["lookahead_value"], transition["lookahead_mask"])
            ):
                chosen = transition
                break
        if chosen is None:
            return ParseResult(True, f"step {step} state {state} lookahead {lookahead:#06x} has no transition")

        headers.append((start, header_len, row["kind"]))
        for container, pos, value in moves:
            containers[container] = (pos, value)
        if chosen["accept"]:
            return ParseResult(False, f"accepted at step {step}", containers, headers)
        state = chosen["next_state"]
        start += header_len
    return ParseResult(True, "no accept within eight headers")


def window_length(packet):
    """The window length input, min(frame length, 256) unless the packet names one."""
    return packet.get("window_len", min(packet["length"], WINDOW_BYTES))


def expected_outputs(store, packet, egress=False):
    """Expected vector, sideband fields and parse record of one valid packet.

    packet holds module, bank, length, port, window and optionally
    window_len and ecc_double. At egress it also holds out_port, meta
    (bridged, delay, usage) and may hold bypass or entry_drop with
    entry_reason. Returns (hv dict, side fields dict, record dict,
    ParseResult or None).
    """
    hv = {"h": [0] * t.N_H, "w": [0] * t.N_W, "d": [0] * t.N_D, "m": [0] * t.N_M}
    port = packet["out_port"] if egress else packet["port"]
    hv["m"][0] = (packet["length"] << t.M0_LEN_LSB) | (port << t.M0_PORT_LSB) | (packet["module"] << t.M0_MODULE_LSB)
    if egress:
        meta = packet["meta"]
        hv["m"][t.M_BRIDGED] = meta["bridged"]
        hv["m"][t.M_DELAY] = meta["delay"]
        hv["m"][t.M_USAGE] = meta["usage"] & ((1 << t.USAGE_BITS) - 1)
    record = {
        "offset": [0] * t.N_CONTAINERS,
        "header_valid": 0,
        "header_start": [0] * N_STEPS,
        "header_len": [0] * N_STEPS,
        "header_kind": [0] * N_STEPS,
    }
    side = {"drop": 0, "reason": t.DROP_NONE, "extracted": 0, "written": 0}

    # Dropped at the egress launch or bypassed: no walk and an all-zero record
    if packet.get("entry_drop"):
        side.update(drop=1, reason=packet["entry_reason"])
        return hv, side, record, None
    if packet.get("bypass"):
        return hv, side, record, None

    if packet.get("ecc_double"):
        side.update(drop=1, reason=t.DROP_ECC)
        return hv, side, record, None

    states, transitions = store.program(packet["module"], packet["bank"])
    result = parse(packet["window"], window_length(packet), states, transitions)
    if result.error:
        side.update(drop=1, reason=t.DROP_PARSE_ERROR)
        return hv, side, record, result

    for container, (pos, value) in result.containers.items():
        side["extracted"] |= 1 << container
        record["offset"][container] = pos
        if container < t.FIRST_W:
            hv["h"][container] = value
        elif container < t.FIRST_D:
            hv["w"][container - t.FIRST_W] = value
        else:
            hv["d"][container - t.FIRST_D] = value
    for step, (start, header_len, kind) in enumerate(result.headers):
        record["header_valid"] |= 1 << step
        record["header_start"][step] = start
        record["header_len"][step] = header_len
        record["header_kind"][step] = kind
    return hv, side, record, result
