"""Egress scheduler and launch tests, checked against egress_model."""

import cocotb

from dv.common.tb import value
from dv.egress.egress_env import EgressEnv
from dv.egress.egress_model import CREDIT_MAX, N_QUEUES

PLENTY = 4000


async def started(dut, seed: int) -> EgressEnv:
    env = EgressEnv(dut, seed)
    await env.reset()
    await env.wait_cycles(2)
    return env


def grant_credits(env: EgressEnv, modules, count: int = PLENTY):
    if env.use_credits:
        for module in modules:
            env.return_credit(module, count)


def output_of(env: EgressEnv, index: int) -> int:
    return index % env.n_outputs


def launched(env: EgressEnv, output: int = 0) -> list:
    return [record for record in env.launches if record.packet.output == output]


def check_state(env: EgressEnv):
    """Deficits and credits of the idle block equal the model's."""
    for output in range(env.n_outputs):
        dwrr = env.dut.g_output[output].u_dwrr
        deficits = [value(dwrr.deficit_r[queue]) & ((1 << 20) - 1) for queue in range(N_QUEUES)]
        deficits = [deficit - (1 << 20) if deficit >> 19 else deficit for deficit in deficits]
        assert deficits == env.model.dwrr[output].deficit, f"output {output} deficits differ from the model"
    if env.use_credits:
        credits = env.dut.g_credits.u_credits
        counts = [value(credits.credit_r[queue]) for queue in range(N_QUEUES)]
        assert counts == env.model.credits, "credit counts differ from the model"
    env.log.info("deficits and credits equal the model's")


async def finish(env: EgressEnv, timeout: int = 50000):
    await env.wait_idle(timeout=timeout)
    env.audit()
    check_state(env)


def shares(env: EgressEnv, weights: dict, counts: dict, landed: bool = False, skip: int = 0) -> dict:
    """Byte shares up to the last whole round in which every queue was backlogged.

    skip leaves out that many rounds at the start, where landed bytes lag
    the issues by the landing latency.
    """
    first_module = next(iter(weights))
    remaining = dict(counts)
    sent = {module: 0 for module in weights}
    rounds = []
    previous = None
    for record in launched(env, 0):
        packet = record.packet
        if packet.module == first_module and previous != first_module:
            rounds.append(dict(sent))
        previous = packet.module
        remaining[packet.module] -= 1
        sent[packet.module] += packet.length + (env.correction_for(packet) if landed else 0)
        if remaining[packet.module] == 0:
            break
    assert len(rounds) >= 5 + skip, f"only {len(rounds)} rounds with every queue backlogged"
    part = {module: rounds[-1][module] - rounds[skip][module] for module in weights}
    total = sum(part.values())
    return {module: part[module] / total for module in weights}


@cocotb.test()
async def mixed_traffic(dut):
    """Every module and output, refused reads, corrections, drops and maintenance slots."""
    env = await started(dut, 11)
    env.read_ready_rate = 0.75
    env.join_jitter = 30
    env.egress_drop_rate = 0.05
    env.correction = lambda packet: env.rng.randint(-255, 64)
    grant_credits(env, range(N_QUEUES))
    for module in range(0, N_QUEUES, 3):
        env.set_enable(module, env.rng.randrange(2), 1)
    count = 500
    for index in range(count):
        module = env.rng.randrange(N_QUEUES)
        env.send(env.random_packet(module, output_of(env, env.rng.randrange(4)), long_rate=0.1, max_payload=2000))
        if index % 50 == 0:
            env.offer_maint()
    dut._log.info("sending %d packets from %d modules", count, N_QUEUES)
    await finish(env)
    assert len(env.launches) == count, f"{len(env.launches)} of {count} packets launched"
    dut._log.info("mixed traffic done at cycle %d", env.cycle)


