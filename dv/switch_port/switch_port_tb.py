"""Switch port stage tests, checked cycle by cycle against switch_port_model."""

import random

import cocotb

from dv.switch_port.switch_port_env import INIT_CYCLES, SwitchPortEnv, split_beats
from dv.switch_port.switch_port_model import FIRST_WORD_LATENCY, PORTS, Beat

LINE_RATE_GBPS = 50.0

# Every size class of beats and words around the limits
EDGE_SIZES = [60, 61, 63, 64, 65, 95, 96, 97, 125, 127, 128, 129, 130, 159, 160, 161, 191, 192, 193, 255, 256, 257]
EDGE_SIZES += [383, 384, 385, 511, 512, 513, 1500, 1518, 4096, 9000, 9211, 9212]


def random_size(rng):
    """Mostly short frames, with a tail up to the largest."""
    roll = rng.random()
    if roll < 0.45:
        return rng.randrange(60, 130)
    if roll < 0.75:
        return rng.randrange(130, 1519)
    if roll < 0.9:
        return rng.choice(EDGE_SIZES)
    return rng.randrange(1519, 9213)


def frame_bytes(rng, size):
    return rng.randbytes(size)


async def started(dut, seed):
    rng = random.Random(seed)
    env = SwitchPortEnv(dut, rng)
    await env.start()
    return env, rng


async def align(env, slot=0):
    """Wait for a cycle whose slot number is given, so runs can be compared."""
    while (env.cycle + 1 - env.first_cycle) % PORTS != slot:
        await env.wait_cycles(1)


@cocotb.test()
async def first_transfer_after_init(dut):
    """Frames queued in reset wait for tready, and each port takes its first beat at its own phase."""
    rng = random.Random(1)
    env = SwitchPortEnv(dut, rng)
    sizes = [60, 128, 129, 9212]
    for port in range(PORTS):
        env.sources[port].send(frame_bytes(rng, sizes[port]), 0)
    await env.start()
    init_cycle = env.first_cycle + INIT_CYCLES
    await env.drain()
    env.check()

    firsts = sorted(source.bursts[0].accepted[0] for source in env.sources)
    dut._log.info("init done in cycle %d, first beats taken in cycles %s", init_cycle, firsts)
    assert firsts == list(range(init_cycle, init_cycle + PORTS)), "first beats not taken in the first cycle of each phase"
    for cycle, ready in env.ready_log:
        assert cycle >= init_cycle or ready == 0, f"tready {ready:04b} in cycle {cycle} before init done"

    # Every port takes its first beat at its own phase
    for port in range(PORTS):
        taken = env.sources[port].bursts[0].accepted[0]
        assert taken == env.first_phase(port, init_cycle), f"port {port} took its first beat at the wrong phase"


@cocotb.test()
async def minimum_frames_back_to_back(dut):
    """60-byte frames offered back to back on every port: one frame every four cycles, constant latency."""
    env, rng = await started(dut, 2)
    count = 120
    for index in range(count):
        for port in range(PORTS):
            env.sources[port].send(frame_bytes(rng, 60), env.cycle)
    await env.drain()
    frames, latencies = env.check()
    assert frames == count * PORTS, f"{frames} frames rebuilt"
    for port, source in enumerate(env.sources):
        starts = [burst.accepted[0] for burst in source.bursts]
        steps = {later - earlier for earlier, later in zip(starts, starts[1:])}
        assert steps == {PORTS}, f"port {port} took frames at intervals {sorted(steps)}"
        assert latencies[port] == {FIRST_WORD_LATENCY}
    dut._log.info("%d frames per port at one per %d cycles", count, PORTS)


@cocotb.test()
async def frame_sizes_at_line_rate(dut):
    """Every beat and word size class at 50 Gb/s on all ports, with the schedule kept."""
    env, rng = await started(dut, 3)
    env.configure(gbps=LINE_RATE_GBPS)
    for repeat in range(2):
        for port in range(PORTS):
            order = EDGE_SIZES[port * 5 :] + EDGE_SIZES[: port * 5]
            for size in order:
                env.sources[port].send(frame_bytes(rng, size), env.cycle)
        await env.drain()
        frames, latencies = env.check(max_lag=PORTS)
        assert frames == len(EDGE_SIZES) * PORTS
        assert all(values == {FIRST_WORD_LATENCY} for values in latencies.values())
        env.clear()
        env.configure(gbps=LINE_RATE_GBPS)


@cocotb.test()
async def size_sweep_line_rate(dut):
    """Every size from 60 to 700 bytes and every residue of 128 up to 9,212, each port a quarter of them."""
    env, rng = await started(dut, 8)
    env.configure(gbps=LINE_RATE_GBPS)
    sizes = list(range(60, 701)) + [size for size in range(701, 9213, 131)] + [9212]
    for index, size in enumerate(sizes):
        env.sources[index % PORTS].send(frame_bytes(rng, size), env.cycle)
    await env.drain()
    frames, latencies = env.check(max_lag=PORTS)
    assert frames == len(sizes)
    assert all(values == {FIRST_WORD_LATENCY} for values in latencies.values())
    residues = {size % 128 for size in sizes}
    dut._log.info("%d sizes, %d residues of 128, schedule kept within %d cycles", len(sizes), len(residues), PORTS)
    assert len(residues) == 128


