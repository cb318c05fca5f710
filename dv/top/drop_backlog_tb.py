"""NIC top-level test of drop mode on a large backlog"""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from dv.model import egress_programs as ep
from dv.model.image import ImageBuilder
from dv.model.mns_model import constants as c
from dv.model.mns_model.egress_pass import DROPPED, PROCESSED
from dv.model.programs import PassThrough, build_image
from dv.model.traffic import stats_frame
from dv.top.egress_programs_tb import (
    DENIED,
    PUSH_REMOTE,
    PUSH_VNI,
    SIZES,
    IrqWatch,
    NicBuild,
    credit_model_at_header,
    egress_outcomes,
    finish,
    send_raw,
    tagged,
)
from dv.top.top_env import CREDIT_MAX

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}

# The module put in drop mode, and the others beside it with their egress programs
RELOADED = 16
# A module without traffic, which the run without drop mode on the backlog puts in drop mode instead
SPARE = 30
MARKED, FILTERED, PUSHED = 1, 2, 3
OTHERS = (MARKED, FILTERED, PUSHED)
BACKLOG_CELLS = 7000
BACKLOG_SIZES = (1500, 4000, 9212)
# Entries of the ingress spread program in each bank, and of the egress programs
SPREAD_ENTRIES = (40, 44)
RELOADED_ENTRIES = (RELOADED, RELOADED + 1)
OTHER_ENTRIES = {MARKED: 1, FILTERED: 2, PUSHED: 3}
# Share of the fill's frames that belong to the other modules
FILL_OTHER_SHARE = 0.25
# Frames of the other modules offered at line rate while the backlog drains
DRAIN_FRAMES = 2500
# Every INGRESS_DROP_SPACING-th drain frame from the first spacing to INGRESS_DROP_WINDOW is one of the
# reloaded module, so that the first one arrives well after drop mode on and the last one well before
# the backlog has drained
INGRESS_DROP_SPACING = 20
INGRESS_DROP_WINDOW = 600
# Frames that are in the ingress pipeline when drop mode goes on
PIPELINE_FRAMES = 2
DROP_ON_AFTER_FRAME = 12
AFTER_FRAMES = 20
# Records after drop mode on wait PIPE_DRAIN + 1 cycles after it, doc/cfg.rst "Timing"
DRAIN_WAIT = c.PIPE_DRAIN + 1
# Cycles the decoder and a register read may add to a record's effect, which no port shows exactly
DECODE_SLACK = 40
# Cycles from commit done being posted to the interrupt pin, at most
IRQ_DELAY_LIMIT = 4
# Cycles from a waiting drop mode off being issued (X + 3) to a read that must show it
DROP_OFF_READ_SLACK = 24
# The other modules' latency with and without drop mode, as a share of it
LATENCY_TOLERANCE = 0.01
BACKLOG_SEED = 45
LONG_HOLD_LIMIT = 1_000_000
RECORD_TIMEOUT = 200_000
# The landing buffer may still hold 128 dropped packets of the module after its last landing, each
# discarded in the output time of its length
EMPTY_TIMEOUT = 40_000
EMPTY_POLL_CYCLES = 100


class NicBacklogBuild(NicBuild):
    """The NIC build, with the backlog held by withholding the module's host credits.

    A zero quantum holds the queue as well, so that both runs start serving
    it in the same cycle, when the quantum record written behind a drop mode
    record is issued. Without drop mode the queue is then served with the
    credits posted just before.
    """

    def check_receive(self, env):
        """The pipeline never waits on egress, so rx_tready never falls."""
        assert env.rx_ready_low == 0, f"rx_tready low in {env.rx_ready_low} cycles"

    def spread(self, builder: ImageBuilder, module: int, bank: int):
        program = PassThrough(module, 4 + bank)
        program.bank = bank
        build_image([program], builder)

    async def serve_reloaded(self, env, module: int):
        await env.post_credits(module, CREDIT_MAX)
        await env.credit_source.wait()


