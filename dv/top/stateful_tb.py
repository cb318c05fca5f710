"""Stateful NIC top-level tests"""

import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.common.harness import build_root
from dv.model.image import ExactEntry, ExactTable, ImageBuilder, Partition, data_slice, imm, key_bits, source, vliw_row
from dv.model.mns_model import constants as c
from dv.model.mns_model.block import Outcome
from dv.model.mns_model.records import Record
from dv.model.programs import (
    COMMAND_NONE,
    COUNT,
    COUNT_BYTES_ONLY,
    COUNT_READ,
    COUNT_RETURN_OLD,
    STATS,
    STATS_LENGTH,
    TRACK_MIN_MAX,
    TRACK_READ,
    TRACK_RETURN_ORDER,
    TRACK_SATURATE,
    TRACK_SATURATE_ONLY,
    TRACK_WRITE_ONLY,
    FlowCounter,
    PassThrough,
    Tracker,
    build_image,
    state_row,
    stats_parse_graph,
    transition_row,
    write_parse_graph,
)
from dv.model.traffic import stats_fields, stats_frame
from dv.top.port_set import PortSet
from dv.top.top_env import NicEnv, record_frame

IMAGE_DIR = build_root() / "top_nic" / "images"
# 200 Gb/s at 2.5 ns is 500 bits per cycle on the wire
WIRE_BITS_PER_CYCLE = 500
ALL_ONES = 0xFFFF_FFFF
# Requirements, acceptance: first packet on the new banks at most 150 cycles after the commit
COMMIT_TO_NEW_BANK = 150
# Frames of a module around a commit whose bank only the hardware decides
COMMIT_WINDOW_CYCLES = 400
# Frame end to the deparser output, so a frame that ended this close to a flip is still in the pipeline
PIPELINE_CYCLES = 90

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}


def wire_cycles(stream_bytes: int) -> float:
    return (stream_bytes + c.FCS_BYTES + c.WIRE_OVERHEAD_BYTES) * 8 / WIRE_BITS_PER_CYCLE


def classify(builder: ImageBuilder, modules):
    for module in modules:
        builder.vlan_map(100 + module, module)
        builder.module_enable(module)


def returned(outcome) -> tuple:
    """First and second result words of a transmitted stats frame."""
    return stats_fields(outcome.packet)[2:]


def checked_of(env: NicEnv, module: int, first: int = 0) -> list:
    return [outcome for outcome, _ in env.tx_checked[first:] if outcome.module == module]


# Independent sequential reference of the tenant programs, from the table of operations
def counter_step(words: list, command: int, value: int, length: int) -> tuple:
    if command == COUNT:
        words[0] = (words[0] + 1) & ALL_ONES
        words[1] = (words[1] + length) & ALL_ONES
        return words[0], words[1]
    if command == COUNT_BYTES_ONLY:
        words[1] = (words[1] + length) & ALL_ONES
        return value, words[1]
    if command == COUNT_RETURN_OLD:
        old = words[0]
        words[0] = (words[0] + 1) & ALL_ONES
        return old, 0
    if command == COUNT_READ:
        return words[0], words[1]
    return value, 0


def tracker_step(words: list, command: int, value: int) -> tuple:
    old = list(words)
    if command in (TRACK_SATURATE, TRACK_SATURATE_ONLY):
        words[0] = min(words[0] + value, ALL_ONES)
    if command == TRACK_MIN_MAX:
        words[0], words[1] = min(words[0], value), max(words[1], value)
    if command in (TRACK_SATURATE, TRACK_WRITE_ONLY) and value > Tracker.threshold:
        words[1] = value
    return {
        TRACK_SATURATE: (words[0], old[1]),
        TRACK_MIN_MAX: (words[0], words[1]),
        TRACK_READ: (old[0], old[1]),
        TRACK_SATURATE_ONLY: (words[0], 0),
        TRACK_WRITE_ONLY: (value, words[1]),
        TRACK_RETURN_ORDER: (old[1], 7),
    }.get(command, (value, 0))


