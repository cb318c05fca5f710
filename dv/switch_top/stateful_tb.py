"""Switch top-level stateful and commit tests"""

import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.model.image import ImageBuilder
from dv.model.mns_model import constants as c
from dv.model.programs import (
    COUNT,
    COUNT_BYTES_ONLY,
    COUNT_READ,
    COUNT_RETURN_OLD,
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
)
from dv.model.traffic import stats_fields, stats_frame
from dv.switch_top.switch_env import N_PORTS, WORD_TO_NIC_BEAT, SwitchEnv
from dv.switch_top.switch_ports import SwitchPorts
from dv.switch_top.switch_tb import IMAGE_DIR, wire_cycles
from dv.top.stateful_tb import (
    ALL_ONES,
    COMMIT_TO_NEW_BANK,
    PIPELINE_CYCLES,
    BankWindow,
    background,
    checked_of,
    classify,
    commit_amid,
    counter_step,
    marker_frame,
    marker_image,
    returned,
    segment_limit_sequence,
    shadow_swap_sequence,
    stateful_write_sequence,
    tracker_step,
)

COUNTER_MODULE = 20
TRACKER_MODULE = 21
COUNTER_INDEX = 5
SATURATE_INDEX = 4
MIXED_INDEX = 9
MIXED_SIZES = (60, 60, 60, 61, 128, 129, 256, 1496, 9212)

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}


def ingress_end(frame) -> int:
    """Cycle in which the NIC port would have taken the frame's last word, doc/switch.rst "Latency"."""
    return frame.words[-1] - WORD_TO_NIC_BEAT


def module_frames(env: SwitchEnv, module: int) -> list:
    """Admitted frames of the module in the order they reached the ingress."""
    return [frame for frame in env.rx_done if frame.outcome is not None and frame.outcome.module == module and not frame.outcome.dropped]


def sequential_results(frames, tracker: bool, words: dict) -> list:
    """Results of the frames executed one after another in ingress order, from the table of operations."""
    results = []
    for frame in frames:
        command, index, value, _ = stats_fields(frame.data)
        state = words.setdefault(index, [0, 0])
        if tracker:
            results.append(tracker_step(state, command, value))
        else:
            results.append(counter_step(state, command, value, len(frame.data)))
    return results


def compare(env: SwitchEnv, module: int, expected: list, name: str) -> list:
    outcomes = checked_of(env, module)
    if len(outcomes) != len(expected):
        env.error(f"{name}: {len(outcomes)} packets left, {len(expected)} admitted")
    seen = [returned(outcome) for outcome in outcomes]
    for position, (result, want) in enumerate(zip(seen, expected)):
        if result != want:
            env.error(f"{name} packet {position}: {result} returned, sequential reference {want}")
    env.log.info("%s: %d packets, each result against the sequential reference", name, len(outcomes))
    return seen


def back_to_back(frames) -> tuple:
    """Pairs of frames that reach the ingress on consecutive cycles, and how many of them come from two ports."""
    pairs = [(earlier, later) for earlier, later in zip(frames, frames[1:]) if ingress_end(later) - ingress_end(earlier) == 1]
    return len(pairs), sum(1 for earlier, later in pairs if earlier.port != later.port)


