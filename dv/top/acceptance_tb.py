"""NIC acceptance tests"""

import copy
import hashlib
import json
import os
import random
import time
from bisect import bisect_right
from dataclasses import asdict, dataclass, field
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether

from dv.common.harness import build_root
from dv.model import egress_programs as ep
from dv.model.image import ExactTable, ImageBuilder
from dv.model.mns_model import BlockModel, Outcome
from dv.model.mns_model import constants as c
from dv.model.mns_model.egress_pass import PROCESSED, egress_pass
from dv.model.programs import Ipv4Router, PassThrough, build_image
from dv.model.traffic import configure, frame_for, pad, tenant_set
from dv.top.fast_axis import BeatAxiStreamSink, BeatAxiStreamSource
from dv.top.top_env import CREDIT_MAX, NicEnv, record_frame
from dv.top.top_tb import (
    ENQUEUE_VALID_AFTER_FIRST_BEAT,
    LATENCY_LIMIT,
    RELEASE_SETTLE_CYCLES,
    TENANT_IMAGE,
    TENANT_SEED,
    tagged_frame,
    wire_cycles,
)

IMAGE_DIR = build_root() / "top_nic" / "images"
DWRR_DIR = build_root() / "top_nic" / "dwrr"
REPO_ROOT = Path(__file__).resolve().parents[2]

# DWRR run, doc/egress.rst "Shares"
WEIGHTS = {3: 1, 7: 2, 11: 4, 15: 8}
QUANTUM_UNIT = 256
DWRR_PACKETS = 20000
DWRR_SIZES = ((60, 0.55), (128, 0.10), (256, 0.10), (576, 0.10), (1496, 0.13), (4000, 0.01), (9212, 0.01))
# Each weighted module offers this multiple of its share of what the host takes
OVERSUBSCRIPTION = 1.6
OVERSUBSCRIPTION_FLOOR = 1.5
WEIGHTED_QUOTA_CELLS = 384
PROBE_QUOTA_CELLS = 32
HOST_BURST_BEATS = 2
HOST_INITIAL_CREDITS = 1024
HOST_CREDIT_PERIOD = 64
# Every weighted module reaches its quota well before the measured window opens
WINDOW_LEAD_CYCLES = 40000
DEPTH_SAMPLE_CYCLES = 1000
REGISTER_SAMPLE_CYCLES = 2000
SHARE_TOLERANCE = 0.03
MOVE_TOLERANCE = 0.01

# Longest wait for dwrr_shares to finish the run without the backpressured module
ALONE_WAIT_SECONDS = 1800
ALONE_POLL_SECONDS = 5

# Backpressured module, its quota and its share of the frames
BLOCKED = 20
BLOCKED_QUOTA_CELLS = 128
BLOCKED_ALPHA_SHIFT = 0
BLOCKED_SHARE = 0.05

# Latency probes between the frames of a run
PROBE = 25
PROBE_PERIOD_CYCLES = 150

# Full reload
RELOADED = 2
RELOAD_PROBE = 5
RELOAD_LIMIT = 150
RELOAD_LEAD_CYCLES = 1000
RELOAD_TAIL_CYCLES = 2500
RELOADED_SLOT = 4
RELOAD_PROBE_SLOT = 40
RELOAD_SIZES = (60, 60, 64, 100, 128, 129, 200, 256, 257, 300, 576, 1000, 1496)

# Quota test modules
STATIC = 9
DYNAMIC = 10
DYNAMIC_BESIDE = 13
FILLERS = (11, 12)
STATIC_QUOTA_CELLS = 300
FRAME_GAP_CYCLES = 4

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}


class AcceptanceEnv(NicEnv):
    """NicEnv with per-beat stream drivers and packets of some modules set aside."""

    rx_source_class = BeatAxiStreamSource
    tx_sink_class = BeatAxiStreamSink

    def __init__(self, dut, connect_axil: bool = True):
        super().__init__(dut, connect_axil)
        self.side_modules = set()
        self.side_frames = []
        self.side_packets = []
        self.tx_log = []
        self.pipeline_results = None
        self.model_pipeline = self.model.pipeline
        self.model.pipeline = self.cached_pipeline

    def cached_pipeline(self, frame: bytes, module: int, bank: int, outcome, port: int = 0):
        """The model's pipeline, remembered across runs that load the same image."""
        if self.pipeline_results is None:
            return self.model_pipeline(frame, module, bank, outcome, port)
        key = (frame, module, bank, port)
        if key not in self.pipeline_results:
            self.pipeline_results[key] = self.model_pipeline(frame, module, bank, outcome, port)
        return self.pipeline_results[key]

    def finish_frame(self, cut_at):
        if self.open_frame is not None and self.open_frame.note == "side":
            frame, self.open_frame = self.open_frame, None
            self.side_frames.append(frame)
            return
        super().finish_frame(cut_at)

    async def scoreboard(self):
        while True:
            received = await self.tx.recv()
            while not self.tx_packets:
                await FallingEdge(self.dut.clk)
            timing = self.tx_packets.popleft()
            data = bytes(received.tdata)
            destinations = {received.tdest} if isinstance(received.tdest, int) else set(received.tdest)
            if destinations != {timing.module}:
                self.error(f"tdest {sorted(destinations)} in one packet, {timing.module} on its first beat")
            module = timing.module
            self.tx_log.append((module, data))
            if module in self.side_modules:
                self.side_packets.append((data, timing))
                continue
            self.board.check(module, data, timing)

    def clear_run(self):
        self.side_frames.clear()
        self.side_packets.clear()
        self.tx_log.clear()
        self.tx_checked.clear()
        self.rx_done.clear()
        self.mgmt_headers.clear()


