"""NIC buffer-full tests"""

import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.model.image import ImageBuilder
from dv.model.mns_model import constants as c
from dv.model.programs import PassThrough, build_image
from dv.top.top_env import NicEnv
from dv.top.top_tb import ENQUEUE_VALID_AFTER_FIRST_BEAT, IMAGE_DIR, tagged_frame, wire_cycles

# Modules with a static quota, modules kept light for the last cells, and the others
STATIC_MODULES = range(4)
STATIC_QUOTA_CELLS = 120
LIGHT_MODULES = (29, 30, 31, 32)
HEAVY_MODULES = [module for module in range(c.N_MODULES) if module not in LIGHT_MODULES]

# Line-rate fill, one light frame in every LIGHT_PERIOD
FILL_FRAMES = 6000
FILL_SIZES = ((60, 0.70), (128, 0.08), (192, 0.05), (256, 0.05), (1496, 0.09), (9212, 0.03))
LIGHT_PERIOD = 150
# Frames of up to 192 stream bytes ask for one cell and return none, doc/buffer.rst "Admission"
ONE_CELL_BYTES = 192
CLOSE_FREE_CELLS = 400
# Below this a long frame's 37 cells exceed F - R, so it is refused as full whatever the timing
DEEP_FREE_CELLS = 28

# Spaced frames of the light modules after the fill, each asking with nothing reserved
TOP_OFF_EXTRA_FRAMES = 8
TOP_OFF_MAX_FRAMES = 80
TOP_OFF_GAP_CYCLES = 120

# Credit given during the fill in the trickle form, one credit every TRICKLE_PERIOD cycles
TRICKLE_PERIOD = 64
SAMPLE_CYCLES = 1000
SETTLE_CYCLES = 300

COUNTER_QUOTA = 3 + c.DROP_BUFFER_QUOTA
COUNTER_FULL = 3 + c.DROP_BUFFER_FULL
AMBIGUOUS = "AdmissionAmbiguous"

# Tests that fail on a known design or model fault, each with its reason
KNOWN_FAILURES = {}


def full_rule_limit() -> int:
    """Held cells at which a one-cell request with nothing reserved is refused as full.

    A request is refused when R + r > 4 * min(f), doc/buffer.rst "Admission".
    Writers take the most-free banks, so while no cell is freed the four free
    counts stay within one of each other. A one-cell request with R = 0 is
    then granted down to one free cell in every bank and refused once a bank
    is empty, at three free cells.
    """
    return c.N_CELLS - (c.N_BANKS - 1)