class SentLog:
    """Stats frames of one module in the order they were sent, with what the reference expects back."""

    def __init__(self):
        self.expected = []

    def check(self, env: NicEnv, module: int, name: str):
        outcomes = checked_of(env, module)
        assert len(outcomes) == len(self.expected), f"{name}: {len(outcomes)} packets left, {len(self.expected)} sent"
        for position, (outcome, want) in enumerate(zip(outcomes, self.expected)):
            seen = returned(outcome)
            if seen != want:
                env.error(f"{name} packet {position}: model returns {seen}, sequential reference {want}")
        env.log.info("%s: %d packets, each result against the sequential reference", name, len(outcomes))


@cocotb.test()
async def same_word_line_rate(dut):
    """One flow updating one word on consecutive cycles, each result checked and the words read back."""
    env = await NicEnv.create(dut)
    await env.start()
    counter, tracker = FlowCounter(20, 3), Tracker(21, 6, initial=[(0, 4, 0xFFFF_0000)])
    builder = ImageBuilder()
    classify(builder, (20, 21))
    build_image([counter, tracker], builder)
    await env.load_image(builder.save(IMAGE_DIR / "same_word.img", "a flow counter and a tracker"))
    await env.post_all_credits(modules=(20, 21))
    generator = random.Random(31)

    # 60-byte frames of one flow, one per cycle
    counts, sent = [0, 0], SentLog()
    env.log.info("cycle %d: 300 counter frames back to back on one word", env.cycle)
    for _ in range(300):
        env.send_nowait(stats_frame(120, COUNT, 5, 0), note="count")
        sent.expected.append(counter_step(counts, COUNT, 0, 60))
    await env.wait_rx_idle()

    # At 200 Gb/s with jumbo frames and every counter command
    env.log.info("cycle %d: 200 counter frames at 200 Gb/s with jumbo frames", env.cycle)
    start = env.cycle + 10
    offset = 0.0
    for _ in range(200):
        size = generator.choice((60, 60, 60, 61, 128, 1496, 9212))
        command = generator.choice((COUNT, COUNT, COUNT_BYTES_ONLY, COUNT_RETURN_OLD))
        value = generator.getrandbits(32)
        await env.wait_until(start + int(offset) - 1)
        env.send_nowait(stats_frame(120, command, 5, value, size), note="count")
        sent.expected.append(counter_step(counts, command, value, size))
        offset += wire_cycles(size)
    await env.wait_rx_idle()

    # Saturating counter from 0xFFFF0000 in steps of 0x100, then every tracker command on one word
    tracked, words = SentLog(), [0xFFFF_0000, 0]
    env.log.info("cycle %d: tracker frames back to back, saturating and mixed", env.cycle)
    for _ in range(300):
        env.send_nowait(stats_frame(121, TRACK_SATURATE_ONLY, 4, 0x100), note="saturate")
        tracked.expected.append(tracker_step(words, TRACK_SATURATE_ONLY, 0x100))
    commands = (TRACK_SATURATE, TRACK_MIN_MAX, TRACK_WRITE_ONLY, TRACK_RETURN_ORDER, TRACK_READ)
    other = [0, 0]
    for _ in range(300):
        command = generator.choice(commands)
        value = generator.choice((generator.getrandbits(32), generator.getrandbits(12), 0x8000_0000, 0x8000_0001))
        env.send_nowait(stats_frame(121, command, 9, value), note="track")
        tracked.expected.append(tracker_step(other, command, value))
    await env.wait_rx_idle()

    # Read the final words back in the data path, since no register reaches them
    env.send_nowait(stats_frame(120, COUNT_READ, 5, 0), note="read")
    sent.expected.append(counter_step(counts, COUNT_READ, 0, 60))
    for index, state in ((4, words), (9, other)):
        env.send_nowait(stats_frame(121, TRACK_READ, index, 0), note="read")
        tracked.expected.append(tracker_step(state, TRACK_READ, 0))
    await env.finish()

    # Every result against the independent reference, and the words read back
    sent.check(env, 20, "flow counter")
    tracked.check(env, 21, "tracker")
    final = returned(checked_of(env, 20)[-1])
    env.log.info("flow counter read back: %d packets, %d bytes", *final)
    assert final == tuple(counts), f"counter words read back {final}, expected {counts}"
    saturated = [returned(outcome)[0] for outcome in checked_of(env, 21)[:300]]
    assert saturated.count(ALL_ONES) == 45, f"{saturated.count(ALL_ONES)} saturated results"
    assert returned(checked_of(env, 21)[-2]) == (ALL_ONES, 0)
    env.assert_clean()


