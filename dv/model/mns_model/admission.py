"""Buffer admission and cell accounting"""

import math
from dataclasses import dataclass

from . import constants as c

ADMIT_OK = "ok"
ADMIT_QUOTA = "quota"
ADMIT_FULL = "full"
NEVER = math.inf

# A freed cell may wait behind the release path, at most this long
RELEASE_BOUND = 1200
# Off-by-one reading of the count timing that a decision must survive
VISIBILITY_SLACK = 1
# Cells taken from a bank in one cycle by rank
RANK_HEADER0, RANK_HEADER1, RANK_PAYLOAD = 0, 1, 2


class AdmissionAmbiguous(Exception):
    """The answer depends on timing that the specification leaves open."""


@dataclass
class Change:
    """A change of the counts, made at a cycle in [early, late]."""

    early: float
    late: float
    module: int
    reserved: int = 0
    held: int = 0
    release: bool = False
    packet: object = None


@dataclass
class Take:
    cycle: int
    rank: int


@dataclass
class BufferPacket:
    module: int
    cells: int = 0
    enqueue: float = NEVER
    transmitted: float = NEVER
    queue_position: int | None = None


def short_request_cells(length: int) -> int:
    return -(-(length + 64) // c.CELL_BYTES)


class BufferModel:
    """doc/buffer.rst "Admission", "Writers and bank choice" and "Reader and release path"."""

    def __init__(self, quota_cells, quota_alpha, credit_cycle=None):
        self.quota_cells = quota_cells
        self.quota_alpha = quota_alpha
        self.credit_cycle = credit_cycle
        self.changes = []
        self.takes = []
        self.settled_reserved = 0
        self.settled_held = 0
        self.settled_usage = [0] * c.N_MODULES
        self.settled_release = False
        self.replayed_free = [c.BANK_CELLS] * c.N_BANKS

    # Cycle from which an egress read of the packet may free its cells
    def free_window(self, change: Change):
        packet = change.packet
        if packet is None:
            return change.early, change.late
        early = packet.enqueue
        if self.credit_cycle is not None:
            early = max(early, self.credit_cycle(packet))
        late = packet.transmitted + RELEASE_BOUND if packet.transmitted < NEVER else NEVER
        return early, max(late, early)

    def counts(self, cutoff: float, optimistic: bool):
        """Reserved, held and per-module usage seen by a request in cycle cutoff."""
        reserved, held = self.settled_reserved, self.settled_held
        usage = list(self.settled_usage)
        released = self.settled_release
        for change in self.changes:
            early, late = self.free_window(change)
            when = early if optimistic else late
            if when < cutoff:
                reserved += change.reserved
                held += change.held
                usage[change.module] += change.reserved + change.held
                if change.release and early < cutoff:
                    released = True
            elif change.release and early < cutoff:
                released = True
        return reserved, held, usage, released

    @staticmethod
    def replay(free, takes, cutoff: float):
        """Greedy writes: most free bank first, lower number on a tie."""
        by_cycle = {}
        for take in takes:
            if take.cycle < cutoff:
                by_cycle.setdefault(take.cycle, []).append(take.rank)
        for cycle in sorted(by_cycle):
            ranked = sorted(range(c.N_BANKS), key=lambda bank: (-free[bank], bank))
            for position in range(len(by_cycle[cycle])):
                free[ranked[position]] -= 1
        return free

    def bank_free(self, cutoff: float):
        """Free count of each bank from the writes alone."""
        return self.replay(list(self.replayed_free), self.takes, cutoff)

    def decide(self, module: int, cells: int, cycle: int):
        answers = set()
        for cutoff in range(cycle - VISIBILITY_SLACK, cycle + VISIBILITY_SLACK + 1):
            for optimistic in (False, True):
                answers.add(self.answer(module, cells, cutoff + 0.5, optimistic))
        if len(answers) != 1:
            raise AdmissionAmbiguous(
                f"module {module} asks {cells} cells in cycle {cycle}: answer is one of {sorted(answers)}"
            )
        return answers.pop()

    def answer(self, module: int, cells: int, cutoff: float, optimistic: bool):
        reserved, held, usage, released = self.counts(cutoff, optimistic)
        free_total = c.N_CELLS - held

        # Smallest bank: exact while no cell has come back, bounded otherwise
        if released:
            smallest_low = max(0, c.BANK_CELLS - held)
            smallest_high = free_total // c.N_BANKS
            full_low = reserved + cells > 4 * smallest_high
            full_high = reserved + cells > 4 * smallest_low
            if full_low != full_high:
                raise AdmissionAmbiguous(
                    f"module {module} asks {cells} cells with {reserved} reserved and {held} held: "
                    "the bank occupancy decides"
                )
            full = full_low
        else:
            full = reserved + cells > 4 * min(self.bank_free(cutoff))
        if full:
            return ADMIT_FULL

        # Static quota and dynamic threshold
        need = usage[module] + cells
        if module > c.OPERATOR_MODULE or need > self.quota_cells[module]:
            return ADMIT_QUOTA
        if 16 * need > (1 << self.quota_alpha[module]) * (free_total - reserved):
            return ADMIT_QUOTA
        return ADMIT_OK

    def add(self, change: Change):
        self.changes.append(change)

    def take(self, cycle: int, rank: int):
        self.takes.append(Take(cycle, rank))

    def settle(self, cycle: int):
        """Fold changes and writes that every later request sees."""
        horizon = cycle - VISIBILITY_SLACK - 1
        keep = []
        for change in self.changes:
            early, late = self.free_window(change)
            if late < horizon:
                self.settled_reserved += change.reserved
                self.settled_held += change.held
                self.settled_usage[change.module] += change.reserved + change.held
                self.settled_release |= change.release
            else:
                keep.append(change)
        self.changes = keep
        self.replayed_free = self.replay(self.replayed_free, self.takes, horizon)
        self.takes = [take for take in self.takes if take.cycle >= horizon]

        # With every cell back and nothing in flight, each bank is whole again
        in_flight = any(self.free_window(change)[0] < horizon for change in self.changes)
        if self.settled_held == 0 and self.settled_reserved == 0 and not in_flight:
            self.replayed_free = [c.BANK_CELLS] * c.N_BANKS
            self.settled_release = False

    def totals(self):
        """Reserved and held cells once every change with a known time has been made."""
        reserved, held, _, _ = self.counts(NEVER, optimistic=False)
        return reserved, held