def backlog_image(build) -> ImageBuilder:
    """Ingress and egress programs on every module of the test, the reloaded one on bank 0."""
    builder = ImageBuilder()
    modules = (RELOADED, *OTHERS)
    build.classify(builder, modules)
    build_image([build.forward(module, module % c.N_STAGES) for module in OTHERS], builder)
    build.spread(builder, RELOADED, 0)
    egress = builder.egress_view()
    ep.mark_all(egress, RELOADED, RELOADED_ENTRIES[0])
    ep.mark_all(egress, MARKED, OTHER_ENTRIES[MARKED])
    ep.acl(egress, FILTERED, OTHER_ENTRIES[FILTERED], DENIED)
    ep.vxlan_push(egress, PUSHED, OTHER_ENTRIES[PUSHED], PUSH_REMOTE, PUSH_VNI)
    for module in modules:
        builder.egress_enable(module, 0)
    return builder


def reload_tables(build) -> ImageBuilder:
    """The new programs of the reloaded module in bank 1, then the commit."""
    builder = ImageBuilder()
    build.spread(builder, RELOADED, 1)
    ep.vxlan_push(builder.egress_view(), RELOADED, RELOADED_ENTRIES[1], PUSH_REMOTE, PUSH_VNI, bank=1)
    builder.egress_enable(RELOADED, 1)
    builder.commit(RELOADED)
    return builder


