"""Cycle model of the switch port stage, written from doc/switch.rst.

Cycle 0 is the first cycle after reset. In cycle n the word bus belongs to
port n mod 4, and the port of the next slot, (n + 1) mod 4, is the one whose
first beats may be accepted in cycle n.
"""

from collections import deque
from dataclasses import dataclass, field

PORTS = 4
BEAT_BYTES = 32
LANES = 4
WORD_BYTES = BEAT_BYTES * LANES
BUFFERS = 2
FIRST_WORD_LATENCY = 5


@dataclass
class Beat:
    """One beat offered on a port, data holds only the kept bytes."""

    data: bytes
    last: bool
    start: bool
    error: bool = False


@dataclass
class Word:
    port: int
    start: bool
    last: bool
    error: bool
    data: bytes
    complete: int = -1  # first cycle in which the word may be loaded

    def key(self):
        return (self.port, self.start, self.last, self.error, self.data)


@dataclass
class PortState:
    filling: list = field(default_factory=list)
    start: bool = False
    waiting: deque = field(default_factory=deque)
    open: bool = False


class SwitchPortModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.cycle = 0
        self.ports = [PortState() for _ in range(PORTS)]
        self.out = None

    @staticmethod
    def slot(cycle):
        return cycle % PORTS

    def ready(self, port, beat, init_done=True):
        """tready of a port in the current cycle when beat (or None) is offered."""
        state = self.ports[port]
        if not init_done:
            return False
        first = not state.open or (beat is not None and beat.start)
        if first:
            next_slot = (self.slot(self.cycle) + 1) % PORTS
            return next_slot == port and not state.filling and len(state.waiting) <= 1
        return bool(state.filling) or len(state.waiting) < BUFFERS

    def step(self, offered, init_done=True):
        """Advance one cycle. offered[port] is a Beat or None.

        Returns (word on the bus in this cycle or None, list of accepted flags).
        """
        word_now = self.out
        accepted = []
        for port in range(PORTS):
            beat = offered[port]
            state = self.ports[port]
            take = beat is not None and self.ready(port, beat, init_done)
            accepted.append(take)

            # A start beat that waits behind a partial word completes that word
            if beat is not None and not take and beat.start and state.open and state.filling:
                self._close(port, last=False, error=False)
            if not take:
                continue
            if not state.filling:
                state.start = beat.start
            state.filling.append(beat.data)
            state.open = not beat.last
            if len(state.filling) == LANES or beat.last or len(beat.data) != BEAT_BYTES:
                self._close(port, last=beat.last, error=beat.last and beat.error)

        # The next slot's port loads its oldest word completed before this cycle
        next_port = (self.slot(self.cycle) + 1) % PORTS
        waiting = self.ports[next_port].waiting
        self.out = waiting.popleft() if waiting and waiting[0].complete <= self.cycle else None
        self.cycle += 1
        return word_now, accepted

    def _close(self, port, last, error):
        state = self.ports[port]
        word = Word(port, state.start, last, error, b"".join(state.filling), complete=self.cycle + 1)
        assert len(state.waiting) < BUFFERS, f"port {port} closed a word with no free buffer"
        state.waiting.append(word)
        state.filling = []


def frames_from_words(words):
    """Frames rebuilt from one port's words: start opens, last closes, a start cuts."""
    frames, current = [], None
    for word in words:
        if word.start:
            current = bytearray(word.data)
        elif current is not None:
            current += word.data
        if word.last and current is not None:
            frames.append(bytes(current))
            current = None
    return frames


def mac_gap_cycles(size, gbps=50.0, clock_mhz=400.0):
    """Cycles one frame of size stream bytes takes on a link, with FCS, preamble and gap."""
    wire_bits = (size + 4 + 20) * 8
    return wire_bits / gbps * clock_mhz / 1000.0