@cocotb.test()
async def segment_limit(dut):
    """Stateful indices on the segment limit and the array end, with and without a stateful ALU."""
    await segment_limit_sequence(await NicEnv.create(dut), PortSet())


async def segment_limit_sequence(env: NicEnv, ports: PortSet):
    """The segment limit cases one at a time and then back to back, dealt over the ports."""
    env.log_frames = True
    await env.start()
    counter, tracker = FlowCounter(22, 2, words=(16, 8)), Tracker(23, 5)
    builder = ImageBuilder()
    classify(builder, (22, 23))
    build_image([counter, tracker], builder)

    # The tracker's ranges end at the array end, and array 1 runs past it
    part = tracker.partition
    builder.segment(
        5,
        23,
        0,
        ternary_base=part.ternary_base,
        ternary_count=part.ternary_count,
        sf0_offset=c.STATEFUL_WORDS - 16,
        sf0_range=16,
        sf0_container=tracker.stateful_container,
        sf1_offset=c.STATEFUL_WORDS - 8,
        sf1_range=16,
        sf1_container=tracker.stateful_container,
    )
    await ports.load_image(env, builder.save(ports.image_dir / "segment_limit.img", "stateful ranges on their limits"))
    await ports.post_credits(env, modules=(22, 23))

    # (module, command, index, dropped) with array 0 of 16 words and array 1 of 8 words for module 22
    cases = [
        (22, COUNT, 7, False),
        (22, COUNT, 8, True),
        (22, COUNT_RETURN_OLD, 8, False),
        (22, COUNT_RETURN_OLD, 15, False),
        (22, COUNT_RETURN_OLD, 16, True),
        (22, COUNT_BYTES_ONLY, 7, False),
        (22, COUNT_BYTES_ONLY, 8, True),
        (22, COMMAND_NONE, 8, False),
        (22, COMMAND_NONE, 16, False),
        (22, COMMAND_NONE, 0xFFFF, False),
        (22, 0x0077, 0xFFFF, False),
        (23, TRACK_SATURATE_ONLY, 15, False),
        (23, TRACK_SATURATE_ONLY, 16, True),
        (23, TRACK_WRITE_ONLY, 7, False),
        (23, TRACK_WRITE_ONLY, 8, True),
        (23, TRACK_SATURATE, 7, False),
        (23, TRACK_SATURATE, 8, True),
        (23, TRACK_READ, 15, True),
        (23, COMMAND_NONE, 15, False),
        (23, COMMAND_NONE, 0xFFFF, False),
    ]
    env.log.info("cycle %d: each limit case alone", env.cycle)
    for module, command, index, _ in cases:
        await ports.send(env, stats_frame(100 + module, command, index, 0x9000_0000 | index), note=f"index {index}")
        await ClockCycles(env.dut.clk, 20)
    await env.drain()
    for frame, (module, command, index, dropped) in zip(env.rx_done, cases):
        reason = frame.outcome.reason
        want = c.DROP_STATEFUL_RANGE if dropped else None
        assert reason == want, f"module {module} command {command} index {index}: model gives {reason}"

    # The same cases back to back, so range flags of neighbours meet in the pipeline
    env.log_frames = False
    env.log.info("cycle %d: 600 limit cases back to back", env.cycle)
    generator = random.Random(32)
    first = len(env.rx_done)
    for _ in range(600):
        module, command, index, _ = generator.choice(cases)
        ports.send_nowait(env, stats_frame(100 + module, command, index, generator.getrandbits(32)), note="limit")
    await env.finish()
    drops = sum(frame.outcome.reason == c.DROP_STATEFUL_RANGE for frame in env.rx_done[first:])
    env.log.info("%d of 600 frames dropped for their stateful range", drops)
    top = env.model.config.stages[5].stateful
    assert top[0].get(c.STATEFUL_WORDS - 1) and top[1].get(c.STATEFUL_WORDS - 1), "the last word was never written"


