"""Egress scheduler and cell reader tests, checked against egress_model."""

import cocotb

from dv.common.tb import value
from dv.egress.egress_env import EgressEnv
from dv.egress.egress_model import N_QUEUES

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


@cocotb.test()
async def mixed_traffic(dut):
    """Every module, short and long packets, read stalls, every byte checked."""
    env = await started(dut, 11)
    env.read_ready_rate = 0.75
    grant_credits(env, range(N_QUEUES))
    count = 0
    for _ in range(500):
        module = env.rng.randrange(N_QUEUES)
        env.send(env.random_packet(module, output_of(env, env.rng.randrange(4)), long_rate=0.1, max_payload=2000))
        count += 1
    dut._log.info("sending %d packets from %d modules", count, N_QUEUES)
    await env.wait_idle()
    env.audit()
    env.check_events()
    sent = sum(len(packets) for packets in env.delivered)
    assert sent == count, f"{sent} of {count} packets delivered"
    dut._log.info("mixed traffic done at cycle %d", env.cycle)


@cocotb.test()
async def long_packets(dut):
    """Two header cells and up to 35 payload cells, joined at any byte offset."""
    env = await started(dut, 12)
    env.read_ready_rate = 0.8
    grant_credits(env, range(N_QUEUES))
    shapes = [(320, 8956), (257, 1), (256, 256), (255, 257), (1, 8956), (300, 511), (128, 128), (129, 4000)]
    for index, (header_len, payload_len) in enumerate(shapes):
        env.send(env.make_packet(index % N_QUEUES, header_len, payload_len, output_of(env, index)))
    for index in range(40):
        header_len = env.rng.randint(1, 320)
        payload_len = env.rng.randint(1, 8956)
        env.send(env.make_packet(env.rng.randrange(N_QUEUES), header_len, payload_len, output_of(env, index)))
    await env.wait_idle(timeout=80000)
    env.audit()
    env.check_events()
    assert sum(len(packets) for packets in env.delivered) == len(shapes) + 40
    dut._log.info("long packets done at cycle %d, %d cell reads", env.cycle, env.reads)

    # Payload cells of one packet are read every third cycle at most
    env.read_ready_rate = 1.0
    packet = env.make_packet(9, 64, 8956, 0)
    env.send(packet)
    await env.wait_idle()
    when = {cell: cycle for cycle, cell in env.read_log[-len(packet.cells()) :]}
    cycles = [when[cell] for cell in packet.payload_cells]
    gaps = {later - earlier for earlier, later in zip(cycles, cycles[1:])}
    rate = len(packet.payload) / (cycles[-1] - cycles[0] + 3)
    dut._log.info("payload cell reads every %s cycles, %.1f bytes per cycle", sorted(gaps), rate)
    if 3 * env.out_bytes >= 256:
        assert gaps == {3}, f"payload reads {sorted(gaps)} cycles apart"
    else:
        # A narrow output drains slower than the chain is followed
        assert rate >= 0.95 * env.out_bytes, f"payload read at {rate:.1f} bytes per cycle"


@cocotb.test()
async def backpressure(dut):
    """Host tready stalls only its own output and loses nothing."""
    env = await started(dut, 13)
    env.read_ready_rate = 0.7
    env.tready_rate = [0.4] * env.n_outputs
    grant_credits(env, range(N_QUEUES))
    for index in range(300):
        env.send(env.random_packet(env.rng.randrange(N_QUEUES), output_of(env, index), long_rate=0.1, max_payload=1500))
    if env.n_outputs > 1:
        # Block output 1 entirely, the others must drain past it
        env.tready_rate = [0.6, 0.0, 0.6, 0.6]
        await env.wait_cycles(3000)
        waiting = [sum(len(queue) for queue in env.expected[output]) for output in range(env.n_outputs)]
        dut._log.info("with output 1 blocked, packets waiting per output: %s", waiting)
        assert waiting[1] > 0, "output 1 sent while its tready was low"
        assert waiting[0] == waiting[2] == waiting[3] == 0, "a blocked output held up the others"
        env.tready_rate = [0.4] * env.n_outputs
    await env.wait_idle(timeout=80000)
    env.audit()
    env.check_events()
    assert sum(len(packets) for packets in env.delivered) == 300