@cocotb.test()
async def same_word_across_ports(dut):
    """One word updated on consecutive cycles by frames of all four ports, each result against a sequential reference."""
    env = await SwitchEnv.create(dut)
    await env.start()
    counter = FlowCounter(COUNTER_MODULE, 3)
    tracker = Tracker(TRACKER_MODULE, 6, initial=[(0, SATURATE_INDEX, 0xFFFF_0000)])
    builder = ImageBuilder()
    classify(builder, (COUNTER_MODULE, TRACKER_MODULE))
    build_image([counter, tracker], builder)
    await env.load_image(builder.save(IMAGE_DIR / "same_word.img", "a flow counter and a tracker"))
    vlan = {module: 100 + module for module in (COUNTER_MODULE, TRACKER_MODULE)}

    # Count frames of 60 bytes back to back on every port, one per cycle at the ingress
    env.log.info("cycle %d: 300 counter frames on four ports", env.cycle)
    for index in range(300):
        env.send_nowait(stats_frame(vlan[COUNTER_MODULE], COUNT, COUNTER_INDEX, 0), note="count", port=index % N_PORTS)
    await env.wait_rx_idle()

    # Send mixed sizes and counter commands at 50 Gb/s on every port
    async def mixed(port: int):
        generator = random.Random(60 + port)
        start = env.cycle + 10 + port
        offset = 0.0
        for _ in range(40):
            size = generator.choice(MIXED_SIZES)
            command = generator.choice((COUNT, COUNT, COUNT_BYTES_ONLY, COUNT_RETURN_OLD))
            value = generator.getrandbits(32)
            await env.wait_until(start + int(offset) - 1)
            env.send_nowait(stats_frame(vlan[COUNTER_MODULE], command, COUNTER_INDEX, value, size), note="count", port=port)
            offset += wire_cycles(size, N_PORTS)

    env.log.info("cycle %d: counter frames of mixed sizes at 200 Gb/s", env.cycle)
    senders = [cocotb.start_soon(mixed(port)) for port in range(N_PORTS)]
    for sender in senders:
        await sender
    await env.wait_rx_idle()

    # Saturate one tracker word, then every tracker command on another
    env.log.info("cycle %d: tracker frames on four ports, saturating and mixed", env.cycle)
    generator = random.Random(64)
    for index in range(300):
        frame = stats_frame(vlan[TRACKER_MODULE], TRACK_SATURATE_ONLY, SATURATE_INDEX, 0x100)
        env.send_nowait(frame, note="saturate", port=index % N_PORTS)
    commands = (TRACK_SATURATE, TRACK_MIN_MAX, TRACK_WRITE_ONLY, TRACK_RETURN_ORDER, TRACK_READ)
    for index in range(300):
        command = generator.choice(commands)
        value = generator.choice((generator.getrandbits(32), generator.getrandbits(12), 0x8000_0000, 0x8000_0001))
        env.send_nowait(stats_frame(vlan[TRACKER_MODULE], command, MIXED_INDEX, value), note="track", port=index % N_PORTS)
    await env.wait_rx_idle()

    # Read the words back in the data path, one after another
    reads = ((COUNTER_MODULE, COUNT_READ, COUNTER_INDEX), (TRACKER_MODULE, TRACK_READ, SATURATE_INDEX))
    reads += ((TRACKER_MODULE, TRACK_READ, MIXED_INDEX),)
    for port, (module, command, index) in enumerate(reads, start=1):
        await env.send(stats_frame(vlan[module], command, index, 0), note="read", port=port)
        await env.wait_rx_idle()
    await env.finish(modules=(COUNTER_MODULE, TRACKER_MODULE, c.OPERATOR_MODULE))

    # Every result against the reference in ingress order
    counted = module_frames(env, COUNTER_MODULE)
    tracked = module_frames(env, TRACKER_MODULE)
    counter_words, tracker_words = {}, {SATURATE_INDEX: [0xFFFF_0000, 0]}
    counter_seen = compare(env, COUNTER_MODULE, sequential_results(counted, False, counter_words), "flow counter")
    tracker_seen = compare(env, TRACKER_MODULE, sequential_results(tracked, True, tracker_words), "tracker")
    env.assert_clean()
    pairs, across = back_to_back(counted)
    tracker_pairs, tracker_across = back_to_back(tracked)
    dut._log.info(
        "updates of one word on consecutive cycles: counter %d (%d from two ports), tracker %d (%d from two ports)",
        pairs,
        across,
        tracker_pairs,
        tracker_across,
    )
    assert across >= 250 and tracker_across >= 500, "too few updates on consecutive cycles from different ports"
    assert counter_seen[-1] == tuple(counter_words[COUNTER_INDEX]), f"counter words read back {counter_seen[-1]}"
    saturated = [result[0] for result in tracker_seen[:300]]
    assert saturated.count(ALL_ONES) == 45, f"{saturated.count(ALL_ONES)} saturated results"
    assert tracker_seen[-2] == (ALL_ONES, 0), f"saturated word read back as {tracker_seen[-2]}"


async def commit_across_ports(env: SwitchEnv, module: int, others, generator):
    """Frames of the module on every port with others between them, and one commit in their midst."""
    sequence_base = [0]

    def send_round(_):
        for port in range(N_PORTS):
            sequence_base[0] += 1
            env.send_nowait(marker_frame(module, sequence_base[0]), note="committing", port=port)
            env.send_nowait(generator.choice(others)(generator), note="other", port=port)

    return await commit_amid(env, module, send_round, " on four ports")