# Marker program for the commit test: every overlay of every stage differs between the banks
MARKER = 12
MARKER_OFFSET = STATS_LENGTH
MARKER_VALUES = tuple(0x1110 * (stage + 1) + stage for stage in range(8))
PUSHED = bytes.fromhex("02000000aa0102000000aa02") + b"\x88\xb5"


def marker_container(stage: int, bank: int) -> int:
    """H container holding marker word `stage` after the parser of the bank."""
    return stage if bank == 0 else 7 - stage


def marker_image(builder: ImageBuilder, module: int, bank: int, ternary_base: int):
    """Parser, every stage and the deparser of one bank of the marker program."""
    states, transitions = stats_parse_graph()
    extracts = [(f"H{marker_container(word, bank)}", 2 * word) for word in range(8)]
    states[MARKER] = state_row(16, extracts=extracts)
    transitions = [*transitions[:-1], transition_row(STATS, lookahead_mask=0, next_state=MARKER), transitions[-1]]
    write_parse_graph(builder, module, bank, states, transitions)
    for stage in range(c.N_STAGES):
        container = marker_container(stage, bank)
        index = ternary_base + stage
        builder.key_extract(stage, module, bank, h0_sel=container, pred_op=7)
        builder.key_mask(stage, module, bank, key_bits(h0=0xFFFF, predicate=1))
        builder.segment(stage, module, bank, ternary_base=index, ternary_count=1, default_action=2)
        alus = {f"H{container}": ("xor", source(f"H{container}"), data_slice(0))}
        if bank == 1 and stage == c.N_STAGES - 1:
            alus["M1"] = ("or", source("M1"), imm(c.M1_PUSH_EN))
        builder.vliw(stage, module, bank, 1, vliw_row(alus))
        builder.vliw(stage, module, bank, 2, vliw_row({f"H{container}": ("add", source(f"H{container}"), imm(1))}))
        builder.action(stage, c.ACTION_TERNARY_FIRST + index, 1, 0x0101 * (stage + 1) + 0x4000 * (bank + 1))
        key = key_bits(h0=MARKER_VALUES[stage], predicate=1)
        builder.ternary(stage, index, module, key, key_bits(h0=0xFFFF, predicate=1))
    builder.deparse(module, bank, PUSHED if bank else b"", push_len=len(PUSHED) if bank else 0)


def marker_frame(module: int, sequence: int) -> bytes:
    marker = b"".join(value.to_bytes(2, "big") for value in MARKER_VALUES)
    return stats_frame(100 + module, 0, sequence & 0xFFFF, sequence & ALL_ONES, extra=marker)


class BankWindow:
    """Frames of one module between a commit and its flip, predicted on both banks.

    The hardware decides at which frame the flip falls. Each frame must
    match the old bank or the new bank as a whole, and once one frame of
    the module has used the new bank every later one must as well.
    """

    def __init__(self, env: NicEnv, module: int, new_bank: int):
        self.env = env
        self.module = module
        self.new_bank = new_bank
        self.open = False
        self.alternatives = {}
        self.first_new = None
        self.last_old = None
        self.receive = env.model.receive
        env.model.receive = self.predict
        env.board.resolve = self.resolve

    def predict(self, frame, *args, **kwargs):
        outcome = self.receive(frame, *args, **kwargs)
        if self.open and outcome.module == self.module and outcome.reason is None:
            other = Outcome(outcome.sequence, self.module, None, length=outcome.length, bank=self.new_bank)
            reason, packet = self.env.model.pipeline(bytes(frame), self.module, self.new_bank, other)
            self.alternatives[outcome.sequence] = (reason, packet)
        return outcome

    def resolve(self, module: int, outcome, data: bytes):
        """The packet the module must have sent for this outcome."""
        if outcome.sequence not in self.alternatives:
            return outcome.packet
        reason, packet = self.alternatives[outcome.sequence]
        use_new = self.first_new is not None or (reason is None and data == packet and data != outcome.packet)
        if not use_new:
            self.last_old = outcome.sequence
            return outcome.packet
        if self.first_new is None:
            self.first_new = outcome.sequence
        model = self.env.model
        model.count(module, c.COUNTER_TX_BYTES, len(packet) - len(outcome.packet))
        outcome.packet, outcome.bank = packet, self.new_bank
        return packet