def backlog_cells(size: int) -> int:
    """Cells a frame holds once enqueued: header cell 0 and its payload cells, doc/interface.rst "Buffer admission"."""
    if size <= c.WINDOW_BYTES:
        return -(-(size + 64) // c.CELL_BYTES)
    return 1 + -(-(size - c.WINDOW_BYTES) // c.CELL_BYTES)


def reloaded_frame(generator: random.Random, size: int, note: str) -> tuple:
    command = generator.randrange(4)
    frame = stats_frame(100 + RELOADED, command, generator.randrange(8), generator.randrange(1 << 16), size=size)
    return frame, f"module {RELOADED} {note}"


def other_frame(generator: random.Random, note: str) -> tuple:
    module = generator.choice(OTHERS)
    destination = DENIED if module == FILTERED and generator.random() < 0.3 else "10.1.0.2"
    return tagged(module, generator.choice(SIZES), generator, destination), f"module {module} {note}"


def others_delivered(env, first_tx: int, first_sequence: int, last_sequence: float = float("inf")) -> list:
    """(module, bytes, cycles from the first receive beat to the last transmit beat) of the other modules' packets in a range of frames."""
    return [
        (outcome.module, outcome.sent, timing.last - env.frames[outcome.sequence].beats[0])
        for outcome, timing in env.tx_checked[first_tx:]
        if outcome.module in OTHERS and first_sequence <= outcome.sequence < last_sequence
    ]


def latency_summary(delivered) -> tuple:
    latencies = [latency for _, _, latency in delivered]
    return sum(latencies) / len(latencies), max(latencies)


def header_cycle(env, record, after: int = 0) -> int | None:
    """Cycle in which the block took the record's header word."""
    return next((cycle for cycle, word in env.mgmt_headers[after:] if word == record.header()), None)


async def wait_empty(env) -> int:
    """Cycle in which a read first finds no cell held or reserved."""
    deadline = env.cycle + EMPTY_TIMEOUT
    while env.cycle < deadline:
        if await env.read(c.REG_BUFFER_HELD) == 0 and await env.read(c.REG_BUFFER_RESERVED) == 0:
            return env.cycle
        await ClockCycles(env.dut.clk, EMPTY_POLL_CYCLES)
    raise AssertionError(f"cells still held or reserved {EMPTY_TIMEOUT} cycles after the other modules drained")


class RegisterPoll:
    """Reads of one register, each with the cycles in which it was sent and answered."""

    def __init__(self, env, address: int):
        self.env = env
        self.address = address
        self.reads = []

    async def until(self, done, timeout: int):
        deadline = self.env.cycle + timeout
        while self.env.cycle < deadline:
            sent = self.env.cycle
            value = await self.env.read(self.address)
            self.reads.append((sent, self.env.cycle, value))
            if done(value):
                return value
        raise AssertionError(f"register {self.address:#06x} did not change in {timeout} cycles")


async def fill_backlog(build, env, generator: random.Random) -> tuple:
    """About 7,000 cells of the module queued among the other modules' frames, then frames into the ingress pipeline.

    Returns the module's queued packets, their cells, and the cells that the block holds or reserves.
    """
    env.log.info("cycle %d: filling the backlog of module %d", env.cycle, RELOADED)
    frames, planned = [], 0
    while planned < BACKLOG_CELLS:
        if generator.random() < FILL_OTHER_SHARE:
            frames.append(other_frame(generator, "fill"))
            continue
        size = generator.choice(BACKLOG_SIZES)
        planned += backlog_cells(size)
        frames.append(reloaded_frame(generator, size, "backlog"))
    await build.ports.offer_list(env, frames)

    # Frames of the module that are still in the ingress pipeline when the drain begins
    received = len(env.rx_done)
    await build.ports.offer_list(env, [reloaded_frame(generator, 60, "in the ingress pipeline") for _ in range(PIPELINE_FRAMES)])
    while sum(1 for frame in env.rx_done[received:] if frame.note.endswith("in the ingress pipeline")) < PIPELINE_FRAMES:
        await FallingEdge(env.dut.clk)
    await ClockCycles(env.dut.clk, DROP_ON_AFTER_FRAME)
    backlog = list(env.model.expected[RELOADED])
    cells = sum(outcome.buffer.cells for outcome in backlog)

    # Read the reserved cells first, so that a cell taken between the two reads is counted twice and never missed
    taken_or_reserved = await env.read(c.REG_BUFFER_RESERVED)
    taken_or_reserved += await env.read(c.REG_BUFFER_HELD)
    env.log.info("cycle %d: module %d holds %d cells, the buffer holds or reserves %d", env.cycle, RELOADED, cells, taken_or_reserved)
    return backlog, cells, taken_or_reserved


async def run_start(build, env):
    await env.start()
    await env.configure(backlog_image(build))
    assert not env.model.mgmt_errors, f"the model refused records of the image: {env.model.mgmt_errors}"
    await build.serve(env, OTHERS)
    await build.hold(env, [RELOADED])
    await env.write(c.REG_IRQ_ENABLE, c.IRQ_COMMIT_DONE | c.IRQ_MGMT_ERROR)


async def start_drain(build, env, generator: random.Random, dropped: int):
    """Drop mode on for a module, the reloaded module's quantum behind it and a sync, then the other modules' traffic.

    The run without drop mode puts a module without traffic in drop mode, so
    that the quantum is issued in the same cycle in both runs, after the
    drain of PIPE_DRAIN cycles. Returns the drop mode record, the number of
    record headers taken before it, the sync count awaited and the traffic.
    """
    builder = ImageBuilder()
    builder.drop_mode(dropped, True)
    for output in range(build.outputs):
        builder.dwrr_quantum(RELOADED, c.QUANTUM_RESET, output)
    headers = len(env.mgmt_headers)
    await env.configure(builder, wait=False)
    sync_target = env.model.config.sync_count + 1
    await env.configure_words([(c.OP_SYNC << 60, True, True)], wait=False)
    traffic = offer_drain(build, env, generator)
    cocotb.start_soon(credit_model_at_header(build, env, RELOADED, headers + 1))
    return builder.records[0], headers, sync_target, traffic


def offer_drain(build, env, generator: random.Random):
    return cocotb.start_soon(build.ports.offer(env, lambda index: drain_frame(generator, index), DRAIN_FRAMES).run())


async def run_without_drop_mode(build, env) -> list:
    """The same frames with the backlog sent instead of dropped, from the same point of the traffic."""
    await run_start(build, env)
    first_tx = len(env.tx_checked)
    generator = random.Random(BACKLOG_SEED)
    await fill_backlog(build, env, generator)
    drain_first = len(env.model.outcomes)
    env.log.info("cycle %d: serving the backlog without drop mode", env.cycle)
    build.credit_backlog(env, RELOADED)
    _, _, _, traffic = await start_drain(build, env, generator, SPARE)
    await traffic
    await env.finish((RELOADED, *OTHERS))
    build.check_receive(env)
    return others_delivered(env, first_tx, drain_first)


async def run_with_drop_mode(build, env) -> list:
    """Drop mode on the backlog, an early drop mode off, then the reload, every step checked."""
    dut = env.dut
    await run_start(build, env)
    first_tx, first_rx = len(env.tx_checked), len(env.rx_done)
    irq = IrqWatch(env)
    generator = random.Random(BACKLOG_SEED)
    backlog, cells, buffer_used = await fill_backlog(build, env, generator)
    early = [launch for launch in env.launches if launch.module == RELOADED]

    # Drop mode on with frames in the ingress pipeline, and the quantum and a sync behind it
    drain_first = len(env.model.outcomes)
    dut._log.info("cycle %d: drop mode on, %d packets of module %d queued", env.cycle, len(backlog), RELOADED)
    drop_on, headers, sync_target, traffic = await start_drain(build, env, generator, RELOADED)
    sync_poll = RegisterPoll(env, c.REG_SYNC_COUNT)
    await sync_poll.until(lambda value: value >= sync_target, RECORD_TIMEOUT)
    drop_on_accepted = header_cycle(env, drop_on, headers)
    in_pipeline = [outcome for outcome in backlog if outcome.ingress_launch <= drop_on_accepted < outcome.buffer.enqueue]
    drop_mode = await env.read(c.REG_DROP_MODE_LO) >> RELOADED & 1

    # Drop mode off before the backlog has drained, refused past BANK_HOLD_LIMIT, and a sync behind it
    errors_before = await env.read(c.REG_MGMT_ERROR_COUNT)
    early_off = ImageBuilder()
    early_off.drop_mode(RELOADED, False)
    dut._log.info("cycle %d: drop mode off sent early", env.cycle)
    headers = len(env.mgmt_headers)
    await send_raw(env, early_off)
    rises = len(irq.rises)
    await env.sync(timeout=RECORD_TIMEOUT)
    early_off_accepted = header_cycle(env, early_off.records[0], headers)
    refused_at = irq.rises[rises] if len(irq.rises) > rises else None
    sync_after_refusal = env.cycle
    env.model.apply_held(early_off.records[0], early_off_accepted, None)
    errors = await env.read(c.REG_MGMT_ERROR_COUNT) - errors_before
    cause = await env.read(c.REG_MGMT_ERROR_CAUSE)
    logged = await env.read(c.REG_MGMT_ERROR_HEADER_LO) | await env.read(c.REG_MGMT_ERROR_HEADER_HI) << 32
    still_dropping = await env.read(c.REG_DROP_MODE_LO) >> RELOADED & 1
    launched_at_refusal = sum(1 for launch in env.launches if launch.module == RELOADED)
    await env.write(c.REG_IRQ_STATUS, c.IRQ_MGMT_ERROR)

    # The reload: new tables in bank 1, commit, and drop mode off waiting for the backlog
    await env.write(c.REG_BANK_HOLD_LIMIT, LONG_HOLD_LIMIT)
    env.model.bank_hold_limit = LONG_HOLD_LIMIT
    dut._log.info("cycle %d: early drop mode off refused in cycle %s, sending the reload", env.cycle, refused_at)
    await env.configure(reload_tables(build), wait=False)
    drop_off = ImageBuilder()
    drop_off.drop_mode(RELOADED, False)
    headers = len(env.mgmt_headers)
    await send_raw(env, drop_off)
    rises = len(irq.rises)
    off_poll = RegisterPoll(env, c.REG_DROP_MODE_LO)
    await off_poll.until(lambda value: not value >> RELOADED & 1, RECORD_TIMEOUT)
    drop_off_accepted = header_cycle(env, drop_off.records[0], headers)
    dut._log.info("cycle %d: module %d out of drop mode", env.cycle, RELOADED)
    await traffic
    await env.sync(timeout=RECORD_TIMEOUT)

    # Every cell of the backlog back once the other modules have drained and the join has passed the dropped packets
    await env.drain()
    env.model.apply_held(drop_off.records[0], drop_off_accepted, env.model.counts_zero(RELOADED))
    last_landing = env.model.bank_empty_event(RELOADED, 0)
    commit_done = irq.rises[rises] if len(irq.rises) > rises else None
    emptied = await wait_empty(env)
    await env.audit_cells()
    reloaded_tx = sum(1 for outcome, _ in env.tx_checked[first_tx:] if outcome.module == RELOADED)
    delivered = others_delivered(env, first_tx, drain_first)
    held = others_delivered(env, first_tx, 0, drain_first)

    # The module's frames after the reload, on its new programs
    dut._log.info("cycle %d: buffer empty since cycle %d, sending frames of module %d after the reload", env.cycle, emptied, RELOADED)
    after_first = len(env.model.outcomes)
    await build.serve_reloaded(env, RELOADED)
    await build.ports.offer_list(env, [reloaded_frame(generator, 300, "after the reload") for _ in range(AFTER_FRAMES)])
    await finish(env, (RELOADED, *OTHERS))
    env.report_outcomes()
    build.check_receive(env)

    # The backlog: counted, queued, and dropped at its egress launch as module reloading
    launches = [launch for launch in env.launches if launch.module == RELOADED]
    backlog_launches = launches[: len(backlog)]
    treatments = {outcome.egress.treatment for outcome in backlog if outcome.egress is not None}
    reasons = {outcome.egress.reason for outcome in backlog if outcome.egress is not None}
    egress_drops = await env.read_counter(RELOADED, c.EGRESS_DROP_COUNTER[c.DROP_MODULE_RELOAD])
    ingress_drops = await env.read_counter(RELOADED, 3 + c.DROP_MODULE_RELOAD)
    dut._log.info(
        "backlog of %d packets in %d cells (%d held or reserved in the buffer), %d in the ingress pipeline at drop mode on, "
        "%d launched before drop mode, treatments %s, reasons %s, counter 21 %d, ingress reloading drops %d",
        len(backlog),
        cells,
        buffer_used,
        len(in_pipeline),
        len(early),
        treatments,
        reasons,
        egress_drops,
        ingress_drops,
    )
    assert cells >= BACKLOG_CELLS and buffer_used >= cells, f"backlog of {cells} cells, {buffer_used} held or reserved in the buffer"
    assert not early, f"{len(early)} packets of module {RELOADED} launched before drop mode"
    assert in_pipeline, "no packet of the module was in the ingress pipeline when drop mode went on"
    assert len(backlog_launches) == len(backlog) and all(launch.reloading for launch in backlog_launches), (
        f"{sum(1 for launch in backlog_launches if not launch.reloading)} of {len(backlog_launches)} backlog launches not in drop mode"
    )
    assert treatments == {DROPPED} and reasons == {c.DROP_MODULE_RELOAD}, f"backlog treatments {treatments}, reasons {reasons}"
    assert egress_drops == len(backlog), f"counter 21 reads {egress_drops}, {len(backlog)} packets were queued"
    assert reloaded_tx == 0, f"{reloaded_tx} packets of module {RELOADED} left before drop mode off"
    dropped_in_drop_mode = sum(1 for outcome in env.model.outcomes[drain_first:after_first] if outcome.module == RELOADED)
    assert ingress_drops == dropped_in_drop_mode and ingress_drops, f"{ingress_drops} ingress drops as reloading, {dropped_in_drop_mode} frames sent"

    # Records after drop mode on waited for the drain
    sync_reads = sync_poll.reads
    early_sync = [answered for _, answered, value in sync_reads if value >= sync_target and answered < drop_on_accepted + DRAIN_WAIT]
    first_sync = next(sent for sent, _, value in sync_reads if value >= sync_target)
    dut._log.info("drop mode on taken in cycle %d, sync seen by a read sent in cycle %d", drop_on_accepted, first_sync)
    assert drop_mode, "DROP_MODE_LO does not show the module after drop mode on"
    assert not early_sync, f"the sync behind drop mode on took effect by cycle {early_sync[0]}, before the drain of {DRAIN_WAIT} cycles"
    assert first_sync <= drop_on_accepted + DRAIN_WAIT + DECODE_SLACK, "the sync behind drop mode on waited past the drain"

    # The early drop mode off refused as bank busy
    dut._log.info(
        "early drop mode off taken in cycle %d, refused in cycle %d (%d after), %d backlog launches by then; "
        "MGMT_ERROR_COUNT +%d, cause %d, header %#x, module still in drop mode %d",
        early_off_accepted,
        refused_at or -1,
        (refused_at or early_off_accepted) - early_off_accepted,
        launched_at_refusal,
        errors,
        cause,
        logged,
        still_dropping,
    )
    assert (errors, cause, logged) == (1, 12, early_off.records[0].header()), "the early drop mode off was not refused as bank busy"
    assert still_dropping, "the refused drop mode off took the module out of drop mode"
    assert launched_at_refusal < len(backlog), "the backlog drained before the hold limit, so the refusal was not tested"
    assert refused_at is not None, "no record-error interrupt for the refused drop mode off"
    limit_from = early_off_accepted + c.BANK_HOLD_LIMIT_RESET
    assert limit_from <= refused_at <= limit_from + DECODE_SLACK, f"refused in cycle {refused_at}, expected from {limit_from}"
    assert sync_after_refusal > refused_at, "the sync behind the refused record was not held behind it"

    # Commit done and drop mode off waited for the last backlog landing
    off_reads = off_poll.reads
    ended = last_landing + c.COUNT_ZERO_SEEN + 1
    early_zero = [answered for _, answered, value in off_reads if not value >> RELOADED & 1 and answered < ended]
    first_zero = next(sent for sent, _, value in off_reads if not value >> RELOADED & 1)
    expected_done = last_landing + c.COUNT_ZERO_SEEN
    dut._log.info(
        "drop mode off taken in cycle %d, last backlog landing in cycle %d, DROP_MODE_LO clear in a read sent in cycle %d, "
        "commit done on the pin in cycle %s",
        drop_off_accepted,
        last_landing,
        first_zero,
        commit_done,
    )
    assert not early_zero, f"drop mode off took effect by cycle {early_zero[0]}, before the last backlog landing in {last_landing}"
    assert first_zero <= ended + DROP_OFF_READ_SLACK, f"drop mode off seen only in a read sent in cycle {first_zero}, due in {ended}"
    assert commit_done is not None, "no commit done"
    assert expected_done <= commit_done <= expected_done + IRQ_DELAY_LIMIT, f"commit done in cycle {commit_done}, expected from {expected_done}"

    # The other modules' latency with the backlog held and while it drained, logged for the known issues
    mean_held, max_held = latency_summary(held)
    mean_drain, max_drain = latency_summary(delivered)
    dut._log.info(
        "other modules: latency mean %.1f and max %d cycles with the backlog held, %.1f and %d while it drained",
        mean_held,
        max_held,
        mean_drain,
        max_drain,
    )

    # The module's frames after the reload ran its new egress program
    after = [frame.outcome for frame in env.rx_done[first_rx:] if frame.outcome is not None and frame.outcome.sequence >= after_first]
    corrections = [outcome.egress.correction if outcome.egress else None for outcome in after if outcome.module == RELOADED]
    assert corrections == [50] * AFTER_FRAMES, f"corrections after the reload {corrections}"
    for module in OTHERS:
        assert any(outcome.egress.treatment == PROCESSED for outcome in egress_outcomes(env, module)), f"module {module} never ran its egress program"
    return delivered


async def drop_backlog_sequence(build, dut):
    env = await build.env_class.create(dut)
    without = await run_without_drop_mode(build, env)
    with_drop = await run_with_drop_mode(build, env)

    # The other modules' packets and latency against the run without drop mode
    mean_without, max_without = latency_summary(without)
    mean_with, max_with = latency_summary(with_drop)
    dut._log.info(
        "other modules: %d packets and %d bytes without drop mode, %d and %d with it, "
        "latency mean %.1f and max %d cycles without, %.1f and %d with",
        len(without),
        sum(len(data) for _, data, _ in without),
        len(with_drop),
        sum(len(data) for _, data, _ in with_drop),
        mean_without,
        max_without,
        mean_with,
        max_with,
    )
    for module in OTHERS:
        sent_without = [data for owner, data, _ in without if owner == module]
        sent_with = [data for owner, data, _ in with_drop if owner == module]
        assert sent_with == sent_without, f"module {module} sent other packets during the drain than without drop mode"
    assert abs(mean_with - mean_without) <= LATENCY_TOLERANCE * mean_without, "the other modules' mean latency moved by more than 1%"
    assert abs(max_with - max_without) <= LATENCY_TOLERANCE * max_without, "the other modules' largest latency moved by more than 1%"

def drain_frame(generator: random.Random, index: int) -> tuple:
    """The other modules at line rate, with a few frames of the module early on."""
    if 0 < index < INGRESS_DROP_WINDOW and index % INGRESS_DROP_SPACING == 0:
        return reloaded_frame(generator, 60, "in drop mode")
    return other_frame(generator, "drain")


@cocotb.test()
async def drop_mode_on_large_backlog(dut):
    """Drop mode on a module with about 7,000 cells queued while the others run, an early drop mode off refused, then the reload."""
    await drop_backlog_sequence(NicBacklogBuild(), dut)