def bank_switch_report(env: SwitchEnv, committed: int, window: BankWindow, name: str):
    """The flip falls between two frames, within the bound, with old frames still in the pipeline."""
    assert window.first_new is not None, f"{name}: no frame of the window used the new bank"
    assert window.last_old is not None, f"{name}: every frame of the window used the new bank"
    first_new, last_old = env.frames[window.first_new], env.frames[window.last_old]
    ports = {
        bank: sorted({env.frames[sequence].port for sequence in window.alternatives if (sequence >= window.first_new) == bank})
        for bank in (False, True)
    }
    env.log.info(
        "%s: commit taken in cycle %d, last old-bank frame at the ingress in cycle %d (port %d), first new-bank frame "
        "in cycle %d (port %d, %d after the commit), window frames on ports %s before and %s after",
        name,
        committed,
        ingress_end(last_old),
        last_old.port,
        ingress_end(first_new),
        first_new.port,
        ingress_end(first_new) - committed,
        ports[False],
        ports[True],
    )
    assert ingress_end(last_old) > ingress_end(first_new) - PIPELINE_CYCLES, f"{name}: no old-bank frame in flight"
    assert ingress_end(first_new) + c.LAUNCH_DELAY > committed, f"{name}: a frame used the new bank before the commit"
    assert ingress_end(first_new) - committed <= COMMIT_TO_NEW_BANK, (
        f"{name}: first new-bank frame {ingress_end(first_new) - committed} cycles after the commit"
    )
    assert ports[False] == ports[True] == list(range(N_PORTS)), f"{name}: window frames on ports {ports}"


@cocotb.test()
async def commit_mid_pipeline(dut):
    """A reload of one module's other bank under traffic on four ports and its commit with packets in flight."""
    env = await SwitchEnv.create(dut)
    await env.start()
    module, counter_module, pass_module = 9, 25, 26
    builder = ImageBuilder()
    classify(builder, (module, counter_module, pass_module))
    build_image([FlowCounter(counter_module, 4), PassThrough(pass_module, 2)], builder)
    marker_image(builder, module, 0, 100)
    await env.load_image(builder.save(IMAGE_DIR / "commit.img", "marker program on bank 0 and background modules"))
    generator = random.Random(65)
    others = background((counter_module, pass_module))

    # Load bank 1 while bank 0 serves traffic on every port
    env.log.info("cycle %d: bank 1 of module %d written under traffic", env.cycle, module)
    reload = ImageBuilder()
    marker_image(reload, module, 1, 120)
    loader = cocotb.start_soon(env.configure(reload))
    for sequence in range(200):
        env.send_nowait(marker_frame(module, sequence), note="bank 0", port=sequence % N_PORTS)
        env.send_nowait(generator.choice(others)(generator), note="other", port=(sequence + 1) % N_PORTS)
        await ClockCycles(dut.clk, 4)
    await loader
    await env.drain()

    # Flip to bank 1, then back to bank 0
    for name in ("flip to bank 1", "flip back to bank 0"):
        committed, window = await commit_across_ports(env, module, others, generator)
        bank_switch_report(env, committed, window, name)
        done = await env.read(c.REG_COMMIT_DONE_LO)
        assert done == 1 << module, f"COMMIT_DONE_LO reads {done:#x} after the {name}"
        await env.write(c.REG_COMMIT_DONE_LO, done)
    await env.finish(modules=(module, counter_module, pass_module, c.OPERATOR_MODULE))
    counts = {owner: len(checked_of(env, owner)) for owner in (module, counter_module, pass_module)}
    env.log.info("packets checked per module: %s", counts)
    assert await env.read(c.REG_ACTIVE_BANK_LO) == 0


@cocotb.test()
async def segment_limit(dut):
    """Stateful indices on the segment limit and the array end, dealt over all four ports."""
    await segment_limit_sequence(await SwitchEnv.create(dut), SwitchPorts())


@cocotb.test()
async def shadow_swap(dut):
    """Exact, stash and ternary entries loaded into a shadow partition under traffic on four ports and swapped by a commit."""
    await shadow_swap_sequence(await SwitchEnv.create(dut), SwitchPorts(), bank_switch_report)


@cocotb.test()
async def stateful_write_among_updates(dut):
    """A stateful write to a word that frames of four ports update every cycle lands between two of them."""
    await stateful_write_sequence(await SwitchEnv.create(dut), SwitchPorts())