@cocotb.test()
async def long_packets(dut):
    """Headers of 1 to 320 bytes with up to 35 payload cells, each window masked at its length."""
    env = await started(dut, 12)
    env.read_ready_rate = 0.8
    grant_credits(env, range(N_QUEUES))
    shapes = [(320, 8956), (257, 1), (256, 256), (255, 257), (1, 8956), (300, 511), (128, 128), (129, 4000), (1, 0)]
    for index, (header_len, payload_len) in enumerate(shapes):
        env.send(env.make_packet(index % N_QUEUES, header_len, payload_len, output_of(env, index)))
    for index in range(60):
        header_len = env.rng.randint(1, 320)
        payload_len = env.rng.choice([0, env.rng.randint(1, 8956)])
        env.send(env.make_packet(env.rng.randrange(N_QUEUES), header_len, payload_len, output_of(env, index)))
    await finish(env)
    assert len(env.launches) == len(shapes) + 60
    lengths = sorted({record.packet.window_length for record in env.launches})
    dut._log.info("%d launches, window lengths from %d to %d", len(env.launches), lengths[0], lengths[-1])


@cocotb.test()
async def landing_slot_limit(dut):
    """An output with every landing slot taken stops issuing while the others go on."""
    env = await started(dut, 13)
    env.read_ready_rate = 0.9
    blocked = 1 % env.n_outputs
    grant_credits(env, range(N_QUEUES))
    env.hold_slots[blocked] = True
    per_output = env.output_slots + 40
    for index in range(per_output * env.n_outputs):
        env.send(env.make_packet(env.rng.randrange(N_QUEUES), env.rng.randint(1, 200), 0, output_of(env, index)))
    await env.wait_enqueued()
    await env.wait_cycles(400)
    counts = [len(launched(env, output)) for output in range(env.n_outputs)]
    dut._log.info("launches per output with output %d holding its slots: %s", blocked, counts)
    assert counts[blocked] == env.output_slots, f"output {blocked} launched {counts[blocked]} with its slots held"
    for output in range(env.n_outputs):
        if output != blocked:
            assert counts[output] == per_output, f"output {output} waited behind output {blocked}"
    held = len(launched(env, blocked))
    await env.wait_cycles(200)
    assert len(launched(env, blocked)) == held, "an output without a free slot issued"

    # Free the slots one at a time, each reserved again from the next cycle on
    env.release_slots(blocked)
    await finish(env)
    assert len(launched(env, blocked)) == per_output


@cocotb.test()
async def dwrr_weights(dut):
    """Weights 1:2:4:8 on one output, order checked packet by packet against the model."""
    env = await started(dut, 14)
    env.read_ready_rate = 0.8
    unit = 4096
    # The first module in round-robin order after queue 0 has the largest
    # weight, so it alone is served while the others are being enqueued.
    weights = {1: 8, 5: 4, 10: 2, 20: 1}
    for module, weight in weights.items():
        env.set_quantum(0, module, unit * weight)
    grant_credits(env, weights)
    env.hold_slots[0] = True
    counts = {module: 200 * weight for module, weight in weights.items()}
    for module, count in counts.items():
        for _ in range(count):
            payload_len = env.rng.randint(1, 280) if env.rng.random() < 0.1 else 0
            env.send(env.make_packet(module, env.rng.randint(1, 250), payload_len, 0))
    dut._log.info("enqueueing %d packets with the landing slots of output 0 held", sum(counts.values()))
    await env.wait_enqueued()
    env.release_slots(0)
    await finish(env, timeout=100000)
    dut._log.info("%d packets in the order of the model", len(launched(env, 0)))
    weight_sum = sum(weights.values())
    for module, share in shares(env, weights, counts).items():
        target = weights[module] / weight_sum
        dut._log.info("module %d weight %d: share %.4f, target %.4f", module, weights[module], share, target)
        assert abs(share - target) <= 0.03 * target, f"module {module} share {share:.4f} misses {target:.4f} by over 3%"


