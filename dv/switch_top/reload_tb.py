"""Switch top-level full reload test"""

import copy
import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles

from dv.model import egress_programs as ep
from dv.model.image import ImageBuilder
from dv.model.mns_model import BlockModel
from dv.model.mns_model import constants as c
from dv.model.traffic import configure, frame_for, tenant_set
from dv.switch_top.switch_env import N_PORTS, WORD_TO_NIC_BEAT, SwitchEnv, offer_on_ports, operator_on_every_port
from dv.switch_top.switch_tb import ENQUEUE_VALID_AFTER_FIRST_BEAT, LATENCY_LIMIT, TENANT_IMAGE, TENANT_SEED
from dv.top.acceptance_tb import (
    RELOAD_LEAD_CYCLES,
    RELOAD_LIMIT,
    RELOAD_PROBE,
    RELOAD_TAIL_CYCLES,
    RELOADED,
    Slot,
    check_processed,
    count_reloading_drops,
    egress_prediction,
    per_module,
    reload_records,
    reload_schedule,
    send_records_at,
    side_counters,
)

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}

RELOAD_BODY_CYCLES = 4000
# The runs start on a multiple of this after reset, so that both meet the block in the same state
RUN_ALIGN_CYCLES = 1024
SIDE_WAIT_CYCLES = 20000


def hold_reloaded(quantum: int = 0) -> ImageBuilder:
    """Module 32 on every port, and the reloaded module's queues held by a zero quantum on every output.

    A held queue is never served, doc/egress.rst "Scheduling", so the
    reloaded module's packets take no turn from the others on any output.
    """
    builder = operator_on_every_port()
    for output in range(N_PORTS):
        builder.dwrr_quantum(RELOADED, quantum, output)
    return builder


