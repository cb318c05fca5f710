"""Transaction-level model of the NIC build"""

from bisect import bisect_left
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

from . import constants as c
from .admission import (
    ADMIT_FULL,
    ADMIT_OK,
    ADMIT_QUOTA,
    AdmissionAmbiguous,
    NEVER,
    RANK_HEADER0,
    RANK_PAYLOAD,
    RELEASE_BOUND,
    BufferModel,
    BufferPacket,
    Change,
    short_request_cells,
)
from .config import ConfigState
from .deparser import deparse
from .egress_pass import commit_done_cycle, egress_pass, held_record
from .ingress import Policers, classify, early_checks
from .parser import program, program_ecc_double, walk
from .records import CAUSE_BANK_BUSY, MalformedRecord, RecordDecoder, read_image
from .stage import Vector, run_stage

# Spacing of frames given without cycles, long enough for every count to settle
IDLE_SPACING = 4 * RELEASE_BOUND
BUFFER_REASONS = {ADMIT_QUOTA: c.DROP_BUFFER_QUOTA, ADMIT_FULL: c.DROP_BUFFER_FULL}
# Checks after the fourth, which a long frame passes its second word with
LATE_REASONS = (c.DROP_MAC_ERROR, c.DROP_RUNT, c.DROP_OVERSIZE)


@dataclass
class Outcome:
    """What the block does with one frame."""

    sequence: int
    module: int
    reason: int | None
    packet: bytes | None = None
    length: int = 0
    bank: int = 0
    port: int = 0
    trace: list = field(default_factory=list)
    buffer: BufferPacket | None = None
    stateful: list = field(default_factory=list)
    # Drop reasons still possible while the buffer's answer is open
    choices: set | None = None
    token: object = None
    # Egress side. These are class defaults and not fields, so that building an outcome costs no more than before
    bridged = 0
    header_length = 0
    ingress_launch = 0
    count_fall = None
    egress = None

    @property
    def dropped(self) -> bool:
        return self.reason is not None

    @property
    def sent(self) -> bytes | None:
        """Bytes expected on the output, after the egress pass once the packet is launched."""
        return self.packet if self.egress is None else self.egress.packet

    @property
    def undecided(self) -> bool:
        return self.choices is not None


@dataclass
class LongStart:
    """A long frame from its request at the second word until its end."""

    classification: object
    module: int
    reason: int | None
    request: int
    answers: list = field(default_factory=list)
    token: object = None
    words: int = 0
    take_words: list = field(default_factory=list)
    taken: int = 0

    @property
    def granted(self) -> bool:
        return ADMIT_OK in self.answers


@dataclass
class Launch:
    """One egress launch as the testbench sees it between mns_egress and the egress parser."""

    module: int
    cycle: int
    output: int = 0
    delay: int | None = None
    usage: int | None = None
    credit_spent: bool | None = None
    window: bytes | None = None
    # Credit bit of the issue as seen at the launch, checked against the model's prediction
    credit_seen: bool | None = None


def payload_words(length: int, words: int) -> list:
    """Words of a long frame that write a payload cell: every second one from word 3, and the last one sent."""
    sent = [
        word
        for word in range(2, words)
        if (word + 1) * c.WORD_BYTES <= c.MAX_STREAM_BYTES or (word == words - 1 and length <= c.MAX_STREAM_BYTES)
    ]
    return [word for position, word in enumerate(sent) if position % 2 == 1 or word == sent[-1]]