@cocotb.test()
async def deficit_corrections(dut):
    """Pushes and pops at egress charge the deficit at landing, and a debt outlives an empty queue."""
    env = await started(dut, 19)
    env.join_jitter = 10
    pushes, pops, plain = 1, 5, 10
    per_module = {pushes: 64, pops: -200, plain: 0}
    env.correction = lambda packet: per_module.get(packet.module, 64)
    weights = {pushes: 1, pops: 1, plain: 1}
    for module in weights:
        env.set_quantum(0, module, 1024)
    grant_credits(env, list(weights) + [30], 10000)
    env.hold_slots[0] = True
    # A module that pops sends more packets for its share
    counts = {pushes: 1500, pops: 4500, plain: 1800}
    order = [module for module, count in counts.items() for _ in range(count)]
    env.rng.shuffle(order)
    for module in order:
        env.send(env.make_packet(module, env.rng.randint(200, 256), 0, 0))
    await env.wait_enqueued()
    env.release_slots(0)
    await finish(env, timeout=100000)
    for module, share in shares(env, weights, counts, landed=True, skip=20).items():
        dut._log.info("module %d correction %+d: share of landed bytes %.4f", module, per_module[module], share)
        assert abs(share - 1 / 3) <= 0.03 / 3, f"module {module} landed share {share:.4f} misses 1/3 by over 3%"

    # A queue that pushes runs empty before its landings, then refills in debt
    debtor = 30
    env.set_quantum(0, debtor, 300)
    for _ in range(3):
        for _ in range(4):
            env.send(env.make_packet(debtor, 250, 0, 0))
        await env.wait_enqueued()
        await env.wait_cycles(30)
        env.send(env.make_packet(pushes, 100, 0, 0))
        await env.wait_cycles(80)
    for _ in range(6):
        env.send(env.make_packet(debtor, 250, 0, 0))
        env.send(env.make_packet(plain, 250, 0, 0))
    await finish(env)
    assert env.model.debt_refills > 0, "no queue was refilled while in debt"
    dut._log.info("%d refills of a queue in debt, order as in the model", env.model.debt_refills)


@cocotb.test()
async def dwrr_refill(dut):
    """A queue that empties, or runs out of credit, restarts as the model says."""
    env = await started(dut, 18)
    env.read_ready_rate = 0.9
    unit = 1024
    first, credited, emptied = 1, 5, 10
    for module, weight in ((first, 8), (credited, 4), (emptied, 2)):
        env.set_quantum(0, module, unit * weight)
    grant_credits(env, [first, emptied])
    grant_credits(env, [credited], 150)
    env.hold_slots[0] = True
    for module, count in ((first, 300), (credited, 300), (emptied, 20)):
        for _ in range(count):
            env.send(env.make_packet(module, env.rng.randint(1, 250), 0, 0))
    await env.wait_enqueued()
    env.release_slots(0)
    while len([record for record in launched(env) if record.packet.module == emptied]) < 20:
        await env.wait_cycles(1)
    await env.wait_cycles(30)
    for _ in range(40):
        env.send(env.make_packet(emptied, env.rng.randint(1, 250), 0, 0))
    grant_credits(env, [credited], PLENTY)
    await finish(env, timeout=100000)
    dut._log.info("%d packets in the order of the model", len(launched(env)))