@cocotb.test()
async def dwrr_weights(dut):
    """Weights 1:2:4:8 on one output, order checked packet by packet."""
    env = await started(dut, 14)
    env.read_ready_rate = 0.8
    unit = 4096
    # The first module in round-robin order after queue 0 has the largest
    # weight, so it alone is served while the others are being enqueued.
    weights = {1: 8, 5: 4, 10: 2, 20: 1}
    for module, weight in weights.items():
        env.set_quantum(0, module, unit * weight)
    grant_credits(env, weights)
    env.tready_rate = [0.0] * env.n_outputs
    await env.wait_cycles(10)
    counts = {module: 200 * weight for module, weight in weights.items()}
    for module, count in counts.items():
        for _ in range(count):
            payload_len = env.rng.randint(1, 280) if env.rng.random() < 0.1 else 0
            env.send(env.make_packet(module, env.rng.randint(1, 250), payload_len, 0))
    dut._log.info("enqueueing %d packets with output 0 stalled", sum(counts.values()))
    while env.enq_queue:
        await env.wait_cycles(10)
    await env.wait_cycles(10)
    expected = env.model.drain(0)
    env.tready_rate = [1.0] * env.n_outputs
    await env.wait_idle(timeout=100000)
    env.audit()
    actual = [packet.serial for packet in env.delivered[0]]
    predicted = [packet.serial for packet in expected]
    mismatch = next((i for i, (a, b) in enumerate(zip(actual, predicted)) if a != b), None)
    assert actual == predicted, f"DWRR order differs from the model at packet {mismatch}"
    dut._log.info("%d packets in the order of the model", len(actual))

    # Byte shares over whole rounds while every queue is backlogged
    first_module = next(iter(weights))
    remaining = dict(counts)
    sent = {module: 0 for module in weights}
    rounds = []
    previous = None
    for packet in env.delivered[0]:
        if packet.module == first_module and previous != first_module:
            rounds.append(dict(sent))
        previous = packet.module
        remaining[packet.module] -= 1
        sent[packet.module] += packet.length
        if remaining[packet.module] == 0:
            break
    assert len(rounds) >= 5, f"only {len(rounds)} rounds with every queue backlogged"
    shares = rounds[-1]
    total = sum(shares.values())
    weight_sum = sum(weights.values())
    for module, weight in weights.items():
        share = shares[module] / total
        target = weight / weight_sum
        dut._log.info("module %d weight %d: share %.4f, target %.4f", module, weight, share, target)
        assert abs(share - target) <= 0.03 * target, f"module {module} share {share:.4f} misses {target:.4f} by over 3%"


@cocotb.test()
async def dwrr_refill(dut):
    """A queue that empties, or runs out of credit, restarts with a zero deficit."""
    env = await started(dut, 18)
    unit = 1024
    first, credited, emptied = 1, 5, 10
    for module, weight in ((first, 8), (credited, 4), (emptied, 2)):
        env.set_quantum(0, module, unit * weight)
    grant_credits(env, [first, emptied])
    grant_credits(env, [credited], 150)
    decisions = []
    deq = dut.g_output[0].u_dwrr

    def probe():
        if value(deq.o_deq_valid):
            decisions.append(value(deq.o_deq_queue))

    env.probe = probe
    env.tready_rate = [0.0] * env.n_outputs
    await env.wait_cycles(10)
    for module, count in ((first, 300), (credited, 300), (emptied, 20)):
        for _ in range(count):
            env.send(env.make_packet(module, env.rng.randint(1, 250), 0, 0))
    while env.enq_queue:
        await env.wait_cycles(10)
    await env.wait_cycles(10)

    # Run until the small queue has emptied, then freeze the scheduler
    env.tready_rate = [1.0] * env.n_outputs
    while decisions.count(emptied) < 20:
        await env.wait_cycles(1)
    await env.wait_cycles(30)
    env.tready_rate = [0.0] * env.n_outputs
    await env.wait_cycles(100)
    frozen = len(decisions)
    await env.wait_cycles(50)
    assert len(decisions) == frozen, "the scheduler kept deciding with its output stalled"
    predicted = []
    while len(predicted) < frozen:
        packet = env.model.decide(0)
        if packet is not None:
            predicted.append(packet)
    dut._log.info("frozen after %d decisions", frozen)

    # Refill while frozen, so the model sees the same decision index
    for _ in range(40):
        env.send(env.make_packet(emptied, env.rng.randint(1, 250), 0, 0))
    grant_credits(env, [credited], PLENTY)
    while env.enq_queue or env.credit_queue:
        await env.wait_cycles(10)
    await env.wait_cycles(10)
    predicted += env.model.drain(0)
    env.tready_rate = [1.0] * env.n_outputs
    await env.wait_idle(timeout=100000)
    env.probe = None
    env.audit()
    actual = [packet.serial for packet in env.delivered[0]]
    expected = [packet.serial for packet in predicted]
    mismatch = next((i for i, (a, b) in enumerate(zip(actual, expected)) if a != b), None)
    assert actual == expected, f"DWRR order differs from the model at packet {mismatch}"
    dut._log.info("%d packets in the order of the model", len(actual))


