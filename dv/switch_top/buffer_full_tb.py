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
    BufferSampler,
    HEAVY_MODULES,
    LIGHT_MODULES,
    STATIC_MODULES,
    STATIC_QUOTA_CELLS,
    TOP_OFF_EXTRA_FRAMES,
    TOP_OFF_GAP_CYCLES,
    TOP_OFF_MAX_FRAMES,
    check_enqueue_latency,
    check_tally,
    check_usage,
    compare_totals,
    fill_size,
    full_rule_limit,
    outcomes_of,
    record_delivered,
    static_quotas,
    stop_on_ambiguity,
)

# Line-rate fill. The ports overlap, so frames over 256 bytes are sent only where they must be refused as full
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


async def line_rate_fill(env: SwitchEnv, generator: random.Random, offered: list):
    """All 33 modules at 50 Gb/s on every port, each module on the port of its number."""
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
            module, size = generator.choice(heavy[port]), fill_size(env, generator, FILL_SIZES, c.WINDOW_BYTES)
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
    count = min(TOP_OFF_MAX_FRAMES, free + TOP_OFF_EXTRA_FRAMES)
    env.log.info("cycle %d: %d one-cell frames of the light modules, %d cycles apart", env.cycle, count, TOP_OFF_GAP_CYCLES)
    tail = [(LIGHT_MODULES[index % len(LIGHT_MODULES)], 60, "top-off") for index in range(count)]
    tail += [(LIGHT_MODULES[0], c.MAX_STREAM_BYTES, "jumbo at the limit"), (HEAVY_MODULES[-1], 60, "heavy at the limit")]
    for module, size, note in tail:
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


async def fill_to_the_limit(dut, trickle: int | None):
    """Fill, top-off, drain and checks of the switch build, with the outputs held or trickled during the fill."""
    held_queues = trickle is None
    env = await (HeldQueuesEnv if held_queues else SwitchEnv).create(dut)
    await env.start()
    await env.load_image(fill_image(IMAGE_DIR / ("buffer_full_held.img" if held_queues else "buffer_full.img"), held_queues))
    probed = await env.watch_enqueue()
    delivered = record_delivered(env)
    generator = random.Random(62)
    offered = [0] * c.N_MODULES
    sampler = BufferSampler(env)
    sampler.frees_allowed = not held_queues
    cocotb.start_soon(sampler.run())
    if not held_queues:
        env.log.info("transmit tready high one cycle in %d on every output during the fill", trickle)
        for sink in env.tx_ports:
            sink.set_pause_generator(itertools.cycle([False] + [True] * (trickle - 1)))

    # Fill at line rate until the buffer refuses, then top off one request at a time
    await line_rate_fill(env, generator, offered)
    after_fill = await paused_totals(env, "after the line-rate fill", trickle)
    stop_on_ambiguity(env)
    await top_off(env, generator, offered, after_fill[0])
    free, reserved, held = await paused_totals(env, "after the top-off", trickle)
    stop_on_ambiguity(env)
    model_usage = {module: env.model.buffer.usage(module) for module in range(c.N_MODULES)}
    top_off_outcomes = outcomes_of(env, "top-off")
    env.log.info(
        "top-off: %s, jumbo %s, heavy %s",
        {name: top_off_outcomes.count(name) for name in sorted(set(top_off_outcomes))},
        outcomes_of(env, "jumbo at the limit"),
        outcomes_of(env, "heavy at the limit"),
    )
    env.log.info("peak of reserved plus held cells in the samples: %d", max(sampler.peak(), reserved + held))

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
    await env.check_counters()
    await env.audit_cells()
    totals = await check_tally(env, offered, delivered)
    env.report_outcomes()
    check_enqueue_latency(env, ENQUEUE_VALID_AFTER_FIRST_BEAT)
    env.check_ready(START_WAIT_LIMIT)
    if probed is None:
        env.error("the buffer's o_enq_valid is not visible, so the enqueue latency cannot be measured")

    # Check the limit, exact because no cell comes back from a held queue
    if not totals["quota"] or not totals["full"]:
        env.error(f"buffer drops {totals}, both reasons expected")
    if held_queues:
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
        if top_off_outcomes[-1] != c.DROP_NAMES[c.DROP_BUFFER_FULL] or "buffer quota" in top_off_outcomes:
            env.error(f"top-off outcomes {top_off_outcomes}")
        for note in ("jumbo at the limit", "heavy at the limit"):
            if outcomes_of(env, note) != [c.DROP_NAMES[c.DROP_BUFFER_FULL]]:
                env.error(f"{note}: {outcomes_of(env, note)}")
    env.assert_clean()


@cocotb.test()
async def outputs_held_during_fill(dut):
    """All 33 modules fill the buffer at 200 Gb/s on four ports with every queue held, then the last cells one at a time."""
    await fill_to_the_limit(dut, None)


@cocotb.test()
async def output_trickle_during_fill(dut):
    """The same fill while every output takes a beat once every 32 cycles."""
    await fill_to_the_limit(dut, TRICKLE_PERIOD)
