"""Landing buffer and output join tests, checked against landing_model."""

import cocotb
from cocotb.triggers import FallingEdge

from dv.common.tb import value
from dv.landing.landing_env import N_MODULES, LandingEnv, StartReceiver

# Cycles from the deparser output (K + 60) to the last beat of a 60-byte
# packet: the join reads in K + 62, and the last beat may leave at Q + 75 on
# the NIC build and Q + 76 on the switch build, with K = Q + 4
LAST_BEAT_LIMIT = {1: 11, 4: 12}

# A 9,000-byte packet cut by a reset
LONG_HEADER_BYTES = 64
LONG_PAYLOAD_BYTES = 8936


async def started(dut, seed: int) -> LandingEnv:
    env = LandingEnv(dut, seed)
    await env.reset()
    await env.wait_cycles(2)
    return env


def output_of(env: LandingEnv, index: int) -> int:
    return index % env.n_outputs


@cocotb.test()
async def headers_and_payloads(dut):
    """Headers of 1 to 320 bytes, with and without header cell 1 and payload, every byte checked."""
    env = await started(dut, 21)
    env.read_ready_rate = 0.75
    shapes = [
        # enqueued header, payload, egress header (None keeps the enqueued one)
        (1, 0, 1),
        (1, 0, 65),
        (320, 0, 1),
        (320, 0, 320),
        (256, 0, None),
        (257, 0, None),
        (257, 1, 256),
        (300, 8912, 64),
        (64, 8956, 128),
        (14, 1, 78),
        (255, 257, 257),
        (129, 4000, None),
        (320, 256, 300),
        (60, 0, None),
    ]
    for index, (enq_len, payload_len, header_len) in enumerate(shapes):
        env.send(env.make_packet(index % N_MODULES, output_of(env, index), enq_len, payload_len, header_len))
    for index in range(300):
        enq_len = env.rng.randint(1, 320)
        payload_len = env.rng.choice([0, env.rng.randint(1, 3000)])
        header_len = env.rng.choice([None, env.rng.randint(1, min(enq_len, 256) + 64)])
        env.send(env.make_packet(env.rng.randrange(N_MODULES), output_of(env, index), enq_len, payload_len, header_len))
    dut._log.info("landing %d packets", len(shapes) + 300)
    await env.wait_idle(timeout=100000)
    env.audit()
    assert sum(len(packets) for packets in env.delivered) == len(shapes) + 300
    dut._log.info("headers and payloads done at cycle %d, %d cell reads", env.cycle, env.reads)


@cocotb.test()
async def dropped_packets(dut):
    """A dropped packet reads and releases its cells without tvalid, also with tready low."""
    env = await started(dut, 22)
    env.read_ready_rate = 0.8
    for index in range(300):
        env.send(env.random_packet(env.rng.randrange(N_MODULES), output_of(env, index), drop_rate=0.4))
    await env.wait_idle(timeout=100000)
    env.audit()
    assert env.dropped_freed > 80, f"only {env.dropped_freed} dropped packets"
    dut._log.info("%d dropped among 300 packets", env.dropped_freed)

    # Drops leave without tready, and their slots come back
    env.tready_rate = [0.0] * env.n_outputs
    before = env.dropped_freed
    count = 0
    for output in range(env.n_outputs):
        for _ in range(env.model.output_slots + 10):
            enq_len = env.rng.randint(1, 320)
            payload_len = env.rng.randint(0, 2000)
            packet = env.make_packet(env.rng.randrange(N_MODULES), output, enq_len, payload_len, dropped=True)
            env.send(packet)
            count += 1
    await env.wait_idle(timeout=100000)
    env.audit()
    assert env.dropped_freed - before == count, "a dropped packet waited for tready"
    dut._log.info("%d dropped packets left with tready low", count)

    # A dropped packet between two sent ones, on every output, tready low then high
    for output in range(env.n_outputs):
        env.send(env.make_packet(5, output, 300, 700, header_len=40))
        env.send(env.make_packet(6, output, 280, 900, dropped=True, credit_spent=True))
        env.send(env.make_packet(7, output, 20, 100, header_len=84))
    await env.wait_cycles(200)
    for output in range(env.n_outputs):
        assert not env.delivered[output] or env.delivered[output][-1].module != 7, "a packet left with tready low"
    env.tready_rate = [1.0] * env.n_outputs
    await env.wait_idle()
    env.audit()
    for output in range(env.n_outputs):
        assert [packet.module for packet in env.delivered[output][-2:]] == [5, 7]


