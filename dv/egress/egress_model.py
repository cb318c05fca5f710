"""Transaction-level model of the egress scheduler and launch, written from doc/egress.rst."""

from collections import deque
from dataclasses import dataclass, field

N_QUEUES = 33
OPERATOR_MODULE = 32
CELL_BYTES = 256
WINDOW_BYTES = 256
QUANTUM_RESET = 2048
CREDIT_MAX = 0xFFFF
LANDING_SLOTS = 128
ISSUE_FIFO_DEPTH = 4
CYCLE_MASK = (1 << 32) - 1


@dataclass
class Packet:
    """One enqueued packet and the cells that hold it."""

    module: int
    output: int
    header: bytes
    payload: bytes
    bank: int = 0
    bridged: int = 0
    header_cells: list = field(default_factory=list)
    payload_cells: list = field(default_factory=list)
    header_cell1: int = 0
    payload_head: int = 0
    serial: int = 0
    enq_cycle: int = 0

    @property
    def length(self) -> int:
        return len(self.header) + len(self.payload)

    @property
    def window_length(self) -> int:
        return min(len(self.header), WINDOW_BYTES)

    def cells(self) -> list:
        return list(self.header_cells) + list(self.payload_cells)


@dataclass
class Issue:
    """A packet as its output issued it."""

    packet: Packet
    cycle: int
    usage: int
    credit_spent: bool
    slot: int


def payload_cell_count(payload_bytes: int) -> int:
    return (payload_bytes + CELL_BYTES - 1) // CELL_BYTES


class Dwrr:
    """Deficit round robin of one output with a signed deficit."""

    def __init__(self, n_queues: int = N_QUEUES):
        self.n_queues = n_queues
        self.quantum = [QUANTUM_RESET] * n_queues
        self.deficit = [0] * n_queues
        self.current = 0

    def next_eligible(self, eligible) -> int | None:
        for step in range(1, self.n_queues + 1):
            queue = (self.current + step) % self.n_queues
            if eligible[queue]:
                return queue
        return None

    def decide(self, eligible, head_length):
        """Return the queue served by this decision, or None."""
        current = self.current
        if eligible[current] and self.deficit[current] >= head_length[current]:
            self.deficit[current] -= head_length[current]
            return current
        # A current queue out of the running keeps a debt but not a credit
        if not eligible[current] and self.deficit[current] > 0:
            self.deficit[current] = 0
        queue = self.next_eligible(eligible)
        if queue is None:
            return None
        self.current = queue
        total = self.deficit[queue] + self.quantum[queue]
        if total >= head_length[queue]:
            self.deficit[queue] = total - head_length[queue]
            return queue
        self.deficit[queue] = total
        return None


class EgressModel:
    """Queues, credits, landing slots and DWRR of every output, replayed cycle by cycle.

    The testbench calls decide_cycle() for every cycle with the outputs that
    could decide in it, then end_cycle() with what arrived in that cycle.
    """

    def __init__(self, n_outputs: int, use_credits: bool):
        self.n_outputs = n_outputs
        self.use_credits = use_credits
        self.output_slots = LANDING_SLOTS // n_outputs
        self.queues = [[deque() for _ in range(N_QUEUES)] for _ in range(n_outputs)]
        self.arriving = deque()
        self.credits = [0] * N_QUEUES
        self.drop_mode = [False] * N_QUEUES
        self.dwrr = [Dwrr() for _ in range(n_outputs)]
        self.quantum_writes = deque()
        self.free_slots = [self.output_slots] * n_outputs
        self.ring = [0] * n_outputs
        self.issued = [deque() for _ in range(n_outputs)]
        self.debt_refills = 0

    # Inputs
    def enqueue(self, packet: Packet, cycle: int) -> None:
        """A descriptor on i_enq_valid in cycle, schedulable from cycle + 2."""
        packet.enq_cycle = cycle
        self.arriving.append((cycle + 2, packet))

    def set_quantum(self, output: int, module: int, quantum: int, cycle: int) -> None:
        self.quantum_writes.append((cycle + 2, output, module, quantum & 0xFFFF))

    def eligible(self, output: int) -> list:
        queues = self.queues[output]
        return [
            bool(queues[queue]) and (not self.use_credits or self.credits[queue] > 0 or self.drop_mode[queue])
            for queue in range(N_QUEUES)
        ]

    def start_cycle(self, cycle: int) -> None:
        while self.arriving and self.arriving[0][0] <= cycle:
            _, packet = self.arriving.popleft()
            queue = self.queues[packet.output][packet.module]
            dwrr = self.dwrr[packet.output]
            if not queue and dwrr.deficit[packet.module] < 0:
                self.debt_refills += 1
            queue.append(packet)
        while self.quantum_writes and self.quantum_writes[0][0] <= cycle:
            _, output, module, quantum = self.quantum_writes.popleft()
            self.dwrr[output].quantum[module] = quantum

    def decide(self, output: int, cycle: int, usage) -> Issue | None:
        """One decision of the output in cycle, with the module usage of that cycle."""
        assert self.free_slots[output] > 0, f"output {output} decided in cycle {cycle} without a free landing slot"
        queues = self.queues[output]
        heads = [queues[queue][0].length if queues[queue] else 0 for queue in range(N_QUEUES)]
        served = self.dwrr[output].decide(self.eligible(output), heads)
        if served is None:
            return None
        packet = queues[served].popleft()
        spent = self.use_credits and not self.drop_mode[served]
        if spent:
            self.credits[served] -= 1
        slot = output * self.output_slots + self.ring[output]
        self.ring[output] = (self.ring[output] + 1) % self.output_slots
        self.free_slots[output] -= 1
        issue = Issue(packet=packet, cycle=cycle, usage=usage[served], credit_spent=spent, slot=slot)
        self.issued[output].append(issue)
        return issue

    def end_cycle(self, credit_returns=(), give_backs=(), corrections=(), slot_frees=(), drop_mode=None) -> None:
        """Apply what arrived in the cycle: every count uses it from the next cycle on."""
        for module, count in credit_returns:
            if module < N_QUEUES:
                self.credits[module] += count
        for module in give_backs:
            self.credits[module] += 1
        self.credits = [min(CREDIT_MAX, credit) for credit in self.credits]
        for output, module, correction in corrections:
            self.dwrr[output].deficit[module] -= correction
        for output in slot_frees:
            self.free_slots[output] += 1
            assert self.free_slots[output] <= self.output_slots, f"output {output} freed a slot it did not hold"
        if drop_mode is not None:
            self.drop_mode = list(drop_mode)

    # Views
    def backlog(self) -> int:
        waiting = sum(len(queue) for per_output in self.queues for queue in per_output)
        return waiting + len(self.arriving)
