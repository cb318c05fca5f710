"""MAC sources, monitor and model comparison around mns_switch_port."""

import math
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from dv.common.tb import start_clock
from dv.switch_port.switch_port_model import (
    BEAT_BYTES,
    FIRST_WORD_LATENCY,
    PORTS,
    Beat,
    SwitchPortModel,
    Word,
    frames_from_words,
    mac_gap_cycles,
)

INIT_CYCLES = 12
WORD_DATA_W = 1024

# rx_word_t, least significant field first
WORD_FIELDS = (("data", 1024), ("error", 1), ("port", 2), ("bytes", 8), ("last", 1), ("start", 1), ("valid", 1))


def unpack_word(value):
    fields = {}
    for name, width in WORD_FIELDS:
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def split_beats(data, start=True, error=False):
    chunks = [data[offset : offset + BEAT_BYTES] for offset in range(0, len(data), BEAT_BYTES)] or [b""]
    return [
        Beat(chunk, last=index == len(chunks) - 1, start=start and index == 0, error=error and index == len(chunks) - 1)
        for index, chunk in enumerate(chunks)
    ]


@dataclass
class Burst:
    beats: list
    not_before: float
    frame: bytes | None
    accepted: list = field(default_factory=list)
    epoch: int = -1

    @property
    def done(self):
        return len(self.accepted) == len(self.beats)


class PortSource:
    """A MAC that sends each frame's beats in order and holds a beat until it is taken.

    With gbps set, frame starts follow the line-rate schedule of the frames
    before them, so a port that keeps up never lets the schedule run ahead.
    """

    def __init__(self, port, rng, gbps=None, gap_probability=0.0):
        self.port = port
        self.rng = rng
        self.gbps = gbps
        self.gap_probability = gap_probability
        self.queue = deque()
        self.current = None
        self.pending = None
        self.schedule = None
        self.bursts = []
        self.max_lag = 0.0

    def send(self, data, cycle, error=False, start=True, beats=None, pace=True):
        """Queue a frame, or explicit beats with frame=None when they do not form one."""
        if beats is None:
            beats = split_beats(data, start=start, error=error)
        frame = b"".join(beat.data for beat in beats) if beats and beats[0].start and beats[-1].last else None
        not_before = cycle
        if self.gbps and pace:
            if self.schedule is None:
                self.schedule = float(cycle)
            not_before = self.schedule
            self.schedule += mac_gap_cycles(len(data), self.gbps)
        self.queue.append(Burst(beats, not_before, frame))

    @property
    def idle(self):
        return self.current is None and not self.queue and self.pending is None

    def offer(self, cycle):
        if self.pending is not None:
            return self.pending
        if self.current is not None and self.current.done:
            self.current = None
        if self.current is None:
            if not self.queue or self.queue[0].not_before > cycle:
                return None
            self.current = self.queue.popleft()
            if self.gbps:
                self.max_lag = max(self.max_lag, cycle - math.ceil(self.current.not_before))
        elif self.rng.random() < self.gap_probability:
            return None
        self.pending = self.current.beats[len(self.current.accepted)]
        return self.pending

    def accepted(self, cycle, epoch):
        burst = self.current
        if not burst.accepted:
            burst.epoch = epoch
            self.bursts.append(burst)
        burst.accepted.append(cycle)
        self.pending = None