@cocotb.test()
async def drop_output_time(dut):
    """A dropped packet holds its output for the time of its enqueued length."""
    env = await started(dut, 31)
    shapes = [(60, 0), (64, 100), (200, 57), (256, 0), (257, 0), (300, 0), (320, 1000), (290, 8900), (1, 255)]
    for output in range(env.n_outputs):
        for enq_len, payload_len in shapes:
            times = []
            for dropped in (False, True):
                packet = env.make_packet(12, output, enq_len, payload_len, dropped=dropped)
                env.send(packet)
                await env.wait_idle()
                times.append(packet.free_cycle - packet.land_cycle)
            assert times[0] == times[1], (
                f"output {output}: {enq_len}-byte header and {payload_len} payload bytes held the output"
                f" {times[0]} cycles when sent and {times[1]} when dropped"
            )
        dut._log.info("output %d: dropped packets take the output time of their enqueued length", output)
    env.audit()


@cocotb.test()
async def event_burst(dut):
    """Every output ends packets at once after a stall, and no transmit event is lost."""
    env = await started(dut, 32)
    env.tready_rate = [0.0] * env.n_outputs
    peaks = {"open": 0, "queued": 0}

    def probe():
        if env.n_outputs == 1:
            return
        for output in range(env.n_outputs):
            peaks["open"] = max(peaks["open"], value(dut.open_r[output]))
            queue = dut.g_event_queues.g_queue[output].u_events
            peaks["queued"] = max(peaks["queued"], value(queue.o_count))

    env.probe = probe
    for index in range(4 * 128):
        env.send(env.make_packet(env.rng.randrange(N_MODULES), output_of(env, index), 60, 0))
    await env.wait_cycles(300)
    env.tready_rate = [1.0] * env.n_outputs
    await env.wait_idle()
    env.probe = None
    env.audit()
    dut._log.info(
        "peak packets open on an output %d, peak events queued on an output %d, events up to %d cycles late",
        peaks["open"],
        peaks["queued"],
        env.event_delay,
    )


@cocotb.test()
async def ring_order(dut):
    """Each output sends its slots in ring order, whatever the landing order between outputs."""
    env = await started(dut, 23)
    env.land_rate = 0.7
    env.read_ready_rate = 0.7
    for index in range(400):
        env.send(env.random_packet(env.rng.randrange(N_MODULES), env.rng.randrange(env.n_outputs), drop_rate=0.1))
    await env.wait_idle(timeout=100000)
    env.audit()
    for output in range(env.n_outputs):
        order = [packet.serial for packet in env.freed[output]]
        assert order == sorted(order), f"output {output} freed its slots out of ring order"

    # A slot that lands after the one behind it still leaves first
    env.land_rate = 0.0
    for output in range(env.n_outputs):
        first = env.make_packet(3, output, 100, 300, header_len=90)
        second = env.make_packet(4, output, 40, 0, header_len=50)
        first.slot = env.model.reserve(output)
        second.slot = env.model.reserve(output)
        env.force_land.append(second)
        await env.wait_cycles(30)
        assert not env.delivered[output] or env.delivered[output][-1].module != 4, "a slot left before the one ahead"
        env.force_land.append(first)
        await env.wait_cycles(2)
    env.land_rate = 1.0
    await env.wait_idle()
    env.audit()
    for output in range(env.n_outputs):
        assert [packet.module for packet in env.delivered[output][-2:]] == [3, 4]