def check_processed(env: NicEnv, label: str):
    """Every packet launched at egress ran its module's egress program."""
    treatments = {}
    for frame in env.rx_done:
        if frame.outcome is not None and frame.outcome.egress is not None:
            treatment = frame.outcome.egress.treatment
            treatments[treatment] = treatments.get(treatment, 0) + 1
    env.log.info("%s: egress treatments %s", label, treatments)
    if set(treatments) != {PROCESSED}:
        env.error(f"{label}: egress treatments {treatments}, every module has an egress program")


def probe_latencies(env: NicEnv, module: int) -> list:
    """First beat accepted to o_enq_valid of every frame of the module, paired in order."""
    starts = [frame.beats[0] for frame in env.rx_done if frame.outcome is not None and frame.outcome.module == module]
    enqueued = [cycle for cycle, owner in env.enqueues if owner == module]
    if len(enqueued) != len(starts):
        env.error(f"module {module}: {len(starts)} probe frames, {len(enqueued)} descriptors enqueued")
    return [cycle - start for cycle, start in zip(enqueued, starts)]


def check_latency(env: NicEnv, latencies: list, label: str):
    seen = sorted(set(latencies))
    env.log.info(
        "%s: %d probes, first beat accepted to o_enq_valid %s cycles (%d specified, linked one cycle later)",
        label,
        len(latencies),
        seen,
        ENQUEUE_VALID_AFTER_FIRST_BEAT,
    )
    if not latencies:
        env.error(f"{label}: no latency probe was measured")
    elif seen != [ENQUEUE_VALID_AFTER_FIRST_BEAT] or seen[-1] + 1 > LATENCY_LIMIT:
        env.error(f"{label}: latency {seen} cycles, the specification gives {ENQUEUE_VALID_AFTER_FIRST_BEAT}")


# DWRR run
@dataclass
class Slot:
    offset: float
    module: int
    size: int


def dwrr_schedule(seed: int = 11) -> list:
    """Frames of the DWRR run at 200 Gb/s, with the modules chosen to follow their offered shares.

    Each weighted frame goes to the module furthest behind its weight's
    share of the weighted bytes offered so far, so every module gets a mix
    of sizes and each offers the same multiple of its share.
    """
    generator = random.Random(seed)
    sizes = [size for size, _ in DWRR_SIZES]
    chances = [chance for _, chance in DWRR_SIZES]
    total = sum(WEIGHTS.values())
    offered = dict.fromkeys(WEIGHTS, 0)
    slots = []
    offset = 0.0
    next_probe = 0.0
    weighted_bytes = 0
    weighted = 0
    while weighted < DWRR_PACKETS:
        if offset >= next_probe:
            slots.append(Slot(offset, PROBE, 60))
            offset += wire_cycles(60)
            next_probe += PROBE_PERIOD_CYCLES
            continue
        size = generator.choices(sizes, chances)[0]
        if generator.random() < BLOCKED_SHARE:
            slots.append(Slot(offset, BLOCKED, size))
            offset += wire_cycles(size)
            continue
        weighted_bytes += size
        module = max(WEIGHTS, key=lambda owner: WEIGHTS[owner] / total * weighted_bytes - offered[owner])
        offered[module] += size
        weighted += 1
        slots.append(Slot(offset, module, size))
        offset += wire_cycles(size)
    return slots