async def commit_amid(env, module: int, send_round, where: str = ""):
    """Rounds of frames from send_round(sequence) with one commit of the module in their midst.

    Returns the cycle the commit record was taken and the window of frames around it.
    """
    new_bank = env.model.config.active_bank[module] ^ 1
    window = BankWindow(env, module, new_bank)
    running = [True]

    async def traffic():
        sequence = 0
        while running[0]:
            sequence += 1
            send_round(sequence)
            await env.wait_rx_idle()

    # Open the window well before the commit, so that it holds the last old-bank frames
    sender = cocotb.start_soon(traffic())
    await ClockCycles(env.dut.clk, 300)
    window.open = True
    await ClockCycles(env.dut.clk, PIPELINE_CYCLES)
    record = Record(c.OP_COMMIT, module=module)
    await env.mgmt.send(record_frame(record.words()))
    await env.mgmt.wait()
    committed = env.cycle
    env.log.info("cycle %d: commit of module %d taken with its frames in flight%s", committed, module, where)
    await ClockCycles(env.dut.clk, COMMIT_WINDOW_CYCLES)

    # Frames that end from here on are predicted on the new bank alone
    window.open = False
    env.model.apply_records([record])
    await ClockCycles(env.dut.clk, 300)
    running[0] = False
    await sender
    await env.drain()
    env.model.receive = window.receive
    env.board.resolve = None
    return committed, window