def cells_held(length: int) -> int:
    """Cells a pass-through packet holds: one header cell and its payload chain."""
    return 1 + max(0, -(-(length - c.WINDOW_BYTES) // c.CELL_BYTES))


def quota_of(module: int) -> int:
    return STATIC_QUOTA_CELLS if module in STATIC_MODULES else c.QUOTA_RESET_CELLS


def static_quotas(builder: ImageBuilder):
    for module in STATIC_MODULES:
        builder.buffer_quota(module, STATIC_QUOTA_CELLS, c.QUOTA_RESET_ALPHA_SHIFT)


def fill_image(path):
    """Every module passes its frames through, and modules 0 to 3 have a static quota."""
    builder = ImageBuilder()
    builder.classify_modules(range(c.N_MODULES))
    build_image([PassThrough(module, module % c.N_STAGES) for module in range(c.N_MODULES)], builder)
    static_quotas(builder)
    return builder.save(path, f"every module passes its frames through, modules 0 to 3 a quota of {STATIC_QUOTA_CELLS} cells")


def unreserved_free(env: NicEnv) -> int:
    reserved, held = env.model.buffer.totals()
    return c.N_CELLS - reserved - held


def fill_size(
    env: NicEnv,
    generator: random.Random,
    sizes,
    far_bytes: int = c.MAX_STREAM_BYTES,
    near_limit: bool = True,
    returns: int = 0,
) -> int:
    """A size from the mix, held to one cell near the limit unless near_limit is off.

    Without frees the fill keeps every answer exact. Near the limit an
    answer is exact only if it does not change with a count change one
    cycle either side, and a returned reservation would be such a change.
    Long frames come back once they can only be refused as full, also with
    the returns cells that frames still open in the model can give back.
    Far from the limit frames up to far_bytes are sent. With near_limit off,
    frames up to far_bytes are sent all the way, and the scoreboard follows
    the open answers.
    """
    size = generator.choices([size for size, _ in sizes], [share for _, share in sizes])[0]
    if size <= ONE_CELL_BYTES:
        return size
    if not near_limit:
        return size if size <= far_bytes else 60
    free = unreserved_free(env)
    if free + returns < DEEP_FREE_CELLS and size > c.WINDOW_BYTES:
        return size
    if free >= CLOSE_FREE_CELLS and size <= far_bytes:
        return size
    return 60


def stop_on_ambiguity(env: NicEnv):
    """Stop the run once the model has given up on an admission answer."""
    ambiguous = [message for message in env.errors if AMBIGUOUS in message]
    if ambiguous:
        raise AssertionError(f"model cannot decide admission after a release: {ambiguous[0]}")


def record_delivered(env: NicEnv) -> dict:
    """Lengths of the packets each module delivers, taken from the transmit stream."""
    delivered = {module: [] for module in range(c.N_MODULES)}
    check = env.board.check

    def recording(tdest, data, timing=None, port=None):
        if tdest < c.N_MODULES:
            delivered[tdest].append(len(data))
        return check(tdest, data, timing, port)

    env.board.check = recording
    return delivered


class BufferSampler:
    """BUFFER_RESERVED and BUFFER_HELD read while traffic runs."""

    def __init__(self, env: NicEnv, period: int = SAMPLE_CYCLES):
        self.env = env
        self.period = period
        self.samples = []
        self.running = True
        self.frees_allowed = False

    async def run(self):
        env = self.env
        while self.running:
            await ClockCycles(env.dut.clk, self.period)
            reserved = await env.read(c.REG_BUFFER_RESERVED)
            held = await env.read(c.REG_BUFFER_HELD)
            if self.samples and not self.frees_allowed and held < self.samples[-1][2]:
                env.error(f"held cells fell from {self.samples[-1][2]} to {held} with no credit given")
            if reserved + held > c.N_CELLS:
                env.error(f"{reserved} cells reserved and {held} held, more than the buffer")
            self.samples.append((env.cycle, reserved, held))
            env.log.info("cycle %d: %d cells reserved, %d held", env.cycle, reserved, held)

    def peak(self) -> int:
        return max((reserved + held for _, reserved, held in self.samples), default=0)


async def buffer_registers(env: NicEnv):
    await ClockCycles(env.dut.clk, SETTLE_CYCLES)
    free = await env.read(c.REG_BUFFER_FREE)
    reserved = await env.read(c.REG_BUFFER_RESERVED)
    held = await env.read(c.REG_BUFFER_HELD)
    return free, reserved, held


async def compare_totals(env: NicEnv, label: str, exact: bool = True):
    """Buffer registers against the model once the traffic has settled.

    While credit is given the model frees a transmitted packet's cells at
    the latest cycle it allows, so the counts are compared only when no cell
    is being freed.
    """
    free, reserved, held = await buffer_registers(env)
    expected = env.model.buffer.totals()
    env.log.info("%s: free %d, reserved %d, held %d, model reserved %d, held %d", label, free, reserved, held, *expected)
    if exact and (reserved, held) != expected:
        env.error(f"{label}: reserved {reserved} and held {held}, model {expected}")
    if free + reserved + held != c.N_CELLS:
        env.error(f"{label}: free {free}, reserved {reserved} and held {held} do not add up to {c.N_CELLS}")
    return free, reserved, held


def check_usage(env: NicEnv, delivered: dict, model_usage: dict, held: int):
    """Cells each module held at the limit, from the packets it delivered afterwards.

    No cell is freed without a credit, so every packet delivered after the
    credits were given held its cells at the limit.
    """
    usage = {module: sum(cells_held(length) for length in lengths) for module, lengths in delivered.items()}
    for module, cells in usage.items():
        if cells > quota_of(module):
            env.error(f"module {module} held {cells} cells, above its quota of {quota_of(module)}")
        if cells != model_usage[module]:
            env.error(f"module {module} held {cells} cells, the model {model_usage[module]}")
    if sum(usage.values()) != held:
        env.error(f"modules held {sum(usage.values())} cells by their packets, BUFFER_HELD read {held}")
    for module in STATIC_MODULES:
        if usage[module] != STATIC_QUOTA_CELLS:
            env.error(f"module {module} held {usage[module]} cells, not its quota of {STATIC_QUOTA_CELLS}")
    heavy = [usage[module] for module in HEAVY_MODULES if module not in STATIC_MODULES]
    env.log.info(
        "cells held at the limit: modules 0 to 3 %s, other heavy modules %d to %d, light modules %s",
        [usage[module] for module in STATIC_MODULES],
        min(heavy),
        max(heavy),
        [usage[module] for module in LIGHT_MODULES],
    )
    return usage


async def check_tally(env: NicEnv, offered: list, delivered: dict):
    """Frames offered less packets delivered equal the drop counters, all of them buffer drops."""
    totals = {"quota": 0, "full": 0}
    for module in range(c.N_MODULES):
        received = await env.read_counter(module, c.COUNTER_RX_PACKETS)
        quota = await env.read_counter(module, COUNTER_QUOTA)
        full = await env.read_counter(module, COUNTER_FULL)
        totals["quota"] += quota
        totals["full"] += full
        lost = offered[module] - len(delivered[module])
        if received != offered[module] or quota + full != lost:
            env.error(
                f"module {module}: {offered[module]} frames offered, {len(delivered[module])} delivered, "
                f"counted {received} received, {quota} quota and {full} full drops"
            )
    env.log.info(
        "%d frames offered, %d delivered, %d dropped as buffer quota and %d as buffer full",
        sum(offered),
        sum(len(lengths) for lengths in delivered.values()),
        totals["quota"],
        totals["full"],
    )
    return totals


def check_enqueue_latency(env: NicEnv, expected: int, size: int = 60) -> int:
    """Every admitted frame enqueued once, and each short frame at the same distance from its first beat."""
    admitted = {module: [] for module in range(c.N_MODULES)}
    for frame in env.rx_done:
        if frame.outcome is not None and frame.outcome.reason is None:
            admitted[frame.outcome.module].append(frame)
    enqueued = {module: [] for module in range(c.N_MODULES)}
    for cycle, module in env.enqueues:
        enqueued.setdefault(module, []).append(cycle)
    latencies = set()
    measured = 0
    for module in range(c.N_MODULES):
        if len(enqueued[module]) != len(admitted[module]):
            env.error(f"module {module}: {len(admitted[module])} frames admitted, {len(enqueued[module])} enqueued")
            continue
        for frame, cycle in zip(admitted[module], enqueued[module]):
            if len(frame.data) == size:
                latencies.add(cycle - frame.beats[0])
                measured += 1
    env.log.info("%d-byte frames, first beat to o_enq_valid: %s cycles over %d frames", size, sorted(latencies), measured)
    if latencies != {expected}:
        env.error(f"enqueue latency {sorted(latencies)} cycles, the specification gives {expected}")
    return measured


async def trickle_credits(env: NicEnv, period: int, modules, state: dict):
    """One credit every period cycles, to each module in turn."""
    turn = 0
    while state["on"]:
        if not state["paused"]:
            await env.post_credits(modules[turn % len(modules)], 1)
            turn += 1
        await ClockCycles(env.dut.clk, period)


async def paused_totals(env: NicEnv, label: str, state: dict):
    """Buffer registers against the model, with the trickle paused so that no cell is freed between the reads."""
    state["paused"] = True
    totals = await compare_totals(env, label, not state["on"])
    state["paused"] = False
    return totals


async def line_rate_fill(env: NicEnv, generator: random.Random, offered: list, exact: bool = True):
    """All 33 modules at 200 Gb/s, mixed sizes, until FILL_FRAMES frames have been offered."""
    start = env.cycle + 10
    offset = 0.0
    for index in range(FILL_FRAMES):
        if index % LIGHT_PERIOD == LIGHT_PERIOD // 2:
            module, size = LIGHT_MODULES[(index // LIGHT_PERIOD) % len(LIGHT_MODULES)], 60
        else:
            module, size = generator.choice(HEAVY_MODULES), fill_size(env, generator, FILL_SIZES, near_limit=exact)
        await env.wait_until(start + int(offset) - 1)
        env.send_nowait(tagged_frame(module, size, generator), note="fill")
        offered[module] += 1
        offset += wire_cycles(size)
        if index % 200 == 0:
            stop_on_ambiguity(env)
    await env.wait_rx_idle()
    env.log.info("cycle %d: %d frames offered at 200 Gb/s over %d cycles", env.cycle, FILL_FRAMES, int(offset))


def top_off_frames(env: NicEnv, free: int) -> list:
    """Module, size and note of each top-off frame, the one-cell frames first, then the jumbo and the heavy frame.

    free is the count of unreserved free cells after the fill, so that a few
    more frames are offered than can be granted.
    """
    count = min(TOP_OFF_MAX_FRAMES, free + TOP_OFF_EXTRA_FRAMES)
    env.log.info("cycle %d: %d one-cell frames of the light modules, %d cycles apart", env.cycle, count, TOP_OFF_GAP_CYCLES)
    tail = [(LIGHT_MODULES[index % len(LIGHT_MODULES)], 60, "top-off") for index in range(count)]
    tail += [(LIGHT_MODULES[0], c.MAX_STREAM_BYTES, "jumbo at the limit"), (HEAVY_MODULES[-1], 60, "heavy at the limit")]
    return tail


async def top_off(env: NicEnv, generator: random.Random, offered: list, free: int):
    """One-cell frames of the light modules with nothing reserved, then a jumbo frame and a heavy module's frame."""
    for module, size, note in top_off_frames(env, free):
        await env.send(tagged_frame(module, size, generator), note=note)
        await env.rx.wait()
        offered[module] += 1
        await ClockCycles(env.dut.clk, TOP_OFF_GAP_CYCLES)
        stop_on_ambiguity(env)


def outcomes_of(env: NicEnv, note: str) -> list:
    return [
        c.DROP_NAMES.get(frame.outcome.reason, "admitted") if frame.outcome is not None else "unknown"
        for frame in env.rx_done
        if frame.note == note
    ]


def record_limit(env: NicEnv, sampler: BufferSampler, reserved: int, held: int):
    """Cells the model gives each module and the top-off outcomes, taken before any credit is given."""
    model_usage = {module: env.model.buffer.usage(module) for module in range(c.N_MODULES)}
    top_off_outcomes = outcomes_of(env, "top-off")
    env.log.info(
        "top-off: %s, jumbo %s, heavy %s",
        {name: top_off_outcomes.count(name) for name in sorted(set(top_off_outcomes))},
        outcomes_of(env, "jumbo at the limit"),
        outcomes_of(env, "heavy at the limit"),
    )
    env.log.info("peak of reserved plus held cells in the samples: %d", max(sampler.peak(), reserved + held))
    return model_usage, top_off_outcomes


async def check_drained(env: NicEnv, offered: list, delivered: dict, latency: int):
    """Packets, counters, cells, drop tally and enqueue latency once every packet has left."""
    await env.check_counters()
    await env.audit_cells()
    totals = await check_tally(env, offered, delivered)
    env.report_outcomes()
    measured = check_enqueue_latency(env, latency)
    return totals, measured


def check_limit(
    env: NicEnv, totals: dict, exact: bool, delivered: dict, model_usage: dict, after_fill, at_limit, top_off_outcomes: list
):
    """Both drop reasons, and where no cell came back, the held cells, the full rule and the refusals at the limit."""
    if not totals["quota"] or not totals["full"]:
        env.error(f"buffer drops {totals}, both reasons expected")
    if not exact:
        return

    # Compare the limit with the full rule
    free, reserved, held = at_limit
    check_usage(env, delivered, model_usage, held)
    limit = full_rule_limit()
    env.log.info(
        "after the fill %s, at the limit free %d, reserved %d, held %d, the full rule gives %d",
        after_fill,
        free,
        reserved,
        held,
        limit,
    )
    if (free, reserved, held) != (c.N_CELLS - limit, 0, limit):
        env.error(f"at the limit free {free}, reserved {reserved}, held {held}, the full rule gives {limit} held")

    # Check the refusals at the limit
    if top_off_outcomes[-1] != c.DROP_NAMES[c.DROP_BUFFER_FULL] or "buffer quota" in top_off_outcomes:
        env.error(f"top-off outcomes {top_off_outcomes}")
    for note in ("jumbo at the limit", "heavy at the limit"):
        if outcomes_of(env, note) != [c.DROP_NAMES[c.DROP_BUFFER_FULL]]:
            env.error(f"{note}: {outcomes_of(env, note)}")


async def fill_to_the_limit(dut, trickle: int | None):
    """Fill, top-off, drain and checks of the NIC build, with credit withheld or trickled during the fill."""
    env = await NicEnv.create(dut)
    await env.start()
    await env.load_image(fill_image(IMAGE_DIR / "buffer_full.img"))
    probed = await env.watch_enqueue()
    delivered = record_delivered(env)
    generator = random.Random(61)
    offered = [0] * c.N_MODULES
    sampler = BufferSampler(env)
    sampler.frees_allowed = trickle is not None
    cocotb.start_soon(sampler.run())
    credit_state = {"on": trickle is not None, "paused": False}
    if trickle is not None:
        env.log.info("one credit every %d cycles during the fill", trickle)
        cocotb.start_soon(trickle_credits(env, trickle, list(range(c.N_MODULES)), credit_state))

    # Fill at line rate until the buffer refuses, then top off one request at a time
    await line_rate_fill(env, generator, offered, trickle is None)
    after_fill = await paused_totals(env, "after the line-rate fill", credit_state)
    stop_on_ambiguity(env)
    await top_off(env, generator, offered, after_fill[0])
    free, reserved, held = await paused_totals(env, "after the top-off", credit_state)
    stop_on_ambiguity(env)
    model_usage, top_off_outcomes = record_limit(env, sampler, reserved, held)

    # Give every module credit, then check every packet, counter and cell
    credit_state["on"] = False
    sampler.frees_allowed = True
    await env.post_all_credits()
    await env.drain()
    sampler.running = False
    totals, measured = await check_drained(env, offered, delivered, ENQUEUE_VALID_AFTER_FIRST_BEAT)
    if env.rx_ready_low:
        env.error(f"rx_tready fell in {env.rx_ready_low} cycles")
    if probed is None:
        env.error("the buffer's o_enq_valid is not visible, so the enqueue latency cannot be measured")

    # Check the limit, exact because no cell comes back without credit
    check_limit(env, totals, trickle is None, delivered, model_usage, after_fill, (free, reserved, held), top_off_outcomes)
    env.log.info("%d short frames measured for latency", measured)
    env.assert_clean()


@cocotb.test()
async def no_credit_during_fill(dut):
    """All 33 modules fill the buffer at 200 Gb/s with no host credit, then the last cells one at a time."""
    await fill_to_the_limit(dut, None)


@cocotb.test()
async def credit_trickle_during_fill(dut):
    """The same fill while the host returns one credit every 64 cycles."""
    await fill_to_the_limit(dut, TRICKLE_PERIOD)