class BlockModel:
    """Predicts drops, egress packets and counters from the configuration image and the frames."""

    def __init__(self, credits_unlimited: bool = False, instant_egress: bool = False, outputs: int = 1):
        """instant_egress: the host takes every packet as soon as it is enqueued.

        outputs is 4 for the switch build, which has no credits, takes the
        output port from M1 and makes the admission requests of four ports
        one at a time.
        """
        self.outputs = outputs
        self.credits_unlimited = credits_unlimited or instant_egress or outputs > 1
        self.instant_egress = instant_egress
        self.reset()

    def reset(self):
        self.config = ConfigState()
        self.decoder = RecordDecoder()
        self.policers = Policers()
        self.counters = [[0] * c.N_ALL_COUNTERS for _ in range(c.N_MODULES)]
        self.expected = [deque() for _ in range(c.N_MODULES)]
        self.queued = [0] * c.N_MODULES
        self.credit_log = [[] for _ in range(c.N_MODULES)]
        self.credit_totals = [[] for _ in range(c.N_MODULES)]
        self.buffer = BufferModel(self.config.quota_cells, self.config.quota_alpha, self.credit_cycle)
        self.outcomes = []
        self.unresolved = [[] for _ in range(c.N_MODULES)]
        self.clock = 0
        self.ecc_double_modules = set()
        self.ecc_log = None
        self.stateful_log = []
        self.last_request = -NEVER
        self.egress_stateful_log = []
        self.bank_hold_limit = c.BANK_HOLD_LIMIT_RESET
        self.discarding = [[] for _ in range(self.outputs)]

    # Configuration, doc/interface.rst "Management records"
    def push_word(self, word: int, start: bool, last: bool):
        record = self.decoder.push(word, start, last)
        if record is not None:
            self.apply(record)
        return record

    def apply(self, record):
        self.config.apply(record)
        for module in self.config.policer_writes:
            self.policers.load(module, self.config.policer[module])
        self.config.policer_writes.clear()

    def load_words(self, words):
        for word, start, last in words:
            self.push_word(word, start, last)

    def load_image(self, path: str | Path):
        self.load_words(read_image(path))

    def apply_records(self, records):
        for record in records:
            for word, start, last in record.words():
                self.push_word(word, start, last)

    def arm_injection(
        self, resource: int, stage: int = 0, single: bool = False, double: bool = False, egress: bool = False
    ):
        self.config.arm_injection(resource, stage, single, double, egress)

    @property
    def mgmt_errors(self):
        return self.decoder.errors

    # Credits, doc/egress.rst "Credits"
    def credit(self, module: int, count: int, cycle: int):
        if module < c.N_MODULES:
            total = (self.credit_log[module][-1][1] if self.credit_log[module] else 0) + count
            self.credit_log[module].append((cycle, total))
            self.credit_totals[module].append(total)

    def credit_cycle(self, packet: BufferPacket):
        if self.credits_unlimited or packet.credit_free:
            return 0
        entry = bisect_left(self.credit_totals[packet.module], packet.queue_position - packet.position_slack + 1)
        if entry < len(self.credit_log[packet.module]):
            return self.credit_log[packet.module][entry][0] + 1
        return NEVER

    def count(self, module: int, index: int, amount: int = 1):
        self.counters[module][index] = (self.counters[module][index] + amount) % (1 << 64)

    def drop(self, outcome: Outcome, module: int, reason: int):
        outcome.module, outcome.reason = module, reason
        self.count(module, 3 + reason)
        return outcome

    # Frames that never started: doc/ingress.rst "Frame boundaries"
    def stray_run(self):
        self.count(c.OPERATOR_MODULE, 3 + c.DROP_MAC_ERROR)

    def frame_beats(self, length: int, beats):
        count = max(1, -(-length // c.WORD_BYTES))
        if beats is None:
            self.clock += IDLE_SPACING
            beats = list(range(self.clock, self.clock + count))
            self.clock = beats[-1]
        if len(beats) != count:
            raise ValueError(f"a frame of {length} bytes has {count} beats, not {len(beats)}")
        return beats

    def start_long(self, frame: bytes, mac_error: bool = False, beats=(), cut: bool = False, port: int = 0) -> LongStart:
        """The admission request of a long frame at its second word, ahead of the frame's end.

        beats holds the cycles of the words known so far, at least two. The
        switch build calls this and advance_long as the words reach the
        ingress, so that requests of all ports are judged in the order the
        block makes them. receive then finishes the frame with started.
        """
        frame = bytes(frame)
        if len(frame) <= c.WINDOW_BYTES or len(beats) < 2:
            raise ValueError(f"a frame of {len(frame)} bytes with {len(beats)} words makes no long request")
        classification = classify(frame, self.config, port)
        if classification.ecc_double:
            self.ecc_report(c.RES_VLAN_MAP, classification.vlan_id, None)
        module, reason = early_checks(frame, mac_error or cut, classification, self.config)
        start = LongStart(classification, module, reason, beats[1] + c.LONG_REQUEST_DELAY)
        start.words = -(-len(frame) // c.WORD_BYTES)
        start.take_words = payload_words(len(frame), start.words)

        # Checks 1 to 4 at the second word, then the request
        if reason is None or reason in LATE_REASONS:
            start.request = self.request_cycle(start.request)
            self.buffer.settle(start.request)
            start.answers = self.buffer.choices(module, c.LONG_RESERVE_CELLS, start.request)
        if len(start.answers) > 1 and ADMIT_OK in start.answers:
            start.token = self.buffer.open_token(module, c.LONG_RESERVE_CELLS)
        if start.granted:
            self.buffer.add(Change(start.request, start.request, module, reserved=c.LONG_RESERVE_CELLS, token=start.token))
        self.advance_long(start, beats)
        return start

    def request_cycle(self, cycle: int) -> int:
        """Cycle of an admission request, doc/ingress.rst "Several ports".

        The switch build's ingress makes one request per cycle. A long request
        that falls in the cycle of an earlier request of another port is made
        in the next cycle. A short request never meets one, because the long
        request of the word before it comes at least a cycle earlier.
        """
        if self.outputs > 1 and cycle == self.last_request:
            cycle = self.last_request + 1
        self.last_request = max(self.last_request, cycle)
        return cycle

    def advance_long(self, start: LongStart, beats, final: bool = False):
        """Payload cells of a granted long frame, written as its words reach the ingress.

        The last word waits for the end, because the word that cuts a frame
        takes its place.
        """
        if not start.granted:
            return
        limit = len(beats) if final else min(len(beats), start.words - 1)
        while start.taken < len(start.take_words) and start.take_words[start.taken] < limit:
            cycle = beats[start.take_words[start.taken]] + c.SHORT_REQUEST_DELAY + 1
            self.buffer.take(cycle, RANK_PAYLOAD, start.token)
            self.buffer.add(Change(cycle, cycle, start.module, reserved=-1, held=1, token=start.token))
            start.taken += 1

    def receive(
        self,
        frame: bytes,
        mac_error: bool = False,
        beats=None,
        cut: bool = False,
        port: int = 0,
        started: LongStart | None = None,
    ) -> Outcome:
        """One frame on a receive port, with the accept cycle of each 128-byte beat.

        On the switch build a beat is a word of the port stage, and its cycle is
        the one in which the NIC port would have accepted it, one cycle before
        the word reaches the ingress. started is the frame's long request
        made earlier by start_long.
        """
        frame = bytes(frame)
        beats = self.frame_beats(len(frame), beats)
        self.clock = max(self.clock, beats[-1])
        last = beats[-1]
        outcome = Outcome(len(self.outcomes), c.OPERATOR_MODULE, None, length=len(frame))
        self.outcomes.append(outcome)
        long_frame = len(frame) > c.WINDOW_BYTES

        # Classification, and the long request at the second word unless made earlier
        if started is not None:
            module, reason = early_checks(frame, mac_error or cut, started.classification, self.config)
            module = started.module
            if started.reason is not None and started.reason not in LATE_REASONS:
                reason = started.reason
        elif long_frame:
            started = self.start_long(frame, mac_error, beats, cut, port)
            module, reason = started.module, started.reason
        else:
            classification = classify(frame, self.config, port)
            if classification.ecc_double:
                self.ecc_report(c.RES_VLAN_MAP, classification.vlan_id, None)
            module, reason = early_checks(frame, mac_error or cut, classification, self.config)
        outcome.module = module
        self.count(module, c.COUNTER_RX_PACKETS)
        self.count(module, c.COUNTER_RX_BYTES, min(len(frame), c.RX_BYTES_SATURATION))
        answers = list(started.answers) if long_frame else []

        # Policers, doc/ingress.rst "Policers"
        check_cycle = last + c.SHORT_REQUEST_DELAY
        if reason is None:
            reason = self.policers.check(module, check_cycle, len(frame))

        # Buffer admission of a short frame at its end
        if not long_frame and reason is None:
            self.request_cycle(check_cycle)
            self.buffer.settle(check_cycle)
            answers = self.buffer.choices(module, short_request_cells(len(frame)), check_cycle)

        # An open answer is followed as a grant, with its changes kept apart until the block shows it
        token = None
        if len(answers) > 1 and ADMIT_OK in answers:
            if long_frame:
                token = started.token
            else:
                token = self.buffer.open_token(module, short_request_cells(len(frame)))
            outcome.token = token
            if reason is None:
                outcome.choices = {BUFFER_REASONS[answer] for answer in answers if answer != ADMIT_OK}
            answers = [ADMIT_OK]
        elif len(answers) > 1:
            if reason is None:
                outcome.choices = {BUFFER_REASONS[answer] for answer in answers}
                return self.hold_open(outcome)
            answers = [ADMIT_QUOTA]
        answer = answers[0] if answers else None
        long_answer = answer if long_frame else None
        if reason is None and answer != ADMIT_OK:
            reason = BUFFER_REASONS[answer]
        packet = BufferPacket(module, token=token)
        if token is not None:
            packet.position_slack = sum(1 for other in self.expected[module] if other.undecided)

        # Reservations and payload writes of a granted long frame
        if long_answer == ADMIT_OK:
            self.advance_long(started, beats, final=True)
            cells = min(started.taken, c.MAX_PAYLOAD_CELLS)
            end = last + c.END_REQUEST_DELAY
            if reason is None:
                self.buffer.add(
                    Change(end + 1, end + 1, module, reserved=-(c.MAX_PAYLOAD_CELLS - cells), token=token)
                )
            else:
                self.buffer.add(
                    Change(end + 1, end + 1, module, reserved=-(c.LONG_RESERVE_CELLS - cells), token=token)
                )
                self.release_chain(module, cells, end + 5, token)
            header_cells, payload = c.MAX_HEADER_CELLS, cells
        elif answer == ADMIT_OK and reason is None:
            header_cells, payload = short_request_cells(len(frame)), 0
            self.buffer.add(Change(check_cycle, check_cycle, module, reserved=header_cells, token=token))
        if reason is not None:
            outcome.choices = None
            return self.drop(outcome, module, reason)

        # Pipeline on the bank sampled at launch
        bank = self.config.active_bank[module]
        outcome.bank = bank
        outcome.ingress_launch = last + c.LAUNCH_DELAY
        ecc_log = self.ecc_log
        reason, packet_bytes = self.pipeline(frame, module, bank, outcome, port)
        if outcome.undecided and (outcome.stateful or self.ecc_log is not ecc_log):
            raise AdmissionAmbiguous(
                f"module {module}: frame {outcome.sequence} may be dropped by the buffer, and its pipeline "
                "changes stateful words or the ECC log that later packets see"
            )
        header_cycle = last + c.HEADER_OUT_DELAY + 1
        if reason is not None:
            outcome.count_fall = outcome.ingress_launch + c.INGRESS_RELEASE_DELAY
            self.buffer.add(Change(header_cycle, header_cycle, module, reserved=-header_cells, token=token))
            self.release_chain(module, payload, header_cycle + 4, token)
            if outcome.undecided:
                outcome.choices.add(reason)
                return self.hold_open(outcome)
            return self.drop(outcome, module, reason)

        # Header cells taken, spare returned, cells freed by egress reads
        header_length = len(packet_bytes) - max(0, len(frame) - c.WINDOW_BYTES)
        taken = 1 if header_length <= c.CELL_BYTES else 2
        for rank in range(taken):
            self.buffer.take(header_cycle, RANK_HEADER0 + rank, token)
        self.buffer.add(Change(header_cycle, header_cycle, module, reserved=-header_cells, held=taken, token=token))
        packet.cells = taken + payload
        packet.enqueue = header_cycle + 1
        if self.instant_egress:
            packet.transmitted = packet.enqueue
        packet.queue_position = self.queued[module]
        self.queued[module] += 1
        self.buffer.add(
            Change(NEVER, NEVER, module, held=-packet.cells, release=True, packet=packet, token=token)
        )
        outcome.packet = packet_bytes
        outcome.header_length = header_length
        outcome.buffer = packet
        self.expected[module].append(outcome)
        return outcome

    def release_chain(self, module: int, cells: int, first: int, token=None):
        for position in range(cells):
            self.buffer.add(
                Change(first + position, first + position + RELEASE_BOUND, module, held=-1, release=True, token=token)
            )

    # Packets whose admission the block has not shown yet
    def hold_open(self, outcome: Outcome) -> Outcome:
        """A drop whose reason is one of outcome.choices, known from the counters at the end."""
        if len(outcome.choices) == 1:
            reason = outcome.choices.pop()
            outcome.choices = None
            return self.drop(outcome, outcome.module, reason)
        self.unresolved[outcome.module].append(outcome)
        return outcome

    def settle_outcome(self, outcome: Outcome, delivered: bool):
        """The block showed whether an undecided packet left."""
        choices = outcome.choices
        outcome.choices = None
        if outcome.token is not None:
            self.buffer.resolve(outcome.token, delivered)
        if delivered:
            return
        queue = self.expected[outcome.module]
        position = queue.index(outcome)
        del queue[position]
        self.queued[outcome.module] -= 1
        for later in list(queue)[position:]:
            if later.buffer is not None:
                later.buffer.queue_position -= 1
                later.buffer.credit = None
        outcome.packet = None
        outcome.choices = choices
        self.hold_open(outcome)

    def open_after(self, outcome: Outcome):
        """Later packets of the module no longer wait on this one."""
        for later in self.expected[outcome.module]:
            if later.buffer is not None and later.sequence > outcome.sequence and later.buffer.position_slack:
                later.buffer.position_slack -= 1
                later.buffer.credit = None

    def undecided_count(self) -> int:
        return sum(1 for queue in self.expected for outcome in queue if outcome.undecided) + sum(
            len(queue) for queue in self.unresolved
        )

    def close_undecided(self):
        """Every undecided packet still expected was dropped, as when the buffer has emptied."""
        for queue in self.expected:
            for outcome in [outcome for outcome in queue if outcome.undecided]:
                self.open_after(outcome)
                self.settle_outcome(outcome, delivered=False)

    def resolve_drops(self, module: int, counters: dict):
        """Give each open drop of the module a reason from the drop counters read from the block.

        counters maps a drop reason to its counter value. Packets with the
        fewest choices are placed first. Those that find no room keep their
        choices, so the counter check reports the difference.
        """
        room = {reason: counters.get(reason, 0) - self.counters[module][3 + reason] for reason in counters}
        for outcome in sorted(self.unresolved[module], key=lambda outcome: len(outcome.choices)):
            reason = next((reason for reason in sorted(outcome.choices) if room.get(reason, 0) > 0), None)
            if reason is None:
                continue
            room[reason] -= 1
            self.unresolved[module].remove(outcome)
            outcome.choices = None
            self.drop(outcome, module, reason)

    def ecc_report(self, ram: int, row: int, module: int | None):
        if module is not None:
            self.ecc_double_modules.add(module)
        self.ecc_log = (ram, row, module)

    def pipeline(self, frame: bytes, module: int, bank: int, outcome: Outcome, port: int = 0):
        """Parser, eight stages and deparser. Returns (reason, packet bytes)."""
        window = frame[: c.WINDOW_BYTES].ljust(c.WINDOW_BYTES, b"\0")
        length = len(frame)

        # Parser, doc/parser.rst
        ecc_location = program_ecc_double(self.config, module, bank)
        if ecc_location is not None:
            self.ecc_report(*ecc_location, module)
            return c.DROP_ECC, None
        states, transitions = program(self.config, module, bank)
        parse = walk(window, length, states, transitions)
        outcome.trace.append(("parser", [(h.start, h.length, h.kind) for h in parse.headers], parse.drop))
        if parse.drop is not None:
            return parse.drop, None
        vector = Vector()
        for container, value in parse.containers.items():
            vector.set_container(container, value)
            vector.extracted.add(container)
        vector.m[0] = length | port << 16 | module << 24

        # Stages, doc/stage.rst
        for stage in range(c.N_STAGES):
            result = run_stage(stage, vector, module, bank, self.config)
            outcome.trace.append((f"stage {stage}", result.hit, result.action_index, result.drop))
            for update in result.stateful:
                outcome.trace.append((f"stage {stage} stateful {update.alu}", update.address, update.old, update.new))
                outcome.stateful.append(update)
                self.stateful_log.append((outcome.sequence, update))
            if result.ecc_double:
                self.ecc_report(result.ecc_ram, result.ecc_row, module)
            if result.drop is not None:
                return result.drop, None

        # Deparser, doc/deparser.rst
        if c.N_M > 7:
            outcome.bridged = vector.m[7]
        result = deparse(window, length, vector, parse, module, bank, self.config, self.outputs)
        outcome.trace.append(("deparser", result.popped, result.pushed, result.drop))
        if result.ecc_double:
            self.ecc_report(c.RES_DEPARSE, module * 2 + bank, module)
        if result.drop is not None:
            return result.drop, None
        outcome.port = result.port
        return None, result.header + frame[c.WINDOW_BYTES :]

    # Egress side
    def transmitted(
        self, module: int, cycle: int | None = None, port: int | None = None, data: bytes | None = None
    ) -> Outcome:
        """The next packet of the module, or of the module on one output, has left.

        Undecided packets ahead of the first decided one are candidates. The
        one whose bytes equal data left, and those ahead of it were dropped.
        """
        queue = self.expected[module]
        candidates = []
        for outcome in queue:
            if port is None or outcome.port == port:
                candidates.append(outcome)
                if not outcome.undecided:
                    break
        if not candidates:
            where = "" if port is None else f" on output {port}"
            raise AssertionError(f"module {module} sent a packet{where} that the model does not expect")
        # Read the bytes without the property, because this runs for every packet of a top-level test
        outcome = None
        if data is not None:
            for other in candidates:
                if (other.packet if other.egress is None else other.egress.packet) == data:
                    outcome = other
                    break
        if outcome is None:
            outcome = candidates[0] if data is None or candidates[-1].undecided else candidates[-1]
        for skipped in candidates[: candidates.index(outcome)]:
            self.open_after(skipped)
            self.settle_outcome(skipped, delivered=False)
        if outcome.undecided:
            self.open_after(outcome)
            self.settle_outcome(outcome, delivered=True)
        if cycle is not None and self.discarding[port or 0]:
            self.discard(port or 0, cycle, None if outcome.egress is None else outcome.egress.launch)
        position = queue.index(outcome)
        del queue[position]
        self.count(module, c.COUNTER_TX_PACKETS)
        self.count(module, c.COUNTER_TX_BYTES, len(outcome.packet if outcome.egress is None else outcome.egress.packet))
        if outcome.buffer is not None:
            self.buffer.transmitted(outcome.buffer, self.clock if cycle is None else cycle)
        return outcome

    def drain(self):
        """Every expected packet leaves, as after the host has taken all of them."""
        for module in range(c.N_MODULES):
            while self.expected[module]:
                self.transmitted(module)
        for output in range(self.outputs):
            self.discard(output, self.clock)

    def pending(self) -> int:
        """Packets expected to leave. Undecided packets are left out, because they may have been dropped."""
        return sum(1 for queue in self.expected for outcome in queue if not outcome.undecided)

    # Egress pass, doc/egress_pipeline.rst
    def launch(
        self,
        module: int,
        cycle: int,
        output: int = 0,
        delay: int | None = None,
        usage: int | None = None,
        credit_spent: bool | None = None,
        window: bytes | None = None,
        credit_seen: bool | None = None,
    ) -> Outcome:
        """The block launched the next packet of the module's queue on the output at egress in cycle K.

        delay and usage are M3 and M4 as observed at the launch. Without
        them the model takes an idle egress (I = K - 2) and its own usage
        bound. credit_spent is the issue's credit as the testbench gives it.
        When not given, the model predicts it from drop mode at the call,
        and credit_seen, the credit bit seen at the launch, is checked
        against that prediction. window, the observed egress window, picks
        among packets whose admission is still open. Records and launches
        must be given in the order in which the block meets them.
        """
        outcome = self.next_launched(module, output, window)
        packet = outcome.buffer
        enqueue = packet.enqueue if packet is not None else cycle - 4
        if delay is None:
            delay = cycle - 2 - enqueue
        if not 2 <= delay <= cycle - enqueue - 2:
            raise AssertionError(
                f"module {module}: launch in {cycle} shows a queueing delay of {delay}, "
                f"outside 2 to {cycle - enqueue - 2} for its enqueue in {enqueue}"
            )
        if usage is None:
            usage = self.usage_bounds(module, enqueue + delay, (0,))[1]
        elif not self.usage_allowed(module, enqueue + delay, usage):
            low, high = self.usage_bounds(module, enqueue + delay)
            raise AssertionError(f"module {module}: launch in {cycle} shows usage {usage}, outside {low} to {high}")
        # Only an issue on the NIC build outside drop mode spends a credit
        drop_mode = self.config.drop_mode[module]
        predicted = not drop_mode and self.outputs == 1
        credit_error = None
        if credit_spent is None:
            credit_spent = predicted
            if credit_seen is not None and bool(credit_seen) != predicted:
                credit_error = (
                    f"module {module}: the launch in {cycle} shows credit_spent {int(bool(credit_seen))}, "
                    f"the model predicts {int(predicted)} from drop mode {int(drop_mode)}"
                )
                credit_spent = bool(credit_seen)
        credit_spent = credit_spent and not self.credits_unlimited

        # Egress pipeline on the bank sampled at ingress
        result = egress_pass(
            self.config,
            outcome.packet,
            outcome.header_length,
            module,
            outcome.bank,
            output,
            outcome.bridged,
            delay,
            usage,
            cycle,
        )
        result.credit_spent = credit_spent
        outcome.egress = result
        outcome.count_fall = result.landing
        for update in result.stateful:
            self.egress_stateful_log.append((outcome.sequence, update))
        if result.ecc is not None:
            self.ecc_report(*result.ecc, module)
        if not credit_spent and not self.credits_unlimited:
            self.shift_credits(outcome)

        # Dropped packets are counted and discarded at their turn on the output
        if result.dropped:
            self.count(module, c.EGRESS_DROP_COUNTER[result.reason])
            self.expected[module].remove(outcome)
            self.discarding[output].append(outcome)
            if credit_spent:
                self.give_back(module, result.landing)

        # Raise a mispredicted credit only once the block's credit has been followed
        if credit_error is not None:
            raise AssertionError(credit_error)
        return outcome

    def run_launches(self, launches) -> list:
        """Launches in the block's order, from a list or a generator that the testbench feeds."""
        return [
            self.launch(
                launch.module,
                launch.cycle,
                launch.output,
                launch.delay,
                launch.usage,
                launch.credit_spent,
                launch.window,
                launch.credit_seen,
            )
            for launch in launches
        ]

    def next_launched(self, module: int, output: int, window: bytes | None) -> Outcome:
        """The n-th launch of a module on an output is that queue's n-th packet."""
        candidates = []
        for outcome in self.expected[module]:
            if outcome.egress is None and (self.outputs == 1 or outcome.port == output):
                candidates.append(outcome)
                if not outcome.undecided:
                    break
        if not candidates:
            raise AssertionError(f"module {module} launched a packet on output {output} that the model does not expect")
        chosen = candidates[0]
        if window is not None:
            for outcome in candidates:
                expected_window = outcome.packet[: min(outcome.header_length, c.WINDOW_BYTES)]
                if bytes(window[: len(expected_window)]) == expected_window:
                    chosen = outcome
                    break
        for skipped in candidates[: candidates.index(chosen)]:
            self.open_after(skipped)
            self.settle_outcome(skipped, delivered=False)
        if chosen.undecided:
            self.open_after(chosen)
            self.settle_outcome(chosen, delivered=True)
        return chosen

    def usage_allowed(self, module: int, issue: int, usage: int) -> bool:
        """Within the bounds of the issue cycle itself, or else of one cycle either side."""
        low, high = self.usage_bounds(module, issue, (0,))
        if low <= usage <= high:
            return True
        low, high = self.usage_bounds(module, issue)
        return low <= usage <= high

    def usage_tallied(self, module: int, issue: int, offsets=(-1, 0, 1)) -> bool:
        """The bound of usage_bounds comes from the buffer counts and not only from the static quota."""
        return self.buffer.usage_reaches(module, issue + min(offsets) - 0.5)

    def usage_bounds(self, module: int, issue: int, offsets=(-1, 0, 1)):
        """Fewest and most cells of the module that the buffer model allows at the start of the issue cycle.

        Counts are folded up to two cycles before the latest request. A
        module with no open packet is tallied from its folded history for
        up to FOLD_HISTORY_CYCLES behind that. Past the history, or behind
        the fold for a module with an open packet, only the static quota
        bounds the usage.
        """
        cutoffs = [issue + offset - 0.5 for offset in offsets]
        if not self.buffer.usage_reaches(module, min(cutoffs)):
            return 0, self.config.quota_cells[module]
        if not any(token.module == module for token in self.buffer.tokens):
            readings = [self.buffer.usage_at(module, cutoff, optimistic) for cutoff in cutoffs for optimistic in (False, True)]
            return max(0, min(readings)), max(readings)
        tallies = [
            self.buffer.tally(issue + offset - 0.5, optimistic)
            for offset in offsets
            for optimistic in (False, True)
        ]
        readings = [
            self.buffer.seen_by(module, tally, with_pending).usage
            for tally in tallies
            for with_pending in (False, True)
        ]
        return max(0, min(readings)), max(readings)

    def shift_credits(self, outcome: Outcome):
        """A packet issued in drop mode spent no credit, so the later packets of its queue need one fewer."""
        packet = outcome.buffer
        if packet is None:
            return
        packet.credit_free = True
        for later in self.expected[outcome.module]:
            if later.buffer is not None and later.sequence > outcome.sequence:
                later.buffer.queue_position -= 1
                later.buffer.credit = None

    def give_back(self, module: int, cycle: int):
        """A credit returned at landing, placed among the host's returns by cycle."""
        log = self.credit_log[module]
        position = len(log)
        while position and log[position - 1][0] > cycle:
            position -= 1
        before = log[position - 1][1] if position else 0
        log.insert(position, (cycle, before + 1))
        for later in range(position + 1, len(log)):
            log[later] = (log[later][0], log[later][1] + 1)
        self.credit_totals[module] = [total for _, total in log]
        for outcome in self.expected[module]:
            if outcome.buffer is not None:
                outcome.buffer.credit = None

    def discard(self, output: int, cycle: int, before: int | None = None):
        """Dropped packets ahead of a packet that left have been passed by the join, which frees their cells.

        The join takes an output's slots in launch order, so only the packets
        launched before the one that left (before) are behind it. A dropped
        packet launched later keeps its cells until its own turn.
        """
        passed = [outcome for outcome in self.discarding[output] if before is None or outcome.egress.launch < before]
        for outcome in passed:
            if outcome.buffer is not None:
                self.buffer.transmitted(outcome.buffer, cycle)
        self.discarding[output] = [outcome for outcome in self.discarding[output] if outcome not in passed]

    def counted(self, module: int, bank: int):
        """Outcomes that the bank count of the module ever held: launched at ingress and not refused by the buffer."""
        for outcome in self.outcomes:
            if outcome.module == module and outcome.bank == bank and outcome.ingress_launch:
                if outcome.reason not in (c.DROP_BUFFER_QUOTA, c.DROP_BUFFER_FULL):
                    yield outcome

    def egress_bank_counts(self, module: int, cycle: int):
        """Packets of each bank counted in cycle. Packets whose admission is open are left out."""
        counts = []
        for bank in range(2):
            count = 0
            for outcome in self.counted(module, bank):
                if outcome.undecided:
                    continue
                if outcome.ingress_launch <= cycle and (outcome.count_fall is None or outcome.count_fall > cycle):
                    count += 1
            counts.append(count)
        return counts

    def bank_empty_event(self, module: int, bank: int):
        """Cycle X of the event that empties the bank's count, -inf if it never counted, None if not known yet."""
        last = -NEVER
        for outcome in self.counted(module, bank):
            if outcome.undecided or outcome.count_fall is None:
                return None
            last = max(last, outcome.count_fall)
        return last

    def commit_done(self, module: int, flip: int, old_bank: int | None = None):
        """Cycle of commit done for a flip in cycle flip, or None while an old-bank packet has not left.

        old_bank is the bank active before the flip, the inactive one now
        unless given.
        """
        bank = 1 - self.config.active_bank[module] if old_bank is None else old_bank
        event = self.bank_empty_event(module, bank)
        if event is None:
            return None
        return commit_done_cycle(flip, event if event > -NEVER else None)

    def apply_held(self, record, waiting_from: int, met: float | None):
        """A record held for a bank, applied if issued and logged with cause 12 if refused.

        waiting_from is the first cycle in which only the hold kept it back,
        and met the cycle of the commit done or the empty counts it waited
        for (commit_done, counts_zero), or None if they never came.
        """
        decision, cycle = held_record(waiting_from, met, self.bank_hold_limit)
        if decision == "issued":
            self.apply(record)
        else:
            self.decoder.errors.append(MalformedRecord(CAUSE_BANK_BUSY, record.header()))
        return decision, cycle

    def counts_zero(self, module: int):
        """First cycle in which both of the module's counts are seen as zero, or None if not known yet."""
        events = [self.bank_empty_event(module, bank) for bank in range(2)]
        if None in events:
            return None
        return max(events) + c.COUNT_ZERO_SEEN