@cocotb.test()
async def single_queue_rate(dut):
    """One queue of 60-byte packets launches one packet per cycle, backlogged and streaming."""
    env = await started(dut, 15)
    env.join_delay = 5
    module = 7
    count = 400
    grant_credits(env, [module])
    # The launch serves one output per cycle, so one output runs at a time
    outputs = [0]
    for output in outputs:
        env.hold_slots[output] = True
    for _ in range(count):
        for output in outputs:
            env.send(env.make_packet(module, 60, 0, output))
    await env.wait_enqueued()
    for output in outputs:
        env.release_slots(output)
    await finish(env)
    # NIC one per cycle, a switch output one every 2.2 cycles with its 32 slots
    target = 1.0 if env.n_outputs == 1 else 1 / 2.2
    for output in outputs:
        cycles = [record.cycle for record in launched(env, output)][env.output_slots + 10 :]
        rate = (len(cycles) - 1) / (cycles[-1] - cycles[0])
        dut._log.info("output %d single queue: %.3f launches per cycle, target %.3f", output, rate, target)
        assert rate >= 0.98 * target, f"output {output}: {rate:.3f} launches per cycle, needed {target:.3f}"

    # Packets arriving one per cycle into an empty queue
    grant_credits(env, [module])
    await env.wait_enqueued()
    first = len(env.launches)
    for _ in range(count):
        env.send(env.make_packet(module, 60, 0, 0))
    await finish(env)
    cycles = [record.cycle for record in env.launches[first + 10 :]]
    rate = (len(cycles) - 1) / (cycles[-1] - cycles[0])
    limit = min(1.0, env.output_slots / 70)
    dut._log.info("single queue, streaming enqueue: %.3f launches per cycle", rate)
    assert rate >= 0.98 * (1.0 if env.n_outputs == 1 else limit), f"streaming rate {rate:.3f}"


@cocotb.test()
async def idle_timing(dut):
    """A packet into idle egress issues in Q + 2 and launches in Q + 4."""
    env = await started(dut, 20)
    grant_credits(env, range(N_QUEUES))
    await env.wait_enqueued()
    for index in range(12):
        output = output_of(env, index)
        packet = env.make_packet(env.rng.randrange(N_QUEUES), env.rng.randint(1, 320), env.rng.choice([0, 500]), output)
        env.send(packet)
        await finish(env)
        record = env.launches[-1]
        assert record.packet is packet
        issue_delay = record.issue.cycle - packet.enq_cycle
        launch_delay = record.cycle - record.issue.cycle
        assert (issue_delay, launch_delay) == (2, 2), f"I = Q + {issue_delay}, K = I + {launch_delay}"
    dut._log.info("idle timing I = Q + 2 and K = I + 2 on every output, M3 = 2")


@cocotb.test()
async def credits(dut):
    """Credits start at zero, are spent per packet, given back by drops and isolate the queues."""
    env = await started(dut, 16)
    if not env.use_credits:
        assert value(dut.o_credit_ready) == 0, "the switch build has no credit port"
        for _ in range(20):
            env.send(env.make_packet(3, env.rng.randint(1, 200), 0))
        await finish(env)
        assert not any(record.issue.credit_spent for record in env.launches), "a switch packet spent a credit"
        dut._log.info("switch build: credit port held not ready, no credit spent")
        return
    module = 3
    for _ in range(10):
        env.send(env.make_packet(module, env.rng.randint(1, 200), 0))
    await env.wait_cycles(300)
    assert not env.launches and env.reads == 0, "a queue without credit was scheduled after reset"
    dut._log.info("no packet sent without credit")

    env.return_credit(module, 4)
    await env.wait_cycles(300)
    assert len(env.launches) == 4, f"{len(env.launches)} packets for 4 credits"

    # A return to a queue that does not exist is accepted and ignored
    env.return_credit(40, 100)
    await env.wait_cycles(100)
    assert len(env.launches) == 4

    # Drops at egress give their credits back, so 2 credits carry 6 packets
    env.egress_drop_rate = 1.0
    env.return_credit(module, 2)
    await env.wait_cycles(600)
    assert len(env.launches) == 10, f"{len(env.launches)} packets after give-backs"
    env.egress_drop_rate = 0.0

    # One credit per cycle while the queue is served: return and spend meet
    for _ in range(54):
        env.send(env.make_packet(module, env.rng.randint(60, 200), 0))
    await env.wait_cycles(100)
    returns = 50
    start = len(env.credits_accepted)
    decided = len(env.decisions[0])
    for _ in range(returns):
        env.return_credit(module, 1)
    await env.wait_cycles(returns + 300)
    accepted = [cycle for cycle, _, _ in env.credits_accepted[start:]]
    issued = [issue.cycle for issue in env.decisions[0][decided:]]
    dut._log.info("credit stream: %d returns, %d decisions", len(accepted), len(issued))
    first = accepted[0]
    assert accepted == list(range(first, first + returns)), "returns not taken one per cycle"
    assert issued == list(range(first + 1, first + 1 + returns)), "decisions did not follow the returns"

    # A queue without credit does not hold up another
    blocked, free = 4, 5
    for _ in range(20):
        env.send(env.make_packet(blocked, 100, 0))
        env.send(env.make_packet(free, 100, 0))
    env.return_credit(free, 20)
    await env.wait_cycles(400)
    modules = [record.packet.module for record in env.launches]
    assert modules.count(free) == 20 and modules.count(blocked) == 0, "a queue with credit waited behind one without"

    # Counts saturate at 65,535 with a return, a give-back and a spend
    env.return_credit(blocked, CREDIT_MAX)
    env.return_credit(blocked, CREDIT_MAX)
    env.egress_drop_rate = 1.0
    await env.wait_cycles(300)
    env.egress_drop_rate = 0.0
    env.return_credit(module, PLENTY)
    await finish(env)
    assert env.model.credits[blocked] == CREDIT_MAX
    dut._log.info("credits done, module %d saturated at %d", blocked, CREDIT_MAX)