def port_lanes(duration: int, generator: random.Random) -> tuple:
    """The NIC reload schedule stretched to 50 Gb/s on each port, a different draw per port."""
    tenants = tenant_set(TENANT_SEED)
    configure(tenants, seed=TENANT_SEED)
    by_module = {tenant.module: tenant for tenant in tenants}
    lanes = []
    for port in range(N_PORTS):
        slots = [Slot(slot.offset * N_PORTS, slot.module, slot.size) for slot in reload_schedule(duration // N_PORTS, 14 + port)]
        lane = []
        for slot in slots:
            frame = frame_for(by_module[slot.module], generator, slot.size, hit=True)
            lane.append((frame, "side" if slot.module == RELOADED else f"module {slot.module}"))
        lanes.append(lane)
    return lanes, by_module[RELOADED].program


class ReloadEnv(SwitchEnv):
    def clear_run(self):
        for kept in (self.side_frames, self.side_packets, self.tx_seen, self.tx_checked, self.rx_done, self.mgmt_headers):
            kept.clear()


@dataclass
class ReloadRun:
    start: int
    outputs: list
    side_frames: list
    side_packets: list
    headers: list
    reloading_drops: int
    latencies: list


def probe_latencies(env: SwitchEnv) -> list:
    """First beat accepted to o_enq_valid of every probe frame, in ingress order."""
    starts = [frame.beats[0] for frame in env.rx_done if frame.outcome.module == RELOAD_PROBE and not frame.outcome.dropped]
    enqueued = [cycle for cycle, owner in env.enqueues if owner == RELOAD_PROBE]
    if len(enqueued) != len(starts):
        env.error(f"module {RELOAD_PROBE}: {len(starts)} probe frames, {len(enqueued)} descriptors enqueued")
    return [cycle - start for cycle, start in zip(enqueued, starts)]


def check_latency(env: SwitchEnv, latencies: list, label: str):
    seen = sorted(set(latencies))
    env.log.info(
        "%s: %d probes on %d ports, first beat accepted to o_enq_valid %s cycles (%d specified, linked one cycle later)",
        label,
        len(latencies),
        N_PORTS,
        seen,
        ENQUEUE_VALID_AFTER_FIRST_BEAT,
    )
    if not seen or seen != [ENQUEUE_VALID_AFTER_FIRST_BEAT] or seen[-1] + 1 > LATENCY_LIMIT:
        env.error(f"{label}: latency {seen} cycles, the specification gives {ENQUEUE_VALID_AFTER_FIRST_BEAT}")


async def reload_run(env: ReloadEnv, lanes, records, offset: int | None) -> tuple:
    label = "with the reload" if records else "without the reload"
    env.clear_run()
    env.side_modules = {RELOADED}
    await env.start()
    await env.load_image(TENANT_IMAGE)
    await env.configure(ep.mark_every_module(hold_reloaded()))
    if not hasattr(env, "enqueues"):
        await env.watch_enqueue()
    env.enqueues.clear()

    # Start on the same cycle after reset in both runs
    if offset is None:
        offset = -(-(env.cycle + 200 - env.slot_origin) // RUN_ALIGN_CYCLES) * RUN_ALIGN_CYCLES
    start = env.slot_origin + offset
    assert env.cycle < start - 16, f"run {label} ready in cycle {env.cycle}, after its start {start}"
    env.log.info("run %s: %d frames on four ports from cycle %d", label, sum(map(len, lanes)), start)
    if records:
        cocotb.start_soon(send_records_at(env, records, start + RELOAD_LEAD_CYCLES))
    await offer_on_ports(env, lanes, start)
    await env.mgmt.wait()
    await env.drain()
    latencies = probe_latencies(env)

    # The reloaded module's packets leave once its quanta are back
    drops = await count_reloading_drops(env)
    await env.configure(hold_reloaded(c.QUANTUM_RESET))
    expected = len(env.side_frames) - drops
    waited = 0
    while len(env.side_packets) < expected and waited < SIDE_WAIT_CYCLES:
        await ClockCycles(env.dut.clk, 100)
        waited += 100
    await ClockCycles(env.dut.clk, 200)
    outputs = [
        [(module, data) for module, port, data in env.tx_seen if port == output and module != RELOADED]
        for output in range(N_PORTS)
    ]
    check_processed(env, label)
    side_counters(env)
    await env.check_counters()
    await env.audit_cells()
    run = ReloadRun(start, outputs, list(env.side_frames), list(env.side_packets), list(env.mgmt_headers), drops, latencies)
    return run, offset


def launch_cycle(frame) -> int:
    """Cycle in which the ingress launches a frame, doc/switch.rst "Latency"."""
    return frame.words[-1] - WORD_TO_NIC_BEAT + c.LAUNCH_DELAY


def banks_of(env: SwitchEnv, run: ReloadRun, old: list, new: list) -> dict:
    """Frame index of every packet of the reloaded module, and the bank whose prediction it equals."""
    index = {0: {key: position for position, key in enumerate(old)}, 1: {key: position for position, key in enumerate(new)}}
    banks = {}
    for data, timing in run.side_packets:
        key = (data, timing.port)
        bank = next((bank for bank in (0, 1) if key in index[bank]), None)
        if bank is None:
            env.error(
                f"module {RELOADED}: a packet of {len(data)} bytes on output {timing.port} is neither its old-bank nor "
                "its new-bank packet"
            )
            continue
        position = index[bank][key]
        if position in banks:
            env.error(f"module {RELOADED}: frame {position} left twice")
        banks[position] = bank
    return banks


@cocotb.test()
async def full_reload(dut):
    """One module reloaded in full while the other 32 run at 50 Gb/s on each port, their output unchanged."""
    env = await ReloadEnv.create(dut)
    generator = random.Random(15)
    duration = RELOAD_LEAD_CYCLES + RELOAD_BODY_CYCLES + RELOAD_TAIL_CYCLES
    lanes, old_program = port_lanes(duration, generator)
    records = reload_records(old_program, random.Random(16))
    env.log.info("full reload of module %d: %d records, %d words", RELOADED, len(records), sum(len(r.words()) for r in records))

    # Predictions of the reloaded module's frames on its old and its new bank
    old_model = BlockModel(outputs=N_PORTS)
    old_model.load_image(TENANT_IMAGE)
    old_model.load_words(ep.mark_every_module(hold_reloaded()).words())
    new_model = copy.deepcopy(old_model)
    new_model.apply_records(records)

    def prediction(model, frame, bank):
        return egress_prediction(model, frame.data, RELOADED, bank)

    # The reload releases the reloaded module's queues first. Its commit and its drop mode off
    # wait until its old-bank packets have landed, doc/egress_pipeline.rst "Banks, commit and
    # drop mode", and a queue with a zero quantum never drains.
    baseline, offset = await reload_run(env, lanes, [], None)
    reloaded, _ = await reload_run(env, lanes, [*hold_reloaded(c.QUANTUM_RESET).records, *records], offset)

    # Other modules: bit-identical output on every output, packet for packet and in each
    # module's order. The reloaded module takes its DWRR turns in the second run only, so
    # the order between modules is not compared.
    identical = True
    for output, (one, two) in enumerate(zip(baseline.outputs, reloaded.outputs)):
        without, within = per_module(one), per_module(two)
        for module in sorted(set(without) | set(within)):
            first_run, second_run = without.get(module, []), within.get(module, [])
            if first_run != second_run:
                identical = False
                first = next(
                    (index for index, pair in enumerate(zip(first_run, second_run)) if pair[0] != pair[1]),
                    min(len(first_run), len(second_run)),
                )
                env.error(
                    f"output {output}, module {module}: packets differ from packet {first} on, {len(first_run)} without "
                    f"the reload and {len(second_run)} with it"
                )
    env.log.info(
        "other modules: %s packets per output, identical with and without the reload: %s",
        [len(packets) for packets in reloaded.outputs],
        identical,
    )

    # Reloaded module: old bank, then reloading drops, then new bank, never a mix
    first_new = {}
    for run, label in ((baseline, "without the reload"), (reloaded, "with the reload")):
        old = [prediction(old_model, frame, 0) for frame in run.side_frames]
        new = [prediction(new_model, frame, 1) for frame in run.side_frames]
        assert None not in old and None not in new, f"a frame of module {RELOADED} is dropped by its own program"
        assert len(set(old)) == len(old) and not set(old) & set(new), "two frames of the reloaded module have one prediction"
        banks = banks_of(env, run, old, new)
        olds = sorted(position for position, bank in banks.items() if bank == 0)
        news = sorted(position for position, bank in banks.items() if bank == 1)
        kept_old, first_new[label] = len(olds), len(run.side_frames) - len(news)
        ports = sorted({frame.port for frame in run.side_frames})
        env.log.info(
            "module %d %s: %d frames on ports %s, %d on the old bank, %d dropped as reloading, %d on the new bank",
            RELOADED,
            label,
            len(run.side_frames),
            ports,
            kept_old,
            run.reloading_drops,
            len(news),
        )
        if olds != list(range(kept_old)) or news != list(range(first_new[label], len(run.side_frames))):
            env.error(f"module {RELOADED} {label}: old-bank and new-bank packets interleave")
        if first_new[label] - kept_old != run.reloading_drops:
            missing = first_new[label] - kept_old
            env.error(f"module {RELOADED} {label}: {missing} frames missing, {run.reloading_drops} counted as reloading")
        assert ports == list(range(N_PORTS)), f"module {RELOADED} sent on ports {ports} only"
    assert not baseline.reloading_drops and len(baseline.side_packets) == len(baseline.side_frames)

    # Commit accepted to the first packet launched on the new bank
    def accepted(opcode):
        return [cycle for cycle, word in reloaded.headers if word >> 60 == opcode and (word >> 39) & 0x3F == RELOADED]

    commits, drop_on = accepted(c.OP_COMMIT), accepted(c.OP_DROP_ON)
    first = first_new["with the reload"]
    reload_cycles = None
    if not commits or first >= len(reloaded.side_frames):
        env.error("no commit record seen, or no packet launched on the new bank")
    else:
        frame = reloaded.side_frames[first]
        reload_cycles = launch_cycle(frame) - commits[0]
        env.log.info(
            "drop mode on accepted in cycle %d, commit in cycle %d, first packet on the new bank (port %d) launched in "
            "cycle %d, %d cycles after the commit",
            drop_on[0] if drop_on else -1,
            commits[0],
            frame.port,
            launch_cycle(frame),
            reload_cycles,
        )

    check_latency(env, baseline.latencies, "latency without the reload")
    check_latency(env, reloaded.latencies, "latency during the reload")
    env.assert_clean()
    assert reload_cycles is not None and reload_cycles <= RELOAD_LIMIT, (
        f"first packet on the new bank {reload_cycles} cycles after the commit, the limit is {RELOAD_LIMIT}"
    )