@cocotb.test()
async def random_frames_line_rate(dut):
    """Random frames of 60 to 9,212 bytes at 50 Gb/s on four ports at once."""
    env, rng = await started(dut, 4)
    env.configure(gbps=LINE_RATE_GBPS)
    start = env.cycle
    sent = [0] * PORTS
    cycles = 16000
    for port in range(PORTS):
        budget = 0.0
        while budget < cycles:
            size = random_size(rng)
            env.sources[port].send(frame_bytes(rng, size), env.cycle)
            budget += (size + 24) * 8 / LINE_RATE_GBPS * 0.4
            sent[port] += 1
    await env.drain()
    frames, latencies = env.check(max_lag=PORTS)
    assert frames == sum(sent)
    assert all(values == {FIRST_WORD_LATENCY} for values in latencies.values())
    elapsed = env.cycle - start
    for port, source in enumerate(env.sources):
        wire = sum(len(burst.frame) + 24 for burst in source.bursts)
        dut._log.info("port %d: %d frames, %.1f Gb/s over %d cycles", port, sent[port], wire * 8 * 0.4 / elapsed, elapsed)


@cocotb.test()
async def latency_independent_of_other_ports(dut):
    """Port 2's acceptance and latency are the same with the other ports idle and loaded."""
    env, rng = await started(dut, 5)
    sizes = [60, 64, 100, 128, 129, 60, 300, 60, 61, 1000, 60, 257, 60] * 3
    payloads = [frame_bytes(rng, size) for size in sizes]

    async def run(load_others):
        env.clear()
        env.configure(gbps=LINE_RATE_GBPS)
        await align(env)
        origin = env.cycle + 1
        for data in payloads:
            env.sources[2].send(data, origin)
        if load_others:
            for port in (0, 1, 3):
                env.sources[port].gbps = None
                for _ in range(60):
                    env.sources[port].send(frame_bytes(rng, random_size(rng) % 700 + 60), origin)
        await env.drain()
        env.check(max_lag=PORTS)
        bursts = env.sources[2].bursts[-len(payloads) :]
        words = [cycle for cycle, word in env.port_words(2, env.epoch) if word.start][-len(payloads) :]
        return [burst.accepted[0] - origin for burst in bursts], [cycle - origin for cycle in words]

    quiet = await run(load_others=False)
    loaded = await run(load_others=True)
    dut._log.info("port 2 first beats at %s", quiet[0][:8])
    assert quiet == loaded, "port 2 timing changed with the other ports loaded"
    assert all(word - beat == FIRST_WORD_LATENCY for beat, word in zip(*loaded))


@cocotb.test()
async def gaps_errors_and_cuts(dut):
    """Gaps inside frames, MAC errors, short beats before the last, cut frames and stray runs."""
    env, rng = await started(dut, 6)
    env.configure(gbps=LINE_RATE_GBPS, gap_probability=0.3)
    kinds = {"frame": 0, "error": 0, "short beat": 0, "cut": 0, "stray": 0}
    for index in range(160):
        for port in range(PORTS):
            source = env.sources[port]
            size = random_size(rng) if rng.random() < 0.3 else rng.randrange(60, 700)
            data = frame_bytes(rng, size)
            roll = rng.random()
            if roll < 0.1:
                source.send(data, env.cycle, error=True)
                kinds["error"] += 1
            elif roll < 0.2 and size > 64:
                beats = split_beats(data)
                position = rng.randrange(len(beats) - 1)
                keep = rng.randrange(0, 32)
                beats[position] = Beat(beats[position].data[:keep], False, beats[position].start)
                source.send(data, env.cycle, beats=beats)
                kinds["short beat"] += 1
            elif roll < 0.3 and size > 32:
                beats = split_beats(data)
                source.send(data, env.cycle, beats=beats[: rng.randrange(1, len(beats))])
                kinds["cut"] += 1
            elif roll < 0.38:
                source.send(data, env.cycle, start=False)
                kinds["stray"] += 1
            else:
                source.send(data, env.cycle)
                kinds["frame"] += 1
    await env.drain()
    frames, _ = env.check(latency_exact=False, max_lag=2 * PORTS)
    dut._log.info("sent %s", kinds)
    errors = sum(1 for _, _, word in env.words if word.error)
    strays = sum(1 for _, _, word in env.words if not word.start)
    assert errors and strays, "no error or continuation words seen"
    assert frames > 300


@cocotb.test()
async def reset_in_mid_frame(dut):
    """Reset with frames open on every port, the rest of them arriving as stray beats after init."""
    env, rng = await started(dut, 7)
    for port in range(PORTS):
        for _ in range(8):
            env.sources[port].send(frame_bytes(rng, rng.randrange(700, 3000)), env.cycle)
    await env.wait_cycles(200)
    open_ports = [port for port, source in enumerate(env.sources) if source.current is not None and not source.current.done]
    dut._log.info("cycle %d: reset with frames open on ports %s", env.cycle, open_ports)
    assert len(open_ports) >= 2, "too few ports inside a frame at the reset"
    await env.reset()
    for port in range(PORTS):
        env.sources[port].send(frame_bytes(rng, 60), env.cycle, pace=False)
    await env.drain()
    env.check()

    # The first word of an interrupted port after reset carries no start
    for port in open_ports:
        words = env.port_words(port, env.epoch)
        assert words and not words[0][1].start, f"port {port} began its epoch with a start word"
        frames = [word for _, word in words if word.start]
        assert len(frames) >= 1, f"port {port} lost the frame sent after the reset"
    init_cycle = env.first_cycle + INIT_CYCLES
    for port in open_ports:
        taken = min(cycle for cycle, owner, epoch, _ in env.accept_log if owner == port and epoch == env.epoch)
        assert taken == env.first_phase(port, init_cycle), f"port {port} took its first beat after init in cycle {taken}"