@cocotb.test()
async def drop_mode(dut):
    """A module in drop mode drains without credit, and every launch in drop mode is dropped."""
    env = await started(dut, 21)
    env.read_ready_rate = 0.7
    reloading, spender, other = 6, 7, 8
    grant_credits(env, [spender, other])
    for _ in range(60):
        env.send(env.make_packet(reloading, env.rng.randint(1, 300), 0))
        env.send(env.make_packet(other, env.rng.randint(1, 300), 0))
    await env.wait_enqueued()
    await env.wait_cycles(200)
    if env.use_credits:
        assert all(record.packet.module != reloading for record in env.launches), "launch without credit"

    # Packets of the spender issued with credit, then dropped at launch
    env.read_ready_rate = 0.0
    for _ in range(8):
        env.send(env.make_packet(spender, env.rng.randint(1, 300), 0))
    await env.wait_enqueued()
    await env.wait_cycles(20)
    env.drop_mode[reloading] = True
    env.drop_mode[spender] = True
    env.read_ready_rate = 0.7
    await env.wait_cycles(600)
    dropped = [record for record in env.launches if record.drop]
    dut._log.info("%d launches dropped in drop mode", len(dropped))
    if env.use_credits:
        assert any(record.packet.module == spender and record.issue.credit_spent for record in dropped), (
            "no packet issued with credit was dropped at launch"
        )
        assert any(record.packet.module == reloading and not record.issue.credit_spent for record in dropped), (
            "no packet without credit drained in drop mode"
        )

    # Drop mode toggled in mid-stream, each launch judged by the cycle its read is taken
    for _ in range(100):
        env.send(env.make_packet(reloading, env.rng.randint(1, 300), 0))
    for _ in range(40):
        await env.wait_cycles(env.rng.randint(1, 6))
        env.drop_mode[reloading] = not env.drop_mode[reloading]
    env.drop_mode[reloading] = True
    env.drop_mode[spender] = False
    await finish(env)
    toggled = [record.drop for record in env.launches[-100:] if record.packet.module == reloading]
    dut._log.info("%d of the toggled module's last launches dropped", sum(toggled))
    assert any(toggled) and not all(toggled), "drop mode toggles met no launch of each kind"
    assert len([record for record in env.launches if record.packet.module == reloading]) == 160


