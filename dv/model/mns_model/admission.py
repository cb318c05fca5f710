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
# Cycles before the horizon for which each module's folded changes are kept
FOLD_HISTORY_CYCLES = 1024


class AdmissionAmbiguous(Exception):
    """The answer depends on timing that the specification leaves open."""


PENDING, ADMITTED, DROPPED = "pending", "admitted", "dropped"


class Token:
    """The buffer changes of one packet whose admission is open, kept apart until the block shows it.

    Changes that every later request sees are summed here while the packet
    is pending. Admitted moves the sums into the settled counts, dropped
    discards them with the changes still to come.
    """

    def __init__(self, module: int, cells: int):
        self.module = module
        self.cells = cells
        self.state = PENDING
        self.reserved = 0
        self.held = 0
        self.released = False
        self.open_changes = 0
        self.frees = 0

    @property
    def pending(self) -> bool:
        return self.state == PENDING

    @property
    def dropped(self) -> bool:
        return self.state == DROPPED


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
    token: Token | None = None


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
    token: Token | None = None
    # Undecided packets of the module queued ahead of this one
    position_slack: int = 0
    # Issued in drop mode, which spends no credit
    credit_free: bool = False


@dataclass
class Counts:
    reserved: int
    held: int
    usage: int
    released: bool
    cutoff: float = NEVER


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
        self.opened_pending = [0] * c.N_MODULES
        self.takes = []
        self.settled_reserved = 0
        self.settled_held = 0
        self.settled_usage = [0] * c.N_MODULES
        self.settled_release = False
        self.replayed_free = [c.BANK_CELLS] * c.N_BANKS
        self.tokens = []
        self.pending_reserved = [0] * c.N_MODULES
        self.pending_held = [0] * c.N_MODULES
        self.pending_release = False
        self.banks_inexact = False
        # Usage changes folded per module as (fold horizon, early, late, change), and the
        # cycle from which each module's history is whole
        self.folded = [deque() for _ in range(c.N_MODULES)]
        self.history_start = [-NEVER] * c.N_MODULES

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
        if change.token is not None:
            if change.token.dropped:
                return
            if change.token.pending and change.packet is not None:
                change.token.frees += 1
            elif change.token.pending:
                change.token.open_changes += 1
        if change.packet is not None:
            packet = change.packet
            if packet.transmitted < NEVER:
                self.transmitted(packet, packet.transmitted)
            self.frees[change.module].append(packet)
        elif change.early == change.late:
            self.exact.setdefault(change.early, []).append(change)
        else:
            self.windows.append(change)

    def take(self, cycle: int, rank: int, token: Token | None = None):
        """A cell taken by a writer. A take of an open packet leaves the banks bounded until the buffer empties."""
        if token is not None:
            if token.pending:
                self.banks_inexact = True
            if not token.state == ADMITTED:
                return
        self.takes.append(Take(cycle, rank))

    # Open packets
    def open_token(self, module: int, cells: int) -> Token:
        token = Token(module, cells)
        self.tokens.append(token)
        return token

    def resolve(self, token: Token, admitted: bool):
        """The block showed the packet admitted or dropped."""
        if not token.pending:
            return
        self.pending_reserved[token.module] -= token.reserved
        self.pending_held[token.module] -= token.held
        if admitted:
            token.state = ADMITTED
            self.fold(token.module, token.reserved, token.held, token.released)
            # Its changes are now settled at cycles that the history does not hold
            self.history_start[token.module] = max(self.history_start[token.module], self.horizon)
        else:
            token.state = DROPPED
            frees = self.frees[token.module]
            for position, packet in enumerate(frees):
                if packet.token is token:
                    if position < self.opened[token.module]:
                        self.opened[token.module] -= 1
                        self.opened_pending[token.module] -= packet.cells
                    del frees[position]
                    break
        if admitted:
            frees = self.frees[token.module]
            for position in range(self.opened[token.module]):
                if frees[position].token is token:
                    self.opened_pending[token.module] -= frees[position].cells
                    self.opened_cells[token.module] += frees[position].cells
        self.tokens.remove(token)
        self.pending_release = any(other.released for other in self.tokens)

    def fold_change(self, change: Change, release: bool, early: float | None = None, late: float | None = None):
        """A change that every later request sees, booked to its packet while that is open.

        early and late give the cycles of a change made at NEVER, such as the
        frees of a packet, for the history of the module's usage.
        """
        token = change.token
        if token is None or token.state == ADMITTED:
            self.fold(change.module, change.reserved, change.held, release)
            delta = change.reserved + change.held
            if delta:
                history = (self.horizon, change.early if early is None else early, change.late if late is None else late, delta)
                self.folded[change.module].append(history)
            return
        if token.dropped:
            return
        token.open_changes -= 1
        token.reserved += change.reserved
        token.held += change.held
        token.released |= release
        self.pending_reserved[change.module] += change.reserved
        self.pending_held[change.module] += change.held
        self.pending_release |= release

    def retire_tokens(self):
        """An open packet whose changes have all cancelled out makes no difference either way."""
        for token in [token for token in self.tokens if not token.open_changes and not token.frees]:
            if token.reserved == 0 and token.held == 0:
                self.resolve(token, admitted=True)

    def settle(self, cycle: int):
        """Fold changes and writes that every later request sees."""
        horizon = cycle - VISIBILITY_SLACK - 1
        if horizon <= self.horizon:
            return
        self.horizon = horizon

        # Changes at a known cycle
        for when in [when for when in self.exact if when < horizon]:
            for change in self.exact.pop(when):
                self.fold_change(change, change.release)

        # Chains of dropped packets
        keep = []
        for change in self.windows:
            if change.late < horizon:
                self.fold_change(change, True)
            elif change.token is None or not change.token.dropped:
                keep.append(change)
        self.windows = keep

        # Packets whose window has opened, then those whose window has closed
        for module in range(c.N_MODULES):
            frees = self.frees[module]
            while self.opened[module] < len(frees) and self.opens(frees[self.opened[module]]) < horizon:
                packet = frees[self.opened[module]]
                if packet.token is not None and packet.token.pending:
                    self.opened_pending[module] += packet.cells
                else:
                    self.opened_cells[module] += packet.cells
                self.opened[module] += 1
            while frees and frees[0].late < horizon:
                packet = frees.popleft()
                if self.opened[module]:
                    self.opened[module] -= 1
                    if packet.token is not None and packet.token.pending:
                        self.opened_pending[module] -= packet.cells
                    else:
                        self.opened_cells[module] -= packet.cells
                if packet.token is not None and packet.token.pending:
                    packet.token.frees -= 1
                    packet.token.open_changes += 1
                change = Change(NEVER, NEVER, module, held=-packet.cells, token=packet.token)
                self.fold_change(change, True, self.opens(packet), packet.late)

        self.replayed_free = self.replay(self.replayed_free, self.takes, horizon)
        self.takes = [take for take in self.takes if take.cycle >= horizon]

        # Drop history that no later tally can reach
        oldest = horizon - FOLD_HISTORY_CYCLES
        for module, history in enumerate(self.folded):
            while history and history[0][0] < oldest:
                history.popleft()
                self.history_start[module] = max(self.history_start[module], oldest)

        self.retire_tokens()

        # With every cell back and nothing in flight, each bank is whole again
        in_flight = any(self.opened) or any(change.early < horizon for change in self.windows) or self.tokens
        if self.settled_held == 0 and self.settled_reserved == 0 and not in_flight:
            self.replayed_free = [c.BANK_CELLS] * c.N_BANKS
            self.settled_release = False
            self.banks_inexact = False

    def fold(self, module: int, reserved: int, held: int, release: bool):
        self.settled_reserved += reserved
        self.settled_held += held
        self.settled_usage[module] += reserved + held
        self.settled_release |= release

    # Counts seen by a request
    def counts(self, module: int, cutoff: float, optimistic: bool, with_pending: bool = True) -> Counts:
        """Reserved, held and the module's usage seen by a request in cycle cutoff.

        with_pending counts every open packet as admitted, otherwise as
        dropped. Open packets add to their module's usage at most up to its
        static quota, which no module's usage ever passes.
        """
        return self.seen_by(module, self.tally(cutoff, optimistic), with_pending)

    def tally(self, cutoff: float, optimistic: bool):
        """Counts of every module before cutoff, with the open packets' changes apart."""
        reserved, held = self.settled_reserved, self.settled_held
        usage = list(self.settled_usage)
        released = self.settled_release or self.pending_release
        open_reserved = list(self.pending_reserved)
        open_held = list(self.pending_held)
        for when, changes in self.exact.items():
            if when < cutoff:
                for change in changes:
                    token = change.token
                    if token is None or token.state == ADMITTED:
                        reserved += change.reserved
                        held += change.held
                        usage[change.module] += change.reserved + change.held
                    elif token.pending:
                        open_reserved[change.module] += change.reserved
                        open_held[change.module] += change.held
        for change in self.windows:
            token = change.token
            if token is not None and token.dropped:
                continue
            when = change.early if optimistic else change.late
            if when < cutoff:
                if token is None or token.state == ADMITTED:
                    held += change.held
                    usage[change.module] += change.held
                else:
                    open_held[change.module] += change.held
            if change.early < cutoff:
                released = True
        for owner in range(c.N_MODULES):
            frees = self.frees[owner]
            if not frees:
                continue
            freed, open_freed = 0, 0
            if optimistic:
                freed, open_freed = self.opened_cells[owner], self.opened_pending[owner]
                position = self.opened[owner]
                while position < len(frees) and self.opens(frees[position]) < cutoff:
                    token = frees[position].token
                    if token is not None and token.pending:
                        open_freed += frees[position].cells
                    else:
                        freed += frees[position].cells
                    position += 1
                if position:
                    released = True
            else:
                position = 0
                while position < len(frees) and frees[position].late < cutoff:
                    token = frees[position].token
                    if token is not None and token.pending:
                        open_freed += frees[position].cells
                    else:
                        freed += frees[position].cells
                    position += 1
                if self.opened[owner] or self.opens(frees[0]) < cutoff:
                    released = True
            held -= freed
            usage[owner] -= freed
            open_held[owner] -= open_freed
        owners = {token.module for token in self.tokens}
        return reserved, held, usage, released, open_reserved, open_held, owners, cutoff

    def usage_reaches(self, module: int, cutoff: float) -> bool:
        """usage_at can tally the module's usage before cutoff, even behind the horizon."""
        if any(token.module == module for token in self.tokens):
            return cutoff >= self.horizon
        return cutoff >= self.history_start[module]

    def usage_at(self, module: int, cutoff: float, optimistic: bool) -> int:
        """Reserved and held cells of one module with no open packet, before cutoff.

        The same count as tally, for one module. Behind the horizon it takes
        back the folded changes made at or after the cutoff, with the
        history's cycles, and the frees of opened packets whose window opens
        at or after it.
        """
        usage = self.settled_usage[module]
        for when, changes in self.exact.items():
            if when < cutoff:
                for change in changes:
                    if change.module == module and (change.token is None or change.token.state == ADMITTED):
                        usage += change.reserved + change.held
        for change in self.windows:
            token = change.token
            if change.module != module or (token is not None and token.state != ADMITTED):
                continue
            if (change.early if optimistic else change.late) < cutoff:
                usage += change.held
        frees = self.frees[module]
        if optimistic:
            usage -= self.opened_cells[module]
            position = self.opened[module]
            while position < len(frees) and self.opens(frees[position]) < cutoff:
                if frees[position].token is None or not frees[position].token.pending:
                    usage -= frees[position].cells
                position += 1
        else:
            position = 0
            while position < len(frees) and frees[position].late < cutoff:
                if frees[position].token is None or not frees[position].token.pending:
                    usage -= frees[position].cells
                position += 1

        # Take back what was folded at or after the cutoff
        if cutoff < self.horizon:
            for folded_at, early, late, delta in reversed(self.folded[module]):
                if folded_at <= cutoff:
                    break
                if (early if optimistic else late) >= cutoff:
                    usage -= delta
            if optimistic:
                for position in range(self.opened[module]):
                    packet = frees[position]
                    if (packet.token is None or not packet.token.pending) and self.opens(packet) >= cutoff:
                        usage += packet.cells
        return usage

    def seen_by(self, module: int, tally, with_pending: bool) -> Counts:
        reserved, held, usage, released, open_reserved, open_held, owners, cutoff = tally

        # Open packets as admitted, each module up to its quota
        own = usage[module]
        if with_pending and self.tokens:
            for owner in owners:
                room = max(0, self.quota_cells[owner] - usage[owner]) if owner <= c.OPERATOR_MODULE else 0
                reserved += min(max(0, open_reserved[owner]), room)
                held += min(max(0, open_held[owner]), room)
                if owner == module:
                    own += min(max(0, open_reserved[owner] + open_held[owner]), room)
        return Counts(reserved, held, own, released, cutoff)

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

    def choices(self, module: int, cells: int, cycle: int) -> list:
        """Every answer the specification allows, over the open timing and the open packets."""
        answers = set()
        for cutoff in range(cycle - VISIBILITY_SLACK, cycle + VISIBILITY_SLACK + 1):
            # Tally once for both ways of counting the open packets
            tallies = [self.tally(cutoff + 0.5, optimistic) for optimistic in (False, True)]
            readings = []
            for with_pending in (False, True) if self.tokens else (True,):
                for tally in tallies:
                    readings.append(self.seen_by(module, tally, with_pending))
            for seen in readings:
                answers |= self.judge(module, cells, seen)
            fewest = min(readings, key=lambda seen: (seen.held, seen.reserved))
            most = max(readings, key=lambda seen: (seen.held, seen.reserved))
            for reserved in {fewest.reserved, most.reserved}:
                between = self.between(cells, reserved, fewest, most)
                if between is not None:
                    answers |= self.judge(module, cells, between)
        return sorted(answers)

    @staticmethod
    def between(cells: int, reserved: int, fewest: Counts, most: Counts) -> Counts | None:
        """Counts between two readings that give a quota answer its best chance.

        A quota answer needs the buffer not full, which fewer held cells
        favour, and a small F - R, which more held cells favour, so after a
        release it can hold for part of the frees and open packets and at
        neither reading. The most held cells at which a bounded bank can
        still take the request are used, with the frees of other modules
        made first.
        """
        if not (fewest.released or most.released) or most.held <= fewest.held:
            return None
        held = min(most.held, c.N_CELLS - 4 * -(-(reserved + cells) // 4))
        if held <= fewest.held:
            return None
        other_frees = (most.held - fewest.held) - (most.usage - fewest.usage)
        usage = most.usage - max(0, most.held - held - other_frees)
        usage = max(fewest.usage, min(most.usage, usage))
        return Counts(reserved, held, usage, True, most.cutoff)

    def decide(self, module: int, cells: int, cycle: int):
        answers = self.choices(module, cells, cycle)
        if len(answers) != 1:
            raise AdmissionAmbiguous(
                f"module {module} asks {cells} cells in cycle {cycle}: answer is one of {answers}"
            )
        return answers[0]

    def answer(self, module: int, cells: int, cutoff: float, optimistic: bool, with_pending: bool = True) -> set:
        return self.judge(module, cells, self.counts(module, cutoff, optimistic, with_pending))

    def judge(self, module: int, cells: int, seen: Counts) -> set:
        reserved, held = seen.reserved, seen.held
        cutoff = seen.cutoff
        free_total = c.N_CELLS - held

        # Smallest bank: exact while no cell has come back, bounded otherwise
        if seen.released or self.banks_inexact:
            smallest_low = max(0, c.BANK_CELLS - held)
            smallest_high = free_total // c.N_BANKS
            full = {reserved + cells > 4 * smallest_high, reserved + cells > 4 * smallest_low}
        else:
            full = {reserved + cells > 4 * min(self.bank_free(cutoff))}
        answers = {ADMIT_FULL} if True in full else set()
        if False not in full:
            return answers

        # Static quota and dynamic threshold
        need = seen.usage + cells
        if module > c.OPERATOR_MODULE or need > self.quota_cells[module]:
            return answers | {ADMIT_QUOTA}
        if 16 * need > (1 << self.quota_alpha[module]) * (free_total - reserved):
            return answers | {ADMIT_QUOTA}
        return answers | {ADMIT_OK}

    def usage(self, module: int, with_pending: bool = True) -> int:
        """Reserved and held cells of the module once every change with a known time has been made."""
        return self.counts(module, NEVER, optimistic=False, with_pending=with_pending).usage

    def totals(self, with_pending: bool = True):
        """Reserved and held cells once every change with a known time has been made."""
        seen = self.counts(0, NEVER, optimistic=False, with_pending=with_pending)
        return seen.reserved, seen.held
