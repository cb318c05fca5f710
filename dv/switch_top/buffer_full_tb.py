"""Switch buffer-full tests"""

import itertools
import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.model.image import ImageBuilder
from dv.model.mns_model import constants as c
from dv.model.programs import build_image
from dv.switch_top.switch_env import N_PORTS, HeldQueuesEnv, PortOffered, SwitchEnv
from dv.switch_top.switch_tb import (
    ENQUEUE_VALID_AFTER_FIRST_BEAT,
    IMAGE_DIR,
    START_WAIT_LIMIT,
    PortForward,
    classify_all,
    tagged_frame,
)
from dv.top.buffer_full_tb import (
    CLOSE_FREE_CELLS,
    BufferSampler,
    HEAVY_MODULES,
    LIGHT_MODULES,
    STATIC_MODULES,
    STATIC_QUOTA_CELLS,
    TOP_OFF_GAP_CYCLES,
    check_drained,
    check_limit,
    compare_totals,
    fill_size,
    record_delivered,
    record_limit,
    static_quotas,
    stop_on_ambiguity,
    top_off_frames,
    unreserved_free,
)

# Line-rate fill. The held and trickle forms send frames over 256 bytes only where they must be refused as full
FILL_FRAMES_PER_PORT = 2600
FILL_SIZES = ((60, 0.65), (100, 0.10), (192, 0.09), (256, 0.09), (1496, 0.05), (9212, 0.02))
LIGHT_PERIOD = 150
SERVED_QUANTUM = 2048
# Transmit tready high one cycle in TRICKLE_PERIOD on every output in the trickle form
TRICKLE_PERIOD = 32

# Tests that fail on a known design or model fault, each with its reason
KNOWN_FAILURES = {}


def port_of(module: int) -> int:
    return module % N_PORTS


def fill_image(path, held: bool):
    """Every module forwards to its own output, modules 0 to 3 have a static quota, and every queue may be held."""
    builder = ImageBuilder()
    classify_all(builder, range(c.N_MODULES))
    build_image([PortForward(module, module % c.N_STAGES, port_of(module)) for module in range(c.N_MODULES)], builder)
    static_quotas(builder)
    if held:
        for module in range(c.N_MODULES):
            builder.dwrr_quantum(module, 0, port_of(module))
    title = "every module forwards to its own output" + (", every queue held" if held else "")
    return builder.save(path, title)


def open_returns(env: SwitchEnv) -> int:
    """Cells that the granted long frames still open in the model give back at their ends and headers.

    Such a frame holds its payload cells and one header cell of a
    pass-through packet, and returns the rest of its 37 cells.
    """
    returns = 0
    for frame in env.long_frames:
        start = frame.started
        if start is not None and start.granted:
            returns += c.LONG_RESERVE_CELLS - 1 - min(len(start.take_words), c.MAX_PAYLOAD_CELLS)
    return returns


def watch_overlaps(env: SwitchEnv) -> dict:
    """Frames judged while a long frame of another port is still open in the model.

    long holds the long frames that asked while one was open, short the
    short frames judged below CLOSE_FREE_CELLS unreserved free cells while a
    granted one was open.
    """
    seen = {"long": [], "short": []}
    start_long_frame, finish_port_frame = env.start_long_frame, env.finish_port_frame

    def others_open(frame, granted: bool) -> bool:
        return any(
            other is not frame
            and other.port != frame.port
            and other.started is not None
            and (other.started.granted or not granted)
            for other in env.long_frames
        )

    def starting(frame):
        overlapped = others_open(frame, granted=False)
        start_long_frame(frame)
        if overlapped and frame.started is not None:
            seen["long"].append(frame)

    def finishing(frame):
        near = unreserved_free(env) < CLOSE_FREE_CELLS
        if len(frame.data) <= c.WINDOW_BYTES and near and others_open(frame, granted=True):
            seen["short"].append(frame)
        finish_port_frame(frame)

    env.start_long_frame, env.finish_port_frame = starting, finishing
    return seen


def overlap_answers(env: SwitchEnv, seen: dict) -> dict:
    """Answers of the overlapping frames once every packet has left, logged by kind."""
    answers = {}
    for kind, frames in seen.items():
        answers[kind] = {}
        for frame in frames:
            name = c.DROP_NAMES.get(frame.outcome.reason, "admitted") if frame.outcome is not None else "unknown"
            answers[kind][name] = answers[kind].get(name, 0) + 1
    env.log.info(
        "long frames that asked while a long frame of another port was open: %s. Short frames judged below %d "
        "unreserved free cells while a granted long frame of another port was open: %s",
        answers["long"],
        CLOSE_FREE_CELLS,
        answers["short"],
    )
    return answers


def check_overlaps(env: SwitchEnv, seen: dict):
    """Long frames asked while others were open and were both admitted and refused as full."""
    answers = overlap_answers(env, seen)
    long_answers = answers["long"]
    if not long_answers.get("admitted") or not long_answers.get(c.DROP_NAMES[c.DROP_BUFFER_FULL]) or not seen["short"]:
        env.error(f"long frames did not overlap up to the limit: {answers}")