@cocotb.test()
async def single_queue_rate(dut):
    """One backlogged queue of 60-byte packets issues one packet per cycle."""
    env = await started(dut, 15)
    module = 7
    count = 400
    grant_credits(env, [module])
    env.tready_rate = [0.0] * env.n_outputs
    await env.wait_cycles(10)
    for _ in range(count):
        env.send(env.make_packet(module, 60, 0, 0))
    while env.enq_queue:
        await env.wait_cycles(10)
    await env.wait_cycles(20)
    env.tready_rate = [1.0] * env.n_outputs
    await env.wait_idle()
    env.audit()
    cycles = env.delivered_cycles[0]
    assert len(cycles) == count
    # Skip the packets that were already waiting in the output pipeline
    window = cycles[40:]
    rate = (len(window) - 1) / (window[-1] - window[0])
    beats = -(-60 // env.out_bytes)
    target = 1.0 / beats
    dut._log.info("single queue: %.3f packets per cycle, output limit %.3f", rate, target)
    assert rate >= 0.98 * target, f"single-queue rate {rate:.3f} packets per cycle, needed {target:.3f}"

    # A lone packet into idle egress, from enqueue to its last beat
    grant_credits(env, [module])
    await env.wait_cycles(10)
    first = len(env.delivered[0])
    for _ in range(3):
        env.send(env.make_packet(module, 60, 0, 0))
        await env.wait_idle()
    lone = env.latencies[0][first:]
    dut._log.info("idle latency from enqueue to the last beat: %s cycles", lone)
    assert len(set(lone)) == 1, "the latency of a lone packet is not constant"

    # The same with packets arriving one per cycle into an empty queue
    first = len(env.delivered[0])
    for _ in range(count):
        env.send(env.make_packet(module, 60, 0, 0))
    await env.wait_idle()
    window = env.delivered_cycles[0][first + 10 :]
    rate = (len(window) - 1) / (window[-1] - window[0])
    dut._log.info("single queue, streaming enqueue: %.3f packets per cycle", rate)
    assert rate >= 0.98 * target, f"streaming single-queue rate {rate:.3f}, needed {target:.3f}"


@cocotb.test()
async def credits(dut):
    """Credits start at zero, are spent per packet and isolate the queues."""
    env = await started(dut, 16)
    if not env.use_credits:
        assert value(dut.o_credit_ready) == 0, "the switch build has no credit port"
        dut._log.info("switch build: credit port held not ready")
        return
    module = 3
    for _ in range(10):
        env.send(env.make_packet(module, env.rng.randint(1, 200), 0))
    await env.wait_cycles(300)
    assert not env.delivered[0] and env.reads == 0, "a queue without credit was scheduled after reset"
    dut._log.info("no packet sent without credit")

    env.return_credit(module, 4)
    await env.wait_cycles(300)
    assert len(env.delivered[0]) == 4, f"{len(env.delivered[0])} packets for 4 credits"

    # A return to a queue that does not exist is accepted and ignored
    env.return_credit(40, 100)
    await env.wait_cycles(100)
    assert len(env.delivered[0]) == 4

    # One credit per cycle while the queue is served: return and spend meet
    for _ in range(54):
        env.send(env.make_packet(module, env.rng.randint(60, env.out_bytes), 0))
    await env.wait_cycles(100)
    deq = dut.g_output[0].u_dwrr
    returns = 50
    before = len(env.delivered[0])
    decision_cycles = []

    def probe():
        if value(deq.o_deq_valid) and value(deq.o_deq_queue) == module:
            decision_cycles.append(env.cycle)

    env.probe = probe
    start = len(env.credits_accepted)
    for _ in range(returns):
        env.return_credit(module, 1)
    await env.wait_cycles(returns + 300)
    env.probe = None
    accepted_cycles = [cycle for cycle, _, _ in env.credits_accepted[start:]]
    sent = len(env.delivered[0]) - before
    dut._log.info(
        "credit stream: %d returns, %d decisions, %d packets", len(accepted_cycles), len(decision_cycles), sent
    )
    first = accepted_cycles[0]
    assert accepted_cycles == list(range(first, first + returns)), "returns not taken one per cycle"
    assert sent == returns, f"{sent} packets for {returns} credits returned one per cycle"
    assert decision_cycles[0] == first + 1, "a queue was scheduled in the cycle its first credit arrived"
    assert decision_cycles == list(range(first + 1, first + 1 + returns)), "decisions did not follow the returns"

    # A queue without credit does not hold up another
    blocked, free = 4, 5
    for _ in range(20):
        env.send(env.make_packet(blocked, 100, 0))
        env.send(env.make_packet(free, 100, 0))
    env.return_credit(free, 20)
    await env.wait_cycles(400)
    assert len(env.expected[0][free]) == 0, "a queue with credit waited behind one without"
    assert len(env.expected[0][blocked]) == 20
    env.return_credit(blocked, 20)
    env.return_credit(module, PLENTY)
    await env.wait_idle()
    env.audit()
    env.check_events()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with packets in flight, then a credit return in the first cycle after reset."""
    env = await started(dut, 17)
    env.read_ready_rate = 0.8
    env.tready_rate = [0.7] * env.n_outputs
    grant_credits(env, range(N_QUEUES))
    for index in range(300):
        env.send(env.random_packet(env.rng.randrange(N_QUEUES), output_of(env, index), long_rate=0.2, max_payload=3000))
    await env.wait_cycles(400)
    assert sum(len(packets) for packets in env.delivered) > 0, "no traffic before the reset"
    dut._log.info("reset at cycle %d with %d packets outstanding", env.cycle, env.outstanding())

    module = 2

    def first_cycle():
        env.init_done = False
        if env.use_credits:
            env.return_credit(module, 5)

    await env.reset(after=first_cycle)
    assert value(dut.o_tx_tvalid) == 0 and value(dut.o_read_valid) == 0, "traffic left after reset"
    await env.wait_cycles(20)
    if env.use_credits:
        assert env.credit_queue and value(dut.o_credit_ready) == 0, "credit accepted before init done"
    env.init_done = True
    await env.wait_cycles(5)
    if env.use_credits:
        assert not env.credit_queue and len(env.credits_accepted) == 1, "first credit not accepted exactly once"
    for _ in range(8):
        env.send(env.make_packet(module, env.rng.randint(1, 300), env.rng.choice([0, 600])))
    await env.wait_cycles(400)
    expected_sent = 5 if env.use_credits else 8
    assert len(env.delivered[0]) == expected_sent, f"{len(env.delivered[0])} packets sent, expected {expected_sent}"
    dut._log.info("after reset: %d packets sent", len(env.delivered[0]))

    grant_credits(env, range(N_QUEUES))
    for index in range(150):
        env.send(env.random_packet(env.rng.randrange(N_QUEUES), output_of(env, index), long_rate=0.2, max_payload=3000))
    await env.wait_idle(timeout=80000)
    env.audit()
    env.check_events()