def beats_of(size: int) -> int:
    return -(-size // c.WORD_BYTES)


def host_rate(slots: list) -> float:
    """Beats per cycle the host takes: the weighted bytes over OVERSUBSCRIPTION, and the probes."""
    span = slots[-1].offset
    weighted = [slot.size for slot in slots if slot.module in WEIGHTS]
    bytes_per_beat = sum(weighted) / sum(beats_of(size) for size in weighted)
    probes = sum(beats_of(slot.size) for slot in slots if slot.module == PROBE)
    return (sum(weighted) / OVERSUBSCRIPTION / bytes_per_beat + probes) / span


def dwrr_image(path):
    builder = ImageBuilder()
    builder.classify_modules(range(c.N_MODULES))
    build_image([PassThrough(module, module % c.N_STAGES) for module in range(c.N_MODULES)], builder)
    for module, weight in WEIGHTS.items():
        builder.dwrr_quantum(module, QUANTUM_UNIT * weight)
        builder.buffer_quota(module, WEIGHTED_QUOTA_CELLS, c.QUOTA_RESET_ALPHA_SHIFT)
    builder.buffer_quota(PROBE, PROBE_QUOTA_CELLS, c.QUOTA_RESET_ALPHA_SHIFT)
    builder.buffer_quota(BLOCKED, BLOCKED_QUOTA_CELLS, BLOCKED_ALPHA_SHIFT)
    ep.mark_every_module(builder)
    return builder.save(
        path,
        "pass-through modules marking at egress, DWRR weights 1:2:4:8, weighted and probe quotas, a quota for the backpressured module",
    )


class HostModel:
    """Host DMA that takes beats at a fixed rate and posts a receive descriptor for every packet it takes."""

    def __init__(self, env: NicEnv, rate: float, modules):
        self.env = env
        self.rate = rate
        self.modules = list(modules)
        self.tokens = 0.0
        self.start = None
        self.taken = dict.fromkeys(self.modules, 0)
        self.beats = {}
        env.tx_beat_hook = self.on_beat
        env.tx.set_pause_generator(self.pauses())

    def pauses(self):
        while True:
            if self.start is not None:
                self.tokens = min(self.tokens + self.rate, HOST_BURST_BEATS)
            yield self.tokens < 1

    def on_beat(self, cycle: int, module: int, keep: int, last: bool):
        self.tokens -= 1
        self.beats.setdefault(module, []).append((cycle, keep.bit_count()))
        if last and module in self.taken:
            self.taken[module] += 1

    async def run(self):
        """Post the first descriptors, then one for every packet taken."""
        env = self.env
        self.start = env.cycle
        for module in self.modules:
            await env.post_credits(module, HOST_INITIAL_CREDITS)
        while True:
            await ClockCycles(env.dut.clk, HOST_CREDIT_PERIOD)
            for module in self.modules:
                if self.taken[module]:
                    count, self.taken[module] = self.taken[module], 0
                    await env.post_credits(module, count)

    def delivered(self, module: int, first: int, last: int) -> int:
        return sum(count for cycle, count in self.beats.get(module, []) if first <= cycle < last)


@dataclass
class DwrrResult:
    delivered: dict
    window: tuple
    start: int
    latencies: list
    blocked: dict = field(default_factory=dict)
    offered: dict = field(default_factory=dict)
    depths: dict = field(default_factory=dict)
    held: list = field(default_factory=list)


def queue_spans(env: NicEnv, module: int):
    """Enqueue cycles of the module's admitted packets and the cycles their last beats left, both sorted."""
    enqueued = sorted(
        outcome.buffer.enqueue
        for outcome in env.model.outcomes
        if outcome.module == module and outcome.buffer and outcome.reason is None and not outcome.undecided
    )
    left = sorted(timing.last for outcome, timing in env.tx_checked if outcome.module == module)
    return enqueued, left


def backlog_gaps(env: NicEnv, module: int, first: int, last: int) -> list:
    """Cycles of the window at which the module's queue held no packet.

    A packet is in the queue from the cycle it is enqueued, which the model
    gives, until its last transmit beat.
    """
    enqueued, left = queue_spans(env, module)
    gaps = []
    for cycle in [first, *[cycle for cycle in left if first <= cycle < last]]:
        if bisect_right(enqueued, cycle) - bisect_right(left, cycle) < 1:
            gaps.append(cycle)
    return gaps


def queue_depths(env: NicEnv, module: int, first: int, last: int) -> list:
    """Packets in the module's queue sampled through the window."""
    enqueued, left = queue_spans(env, module)
    return [bisect_right(enqueued, cycle) - bisect_right(left, cycle) for cycle in range(first, last, DEPTH_SAMPLE_CYCLES)]


async def sample_buffer(env: NicEnv, samples: list):
    """BUFFER_RESERVED and BUFFER_HELD through the run."""
    while True:
        await ClockCycles(env.dut.clk, REGISTER_SAMPLE_CYCLES)
        cycle = env.cycle
        reserved = await env.read(c.REG_BUFFER_RESERVED)
        held = await env.read(c.REG_BUFFER_HELD)
        samples.append((cycle, reserved, held))


async def dwrr_run(env: AcceptanceEnv, slots: list, frames: list, with_blocked: bool) -> DwrrResult:
    label = "with the backpressured module" if with_blocked else "without the backpressured module"
    env.clear_run()
    await env.start()
    await env.load_image(dwrr_image(IMAGE_DIR / "dwrr.img"))
    if not hasattr(env, "enqueues"):
        await env.watch_enqueue()
    env.enqueues.clear()
    await env.post_credits(PROBE, CREDIT_MAX)

    # Host well below the weighted modules' offered load from the first frame on
    host = HostModel(env, host_rate(slots), WEIGHTS)
    env.log.info(
        "DWRR run %s: %d frames over %.0f cycles, host takes %.4f beats per cycle, weighted modules offer %.1f times their shares",
        label,
        len(slots),
        slots[-1].offset,
        host.rate,
        OVERSUBSCRIPTION,
    )

    # Frames at 200 Gb/s, the backpressured module's slots left idle without it
    start = env.cycle + 16
    host_task = cocotb.start_soon(host.run())
    held_samples = []
    sampler = cocotb.start_soon(sample_buffer(env, held_samples))
    for index, (slot, frame) in enumerate(zip(slots, frames)):
        await env.wait_until(start + int(slot.offset) - 1)
        if slot.module == BLOCKED and not with_blocked:
            continue
        env.send_nowait(frame, note=f"module {slot.module}")
        if index % 2000 == 0:
            open_answers = env.model.undecided_count()
            env.log.info("cycle %d: frame %d of %d sent, %d with an open buffer answer", env.cycle, index, len(slots), open_answers)
    await env.wait_rx_idle()
    input_end = start + int(max(slot.offset for slot in slots if slot.module in WEIGHTS))
    window = (start + WINDOW_LEAD_CYCLES, input_end)
    sampler.cancel()

    # Weighted queues drain, the backpressured module is still held
    weighted_left = lambda: sum(  # noqa: E731
        1 for module in [*WEIGHTS, PROBE] for outcome in env.model.expected[module] if not outcome.undecided
    )
    while weighted_left():
        await ClockCycles(env.dut.clk, 200)
    delivered = {module: host.delivered(module, *window) for module in WEIGHTS}
    latencies = probe_latencies(env, PROBE)

    # Blocked module: refused by its quota, every admitted packet enqueued
    blocked = {}
    if with_blocked:
        counters = env.model.counters[BLOCKED]
        admitted = len(env.model.expected[BLOCKED])
        enqueued = sum(1 for _, owner in env.enqueues if owner == BLOCKED)
        blocked = {
            "frames": counters[c.COUNTER_RX_PACKETS],
            "admitted": admitted,
            "enqueued": enqueued,
            "usage": env.model.buffer.usage(BLOCKED),
            "drops": {reason: counters[3 + reason] for reason in range(1, c.N_DROP_REASONS + 1) if counters[3 + reason]},
        }
        env.log.info("backpressured module %d: %s", BLOCKED, blocked)
        if enqueued != admitted:
            env.error(f"module {BLOCKED}: {admitted} packets admitted, {enqueued} enqueued")
        if set(blocked["drops"]) != {c.DROP_BUFFER_QUOTA}:
            env.error(f"module {BLOCKED} dropped with reasons {blocked['drops']}, only buffer quota expected")
        if blocked["usage"] > BLOCKED_QUOTA_CELLS:
            env.error(f"module {BLOCKED} holds {blocked['usage']} cells, above its quota")
        await env.post_credits(BLOCKED, CREDIT_MAX)

    host_task.cancel()
    env.tx.set_pause_generator(None)
    env.tx.pause = False
    env.tx_beat_hook = None
    await env.finish()
    if env.rx_ready_low:
        env.error(f"{label}: rx tready fell in {env.rx_ready_low} cycles")
    check_processed(env, label)

    # Every weighted queue backlogged through the window, each at its quota before it opens
    offered, depths = {}, {}
    for module in WEIGHTS:
        gaps = backlog_gaps(env, module, *window)
        if gaps:
            env.error(f"{label}: queue of module {module} empty in the window at cycles {gaps[:5]}")
        depths[module] = queue_depths(env, module, *window)
        frames = [frame for frame in env.rx_done if frame.outcome is not None and frame.outcome.module == module]
        refused = [frame.beats[-1] for frame in frames if frame.outcome.reason == c.DROP_BUFFER_QUOTA]
        if not refused or refused[0] >= window[0]:
            env.error(f"{label}: module {module} reached its quota at {refused[:1]}, after the window opens at {window[0]}")
        offered[module] = sum(len(frame.data) for frame in frames if window[0] <= frame.beats[-1] < window[1])
        env.log.info(
            "%s: module %d queue depth in the window %d to %d packets (mean %.1f), %d frames refused by its quota",
            label,
            module,
            min(depths[module]),
            max(depths[module]),
            sum(depths[module]) / len(depths[module]),
            len(refused),
        )

    # Held cells never past the quotas of the modules that hold them
    limit = len(WEIGHTS) * WEIGHTED_QUOTA_CELLS + PROBE_QUOTA_CELLS + (BLOCKED_QUOTA_CELLS if with_blocked else 0)
    steady = [reserved + held for cycle, reserved, held in held_samples if window[0] <= cycle < window[1]]
    env.log.info(
        "%s: reserved and held cells in the window %d to %d over %d samples, quotas add up to %d",
        label,
        min(steady, default=0),
        max(steady, default=0),
        len(steady),
        limit,
    )
    over = [sample for sample in held_samples if sample[1] + sample[2] > limit]
    if over or not steady:
        env.error(f"{label}: {len(steady)} register samples in the window, above the quotas {over[:3]}")
    depth_ranges = {module: (min(samples), max(samples)) for module, samples in depths.items()}
    held_range = [min(steady, default=0), max(steady, default=0)]
    return DwrrResult(delivered, window, start, latencies, blocked, offered, depth_ranges, held_range)


# UDP source port of a VLAN-tagged IPv4 frame
SPORT_OFFSET = 38


def udp_frame(module: int, size: int) -> bytes:
    packet = Ether(src="02:00:00:00:00:fe", dst="02:00:00:00:00:fd") / Dot1Q(vlan=100 + module)
    return pad(packet / IP(src="10.9.9.9", dst="10.8.8.8") / UDP(sport=1024, dport=80, chksum=0), size)


def dwrr_frames(slots: list) -> list:
    """Frames from one scapy template per module and size, each with its own UDP source port.

    The templates carry a zero UDP checksum, which IPv4 allows, so the port
    can change without building the frame again.
    """
    generator = random.Random(12)
    templates = {}
    frames = []
    for slot in slots:
        key = (slot.module, slot.size)
        if key not in templates:
            templates[key] = bytearray(udp_frame(slot.module, slot.size))
        frame = templates[key]
        frame[SPORT_OFFSET : SPORT_OFFSET + 2] = generator.randrange(1024, 65535).to_bytes(2, "big")
        frames.append(bytes(frame))
    return frames


def report_shares(env: NicEnv, result: DwrrResult, label: str) -> dict:
    total = sum(result.delivered.values())
    deviations = {}
    for module, weight in WEIGHTS.items():
        target = weight / sum(WEIGHTS.values())
        share = result.delivered[module] / total if total else 0.0
        deviations[module] = share / target - 1
        excess = result.offered.get(module, 0) / (target * total) if total else 0.0
        env.log.info("%s: module %d offered %.2f times its share in the window", label, module, excess)
        if excess < OVERSUBSCRIPTION_FLOOR:
            env.error(f"{label}: module {module} offered {excess:.2f} times its share, below {OVERSUBSCRIPTION_FLOOR}")
        env.log.info(
            "%s: module %d weight %d delivered %d bytes in cycles %d to %d, share %.4f, target %.4f, deviation %+.2f%%",
            label,
            module,
            weight,
            result.delivered[module],
            *result.window,
            share,
            target,
            100 * deviations[module],
        )
    return deviations


# Run without the backpressured module, shared by the two DWRR tests
def run_key() -> str | None:
    """Digest of the build and of every testbench source, or None without a build stamp."""
    stamp = build_root() / "top_nic" / "build.stamp"
    if not stamp.is_file():
        return None
    digest = hashlib.sha256(stamp.read_bytes())
    for path in sorted((REPO_ROOT / "dv").rglob("*.py")):
        digest.update(str(path.relative_to(REPO_ROOT)).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def save_alone(key: str | None, result: DwrrResult):
    """Keep a passing run for dwrr_backpressured_tenant. The file is replaced whole."""
    if key is None:
        return
    DWRR_DIR.mkdir(parents=True, exist_ok=True)
    partial = DWRR_DIR / f"alone.{os.getpid()}.tmp"
    partial.write_text(json.dumps({"key": key, "result": asdict(result)}))
    os.replace(partial, DWRR_DIR / "alone.json")


def load_alone(key: str | None) -> DwrrResult | None:
    path = DWRR_DIR / "alone.json"
    if key is None or not path.is_file():
        return None
    saved = json.loads(path.read_text())
    if saved["key"] != key:
        return None
    result = saved["result"]
    for name in ("delivered", "offered", "depths"):
        result[name] = {int(module): value for module, value in result[name].items()}
    result["window"] = tuple(result["window"])
    return DwrrResult(**result)


def shares_running(key: str | None) -> bool:
    """A live dwrr_shares simulation of the same build and sources has announced itself."""
    if key is None:
        return False
    for marker in DWRR_DIR.glob("running.*"):
        try:
            pid = int(marker.suffix[1:])
            if marker.read_text() != key:
                continue
            os.kill(pid, 0)
            return True
        except (ValueError, OSError):
            continue
    return False


async def alone_run(env: AcceptanceEnv, slots: list, frames: list, key: str | None) -> DwrrResult:
    """The run without the backpressured module, taken from dwrr_shares where it ran the same simulation.

    Both tests start from the same seeds, image and stimulus, so the run is
    the same one. Waiting for dwrr_shares lets the two long runs of this
    test go on side by side on two workers. Without a passing result of the
    same build and sources, the run is simulated here. The key is taken
    when the test starts, because the sources it loaded are the ones that
    count.
    """
    deadline = time.monotonic() + ALONE_WAIT_SECONDS
    while True:
        saved = load_alone(key)
        if saved is not None:
            env.log.info("run without the backpressured module taken from dwrr_shares: %s", saved.delivered)
            return saved
        if not shares_running(key) or time.monotonic() > deadline:
            break
        time.sleep(ALONE_POLL_SECONDS)
    env.log.info("no result of dwrr_shares for this build and these sources, running without the backpressured module here")
    return await dwrr_run(env, slots, frames, with_blocked=False)


@cocotb.test()
async def dwrr_shares(dut):
    """Four modules weighted 1:2:4:8 oversubscribe the host over 20,000 frames, each within 3% of its share."""
    env = await AcceptanceEnv.create(dut)
    key = run_key()
    marker = DWRR_DIR / f"running.{os.getpid()}"
    if key is not None:
        DWRR_DIR.mkdir(parents=True, exist_ok=True)
        marker.write_text(key)
    try:
        slots = dwrr_schedule()
        result = await dwrr_run(env, slots, dwrr_frames(slots), with_blocked=False)
        deviations = report_shares(env, result, "DWRR")
        check_latency(env, result.latencies, "latency under the DWRR run")

        # Shares first, so that a scheduler fault is named as such
        worst = max(deviations.values(), key=abs)
        assert all(abs(deviation) <= SHARE_TOLERANCE for deviation in deviations.values()), (
            f"a share deviates by {100 * worst:+.2f}%, the limit is 3%, beside {len(env.errors)} other errors"
        )
        env.assert_clean()
        save_alone(key, result)
    finally:
        marker.unlink(missing_ok=True)


@cocotb.test()
async def dwrr_backpressured_tenant(dut):
    """A fifth module without credit for the whole run moves no other module's bytes by more than 1%."""
    env = await AcceptanceEnv.create(dut)
    key = run_key()
    slots = dwrr_schedule()
    frames = dwrr_frames(slots)
    env.pipeline_results = {}
    beside = await dwrr_run(env, slots, frames, with_blocked=True)
    alone = await alone_run(env, slots, frames, key)
    report_shares(env, beside, "DWRR beside the backpressured module")
    check_latency(env, beside.latencies, "latency beside the backpressured module")
    moves = {}
    for module in WEIGHTS:
        moves[module] = beside.delivered[module] / alone.delivered[module] - 1
        env.log.info(
            "module %d: %d bytes alone, %d bytes beside the backpressured module, moved %+.3f%%",
            module,
            alone.delivered[module],
            beside.delivered[module],
            100 * moves[module],
        )
    env.assert_clean()
    steady = [tuple(cycle - result.start for cycle in result.window) for result in (alone, beside)]
    assert steady[0] == steady[1], f"steady parts differ from the start of traffic: {steady[0]} and {steady[1]}"
    worst = max(moves.values(), key=abs)
    assert all(abs(move) <= MOVE_TOLERANCE for move in moves.values()), f"delivered bytes moved by {100 * worst:+.3f}%"


# Buffer quota and dynamic threshold
def quota_image(path):
    builder = ImageBuilder()
    programs = []
    for module in range(c.N_TENANTS):
        builder.vlan_map(100 + module, module)
        builder.module_enable(module)
        programs.append(PassThrough(module, module % c.N_STAGES))
    build_image(programs, builder)
    builder.buffer_quota(STATIC, STATIC_QUOTA_CELLS, c.QUOTA_RESET_ALPHA_SHIFT)
    builder.buffer_quota(DYNAMIC, c.N_CELLS, 0)
    builder.buffer_quota(DYNAMIC_BESIDE, c.N_CELLS, 0)
    return builder.save(path, "a static quota of 300 cells on module 9 and alpha 1/16 on modules 10 and 13")


def threshold_limit(other_cells: int) -> int:
    """Cells a module with alpha 1/16 reaches with one-cell requests beside other_cells held by others.

    A request is granted while 16 * (usage + 1) <= 8192 - other_cells - usage,
    doc/buffer.rst "Admission", so the last grant leaves usage one above the
    largest usage that passes.
    """
    return (c.N_CELLS - other_cells - 16) // 17 + 1


async def send_spaced(env: NicEnv, module: int, sizes, generator: random.Random):
    """Frames with idle cycles between them, so that no answer hangs on the count timing of a neighbour."""
    for size in sizes:
        await env.send(tagged_frame(module, size, generator), note=f"module {module}")
        await env.rx.wait()
        await ClockCycles(env.dut.clk, FRAME_GAP_CYCLES)
    await ClockCycles(env.dut.clk, 200)


async def buffer_counts(env: NicEnv):
    await env.wait_rx_idle()
    await ClockCycles(env.dut.clk, 300)
    reserved = await env.read(c.REG_BUFFER_RESERVED)
    held = await env.read(c.REG_BUFFER_HELD)
    expected = env.model.buffer.totals()
    if (reserved, held) != expected:
        env.error(f"buffer reserved {reserved} and held {held}, model {expected}")
    return reserved + held


async def release(env: NicEnv, modules):
    await env.post_all_credits(modules=modules)
    await env.drain()
    await ClockCycles(env.dut.clk, RELEASE_SETTLE_CYCLES)


@cocotb.test()
async def buffer_quota_and_threshold(dut):
    """A static quota and the dynamic threshold set from the image, at the top level."""
    env = await AcceptanceEnv.create(dut)
    await env.start()
    await env.load_image(quota_image(IMAGE_DIR / "quota.img"))
    generator = random.Random(13)

    # Static quota: mixed frames without credit, then single cells until refused
    await send_spaced(env, STATIC, [60, 1000, 9212, 300, 200, 2000, 129] * 6, generator)
    await send_spaced(env, STATIC, [60] * 80, generator)
    held = await buffer_counts(env)
    usage = env.model.buffer.usage(STATIC)
    refused = env.model.counters[STATIC][3 + c.DROP_BUFFER_QUOTA]
    env.log.info("static quota %d: module %d holds %d cells, %d frames refused", STATIC_QUOTA_CELLS, STATIC, held, refused)
    if held != STATIC_QUOTA_CELLS or usage != STATIC_QUOTA_CELLS or not refused:
        env.error(f"module {STATIC} holds {held} cells (model {usage}), {refused} refused, quota {STATIC_QUOTA_CELLS}")
    await release(env, [STATIC])

    # Dynamic threshold with alpha 1/16 on an empty buffer
    alone_limit = threshold_limit(0)
    await send_spaced(env, DYNAMIC, [60] * (alone_limit + 40), generator)
    alone = await buffer_counts(env)
    env.log.info("alpha 1/16 alone: module %d holds %d cells, the specification gives %d", DYNAMIC, alone, alone_limit)
    if alone != alone_limit:
        env.error(f"module {DYNAMIC} holds {alone} cells alone, the specification gives {alone_limit}")
    await release(env, [DYNAMIC])

    # Other modules hold cells, the free pool shrinks and so does the threshold of a module without credit
    for module, count in zip(FILLERS, (60, 50)):
        for _ in range(count):
            env.send_nowait(tagged_frame(module, c.MAX_STREAM_BYTES, generator), note=f"module {module}")
    others = await buffer_counts(env)
    beside_limit = threshold_limit(others)
    await send_spaced(env, DYNAMIC_BESIDE, [60] * (beside_limit + 40), generator)
    beside = await buffer_counts(env) - others
    env.log.info(
        "alpha 1/16 beside %d cells of other modules: module %d holds %d cells, the specification gives %d",
        others,
        DYNAMIC_BESIDE,
        beside,
        beside_limit,
    )
    if beside != beside_limit or beside >= alone:
        env.error(
            f"module {DYNAMIC_BESIDE} holds {beside} cells beside {others}, the specification gives {beside_limit}"
        )

    # Every cell comes back
    await env.post_all_credits(modules=[DYNAMIC_BESIDE, *FILLERS])
    await env.finish()
    env.report_outcomes()


# Full reload of one module
def overlay_rows(builder: ImageBuilder) -> dict:
    """Rows of a builder by (resource, stage, index), the last write of each row kept."""
    return {(record.resource, record.stage, record.index): record for record in builder.records}


def reload_records(old_program, generator: random.Random) -> list:
    """Drop mode, every row of the module rewritten in the idle bank, commit, drop mode off."""
    module, stage, bank = old_program.module, old_program.stage, 1 - old_program.bank
    routes = {
        address: (0x02_CC_00_00_00_00 | generator.getrandbits(24), address ^ generator.getrandbits(8))
        for address in old_program.routes
    }
    program = Ipv4Router(module, stage, routes, bank=bank)
    program.partition = old_program.partition
    staged = ImageBuilder()
    table = ExactTable(stage, seed=generator.getrandbits(16))
    program.configure(staged, table)
    table.emit(staged)
    rows = overlay_rows(staged)

    builder = ImageBuilder()
    builder.drop_mode(module, True)

    # Overlay rows of every stage, the parser and the deparser in the idle bank
    def overlay(resource, stage_number, index):
        record = rows.get((resource, stage_number, index))
        row = record.row() if record is not None else 0
        builder.write(resource, row, module=module, bank=bank, index=index, stage=stage_number)

    for index in range(c.RESOURCE_DEPTH[c.RES_PARSE_STATE]):
        overlay(c.RES_PARSE_STATE, 0, index)
    for index in range(c.RESOURCE_DEPTH[c.RES_PARSE_TRANS]):
        overlay(c.RES_PARSE_TRANS, 0, index)
    for stage_number in range(c.N_STAGES):
        for resource in (c.RES_KEY_EXTRACT, c.RES_KEY_MASK, c.RES_SEGMENT):
            overlay(resource, stage_number, 0)
        for index in range(c.RESOURCE_DEPTH[c.RES_VLIW]):
            overlay(c.RES_VLIW, stage_number, index)
    overlay(c.RES_DEPARSE, 0, 0)

    # Partitioned rows: action rows ahead of the match entries that point at them
    part = program.partition
    buckets = [
        way * c.EXACT_BUCKETS + bucket
        for way in range(2)
        for bucket in range(part.exact_base, part.exact_base + part.exact_count)
    ]
    stash = range(part.stash_base, part.stash_base + part.stash_count)
    for index in buckets:
        for slot in range(c.EXACT_SLOTS):
            action = (index // c.EXACT_BUCKETS) * 4096 + (index % c.EXACT_BUCKETS) * 4 + slot
            record = rows.get((c.RES_ACTION, stage, action))
            builder.write(c.RES_ACTION, record.row() if record else 0, index=action, stage=stage)
    for index in stash:
        record = rows.get((c.RES_ACTION, stage, c.ACTION_STASH_FIRST + index))
        builder.write(c.RES_ACTION, record.row() if record else 0, index=c.ACTION_STASH_FIRST + index, stage=stage)
    for index in buckets:
        record = rows.get((c.RES_EXACT_BUCKET, stage, index))
        builder.write(c.RES_EXACT_BUCKET, record.row() if record else 0, index=index, stage=stage)
    for index in stash:
        record = rows.get((c.RES_STASH, stage, index))
        builder.write(c.RES_STASH, record.row() if record else 0, index=index, stage=stage)
    # Egress program in the idle bank
    ep.mark_every_module(builder, [module], bank=bank)
    builder.commit(module)
    builder.drop_mode(module, False)
    return builder.records


def reload_schedule(duration: int, seed: int = 14) -> list:
    """Frames of all 33 modules at 200 Gb/s, the reloaded module in every fourth slot."""
    generator = random.Random(seed)
    slots = []
    offset = 0.0
    index = 0
    others = [module for module in range(c.N_MODULES) if module not in (RELOADED, RELOAD_PROBE)]
    while offset < duration:
        if index % RELOAD_PROBE_SLOT == RELOAD_PROBE_SLOT // 2:
            module, size = RELOAD_PROBE, 60
        elif index % RELOADED_SLOT == 0:
            module, size = RELOADED, 60
        else:
            module, size = generator.choice(others), generator.choice(RELOAD_SIZES)
        slots.append(Slot(offset, module, size))
        offset += wire_cycles(size)
        index += 1
    return slots


@dataclass
class ReloadRun:
    others: list
    side_frames: list
    side_packets: list
    start: int
    headers: list
    reloading_drops: int
    latencies: list


async def reload_run(env: AcceptanceEnv, slots, frames, records) -> ReloadRun:
    label = "with the reload" if records else "without the reload"
    env.clear_run()
    env.side_modules = {RELOADED}
    await env.start()
    await env.load_image(TENANT_IMAGE)
    await env.configure(ep.mark_every_module(ImageBuilder()))
    if not hasattr(env, "enqueues"):
        await env.watch_enqueue()
    env.enqueues.clear()
    await env.post_all_credits(modules=[module for module in range(c.N_MODULES) if module != RELOADED])

    # Start on a fixed cycle after reset, so that both runs line up
    start = env.cycle + 256 - env.cycle % 256
    env.log.info("reload run %s: %d frames from cycle %d", label, len(slots), start)
    for index, (slot, frame) in enumerate(zip(slots, frames)):
        await env.wait_until(start + int(slot.offset) - 1)
        if index == 0 and records:
            cocotb.start_soon(send_records_at(env, records, start + RELOAD_LEAD_CYCLES))
        env.send_nowait(frame, note="side" if slot.module == RELOADED else f"module {slot.module}")
    await env.wait_rx_idle()
    await env.drain()
    latencies = probe_latencies(env, RELOAD_PROBE)

    # The reloaded module's packets leave once it has credit
    await env.post_credits(RELOADED, CREDIT_MAX)
    expected = len(env.side_frames)
    for _ in range(200):
        if len(env.side_packets) >= expected:
            break
        await ClockCycles(env.dut.clk, 100)
    await ClockCycles(env.dut.clk, 200)
    drops = await count_reloading_drops(env)
    others = [(module, data) for module, data in env.tx_log if module != RELOADED]
    check_processed(env, label)
    side_counters(env)
    await env.check_counters()
    await env.audit_cells()
    return ReloadRun(
        others,
        list(env.side_frames),
        list(env.side_packets),
        start,
        list(env.mgmt_headers),
        drops,
        latencies,
    )


async def send_records_at(env: NicEnv, records, cycle: int):
    """Records on the management stream only, because the model cannot place them between frames."""
    await env.wait_until(cycle)
    for record in records:
        await env.mgmt.send(record_frame(record.words()))


def per_module(pairs) -> dict:
    """Packets of each module in order, from (module, data) pairs."""
    packets = {}
    for module, data in pairs:
        packets.setdefault(module, []).append(data)
    return packets


def side_counters(env: AcceptanceEnv):
    """Counters of the reloaded module from its frames and the packets seen at the transmit port."""
    counters = env.model.counters[RELOADED]
    counters[c.COUNTER_RX_PACKETS] = len(env.side_frames)
    counters[c.COUNTER_RX_BYTES] = sum(min(len(frame.data), c.RX_BYTES_SATURATION) for frame in env.side_frames)
    counters[c.COUNTER_TX_PACKETS] = len(env.side_packets)
    counters[c.COUNTER_TX_BYTES] = sum(len(data) for data, _ in env.side_packets)
    egress = sum(1 for launch in env.launches if launch.module == RELOADED and launch.reloading)
    counters[3 + c.DROP_MODULE_RELOAD] = len(env.side_frames) - len(env.side_packets) - egress
    counters[c.EGRESS_DROP_COUNTER[c.DROP_MODULE_RELOAD]] = egress


async def count_reloading_drops(env: NicEnv) -> int:
    """Frames of the reloaded module dropped as reloading, at ingress or at the egress launch.

    A packet queued before drop mode on is dropped at its egress launch and
    counted at index 21, a frame that arrives in drop mode at ingress.
    """
    ingress = await env.read_counter(RELOADED, 3 + c.DROP_MODULE_RELOAD)
    egress = await env.read_counter(RELOADED, c.EGRESS_DROP_COUNTER[c.DROP_MODULE_RELOAD])
    return ingress + egress


def egress_prediction(model: BlockModel, frame: bytes, module: int, bank: int):
    """The packet of a frame after both passes on one bank and its output, or None for a drop.

    The reload tests' egress programs read no metadata, so an idle egress
    is taken for M3 and M4.
    """
    outcome = Outcome(0, module, None)
    reason, packet = model.pipeline(frame, module, bank, outcome)
    if reason is not None:
        return None
    header_length = len(packet) - max(0, len(frame) - c.WINDOW_BYTES)
    result = egress_pass(model.config, packet, header_length, module, bank, outcome.port, outcome.bridged, 2, 0, 0)
    return None if result.dropped else (result.packet, outcome.port)


@cocotb.test()
async def full_reload(dut):
    """One module reloaded in full while the other 32 run at line rate, their output unchanged."""
    env = await AcceptanceEnv.create(dut)
    generator = random.Random(15)
    duration = RELOAD_LEAD_CYCLES + 4000 + RELOAD_TAIL_CYCLES
    slots = reload_schedule(duration)
    tenants = tenant_set(TENANT_SEED)
    configure(tenants, seed=TENANT_SEED)
    by_module = {tenant.module: tenant for tenant in tenants}
    frames = [frame_for(by_module[slot.module], generator, slot.size, hit=True) for slot in slots]
    old_program = by_module[RELOADED].program
    records = reload_records(old_program, random.Random(16))
    env.log.info("full reload of module %d: %d records, %d words", RELOADED, len(records), sum(len(r.words()) for r in records))

    # Predictions of the reloaded module's frames on its old and its new bank
    old_model = BlockModel()
    old_model.load_image(TENANT_IMAGE)
    old_model.load_words(ep.mark_every_module(ImageBuilder()).words())
    new_model = copy.deepcopy(old_model)
    new_model.apply_records(records)

    def prediction(model, frame, bank):
        predicted = egress_prediction(model, frame, RELOADED, bank)
        return predicted and predicted[0]

    baseline = await reload_run(env, slots, frames, [])
    reloaded = await reload_run(env, slots, frames, records)

    # Other modules: bit-identical output, packet for packet and in each module's order. The
    # reloaded module's backlog drains as reloading drops while its drop mode is on, so it
    # takes its DWRR turns and the order between modules is not compared.
    without, within = per_module(baseline.others), per_module(reloaded.others)
    for module in sorted(set(without) | set(within)):
        one, two = without.get(module, []), within.get(module, [])
        if one != two:
            first = next((index for index, pair in enumerate(zip(one, two)) if pair[0] != pair[1]), min(len(one), len(two)))
            env.error(
                f"module {module}: output differs from packet {first} on, {len(one)} packets without the reload, "
                f"{len(two)} with it"
            )
    env.log.info("other modules: %d packets, identical with and without the reload: %s", len(reloaded.others), without == within)

    # Reloaded module: old bank, then reloading drops, then new bank, never a mix
    side_frames = reloaded.side_frames
    old = [prediction(old_model, frame.data, 0) for frame in side_frames]
    new = [prediction(new_model, frame.data, 1) for frame in side_frames]
    sent = [data for data, _ in reloaded.side_packets]
    drops = reloaded.reloading_drops
    kept_old = 0
    while kept_old < len(sent) and sent[kept_old] == old[kept_old]:
        kept_old += 1
    first_new = kept_old + drops
    if len(sent) + drops != len(side_frames):
        env.error(f"module {RELOADED}: {len(side_frames)} frames, {len(sent)} sent and {drops} dropped as reloading")
    for position in range(kept_old, len(sent)):
        if first_new + position - kept_old >= len(new) or sent[position] != new[first_new + position - kept_old]:
            env.error(f"module {RELOADED}: packet {position} is neither its old-bank nor its new-bank packet")
            break
    if baseline.side_packets and [data for data, _ in baseline.side_packets] != old:
        env.error(f"module {RELOADED} without the reload did not send its old-bank packets")

    # Commit accepted to the first packet launched on the new bank
    opcode = lambda word: word >> 60  # noqa: E731
    module_of = lambda word: (word >> 39) & 0x3F  # noqa: E731
    commits = [cycle for cycle, word in reloaded.headers if opcode(word) == c.OP_COMMIT and module_of(word) == RELOADED]
    drop_on = [cycle for cycle, word in reloaded.headers if opcode(word) == c.OP_DROP_ON and module_of(word) == RELOADED]
    reload_cycles = None
    if not commits or first_new >= len(side_frames):
        env.error("no commit record seen, or no packet launched on the new bank")
    else:
        launch = side_frames[first_new].beats[-1] + c.LAUNCH_DELAY
        reload_cycles = launch - commits[0]
        previous = side_frames[first_new - 1].beats[-1] + c.LAUNCH_DELAY if first_new else None
        env.log.info(
            "drop mode on accepted in cycle %d, commit in cycle %d, first packet on the new bank launched in cycle %d "
            "(%d cycles after the commit), the module's frame before it in cycle %s, %d frames dropped as reloading",
            drop_on[0] if drop_on else -1,
            commits[0],
            launch,
            reload_cycles,
            previous,
            drops,
        )

    check_latency(env, baseline.latencies, "latency without the reload")
    check_latency(env, reloaded.latencies, "latency during the reload")
    env.assert_clean()
    assert reload_cycles is not None and reload_cycles <= RELOAD_LIMIT, (
        f"first packet on the new bank {reload_cycles} cycles after the commit, the limit is {RELOAD_LIMIT}"
    )
