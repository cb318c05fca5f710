"""Egress match-action pass"""

from dataclasses import dataclass, field

from . import constants as c
from .config import ConfigState
from .deparser import deparse
from .parser import program, program_ecc_double, walk
from .stage import Vector, run_egress_stage

PASSED = "passed through"
PROCESSED = "processed"
DROPPED = "dropped"
USAGE_BITS = 0x3FFF
LENGTH_BITS = 0x3FFF


@dataclass
class EgressResult:
    """What the egress pipeline does with one launched packet."""

    launch: int
    output: int
    bank: int
    treatment: str
    reason: int | None = None
    window_length: int = 0
    header: bytes = b""
    packet: bytes | None = None
    enqueued_length: int = 0
    metadata: tuple = ()
    credit_spent: bool = True
    trace: list = field(default_factory=list)
    stateful: list = field(default_factory=list)
    ecc: tuple | None = None

    @property
    def dropped(self) -> bool:
        return self.reason is not None

    @property
    def landing(self) -> int:
        return self.launch + c.EGRESS_LANDING_LATENCY

    @property
    def landed_length(self) -> int:
        """Bytes sent on the output. A dropped packet takes the output time of its enqueued length."""
        if self.packet is None:
            return self.enqueued_length
        return len(self.packet)

    @property
    def correction(self) -> int:
        """Deficit correction at landing, landed minus enqueued length, zero for a drop."""
        return self.landed_length - self.enqueued_length


def window_of(packet: bytes, header_length: int):
    """Egress window and its length, min(header_len, 256), with the bytes past it zero."""
    length = min(header_length, c.WINDOW_BYTES)
    return packet[:length].ljust(c.WINDOW_BYTES, b"\0"), length


def metadata_words(length: int, output: int, module: int, bridged: int, delay: int, usage: int):
    """M0, M2, M3 and M4 of the egress vector."""
    m0 = (length & LENGTH_BITS) | output << 16 | module << 24
    return m0, bridged & 0xFFFFFFFF, delay & 0xFFFFFFFF, usage & USAGE_BITS


def egress_pass(
    config: ConfigState,
    packet: bytes,
    header_length: int,
    module: int,
    bank: int,
    output: int,
    bridged: int,
    delay: int,
    usage: int,
    launch: int,
) -> EgressResult:
    """doc/egress_pipeline.rst "Launch" and "Egress parser, stages and deparser", for one packet.

    packet is the enqueued packet and header_length its enqueued header
    length. Drop mode and the egress enable are read from config as they
    stand, which the caller keeps at the launch cycle.
    """
    window, window_length = window_of(packet, header_length)
    result = EgressResult(launch, output, bank, PROCESSED, window_length=window_length, enqueued_length=len(packet))
    result.metadata = metadata_words(len(packet), output, module, bridged, delay, usage)

    # Treatment in the launch cycle, drop mode first
    if config.drop_mode[module]:
        result.treatment, result.reason = DROPPED, c.DROP_MODULE_RELOAD
        return result
    if not config.egress.enable.get((module, bank), 0):
        result.treatment = PASSED
        result.header = bytes(window[:window_length])
        result.packet = packet
        return result

    # Parser
    location = program_ecc_double(config, module, bank, egress=True)
    if location is not None:
        result.reason, result.ecc = c.DROP_ECC, location
        return result
    states, transitions = program(config, module, bank, egress=True)
    parse = walk(window, window_length, states, transitions)
    result.trace.append(("egress parser", [(h.start, h.length, h.kind) for h in parse.headers], parse.drop))
    if parse.drop is not None:
        result.reason = parse.drop
        return result
    vector = Vector()
    for container, value in parse.containers.items():
        vector.set_container(container, value)
        vector.extracted.add(container)
    for word, value in zip((0, 2, 3, 4), result.metadata):
        if word < c.N_M:
            vector.m[word] = value

    # Stages
    for stage in range(c.N_EGRESS_STAGES):
        stage_result = run_egress_stage(stage, vector, module, bank, config)
        result.trace.append((f"egress stage {stage}", stage_result.hit, stage_result.action_index, stage_result.drop))
        result.stateful.extend(stage_result.stateful)
        if stage_result.ecc_double:
            result.ecc = (stage_result.ecc_ram, stage_result.ecc_row)
        if stage_result.drop is not None:
            result.reason = stage_result.drop
            return result

    # Deparser, with the enqueued length for pushed length fields
    deparsed = deparse(window, len(packet), vector, parse, module, bank, config, 1, window_length, egress=True)
    result.trace.append(("egress deparser", deparsed.popped, deparsed.pushed, deparsed.drop))
    if deparsed.ecc_double:
        result.ecc = (c.RES_DEPARSE | c.EGRESS_RAM_FLAG, module * 2 + bank)
    if deparsed.drop is not None:
        result.reason = deparsed.drop
        return result
    result.header = deparsed.header
    result.packet = deparsed.header + packet[window_length:]
    return result


# doc/egress_pipeline.rst "Banks, commit and drop mode"
def commit_done_cycle(flip: int, last_event: float | None) -> float:
    """D = max(F + PIPE_DRAIN, X + 2), where X is the event that empties the old bank's count."""
    if last_event is None:
        return flip + c.PIPE_DRAIN
    return max(flip + c.PIPE_DRAIN, last_event + c.COUNT_ZERO_SEEN)


def held_record(waiting_from: int, met: float | None, limit: int = c.BANK_HOLD_LIMIT_RESET):
    """("issued" or "refused", cycle) of a held record.

    waiting_from is w, the first cycle in which only the hold keeps the
    record back, and met the first cycle in which its condition holds, or
    None when it never does. A condition met in cycle m releases the record
    in m, the last cycle before it is refused, and the record goes in m + 1.
    """
    if met is not None and met <= waiting_from + limit:
        return "issued", max(waiting_from, met + 1)
    return "refused", waiting_from + limit