@cocotb.test()
async def backpressure(dut):
    """tready stalls only its own output, and a blocked switch output lets the others go on."""
    env = await started(dut, 24)
    env.read_ready_rate = 0.7
    env.tready_rate = [0.4] * env.n_outputs
    for index in range(300):
        env.send(env.random_packet(env.rng.randrange(N_MODULES), output_of(env, index), drop_rate=0.1))
    if env.n_outputs > 1:
        env.tready_rate = [0.6, 0.0, 0.6, 0.6]
        await env.wait_cycles(4000)
        model = env.model
        waiting = [len(env.waiting[output]) + model.output_slots - model.free_count[output] for output in range(4)]
        dut._log.info("with output 1 blocked, packets waiting or in slots per output: %s", waiting)
        assert waiting[1] > 0, "output 1 sent while its tready was low"
        assert waiting[0] == waiting[2] == waiting[3] == 0, "a blocked output held up the others"
        env.tready_rate = [0.4] * env.n_outputs
    await env.wait_idle(timeout=100000)
    env.audit()
    assert sum(len(packets) for packets in env.delivered) + env.dropped_freed == 300


@cocotb.test()
async def land_events(dut):
    """Corrections from -255 to +64 bytes, zero for drops, and credits given back."""
    env = await started(dut, 25)
    cases = [
        (320, 1, False),
        (256, 1, False),
        (1, 65, False),
        (256, 320, False),
        (300, 300, False),
        (100, 100, False),
        (200, 130, False),
        (320, None, True),
        (10, None, True),
    ]
    for index, (enq_len, header_len, dropped) in enumerate(cases):
        for credit_spent in (False, True):
            packet = env.make_packet(
                index,
                output_of(env, index),
                enq_len,
                500,
                header_len=header_len,
                dropped=dropped,
                credit_spent=credit_spent,
            )
            env.send(packet)
    corrections = {header - min(enq, 256) for enq, header, dropped in cases if not dropped}
    dut._log.info("corrections under test: %s", sorted(corrections))
    await env.wait_idle()
    env.audit()
    assert -255 in corrections and 64 in corrections


@cocotb.test()
async def slot_free_timing(dut):
    """A slot is free the cycle after its last beat, and may land again at once."""
    env = await started(dut, 26)
    env.tready_rate = [0.5] * env.n_outputs
    for index in range(3 * 128):
        env.send(env.make_packet(env.rng.randrange(N_MODULES), output_of(env, index), 60, 0))
    await env.wait_idle(timeout=50000)
    env.audit()
    # Each free was checked against its last beat as it happened
    frees = sum(len(packets) for packets in env.freed)
    assert frees == 3 * 128, f"{frees} slots freed for {3 * 128} packets"
    dut._log.info("%d slots freed, each the cycle after its last beat", frees)

    # Latency from the deparser output to the last beat of a lone 60-byte packet
    env.tready_rate = [1.0] * env.n_outputs
    latencies = []
    for _ in range(4):
        packet = env.make_packet(9, 0, 60, 0)
        env.send(packet)
        await env.wait_idle()
        latencies.append(packet.end_cycle - packet.land_cycle)
    dut._log.info("from the deparser output to the last beat: %s cycles", latencies)
    assert len(set(latencies)) == 1, "the latency of a lone packet is not constant"
    limit = LAST_BEAT_LIMIT[env.n_outputs]
    assert latencies[0] <= limit, f"last beat {latencies[0]} cycles after the deparser output, limit {limit}"


@cocotb.test()
async def full_output(dut):
    """Every slot of an output landed with tready low, then drained."""
    env = await started(dut, 27)
    env.read_ready_rate = 0.9
    env.tready_rate = [0.0] * env.n_outputs
    slots = env.model.output_slots
    for output in range(env.n_outputs):
        for _ in range(slots + 8):
            env.send(env.random_packet(env.rng.randrange(N_MODULES), output, max_payload=600))
    await env.wait_cycles(slots + 400)
    for output in range(env.n_outputs):
        assert env.model.free_count[output] == 0, f"output {output} has free slots while its tready is low"
        assert len(env.waiting[output]) == 8, "a packet took a slot that was never freed"
    dut._log.info("all %d slots of every output landed", slots)
    env.tready_rate = [1.0] * env.n_outputs
    await env.wait_idle(timeout=100000)
    env.audit()


