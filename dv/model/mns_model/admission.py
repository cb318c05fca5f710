"""Buffer admission and cell accounting"""

import math
from collections import deque
from dataclasses import dataclass

from . import constants as c

ADMIT_OK = "ok"
ADMIT_QUOTA = "quota"
ADMIT_FULL = "full"
NEVER = math.inf

# A freed cell may wait behind the walker of a dropped chain, at most this long
RELEASE_BOUND = 1200
# A cell is read at least two cycles before the beat that carries its last byte and
# freed three cycles after the read, when no dropped chain is being walked
READ_FREE_AFTER_LAST_BEAT = 4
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
    late: float = NEVER
    credit: float | None = None


@dataclass
class Counts:
    reserved: int
    held: int
    usage: int
    released: bool


def short_request_cells(length: int) -> int:
    return -(-(length + 64) // c.CELL_BYTES)


class BufferModel:
    """doc/buffer.rst "Admission", "Writers and bank choice" and "Reader and release path".

    Changes at a known cycle are kept per cycle until every later request
    sees them. The cells of an enqueued packet are freed in a window that
    opens when it is enqueued with a credit and closes shortly after its last
    transmit beat. Those windows are kept per module in queue order, where
    they open and close in order, so a request looks only at the packets
    whose window is open around it.
    """

    def __init__(self, quota_cells, quota_alpha, credit_cycle=None):
        self.quota_cells = quota_cells
        self.quota_alpha = quota_alpha
        self.credit_cycle = credit_cycle
        self.horizon = -NEVER
        self.exact = {}
        self.windows = []
        self.frees = [deque() for _ in range(c.N_MODULES)]
        self.opened = [0] * c.N_MODULES
        self.opened_cells = [0] * c.N_MODULES
        self.takes = []
        self.settled_reserved = 0
        self.settled_held = 0
        self.settled_usage = [0] * c.N_MODULES
        self.settled_release = False
        self.replayed_free = [c.BANK_CELLS] * c.N_BANKS

    # Window of a packet's cells
    def opens(self, packet: BufferPacket) -> float:
        if self.credit_cycle is None:
            return packet.enqueue
        if packet.credit is None or packet.credit == NEVER:
            packet.credit = self.credit_cycle(packet)
        return max(packet.enqueue, packet.credit)

    def walker_near(self, cycle: float) -> bool:
        """A dropped chain may be walked around this cycle, so a read cell may wait behind it."""
        return any(
            change.early <= cycle + READ_FREE_AFTER_LAST_BEAT and change.late >= cycle - RELEASE_BOUND
            for change in self.windows
        )

    def transmitted(self, packet: BufferPacket, cycle: float):
        packet.transmitted = cycle
        margin = RELEASE_BOUND if self.walker_near(cycle) else READ_FREE_AFTER_LAST_BEAT
        packet.late = cycle + margin

    # Events
    def add(self, change: Change):
        if change.packet is not None:
            packet = change.packet
            if packet.transmitted < NEVER:
                self.transmitted(packet, packet.transmitted)
            self.frees[change.module].append(packet)
        elif change.early == change.late:
            self.exact.setdefault(change.early, []).append(change)
        else:
            self.windows.append(change)

    def take(self, cycle: int, rank: int):
        self.takes.append(Take(cycle, rank))

    def settle(self, cycle: int):
        """Fold changes and writes that every later request sees."""
        horizon = cycle - VISIBILITY_SLACK - 1
        if horizon <= self.horizon:
            return
        self.horizon = horizon

        # Changes at a known cycle
        for when in [when for when in self.exact if when < horizon]:
            for change in self.exact.pop(when):
                self.fold(change.module, change.reserved, change.held, change.release)

        # Chains of dropped packets
        keep = []
        for change in self.windows:
            if change.late < horizon:
                self.fold(change.module, change.reserved, change.held, True)
            else:
                keep.append(change)
        self.windows = keep

        # Packets whose window has opened, then those whose window has closed
        for module in range(c.N_MODULES):
            frees = self.frees[module]
            while self.opened[module] < len(frees) and self.opens(frees[self.opened[module]]) < horizon:
                self.opened_cells[module] += frees[self.opened[module]].cells
                self.opened[module] += 1
            while frees and frees[0].late < horizon:
                packet = frees.popleft()
                if self.opened[module]:
                    self.opened[module] -= 1
                    self.opened_cells[module] -= packet.cells
                self.fold(module, 0, -packet.cells, True)

        self.replayed_free = self.replay(self.replayed_free, self.takes, horizon)
        self.takes = [take for take in self.takes if take.cycle >= horizon]

        # With every cell back and nothing in flight, each bank is whole again
        in_flight = any(self.opened) or any(change.early < horizon for change in self.windows)
        if self.settled_held == 0 and self.settled_reserved == 0 and not in_flight:
            self.replayed_free = [c.BANK_CELLS] * c.N_BANKS
            self.settled_release = False

    def fold(self, module: int, reserved: int, held: int, release: bool):
        self.settled_reserved += reserved
        self.settled_held += held
        self.settled_usage[module] += reserved + held
        self.settled_release |= release

    # Counts seen by a request
    def counts(self, module: int, cutoff: float, optimistic: bool) -> Counts:
        """Reserved, held and the module's usage seen by a request in cycle cutoff."""
        reserved, held = self.settled_reserved, self.settled_held
        usage = self.settled_usage[module]
        released = self.settled_release
        for when, changes in self.exact.items():
            if when < cutoff:
                for change in changes:
                    reserved += change.reserved
                    held += change.held
                    if change.module == module:
                        usage += change.reserved + change.held
        for change in self.windows:
            when = change.early if optimistic else change.late
            if when < cutoff:
                held += change.held
                if change.module == module:
                    usage += change.held
            if change.early < cutoff:
                released = True
        for owner in range(c.N_MODULES):
            frees = self.frees[owner]
            if not frees:
                continue
            freed = 0
            if optimistic:
                freed = self.opened_cells[owner]
                position = self.opened[owner]
                while position < len(frees) and self.opens(frees[position]) < cutoff:
                    freed += frees[position].cells
                    position += 1
                if position:
                    released = True
            else:
                position = 0
                while position < len(frees) and frees[position].late < cutoff:
                    freed += frees[position].cells
                    position += 1
                if self.opened[owner] or self.opens(frees[0]) < cutoff:
                    released = True
            held -= freed
            if owner == module:
                usage -= freed
        return Counts(reserved, held, usage, released)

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
        seen = self.counts(module, cutoff, optimistic)
        reserved, held = seen.reserved, seen.held
        free_total = c.N_CELLS - held

        # Smallest bank: exact while no cell has come back, bounded otherwise
        if seen.released:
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
        need = seen.usage + cells
        if module > c.OPERATOR_MODULE or need > self.quota_cells[module]:
            return ADMIT_QUOTA
        if 16 * need > (1 << self.quota_alpha[module]) * (free_total - reserved):
            return ADMIT_QUOTA
        return ADMIT_OK

    def usage(self, module: int) -> int:
        """Reserved and held cells of the module once every change with a known time has been made."""
        return self.counts(module, NEVER, optimistic=False).usage

    def totals(self):
        """Reserved and held cells once every change with a known time has been made."""
        seen = self.counts(0, NEVER, optimistic=False)
        return seen.reserved, seen.held