async def line_rate_fill(env: SwitchEnv, generator: random.Random, offered: list, long_frames: bool = False):
    """All 33 modules at 50 Gb/s on every port, each module on the port of its number.

    With long_frames the whole size mix is sent on every port up to the
    limit, as on the NIC build.
    """
    heavy = [[module for module in HEAVY_MODULES if port_of(module) == port] for port in range(N_PORTS)]
    light = [next(module for module in LIGHT_MODULES if port_of(module) == port) for port in range(N_PORTS)]

    def choose(port: int, index: int):
        if index >= FILL_FRAMES_PER_PORT:
            return None
        if index % 50 == 0:
            stop_on_ambiguity(env)
        if index % LIGHT_PERIOD == LIGHT_PERIOD // 2:
            module, size = light[port], 60
        else:
            module = generator.choice(heavy[port])
            if long_frames:
                size = fill_size(env, generator, FILL_SIZES, returns=open_returns(env))
            else:
                size = fill_size(env, generator, FILL_SIZES, c.WINDOW_BYTES)
        offered[module] += 1
        return tagged_frame(module, size, generator), "fill"

    started = env.cycle
    await PortOffered(env, choose).run()
    env.log.info(
        "cycle %d: %d frames offered at 200 Gb/s on four ports over %d cycles",
        env.cycle,
        FILL_FRAMES_PER_PORT * N_PORTS,
        env.cycle - started,
    )


async def top_off(env: SwitchEnv, generator: random.Random, offered: list, free: int):
    """One-cell frames of the light modules on their ports with nothing reserved, then a jumbo frame and a heavy frame."""
    for module, size, note in top_off_frames(env, free):
        await env.send(tagged_frame(module, size, generator), note=note, port=port_of(module))
        await env.wait_rx_idle()
        offered[module] += 1
        await ClockCycles(env.dut.clk, TOP_OFF_GAP_CYCLES)
        stop_on_ambiguity(env)


async def paused_totals(env: SwitchEnv, label: str, trickle: int | None):
    """Buffer registers against the model, with the trickled outputs paused so that no cell is freed between the reads."""
    if trickle is None:
        return await compare_totals(env, label)
    for sink in env.tx_ports:
        sink.clear_pause_generator()
        sink.pause = True
    totals = await compare_totals(env, label, exact=False)
    for sink in env.tx_ports:
        sink.set_pause_generator(itertools.cycle([False] + [True] * (trickle - 1)))
    return totals


async def fill_to_the_limit(dut, trickle: int | None, long_frames: bool = False):
    """Fill, top-off, drain and checks of the switch build, with the outputs held or trickled during the fill."""
    held_queues = trickle is None
    env = await (HeldQueuesEnv if held_queues else SwitchEnv).create(dut)
    await env.start()
    await env.load_image(fill_image(IMAGE_DIR / ("buffer_full_held.img" if held_queues else "buffer_full.img"), held_queues))
    probed = await env.watch_enqueue()
    delivered = record_delivered(env)
    generator = random.Random(62)
    offered = [0] * c.N_MODULES
    overlaps = watch_overlaps(env) if long_frames else None
    sampler = BufferSampler(env)
    sampler.frees_allowed = not held_queues
    cocotb.start_soon(sampler.run())
    if not held_queues:
        env.log.info("transmit tready high one cycle in %d on every output during the fill", trickle)
        for sink in env.tx_ports:
            sink.set_pause_generator(itertools.cycle([False] + [True] * (trickle - 1)))

    # Fill at line rate until the buffer refuses, then top off one request at a time
    await line_rate_fill(env, generator, offered, long_frames)
    after_fill = await paused_totals(env, "after the line-rate fill", trickle)
    stop_on_ambiguity(env)
    await top_off(env, generator, offered, after_fill[0])
    free, reserved, held = await paused_totals(env, "after the top-off", trickle)
    stop_on_ambiguity(env)
    model_usage, top_off_outcomes = record_limit(env, sampler, reserved, held)

    # Serve every output at full rate, then check every packet, counter and cell
    sampler.frees_allowed = True
    if held_queues:
        await env.restore_quanta({(module, port_of(module)): SERVED_QUANTUM for module in range(c.N_MODULES)})
    else:
        for sink in env.tx_ports:
            sink.clear_pause_generator()
            sink.pause = False
    await env.drain()
    sampler.running = False
    totals, _ = await check_drained(env, offered, delivered, ENQUEUE_VALID_AFTER_FIRST_BEAT)
    env.check_ready(START_WAIT_LIMIT)
    if probed is None:
        env.error("the buffer's o_enq_valid is not visible, so the enqueue latency cannot be measured")

    # Check the limit, exact because no cell comes back from a held queue
    check_limit(env, totals, held_queues, delivered, model_usage, after_fill, (free, reserved, held), top_off_outcomes)
    if overlaps is not None:
        check_overlaps(env, overlaps)
    env.assert_clean()


@cocotb.test()
async def outputs_held_during_fill(dut):
    """All 33 modules fill the buffer at 200 Gb/s on four ports with every queue held, then the last cells one at a time."""
    await fill_to_the_limit(dut, None)


@cocotb.test()
async def output_trickle_during_fill(dut):
    """The same fill while every output takes a beat once every 32 cycles."""
    await fill_to_the_limit(dut, TRICKLE_PERIOD)


@cocotb.test()
async def long_frames_held_during_fill(dut):
    """The held fill with the whole size mix on four ports, long frames overlapping up to the limit."""
    await fill_to_the_limit(dut, None, long_frames=True)