@cocotb.test()
async def single_queue_rate(dut):
    """60-byte packets landing one per cycle leave at the output's beat rate."""
    env = await started(dut, 28)
    count = 600
    for _ in range(count):
        env.send(env.make_packet(7, 0, 60, 0))
    await env.wait_idle()
    env.audit()
    cycles = env.end_cycles[0]
    assert len(cycles) == count
    window = cycles[20:]
    rate = (len(window) - 1) / (window[-1] - window[0])
    beats = -(-60 // env.out_bytes)
    target = 1.0 / beats
    dut._log.info("single output: %.3f packets per cycle, beat limit %.3f", rate, target)
    assert rate >= 0.98 * target, f"{rate:.3f} packets per cycle, needed {target:.3f}"

    # Frames past the window, whose payload cell is read from the buffer
    for frame_len in (257, 300, 600):
        first = len(env.end_cycles[0])
        for _ in range(300):
            env.send(env.make_packet(7, 0, 256, frame_len - 256))
        await env.wait_idle()
        window = env.end_cycles[0][first + 20 :]
        rate = (len(window) - 1) / (window[-1] - window[0])
        target = 1.0 / -(-frame_len // env.out_bytes)
        dut._log.info("%d-byte frames: %.3f packets per cycle, beat limit %.3f", frame_len, rate, target)
        assert rate >= 0.98 * target, f"{frame_len}-byte frames at {rate:.3f} packets per cycle, needed {target:.3f}"
    env.audit()

    # Every output at once, sharing the landing RAM read
    if env.n_outputs > 1:
        for index in range(count):
            env.send(env.make_packet(7, output_of(env, index), 60, 0))
        start = env.cycle
        await env.wait_idle()
        dut._log.info("%d packets on %d outputs in %d cycles", count, env.n_outputs, env.cycle - start)
        env.audit()


@cocotb.test()
async def chained_payload_rate(dut):
    """Payload cells of one packet are read every third cycle."""
    env = await started(dut, 29)
    packet = env.make_packet(9, 0, 64, 8956)
    env.send(packet)
    await env.wait_idle()
    env.audit()
    when = dict((cell, cycle) for cycle, cell in env.read_log)
    read_cycles = [when[cell] for cell in packet.payload_cells]
    gaps = {later - earlier for earlier, later in zip(read_cycles, read_cycles[1:])}
    rate = 8956 / (read_cycles[-1] - read_cycles[0] + 3)
    dut._log.info("payload cell reads every %s cycles, %.1f bytes per cycle", sorted(gaps), rate)
    if 3 * env.out_bytes >= 256:
        assert gaps == {3}, f"payload reads {sorted(gaps)} cycles apart"
    else:
        assert rate >= 0.95 * env.out_bytes, f"payload read at {rate:.1f} bytes per cycle"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with packets in every part of the join, a landing in the first cycle after it, then traffic."""
    env = await started(dut, 30)
    env.read_ready_rate = 0.8
    env.tready_rate = [0.7] * env.n_outputs
    for index in range(300):
        module = env.rng.randrange(N_MODULES)
        env.send(env.random_packet(module, output_of(env, index), drop_rate=0.2, max_payload=3000))
    await env.wait_cycles(500)
    assert sum(len(packets) for packets in env.delivered) > 0, "no traffic before the reset"
    dut._log.info("reset at cycle %d with %d packets outstanding", env.cycle, env.outstanding())

    first = {}

    def first_cycle():
        packet = env.make_packet(11, 0, 100, 400, header_len=120)
        packet.slot = env.model.reserve(0)
        env.force_land.append(packet)
        first["packet"] = packet

    await env.reset(after=first_cycle)
    assert value(dut.o_tx_tvalid) == 0 and value(dut.o_read_valid) == 0, "traffic left after reset"
    assert value(dut.o_init_done) == 0, "init done in the first cycle after reset"
    await env.wait_cycles(1)
    await FallingEdge(dut.i_clk)
    assert value(dut.o_init_done) == 1, "init done not high from the second cycle after reset"
    await env.wait_idle()
    assert env.delivered[0] and env.delivered[0][0] is first["packet"], "the first landing after reset did not leave"
    env.audit()

    for index in range(150):
        module = env.rng.randrange(N_MODULES)
        env.send(env.random_packet(module, output_of(env, index), drop_rate=0.2, max_payload=3000))
    await env.wait_idle(timeout=80000)
    env.audit()


@cocotb.test()
async def reset_cuts_packet(dut):
    """A reset in mid-packet takes no beat, and the start bit lets a receiver that was not reset drop the cut packet."""
    env = await started(dut, 33)
    all_outputs = (1 << env.n_outputs) - 1
    env.receiver_in_reset = True
    env.tready_pattern = lambda cycle: all_outputs if cycle % 3 == 0 else 0
    receiver = StartReceiver(env)
    expected = [[] for _ in range(env.n_outputs)]
    wrong = []

    def send(packet):
        env.send(packet)
        if not packet.dropped:
            expected[packet.output].append((packet.module, packet.wire))

    def check_delivered(label):
        for output in range(env.n_outputs):
            got, want = receiver.delivered[output], expected[output]
            if got != want:
                wrong.append(
                    f"{label}, output {output}: packets of {[len(data) for _, data in got]} bytes,"
                    f" expected {[len(data) for _, data in want]}"
                )
            receiver.delivered[output] = []
            expected[output] = []

    # Start bits on ordinary traffic with dropped packets between
    for index in range(80):
        send(env.random_packet(env.rng.randrange(N_MODULES), output_of(env, index), drop_rate=0.2))
    await env.wait_idle(timeout=100000)
    env.audit()
    check_delivered("traffic before the resets")
    dut._log.info("%d beats of ordinary traffic taken, start bits checked", sum(receiver.beats))

    # Cut a long packet after 3 to 10 beats with a reset of 1 to 5 cycles
    trials = [(beats, cycles) for beats in range(3, 11) for cycles in range(1, 6)]
    hits = 0
    for trial, (beats, cycles) in enumerate(trials):
        output = trial % env.n_outputs
        hit = trial % 4 != 3
        first = receiver.beats[output]
        cuts = receiver.cut[output]
        env.send(env.make_packet(0, output, LONG_HEADER_BYTES, LONG_PAYLOAD_BYTES))

        # Assert reset when the receiver's tready at the first reset edge is high with a beat waiting, or is low
        def probe(output=output, beats=beats, cycles=cycles, hit=hit, first=first):
            if receiver.beats[output] - first < beats:
                return
            ready = (env.tready_driven >> output) & 1
            waiting = (value(dut.o_tx_tvalid) >> output) & 1
            if hit != bool(ready and waiting):
                return
            env.probe = None
            env.start_reset(cycles)

        env.probe = probe
        start = env.cycle
        while not env.in_reset:
            await FallingEdge(dut.i_clk)
            assert env.cycle - start < 2000, f"trial {trial}: {beats} beats not taken in 2,000 cycles"
        await env.reset_done.wait()
        hits += hit

        # Send a short packet of module 1 and one more on the same output
        length = env.rng.randint(60, 460)
        send(env.make_packet(1, output, min(length, 128), length - min(length, 128)))
        send(env.random_packet(2, output, max_payload=600))
        await env.wait_idle()
        env.audit()
        if receiver.cut[output] - cuts != 1:
            wrong.append(f"trial {trial}: the receiver found {receiver.cut[output] - cuts} cut packets, expected 1")
        check_delivered(f"trial {trial} ({beats} beats, reset {cycles} cycles)")

    dut._log.info(
        "%d trials, %d with tready high at the first reset edge, %d reset cycles seen by the receiver",
        len(trials),
        hits,
        receiver.reset_cycles,
    )
    faults = []
    if receiver.tvalid_in_reset:
        cycle, output = receiver.tvalid_in_reset[0]
        count = len(receiver.tvalid_in_reset)
        faults.append(f"tvalid high in {count} reset cycles, first at cycle {cycle} on output {output}")
    if receiver.start_faults:
        cycle, output, start = receiver.start_faults[0]
        count = len(receiver.start_faults)
        faults.append(f"{count} beats with a wrong start bit, first at cycle {cycle} on output {output}, start {start}")
    if wrong:
        faults.append(f"{len(wrong)} receiver checks failed")
        faults.extend(wrong[:2])
    for fault in faults:
        dut._log.error(fault)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"