async def commit_under_traffic(env: NicEnv, module: int, frame_of, others, generator, gap: int = 3, ports=None):
    """Frames of the module on every port with others between them, and one commit in their midst.

    The gap of other frames is shared by the ports, so each port of the switch build sends one.
    """
    ports = ports or PortSet()
    others_per_port = -(-gap // ports.share)

    def send_round(sequence):
        for port in ports.numbers:
            ports.send_nowait(env, frame_of(sequence), "committing", port)
            for _ in range(others_per_port):
                ports.send_nowait(env, generator.choice(others)(generator), "other", port)

    return await commit_amid(env, module, send_round, "" if ports.share == 1 else f" on {ports.share} ports")


def bank_switch_report(env: NicEnv, committed: int, window: BankWindow, name: str):
    """The flip falls between two frames, within the bound, with old frames still in the pipeline."""
    assert window.first_new is not None, f"{name}: no frame of the window used the new bank"
    assert window.last_old is not None, f"{name}: every frame of the window used the new bank"
    first_new_end = env.frames[window.first_new].beats[-1]
    last_old_end = env.frames[window.last_old].beats[-1]
    env.log.info(
        "%s: commit taken in cycle %d, last old-bank frame ended in cycle %d, first new-bank frame in cycle %d (%d after)",
        name,
        committed,
        last_old_end,
        first_new_end,
        first_new_end - committed,
    )
    assert last_old_end > first_new_end - PIPELINE_CYCLES, f"{name}: no old-bank frame was in flight at the flip"
    assert first_new_end + c.LAUNCH_DELAY > committed, f"{name}: a frame used the new bank before the commit"
    assert first_new_end - committed <= COMMIT_TO_NEW_BANK, (
        f"{name}: first new-bank frame ended {first_new_end - committed} cycles after the commit"
    )


def background(env_modules):
    """Frame makers for modules that must see nothing of a commit: a counter on one word and pass-through."""
    counter_module, pass_module = env_modules

    def count(generator):
        return stats_frame(100 + counter_module, COUNT, 3, 0, generator.choice((60, 100, 300)))

    def passing(generator):
        return stats_frame(100 + pass_module, 0, generator.getrandbits(16), generator.getrandbits(32))

    return [count, passing]


@cocotb.test()
async def commit_mid_pipeline(dut):
    """A reload of one module's other bank under traffic and its commit with packets in flight."""
    env = await NicEnv.create(dut)
    await env.start()
    module, counter_module, pass_module = 9, 25, 26
    builder = ImageBuilder()
    classify(builder, (module, counter_module, pass_module))
    build_image([FlowCounter(counter_module, 4), PassThrough(pass_module, 2)], builder)
    marker_image(builder, module, 0, 100)
    await env.load_image(builder.save(IMAGE_DIR / "commit.img", "marker program on bank 0 and background modules"))
    await env.post_all_credits(modules=(module, counter_module, pass_module))
    generator = random.Random(33)
    others = background((counter_module, pass_module))

    # Load bank 1 while bank 0 serves traffic
    env.log.info("cycle %d: bank 1 of module %d written under traffic", env.cycle, module)
    reload = ImageBuilder()
    marker_image(reload, module, 1, 120)
    loader = cocotb.start_soon(env.configure(reload))
    for sequence in range(400):
        env.send_nowait(marker_frame(module, sequence), note="bank 0")
        env.send_nowait(generator.choice(others)(generator), note="other")
        await ClockCycles(dut.clk, 2)
    await loader
    await env.drain()

    # Flip to bank 1, then back to bank 0
    for name in ("flip to bank 1", "flip back to bank 0"):
        committed, window = await commit_under_traffic(
            env, module, lambda sequence: marker_frame(module, sequence), others, generator
        )
        bank_switch_report(env, committed, window, name)
        done = await env.read(c.REG_COMMIT_DONE_LO)
        assert done == 1 << module, f"COMMIT_DONE_LO reads {done:#x} after the {name}"
        await env.write(c.REG_COMMIT_DONE_LO, done)
    await env.finish()
    counts = {m: len(checked_of(env, m)) for m in (module, counter_module, pass_module)}
    env.log.info("packets checked per module: %s", counts)
    assert await env.read(c.REG_ACTIVE_BANK_LO) == 0


# Shadow partitions of one module: exact, stash and ternary entries with the same keys in both banks
SHADOW_MODULE = 11
SHADOW_STAGE = 4
EXACT_COMMAND, STASH_COMMAND, TERNARY_COMMAND = 0x10, 0x20, 0x30
SHADOW_KEYS = 12


def shadow_key(command: int, index: int) -> int:
    return key_bits(h0=command, h1=index)


def shadow_load(builder: ImageBuilder, bank: int, partition: Partition, generation: int, seed: int):
    """Overlays of one bank pointing at its partition, and the partition's entries of one generation."""
    module, stage = SHADOW_MODULE, SHADOW_STAGE
    states, transitions = stats_parse_graph()
    write_parse_graph(builder, module, bank, states, transitions)
    builder.key_extract(stage, module, bank, h0_sel=8, h1_sel=9)
    builder.key_mask(stage, module, bank, key_bits(h0=0xFFFF, h1=0xFFFF))
    builder.vliw(stage, module, bank, 1, vliw_row({"W9": ("set", data_slice(0), 0), "W10": ("set", data_slice(1), 0)}))
    builder.vliw(stage, module, bank, 2, vliw_row({"W10": ("set", imm(3), 0)}))

    # Keys present in both generations, and from the second generation on some new ones
    keys = range(SHADOW_KEYS + 4 * generation)
    for way in range(2):
        for bucket in range(partition.exact_base, partition.exact_base + partition.exact_count):
            builder.exact_bucket(stage, way, bucket, [None] * 4)
    exact = ExactTable(stage, seed)
    for index in keys:
        data = generation << 24 | 0x10 << 16 | index | (0xE000_0000 | index) << 32
        exact.place(ExactEntry(module, shadow_key(EXACT_COMMAND, index), 1, data), partition)
    exact.emit(builder)
    for position in range(partition.stash_count):
        entry = partition.stash_base + position
        builder.action(stage, c.ACTION_STASH_FIRST + entry, 1, generation << 24 | 0x20 << 16 | position)
        builder.stash(stage, entry, module, shadow_key(STASH_COMMAND, position))
    for position in range(partition.ternary_count):
        entry = partition.ternary_base + position
        builder.action(stage, c.ACTION_TERNARY_FIRST + entry, 1, generation << 24 | 0x30 << 16 | position)
        key = shadow_key(TERNARY_COMMAND, position << 4)
        builder.ternary(stage, entry, module, key, key_bits(h0=0xFFFF, h1=0xFFF0))
    builder.segment(
        stage,
        module,
        bank,
        exact_base=partition.exact_base,
        exact_count=partition.exact_count,
        stash_base=partition.stash_base,
        stash_count=partition.stash_count,
        ternary_base=partition.ternary_base,
        ternary_count=partition.ternary_count,
        default_action=2,
    )


def shadow_frame(generator: random.Random) -> bytes:
    command = generator.choice((EXACT_COMMAND, STASH_COMMAND, TERNARY_COMMAND, COMMAND_NONE))
    limit = {EXACT_COMMAND: SHADOW_KEYS + 8, STASH_COMMAND: 6, TERNARY_COMMAND: 0x80, COMMAND_NONE: 4}[command]
    return stats_frame(100 + SHADOW_MODULE, command, generator.randrange(limit), generator.getrandbits(32))


@cocotb.test()
async def shadow_swap(dut):
    """Exact, stash and ternary entries loaded into a shadow partition under traffic and swapped by a commit."""
    await shadow_swap_sequence(await NicEnv.create(dut), PortSet(), bank_switch_report)


async def shadow_swap_sequence(env: NicEnv, ports: PortSet, report):
    """Two shadow loads under traffic on the ports, each flipped by a commit that report checks."""
    await env.start()
    counter_module, pass_module = 27, 28
    builder = ImageBuilder()
    classify(builder, (SHADOW_MODULE, counter_module, pass_module))
    build_image([FlowCounter(counter_module, 5), PassThrough(pass_module, 4)], builder)

    # Partition A low in every table, partition B above it
    low = Partition(exact_base=512, exact_count=16, stash_base=8, stash_count=3, ternary_base=64, ternary_count=6)
    high = Partition(exact_base=768, exact_count=16, stash_base=12, stash_count=4, ternary_base=96, ternary_count=8)
    shadow_load(builder, 0, low, 0, 41)
    await ports.load_image(env, builder.save(ports.image_dir / "shadow.img", "module 11 on its low partition"))
    await ports.post_credits(env, modules=(SHADOW_MODULE, counter_module, pass_module))
    generator = random.Random(34)
    others = background((counter_module, pass_module))

    # Shadow above the active range, then below it, each loaded under traffic and flipped
    for bank, partition, generation, name in ((1, high, 1, "shadow above"), (0, low, 2, "shadow below")):
        env.log.info("cycle %d: %s, loaded into bank %d under traffic", env.cycle, name, bank)
        load = ImageBuilder()
        shadow_load(load, bank, partition, generation, 41 + generation)
        loader = cocotb.start_soon(env.configure(load))
        while not loader.done():
            ports.send_nowait(env, shadow_frame(generator), note="shadow")
            ports.send_nowait(env, generator.choice(others)(generator), note="other")
            await ClockCycles(env.dut.clk, 3)
        await env.drain()
        committed, window = await commit_under_traffic(
            env, SHADOW_MODULE, lambda _: shadow_frame(generator), others, generator, ports=ports
        )
        report(env, committed, window, name)

    # Each packet hit only the generation of its own bank, and generations follow each other
    await env.finish()
    generations = []
    for outcome in checked_of(env, SHADOW_MODULE):
        first, second = returned(outcome)
        if stats_fields(outcome.packet)[0] != COMMAND_NONE and second != 3:
            generation = first >> 24
            if not generations or generations[-1][0] != generation:
                generations.append((generation, outcome.bank, 0))
            generations[-1] = (generation, outcome.bank, generations[-1][2] + 1)
            if outcome.bank != generation % 2:
                env.error(f"frame {outcome.sequence} on bank {outcome.bank} hit generation {generation}")
    env.log.info("hits per generation in order (generation, bank, packets): %s", generations)
    assert [generation for generation, _, _ in generations] == [0, 1, 2], f"generations {generations}"
    env.assert_clean()


class WriteWindow:
    """Packets of one counter word around a stateful write that the model has not applied.

    The write lands between two packets, so the packet counts returned in
    W9 follow the model's until one packet returns the written value plus
    one, and every later one stays the same distance from the model's.
    """

    def __init__(self, env: NicEnv, module: int, value: int):
        self.env = env
        self.module = module
        self.value = value
        self.offset = None
        self.switch = None
        env.board.resolve = self.resolve

    def resolve(self, module: int, outcome, data: bytes):
        if module != self.module or outcome.packet is None:
            return outcome.packet
        _, _, predicted, _ = stats_fields(outcome.packet)
        _, _, seen, _ = stats_fields(data)
        if self.offset is None and seen != predicted:
            if seen != (self.value + 1) & ALL_ONES:
                return outcome.packet
            self.offset, self.switch = (seen - predicted) & ALL_ONES, outcome.sequence
        if self.offset is None:
            return outcome.packet

        # The model's packet with the shifted count, and the UDP checksum updated for it
        want = bytearray(outcome.packet)
        start = 14 + 4 + 20 + 8 + 4
        want[start : start + 4] = ((predicted + self.offset) & ALL_ONES).to_bytes(4, "big")
        checksum_at = 14 + 4 + 20 + 6
        total = int.from_bytes(outcome.packet[checksum_at : checksum_at + 2], "big") ^ 0xFFFF
        for position in range(start, start + 4, 2):
            total += int.from_bytes(want[position : position + 2], "big")
            total += int.from_bytes(outcome.packet[position : position + 2], "big") ^ 0xFFFF
        while total >> 16:
            total = (total & 0xFFFF) + (total >> 16)
        checksum = total ^ 0xFFFF or 0xFFFF
        want[checksum_at : checksum_at + 2] = checksum.to_bytes(2, "big")
        outcome.packet = bytes(want)
        return outcome.packet


@cocotb.test()
async def stateful_write_among_updates(dut):
    """A stateful write to a word that packets update every cycle lands between two of them."""
    await stateful_write_sequence(await NicEnv.create(dut), PortSet())


async def stateful_write_sequence(env: NicEnv, ports: PortSet):
    """Counter frames of two modules dealt over the ports at 200 Gb/s, and a write of one word among them."""
    await env.start()
    counter, other = FlowCounter(29, 5), FlowCounter(30, 5)
    builder = ImageBuilder()
    classify(builder, (29, 30))
    build_image([counter, other], builder)
    await ports.load_image(env, builder.save(ports.image_dir / "stateful_write.img", "two flow counters in one stage"))
    await ports.post_credits(env, modules=(29, 30))

    # Both modules count on their word 5 at 200 Gb/s, and the write comes in the middle
    value = 0x1000_0000
    window = WriteWindow(env, 29, value)
    write = ImageBuilder()
    write.stateful_word(5, 0, counter.address(0, 5), value, module=29)

    async def counting():
        start, period = ports.first_cycle(env), ports.wire_cycles(60)
        for index in range(600):
            position, turn = index % ports.share, index // ports.share
            await env.wait_until(start + position + int(turn * period) - 1)
            ports.send_nowait(env, stats_frame(129 + index % 2, COUNT, 5, 0), "count", ports.numbers[position])

    env.log.info("cycle %d: 600 counter frames of two modules at 200 Gb/s, a write among them", env.cycle)
    sender = cocotb.start_soon(counting())
    await ClockCycles(env.dut.clk, 300)
    await env.mgmt.send(record_frame(write.words()))
    await env.mgmt.wait()
    written = env.cycle
    await sender
    await env.drain()
    assert window.switch is not None, "no packet returned the written value"
    landed = ports.beats(env.frames[window.switch])[-1]
    env.log.info("write taken in cycle %d, first count after it on a frame that ended in cycle %d", written, landed)
    assert landed + c.LAUNCH_DELAY > written, "a packet saw the write before the record was taken"

    # The model takes the word as the hardware left it, and a read confirms it
    memory = env.model.config.stages[5].stateful[0]
    memory[counter.address(0, 5)] = (memory[counter.address(0, 5)] + window.offset) & ALL_ONES
    env.board.resolve = None
    await ports.send(env, stats_frame(129, COUNT_READ, 5, 0), note="read")
    await ports.send(env, stats_frame(130, COUNT_READ, 5, 0), note="read")
    await env.finish()
    counts = [returned(outcome)[0] for outcome in checked_of(env, 29)]
    assert counts[-1] == memory[counter.address(0, 5)]
    assert [returned(outcome)[0] for outcome in checked_of(env, 30)] == [*range(1, 301), 300]
    env.log.info("module 29 counts around the write: %s", counts[max(0, counts.index(value + 1) - 3) :][:6])
