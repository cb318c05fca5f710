"""Egress queues, DWRR and credits"""

from collections import deque

from . import constants as c


class EgressScheduler:
    """One output: per-module queues, credits and DWRR, doc/egress.rst "Scheduling"."""

    def __init__(self, quantum=None, use_credits: bool = True):
        self.queues = [deque() for _ in range(c.N_MODULES)]
        self.quantum = list(quantum or [c.QUANTUM_RESET] * c.N_MODULES)
        self.deficit = [0] * c.N_MODULES
        self.credits = [0] * c.N_MODULES
        self.use_credits = use_credits
        self.current = 0
        self.drop_mode = [False] * c.N_MODULES

    def enqueue(self, module: int, length: int, packet=None):
        self.queues[module].append((length, packet))

    # doc/egress.rst "Credits": saturates, unknown queues ignored
    def post_credits(self, module: int, count: int):
        if module < c.N_MODULES:
            self.credits[module] = min(c.CREDIT_MAX, self.credits[module] + count)

    # doc/egress_pipeline.rst "Scheduler and issue": a queue in drop mode needs no credit and spends none
    def eligible(self, module: int) -> bool:
        return bool(self.queues[module]) and (
            not self.use_credits or self.credits[module] > 0 or self.drop_mode[module]
        )

    def send(self, module: int):
        length, packet = self.queues[module].popleft()
        self.deficit[module] -= length
        if self.use_credits and not self.drop_mode[module]:
            self.credits[module] -= 1
        return module, length, packet

    def land(self, module: int, correction: int):
        """Deficit correction at landing, the landed minus the enqueued length."""
        self.deficit[module] -= correction

    def decide(self):
        """One decision. Returns (module, length, packet) or None."""
        current = self.current
        if self.eligible(current) and self.deficit[current] >= self.queues[current][0][0]:
            return self.send(current)
        # A current queue that is not eligible keeps a debt and loses a positive deficit
        if not self.eligible(current) and self.deficit[current] > 0:
            self.deficit[current] = 0

        # Search from current + 1 round to the current queue itself
        for step in range(1, c.N_MODULES + 1):
            module = (current + step) % c.N_MODULES
            if not self.eligible(module):
                continue
            self.current = module
            self.deficit[module] += self.quantum[module]
            if self.deficit[module] >= self.queues[module][0][0]:
                return self.send(module)
            return None
        return None
