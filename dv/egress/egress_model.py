"""Transaction-level model of the egress scheduler, written from doc/egress.rst."""

from collections import deque
from dataclasses import dataclass, field

N_QUEUES = 33
CELL_BYTES = 256
QUANTUM_RESET = 2048
CREDIT_MAX = 0xFFFF


@dataclass
class Packet:
    """One enqueued packet and the cells that hold it."""

    module: int
    output: int
    header: bytes
    payload: bytes
    header_cells: list = field(default_factory=list)
    payload_cells: list = field(default_factory=list)
    serial: int = 0
    enq_cycle: int = 0

    @property
    def length(self) -> int:
        return len(self.header) + len(self.payload)

    @property
    def wire(self) -> bytes:
        """Bytes sent on the output: the header, then the frame beyond the window."""
        return self.header + self.payload

    def cells(self) -> list:
        return list(self.header_cells) + list(self.payload_cells)


def payload_cell_count(payload_bytes: int) -> int:
    return (payload_bytes + CELL_BYTES - 1) // CELL_BYTES


class Dwrr:
    """Deficit round robin of one output, one decision per call of decide()."""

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
        """Return the queue served by this decision, or None.

        eligible[q] is true when queue q has a packet and, on the host output,
        a credit. head_length[q] is the output length of its head packet.
        """
        current = self.current
        if eligible[current] and self.deficit[current] >= head_length[current]:
            self.deficit[current] -= head_length[current]
            return current
        if not eligible[current]:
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
    """Queues, credits and DWRR of every output."""

    def __init__(self, n_outputs: int, use_credits: bool):
        self.n_outputs = n_outputs
        self.use_credits = use_credits
        self.queues = [[deque() for _ in range(N_QUEUES)] for _ in range(n_outputs)]
        self.credits = [0] * N_QUEUES
        self.dwrr = [Dwrr() for _ in range(n_outputs)]

    def set_quantum(self, output: int, module: int, quantum: int) -> None:
        self.dwrr[output].quantum[module] = quantum & 0xFFFF

    def enqueue(self, packet: Packet) -> None:
        self.queues[packet.output][packet.module].append(packet)

    def add_credit(self, module: int, count: int) -> None:
        if module < N_QUEUES:
            self.credits[module] = min(CREDIT_MAX, self.credits[module] + count)

    def eligible(self, output: int) -> list:
        queues = self.queues[output]
        return [
            bool(queues[queue]) and (not self.use_credits or self.credits[queue] > 0) for queue in range(N_QUEUES)
        ]

    def decide(self, output: int):
        """One scheduling decision. Returns the packet sent, or None."""
        queues = self.queues[output]
        heads = [queues[queue][0].length if queues[queue] else 0 for queue in range(N_QUEUES)]
        served = self.dwrr[output].decide(self.eligible(output), heads)
        if served is None:
            return None
        if self.use_credits:
            self.credits[served] -= 1
        return queues[served].popleft()

    def drain(self, output: int, limit: int = 1_000_000) -> list:
        """Decide until no queue is eligible, and return the packets in order."""
        order = []
        for _ in range(limit):
            if not any(self.eligible(output)):
                return order
            packet = self.decide(output)
            if packet is not None:
                order.append(packet)
        raise RuntimeError("DWRR did not drain, is a quantum zero?")