@cocotb.test()
async def egress_enable(dut):
    """Egress enable rows per module and bank, pass-through when clear, used from t + 2."""
    env = await started(dut, 22)
    grant_credits(env, range(N_QUEUES))
    for index in range(40):
        env.send(env.make_packet(index % N_QUEUES, env.rng.randint(1, 300), 0, output_of(env, index)))
    await finish(env)
    assert all(record.passed for record in env.launches), "a packet ran its egress program with every enable clear"

    # Rows of other resources and other indices are ignored
    env.set_enable(3, 1, 1)
    env.set_enable(4, 0, 1, egress=0)
    env.set_enable(5, 0, 1, index=1)
    env.set_quantum(0, 6, 1, egress=1)
    for index in range(80):
        env.send(env.make_packet(3 + index % 4, env.rng.randint(1, 300), 0, output_of(env, index)))
    await finish(env)
    processed = {(record.packet.module, record.packet.bank) for record in env.launches if not record.passed}
    assert processed == {(3, 1)}, f"processed modules and banks {processed}"

    # Writes in every few cycles during a stream of launches
    for _ in range(400):
        env.send(env.make_packet(env.rng.randrange(4), env.rng.randint(1, 300), 0, env.rng.randrange(env.n_outputs)))
    for _ in range(120):
        env.set_enable(env.rng.randrange(4), env.rng.randrange(2), env.rng.randrange(2))
        await env.wait_cycles(env.rng.randint(1, 4))
    await finish(env)
    dut._log.info("%d launches, %d processed", len(env.launches), sum(not record.passed for record in env.launches))


@cocotb.test()
async def maintenance_slots(dut):
    """Maintenance slots reach the parser in m + 4 with the ahead of module 32 in m + 2."""
    env = await started(dut, 23)
    env.offer_maint()
    await finish(env)
    assert len(env.maint_taken) == 1
    grant_credits(env, range(N_QUEUES))
    env.read_ready_rate = 0.8
    for index in range(300):
        env.send(env.make_packet(env.rng.randrange(N_QUEUES), env.rng.randint(1, 300), 0, output_of(env, index)))
    for _ in range(60):
        env.offer_maint(op=env.rng.choice([1, 2]))
        await env.wait_cycles(env.rng.randint(0, 6))
    for _ in range(6):
        env.offer_maint()
    await finish(env)
    dut._log.info("%d maintenance slots among %d launches", len(env.maint_taken), len(env.launches))
    assert len(env.maint_taken) == 67


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with packets in each part of egress, then a credit return and a slot in the first cycle."""
    env = await started(dut, 17)
    env.read_ready_rate = 0.8
    env.join_jitter = 20
    grant_credits(env, range(N_QUEUES))
    for index in range(300):
        env.send(env.random_packet(env.rng.randrange(N_QUEUES), output_of(env, index), long_rate=0.2, max_payload=3000))
        if index % 40 == 0:
            env.offer_maint()
    await env.wait_cycles(400)
    assert env.launches, "no traffic before the reset"
    dut._log.info("reset at cycle %d with %d packets queued", env.cycle, env.model.backlog())

    module = 2
    counter = []

    def first_cycle():
        env.init_done = False
        if env.use_credits:
            env.return_credit(module, 5)
        env.offer_maint()
        counter.append(value(dut.cycle_r))

    await env.reset(after=first_cycle)
    assert value(dut.o_read_valid) == 0, "read presented after reset"
    assert counter == [0], f"cycle counter {counter} in the first cycle after reset"
    await env.wait_cycles(20)
    assert not env.maint_taken, "maintenance slot taken before init done"
    if env.use_credits:
        assert env.credit_queue and value(dut.o_credit_ready) == 0, "credit accepted before init done"
    env.init_done = True
    await env.wait_cycles(5)
    assert len(env.maint_taken) == 1, "maintenance slot not taken after init done"
    if env.use_credits:
        assert not env.credit_queue and len(env.credits_accepted) == 1, "first credit not accepted exactly once"
    for _ in range(8):
        env.send(env.make_packet(module, env.rng.randint(1, 300), env.rng.choice([0, 600])))
    await env.wait_cycles(400)
    expected = 5 if env.use_credits else 8
    assert len(env.launches) == expected, f"{len(env.launches)} packets launched, expected {expected}"

    grant_credits(env, range(N_QUEUES))
    for index in range(150):
        env.send(env.random_packet(env.rng.randrange(N_QUEUES), output_of(env, index), long_rate=0.2, max_payload=3000))
    await finish(env, timeout=80000)