class SwitchPortEnv:
    """Drives the four receive ports and checks tready and o_word against the model.

    With init_from_dut the init sweep is the DUT's own o_init_done, otherwise
    the testbench drives i_init_done. drive_hook(cycle, in_reset) and
    sample_hook(cycle) add stimulus and monitors of a larger testbench.
    """

    def __init__(self, dut, rng, init_from_dut=False):
        self.dut = dut
        self.init_from_dut = init_from_dut
        self.drive_hook = None
        self.sample_hook = None
        self.model_words = []
        self.log = dut._log
        self.rng = rng
        self.cycle = 0
        self.epoch = 0
        self.model = SwitchPortModel()
        self.sources = [PortSource(port, rng) for port in range(PORTS)]
        self.reset_cycles = 0
        self.init_wait = 0
        self.init_done = False
        self.in_reset = False
        self.words = []
        self.errors = []
        self.ready_log = []
        self.running = False
        self.first_cycle = None
        self.reset_epochs = set()
        self.accept_log = []

    def configure(self, gbps=None, gap_probability=0.0):
        for source in self.sources:
            source.gbps = gbps
            source.gap_probability = gap_probability
            source.schedule = None
            source.max_lag = 0.0

    async def start(self):
        dut = self.dut
        start_clock(dut.i_clk)
        dut.i_rst_n.value = 0
        if not self.init_from_dut:
            dut.i_init_done.value = 0
        dut.i_rx_tvalid.value = 0
        dut.i_rx_tdata.value = 0
        dut.i_rx_tkeep.value = 0
        dut.i_rx_tlast.value = 0
        dut.i_rx_tuser.value = 0
        self.running = True
        cocotb.start_soon(self.run())
        await self.reset()

    async def reset(self, cycles=3):
        """Hold reset, then init_done low for INIT_CYCLES, as the core's sweep would."""
        self.reset_cycles = cycles
        self.init_wait = INIT_CYCLES
        self.reset_epochs.add(self.epoch)
        await self.wait_cycles(cycles + 1)
        while not self.init_done:
            await self.wait_cycles(1)
        self.log.info("cycle %d: reset and init done, epoch %d", self.cycle, self.epoch)

    def first_phase(self, port, cycle):
        """The first cycle at or after cycle in which port may take a first beat."""
        return cycle + (port - (cycle - self.first_cycle + 1)) % PORTS

    async def wait_cycles(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
            await ReadOnly()

    async def drain(self, extra=16):
        while not all(source.idle for source in self.sources):
            await self.wait_cycles(1)
        await self.wait_cycles(extra)

    # Clocked loop, inputs for each cycle driven at its falling edge
    async def run(self):
        dut = self.dut
        while self.running:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            was_reset = self.in_reset
            self.in_reset = self.reset_cycles > 0
            if self.in_reset:
                self.reset_cycles -= 1
                self.init_done = False
            elif was_reset:
                # First cycle after reset, the model's cycle 0
                self.epoch += 1
                self.model.reset()
                self.first_cycle = self.cycle
            elif not self.init_done and not self.init_from_dut:
                self.init_wait -= 1
                self.init_done = self.init_wait <= 0
            dut.i_rst_n.value = 0 if self.in_reset else 1
            if not self.init_from_dut:
                dut.i_init_done.value = int(self.init_done)
            if self.drive_hook is not None:
                self.drive_hook(self.cycle, self.in_reset)

            offered = [source.offer(self.cycle) for source in self.sources]
            valid = data = keep = last = user = 0
            for port, beat in enumerate(offered):
                if beat is None:
                    continue
                valid |= 1 << port
                data |= int.from_bytes(beat.data, "little") << (256 * port)
                keep |= ((1 << len(beat.data)) - 1) << (BEAT_BYTES * port)
                last |= int(beat.last) << port
                user |= ((int(beat.start) << 1) | int(beat.error)) << (2 * port)
            dut.i_rx_tvalid.value = valid
            dut.i_rx_tdata.value = data
            dut.i_rx_tkeep.value = keep
            dut.i_rx_tlast.value = last
            dut.i_rx_tuser.value = user

            await ReadOnly()
            if self.init_from_dut and not self.in_reset:
                self.init_done = bool(int(dut.o_init_done.value))
            self.sample(offered)
            if self.sample_hook is not None:
                self.sample_hook(self.cycle)

    def sample(self, offered):
        dut = self.dut
        ready = int(dut.o_rx_tready.value)
        if self.in_reset:
            if ready:
                self.errors.append(f"cycle {self.cycle}: tready {ready:04b} in reset")
            return
        word_value = unpack_word(int(dut.o_word.value))
        want, accepted = self.model.step(offered, self.init_done)
        if want is not None:
            self.model_words.append((self.epoch, self.cycle, want))
        for port, beat in enumerate(offered):
            got = bool((ready >> port) & 1)
            if beat is not None and got != accepted[port]:
                self.errors.append(f"cycle {self.cycle}: port {port} tready {int(got)}, model {int(accepted[port])}")
            if not self.init_done and got:
                self.errors.append(f"cycle {self.cycle}: port {port} ready before init done")
            if beat is not None and got:
                self.sources[port].accepted(self.cycle, self.epoch)
                self.accept_log.append((self.cycle, port, self.epoch, beat))
        self.ready_log.append((self.cycle, ready))

        got_word = None
        if word_value["valid"]:
            count = word_value["bytes"]
            data = word_value["data"].to_bytes(WORD_DATA_W // 8, "little")[:count]
            got_word = Word(word_value["port"], bool(word_value["start"]), bool(word_value["last"]), bool(word_value["error"]), data)
            got_word.complete = self.cycle
            self.words.append((self.epoch, self.cycle, got_word))
            slot = (self.cycle - self.first_cycle) % PORTS
            if got_word.port != slot:
                self.errors.append(f"cycle {self.cycle}: word of port {got_word.port} in the slot of port {slot}")
        if (want is None) != (got_word is None):
            self.errors.append(f"cycle {self.cycle}: word {describe(got_word)}, model {describe(want)}")
        elif want is not None and want.key() != got_word.key():
            self.errors.append(f"cycle {self.cycle}: word {describe(got_word)}, model {describe(want)}")

    # Checks
    def port_words(self, port, epoch):
        return [(cycle, word) for word_epoch, cycle, word in self.words if word_epoch == epoch and word.port == port]

    def check(self, latency_exact=True, max_lag=None):
        """Compare every cycle with the model, rebuild frames, and check first-word latency."""
        errors = list(self.errors)
        frames_checked = 0
        latencies = {}
        for port, source in enumerate(self.sources):
            for epoch in sorted({epoch for _, owner, epoch, _ in self.accept_log if owner == port}):
                bursts = [burst for burst in source.bursts if burst.epoch == epoch]
                words = self.port_words(port, epoch)
                beats = [beat for cycle, owner, beat_epoch, beat in self.accept_log if owner == port and beat_epoch == epoch]
                want = frames_from_words(beats)
                got = frames_from_words([word for _, word in words])
                if epoch in self.reset_epochs and got == want[: len(got)] and len(want) - len(got) <= 2:
                    want = got
                if want != got:
                    errors.append(f"port {port} epoch {epoch}: {len(got)} frames rebuilt from words, {len(want)} sent, first difference at {first_difference(want, got)}")
                frames_checked += len(want)

                # First words in order of the start beats taken
                starts = [burst for burst in bursts if burst.beats[0].start]
                start_words = [cycle for cycle, word in words if word.start]
                for burst, cycle in zip(starts, start_words):
                    latency = cycle - burst.accepted[0]
                    latencies.setdefault(port, set()).add(latency)
                    if latency_exact and latency != FIRST_WORD_LATENCY:
                        errors.append(f"port {port}: first beat taken in cycle {burst.accepted[0]}, first word in cycle {cycle}")
            if max_lag is not None and source.max_lag > max_lag:
                errors.append(f"port {port} fell {source.max_lag:.0f} cycles behind its line-rate schedule")

        for error in errors[:20]:
            self.log.error(error)
        assert not errors, f"{len(errors)} mismatches"
        self.log.info(
            "checked %d words and %d frames, first-word latency per port %s, schedule lag %s",
            len(self.words),
            frames_checked,
            {port: sorted(values) for port, values in latencies.items()},
            [round(source.max_lag, 1) for source in self.sources],
        )
        return frames_checked, latencies

    def clear(self):
        """Start a new comparison window without a reset."""
        self.words = []
        self.model_words = []
        self.errors = []
        self.ready_log = []
        self.accept_log = []
        for source in self.sources:
            source.bursts = [burst for burst in source.bursts if not burst.done]
            source.max_lag = 0.0


def describe(word):
    if word is None:
        return "none"
    return f"(port {word.port} start {int(word.start)} last {int(word.last)} error {int(word.error)} bytes {len(word.data)})"


def first_difference(want, got):
    for index, (a, b) in enumerate(zip(want, got)):
        if a != b:
            return f"frame {index} ({len(a)} sent, {len(b)} rebuilt)"
    return f"frame {min(len(want), len(got))}"
