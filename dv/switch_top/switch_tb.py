"""Switch top-level tests"""

import random
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether

from dv.common.harness import build_root
from dv.common.seeds import TrafficSeeds
from dv.model import egress_programs as ep
from dv.model.image import ImageBuilder, imm, vliw_row
from dv.model.mns_model import constants as c
from dv.model.mns_model.egress_pass import PROCESSED
from dv.model.mns_model.records import Record
from dv.model.programs import ACTION_HIT, L2Forward, PassThrough, build_image
from dv.model.traffic import TENANT_IMAGE_NAME, frame_for, mac_text, pad, random_size, tenant_set
from dv.switch_top.switch_env import BEAT_BYTES, BEATS_PER_WORD, N_PORTS, HeldQueuesEnv, SwitchEnv, wire_cycles
from dv.top.top_env import record_frame

CASES_DIR = Path(__file__).resolve().parents[1] / "tests" / "cases"
TENANT_IMAGE = CASES_DIR / TENANT_IMAGE_NAME
IMAGE_DIR = build_root() / "top_switch" / "images"
TENANT_SEED = 1

# NIC header path, doc/units.rst "Header path timing", behind the port stage, doc/switch.rst "Latency"
ENQUEUE_VALID_AFTER_FIRST_BEAT = 105 + 4
# Most a 60-byte packet may take from o_enq_valid to its last beat through
# idle egress, doc/egress_pipeline.rst "Packet timing"
EGRESS_IDLE_LAST_BEAT = 76
LATENCY_LIMIT = 110
# Probe module of each port, two pass-through and two ACL tenants that no rule denies
LATENCY_PROBES = (5, 11, 1, 7)
# Longest wait of a start beat for its phase, doc/switch.rst "Line rate"
START_WAIT_LIMIT = 3

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}


def port_cycles(stream_bytes: int) -> int:
    """Cycles per frame of a port sending back to back, doc/switch.rst "Line rate"."""
    beats = -(-stream_bytes // BEAT_BYTES)
    return BEATS_PER_WORD * -(-beats // BEATS_PER_WORD)


def tagged_frame(module: int, size: int, generator: random.Random, dport: int = 80, dst: str = "02:00:00:00:00:fd"):
    packet = Ether(src="02:00:00:00:00:fe", dst=dst)
    if module < c.N_TENANTS:
        packet = packet / Dot1Q(vlan=100 + module)
    packet = packet / IP(src="10.9.9.9", dst="10.8.8.8") / UDP(sport=generator.randrange(1024, 65535), dport=dport)
    return pad(packet, size)


def tenants():
    return tenant_set(TENANT_SEED)


class PortForward(PassThrough):
    """Passes every byte through to one output, set by the default action."""

    def __init__(self, module, stage, port, bank=0):
        super().__init__(module, stage, bank, "port forwarding")
        self.port = port

    def tables(self, builder, exact):
        forward = vliw_row({"M1": ("shl", imm(self.port), imm(c.M1_EGRESS_PORT_SHIFT))})
        builder.vliw(self.stage, self.module, self.bank, ACTION_HIT, forward)
        self.segment(builder, ACTION_HIT)


def classify_all(builder: ImageBuilder, modules):
    for module in modules:
        if module < c.N_TENANTS:
            builder.vlan_map(100 + module, module)
        builder.module_enable(module)
    for port in range(N_PORTS):
        builder.port_default(port, c.OPERATOR_MODULE)


def unprocessed(env: SwitchEnv) -> list:
    """A failure line unless every packet launched at egress ran its module's egress program."""
    treatments = {frame.outcome.egress.treatment for frame in env.rx_done if frame.outcome is not None and frame.outcome.egress is not None}
    return [] if treatments == {PROCESSED} else [f"treatments at egress {treatments}, every module has an egress program"]


def forward_image(path: Path, output_of=lambda module: module % N_PORTS, modules=range(c.N_MODULES)) -> Path:
    """Every module passes its frames through to its own output."""
    builder = ImageBuilder()
    classify_all(builder, modules)
    build_image([PortForward(module, module % c.N_STAGES, output_of(module)) for module in modules], builder)
    return builder.save(path, "every module forwards its frames to one output")


async def random_frames(env: SwitchEnv, port: int, count: int, generator, members, slowdown: float, long_share=0.1):
    """Random frames of the members on one port at its share of 200 Gb/s divided by slowdown."""
    start = env.cycle + 10 + port
    spent = 0.0
    for _ in range(count):
        tenant = generator.choice(members)
        size = random_size(generator, long_share)
        await env.wait_until(start + int(spent))
        env.send_nowait(frame_for(tenant, generator, size, hit=generator.random() < 0.85), note=f"module {tenant.module}", port=port)
        spent += wire_cycles(size, N_PORTS) * slowdown


@cocotb.test()
async def first_cycle_after_reset(dut):
    """A transfer on every port in the first cycle after reset, or in its first phase after init for the streams."""
    env = await SwitchEnv.create(dut, connect_axil=False)

    # Hold a frame on every port and a sync record from reset on
    generator = random.Random(1)
    for port in range(N_PORTS):
        env.send_nowait(tagged_frame(5, 60 + 40 * port, generator), note="held", port=port)
    env.mgmt.send_nowait(record_frame(Record(c.OP_SYNC).words()))
    env.model.load_words(Record(c.OP_SYNC).words())

    # Present an AXI4-Lite read and write for the first cycle after reset
    dut.axil_arvalid.value = 1
    dut.axil_araddr.value = c.REG_ID
    dut.axil_rready.value = 1
    dut.axil_awvalid.value = 1
    dut.axil_awaddr.value = c.REG_IRQ_ENABLE
    dut.axil_wvalid.value = 1
    dut.axil_wdata.value = 0x11
    dut.axil_wstrb.value = 0xF
    dut.axil_bready.value = 1
    await ClockCycles(dut.clk, 8)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    accepted = {name: int(getattr(dut, f"axil_{name}ready").value) for name in ("ar", "aw", "w")}
    dut._log.info("handshakes ready for the first cycle after reset: %s", accepted)
    assert all(accepted.values()), f"AXI4-Lite not ready in the first cycle after reset: {accepted}"
    await FallingEdge(dut.clk)
    dut.axil_arvalid.value = 0
    dut.axil_awvalid.value = 0
    dut.axil_wvalid.value = 0

    # Read and write responses
    read_data = write_response = None
    for _ in range(32):
        await FallingEdge(dut.clk)
        if dut.axil_rvalid.value and read_data is None:
            read_data = (int(dut.axil_rdata.value), int(dut.axil_rresp.value))
        if dut.axil_bvalid.value and write_response is None:
            write_response = int(dut.axil_bresp.value)
    assert read_data == (c.ID_VALUE, 0), f"first read returned {read_data}"
    assert write_response == 0, f"first write answered {write_response}"
    env.connect_axil()

    # The sweep runs, the registers answer and every stream is closed
    status = await env.read(c.REG_STATUS)
    assert not status & c.STATUS_INIT_DONE, "INIT_DONE set right after reset"
    sweeping = env.cycle
    assert await env.read(c.REG_IRQ_ENABLE) == 0x11
    assert await env.read(c.REG_VERSION) == c.VERSION_VALUE
    await env.wait_init()
    await ClockCycles(dut.clk, 8)

    # Each port takes its held start beat in the first cycle of its phase, mgmt in its first ready cycle
    opened = min(env.first_ready[name] for name in env.first_ready if env.first_ready[name] is not None)
    for name in env.first_ready:
        first_ready, accepted_at = env.first_ready[name], env.first_accept[name]
        dut._log.info("%s: first ready in cycle %s, first transfer in cycle %s", name, first_ready, accepted_at)
        assert not env.accepted_in_reset[name], f"{name} accepted a transfer in reset"
        assert first_ready is not None and first_ready > sweeping, f"{name} was ready during the init sweep"
        assert accepted_at == first_ready, f"{name} did not take its first transfer in its first ready cycle"
    for port in range(N_PORTS):
        accepted_at = env.first_accept[f"rx{port}"]
        assert env.slot_of(accepted_at + 1) == port, f"port {port} took its first beat out of phase"
        assert accepted_at - opened <= START_WAIT_LIMIT, f"port {port} waited {accepted_at - opened} cycles"
    await env.write(c.REG_IRQ_ENABLE, 0)

    # The held frames were unclassified, the sync counted, and traffic flows on every port
    await ClockCycles(dut.clk, 200)
    assert await env.read(c.REG_SYNC_COUNT) == 1
    await env.load_image(forward_image(IMAGE_DIR / "forward_first_cycle.img"))
    for port in range(N_PORTS):
        for module in (5, 6, 7, 8):
            await env.send(tagged_frame(module, 60, generator), port=port)
    await env.finish()
    assert len(env.tx_checked) == 16, f"{len(env.tx_checked)} of 16 packets left"
    assert env.model.counters[c.OPERATOR_MODULE][3 + c.DROP_UNCLASSIFIED] == N_PORTS


@cocotb.test()
async def random_traffic(dut):
    """Random frames of every tenant program from all 33 modules on four ports, checked packet by packet."""
    seeds = TrafficSeeds(TENANT_SEED, TENANT_IMAGE, IMAGE_DIR)
    generators = [seeds.generator(20 + port, lane=port) for port in range(N_PORTS)]
    seeds.log(dut._log)
    env = await SwitchEnv.create(dut)
    await env.start()
    await env.load_image(seeds.image())
    members = seeds.tenants()
    senders = [
        cocotb.start_soon(random_frames(env, port, 250, generators[port], members, 1.2)) for port in range(N_PORTS)
    ]
    for sender in senders:
        await sender
    await env.finish()
    env.report_outcomes()
    outputs = sorted({outcome.port for outcome, _ in env.tx_checked})
    dut._log.info("packets per output %s", env.tx_port_count)
    assert outputs == list(range(N_PORTS)), f"only outputs {outputs} carried packets"


@cocotb.test()
async def latency(dut):
    """First beat to descriptor linked of a 60-byte frame on every port, idle and under load, with an egress program on every module."""
    env = await SwitchEnv.create(dut)
    await env.start()
    await env.load_image(TENANT_IMAGE)
    await env.configure(ep.mark_every_module(ImageBuilder()))
    probes = LATENCY_PROBES
    probed = await env.watch_enqueue()
    generator = random.Random(7)
    others = [tenant for tenant in tenants() if tenant.module not in probes]

    # Idle pipeline, one port at a time
    for _ in range(5):
        for port, probe in enumerate(probes):
            await env.send(tagged_frame(probe, 60, generator), note="probe", port=port)
            await ClockCycles(dut.clk, 250)
    await ClockCycles(dut.clk, 200)
    idle_count = 5

    # Every other module at line rate on all four ports, with a probe every 40th frame
    period = wire_cycles(60, N_PORTS)
    start = env.cycle + 10
    events = sorted((start + int(index * period) + port, port, index) for port in range(N_PORTS) for index in range(300))
    for cycle, port, index in events:
        await env.wait_until(cycle - 1)
        if index % 40 == 20:
            env.send_nowait(tagged_frame(probes[port], 60, generator), note="probe", port=port)
        else:
            tenant = generator.choice(others)
            env.send_nowait(frame_for(tenant, generator, 60, hit=generator.random() < 0.9), note="load", port=port)
    await env.wait_rx_idle()
    await ClockCycles(dut.clk, 400)
    await env.finish()

    # Latency of every probe on its own port
    assert probed is not None, "the buffer's o_enq_valid is not visible, so the enqueue latency cannot be measured"
    failures = []
    for port, probe in enumerate(probes):
        sent = [frame for frame in env.rx_done if frame.port == port and frame.note == "probe"]
        starts = [frame.beats[0] for frame in sent]
        enqueued = [cycle for cycle, module in env.enqueues if module == probe]
        enqueue = [cycle - first for cycle, first in zip(enqueued, starts)]
        left = [timing for outcome, timing in env.tx_checked if outcome.module == probe]
        transmit = [timing.last - first for timing, first in zip(left, starts)]
        dut._log.info(
            "port %d, module %d, 60-byte frame: first beat accepted to o_enq_valid idle %s, loaded %s cycles "
            "(%d expected, linked one cycle later); to last transmit beat idle %s, loaded %s",
            port,
            probe,
            sorted(set(enqueue[:idle_count])),
            sorted(set(enqueue[idle_count:])),
            ENQUEUE_VALID_AFTER_FIRST_BEAT,
            sorted(set(transmit[:idle_count])),
            sorted(set(transmit[idle_count:])),
        )
        if not (len(sent) == len(enqueue) == len(transmit) == idle_count + 300 // 40):
            failures.append(f"port {port}: {len(sent)} probes sent, {len(enqueue)} enqueued, {len(transmit)} sent")
        if set(enqueue) != {ENQUEUE_VALID_AFTER_FIRST_BEAT}:
            failures.append(f"port {port}: enqueue latency {sorted(set(enqueue))}, expected {ENQUEUE_VALID_AFTER_FIRST_BEAT}")
        if enqueue and max(enqueue) + 1 > LATENCY_LIMIT:
            failures.append(f"port {port}: linked {max(enqueue) + 1} cycles after the first beat")
        idle = sorted(set(transmit[:idle_count]))
        if len(idle) != 1 or idle[0] > ENQUEUE_VALID_AFTER_FIRST_BEAT + EGRESS_IDLE_LAST_BEAT:
            failures.append(f"port {port}: idle transmit latency {idle}, at most one value up to "
                            f"{ENQUEUE_VALID_AFTER_FIRST_BEAT + EGRESS_IDLE_LAST_BEAT}")
    failures.extend(unprocessed(env))
    assert not failures, "; ".join(failures)


LINE_RATE_SIZES = (60, 61, 124, 125, 128, 129, 252, 256, 257, 1496, 9212)


def rate_row(env: SwitchEnv, size: int, frames, checked, period: float):
    """Offered and delivered Gb/s of one size, from the first beats of the first and last frame."""
    bits = len(frames) * (size + c.FCS_BYTES + c.WIRE_OVERHEAD_BYTES) * 8
    firsts = [frame.beats[0] for frame in frames]
    offered_cycles = max(firsts) - min(firsts) + period
    sent = [timing.first for _, timing in checked]
    delivered_cycles = max(sent) - min(sent) + period if sent else float("inf")
    latencies = [timing.last - env.frames[outcome.sequence].beats[0] for outcome, timing in checked]
    return bits / (offered_cycles * 2.5), bits / (delivered_cycles * 2.5), min(latencies), max(latencies)


@cocotb.test()
async def line_rate(dut):
    """Frames at 50 Gb/s on each of the four ports, 200 Gb/s in all from all 33 modules, for a sweep of sizes, with an egress program on every module."""
    env = await SwitchEnv.create(dut)
    await env.start()
    await env.load_image(forward_image(IMAGE_DIR / "forward_line_rate.img"))
    await env.configure(ep.mark_every_module(ImageBuilder()))
    generator = random.Random(8)
    rows = []
    for size in LINE_RATE_SIZES:
        count = max(10, min(75, 10000 // size))
        first_sent = len(env.rx_done)
        first_checked = len(env.tx_checked)
        period = wire_cycles(size, N_PORTS)
        start = env.cycle + 10
        events = sorted(
            (start + int((index + port / N_PORTS) * period), port, index) for port in range(N_PORTS) for index in range(count)
        )
        for cycle, port, index in events:
            await env.wait_until(cycle - 1)
            module = (index * N_PORTS + port) % c.N_MODULES
            env.send_nowait(tagged_frame(module, size, generator), port=port)
        await env.drain()
        frames = env.rx_done[first_sent:]
        checked = env.tx_checked[first_checked:]
        offered, delivered, low, high = rate_row(env, size, frames, checked, wire_cycles(size))
        per_port = []
        for port in range(N_PORTS):
            port_frames = [frame for frame in frames if frame.port == port]
            port_offered, _, _, _ = rate_row(env, size, port_frames, checked, period)
            per_port.append(port_offered)
        rows.append((size, len(frames), offered, delivered, low, high, len(checked), per_port))
        dut._log.info(
            "stream %d bytes (frame %d): %d frames, offered %.1f Gb/s (per port %s), delivered %.1f Gb/s, "
            "latency %d to %d cycles",
            size,
            size + c.FCS_BYTES,
            len(frames),
            offered,
            " ".join(f"{rate:.1f}" for rate in per_port),
            delivered,
            low,
            high,
        )
    await env.finish()
    env.check_ready(START_WAIT_LIMIT)
    env.assert_clean()
    for size, count, offered, delivered, low, high, sent, per_port in rows:
        assert sent == count, f"{size} bytes: {sent} of {count} frames delivered"
        assert offered >= 199.0, f"{size} bytes offered at {offered:.1f} Gb/s only"
        assert min(per_port) >= 49.5, f"{size} bytes: a port offered only {min(per_port):.1f} Gb/s"
        assert delivered >= 0.98 * offered, f"{size} bytes: delivered {delivered:.1f} of {offered:.1f} Gb/s"
        assert high - low <= 64 + 4 * port_cycles(size), f"{size} bytes: latency grows from {low} to {high} cycles"
    marked = sum(1 for outcome, _ in env.tx_checked if outcome.egress is not None and outcome.egress.treatment == PROCESSED)
    assert marked == len(env.tx_checked), f"{marked} of {len(env.tx_checked)} packets processed by their egress program"


@cocotb.test()
async def line_rate_one_port(dut):
    """One port sending back to back while the others are idle, a different port for each size."""
    env = await SwitchEnv.create(dut)
    await env.start()
    await env.load_image(forward_image(IMAGE_DIR / "forward_one_port.img"))
    generator = random.Random(10)
    rows = []
    for position, size in enumerate(LINE_RATE_SIZES):
        port = position % N_PORTS
        count = max(10, min(150, 20000 // size))
        first_sent = len(env.rx_done)
        first_checked = len(env.tx_checked)
        for index in range(count):
            env.send_nowait(tagged_frame(index % c.N_MODULES, size, generator), port=port)
        await env.drain()
        frames = env.rx_done[first_sent:]
        checked = env.tx_checked[first_checked:]
        spacing = {later.beats[0] - earlier.beats[0] for earlier, later in zip(frames, frames[1:])}
        offered, delivered, low, high = rate_row(env, size, frames, checked, port_cycles(size))
        rows.append((size, port, len(frames), offered, delivered, spacing, len(checked)))
        dut._log.info(
            "port %d alone, stream %d bytes: %d frames, start every %s cycles (%d specified), offered %.1f Gb/s, "
            "delivered %.1f Gb/s, latency %d to %d cycles",
            port,
            size,
            len(frames),
            sorted(spacing),
            port_cycles(size),
            offered,
            delivered,
            low,
            high,
        )
    await env.finish()
    env.check_ready(START_WAIT_LIMIT)
    env.assert_clean()
    for size, port, count, offered, delivered, spacing, sent in rows:
        assert sent == count, f"port {port}, {size} bytes: {sent} of {count} frames delivered"
        assert spacing == {port_cycles(size)}, f"port {port}, {size} bytes: frames every {sorted(spacing)} cycles"
        assert delivered >= 0.98 * offered, f"port {port}, {size} bytes: delivered {delivered:.1f} of {offered:.1f} Gb/s"


@cocotb.test()
async def output_backpressure(dut):
    """One output held with tready low stalls only its own queues, the other outputs keep their rate, with an egress program on every module."""
    env = await SwitchEnv.create(dut)
    await env.start()
    await env.load_image(forward_image(IMAGE_DIR / "forward_backpressure.img"))
    await env.configure(ep.mark_every_module(ImageBuilder()))
    generator = random.Random(11)
    stalled = 2
    sizes = (60, 128, 129, 300, 600)

    # Four ports at 50 Gb/s each, every module in turn, so each output carries about a quarter
    period = sum(wire_cycles(size, N_PORTS) for size in sizes) / len(sizes)
    start = env.cycle + 10
    count = 500
    events = sorted(
        (start + int((index + port / N_PORTS) * period), port, index) for port in range(N_PORTS) for index in range(count)
    )
    window = (start + int(count * period * 0.3), start + int(count * period * 0.9))

    async def stall():
        await env.wait_until(window[0])
        env.tx_ports[stalled].pause = True
        await env.wait_until(window[1])
        env.tx_ports[stalled].pause = False

    cocotb.start_soon(stall())
    for cycle, port, index in events:
        await env.wait_until(cycle - 1)
        module = (index * N_PORTS + port) % c.N_MODULES
        size = sizes[(index // c.N_MODULES + port) % len(sizes)]
        env.send_nowait(tagged_frame(module, size, generator), port=port)
    await env.finish()
    env.check_ready(START_WAIT_LIMIT)
    env.assert_clean()

    # Latency before the stall and during it, and bytes sent in the stall against bytes that arrived
    packets = [(timing.port, env.frames[outcome.sequence].beats[0], timing, len(outcome.packet)) for outcome, timing in env.tx_checked]
    failures = []
    for port in range(N_PORTS):
        mine = [packet for packet in packets if packet[0] == port]
        before = sorted(timing.last - first for _, first, timing, _ in mine if first < window[0] - 1000)
        during = sorted(timing.last - first for _, first, timing, _ in mine if window[0] <= first < window[1] - 1000)
        typical = before[len(before) // 2]
        sent = sum(length for _, _, timing, length in mine if window[0] <= timing.last < window[1])
        arrived = sum(length for _, first, _, length in mine if window[0] <= first + typical < window[1])
        dut._log.info(
            "output %d, stall of output %d in cycles %d to %d: latency %d to %d cycles before, %d to %d during, "
            "%d bytes sent of %d arrived (%.1f Gb/s)",
            port,
            stalled,
            *window,
            before[0],
            before[-1],
            during[0],
            during[-1],
            sent,
            arrived,
            sent * 8 / ((window[1] - window[0]) * 2.5),
        )
        if port == stalled:
            # tready falls at the first edge after the pause is set
            late = [timing.last for _, _, timing, _ in mine if window[0] + 1 < timing.last < window[1]]
            if late:
                failures.append(f"output {port} sent {len(late)} packets with tready low, the first in cycle {late[0]}")
            continue
        if during[-1] > before[-1] + 2 * port_cycles(max(sizes)):
            failures.append(f"output {port}: latency grew from at most {before[-1]} to {during[-1]} cycles")
        if sent < 0.97 * arrived:
            failures.append(f"output {port} sent {sent} of {arrived} bytes during the stall")
    failures.extend(unprocessed(env))
    assert not failures, "; ".join(failures)


DWRR_GROUPS = {1: (1, 5, 9, 13), 3: (3, 7, 11, 15)}
DWRR_WEIGHTS = {1: (1, 2, 4, 8), 3: (8, 4, 2, 1)}
# A quantum unit of the longest packet keeps each share within one quantum and one packet of its target
DWRR_QUANTUM_UNIT = 128
DWRR_SIZES = (60, 64, 96, 128)
DWRR_PACKETS_PER_WEIGHT = 180
# Requirements, acceptance: each share within 3% of its weighted share
SHARE_TOLERANCE = 0.03


@cocotb.test()
async def dwrr_per_output(dut):
    """Weights 1:2:4:8 on one output and 8:4:2:1 on another, each output backlogged on its own, with an egress program on every module."""
    env = await HeldQueuesEnv.create(dut)
    await env.start()
    builder = ImageBuilder()
    classify_all(builder, range(c.N_MODULES))
    programs = [PortForward(module, module % c.N_STAGES, module % N_PORTS) for module in range(c.N_MODULES)]
    build_image(programs, builder)
    quanta = {}
    for output, modules in DWRR_GROUPS.items():
        for module, weight in zip(modules, DWRR_WEIGHTS[output]):
            builder.dwrr_quantum(module, 0, output)
            quanta[(module, output)] = DWRR_QUANTUM_UNIT * weight
    ep.mark_every_module(builder)
    title = "the weighted queues of outputs 1 and 3 held by a zero quantum, every module marking at egress"
    await env.load_image(builder.save(IMAGE_DIR / "dwrr.img", title))
    generator = random.Random(12)

    # Fill the held queues, each module in proportion to its weight
    fill = [
        (module, generator.choice(DWRR_SIZES))
        for output, modules in DWRR_GROUPS.items()
        for module, weight in zip(modules, DWRR_WEIGHTS[output])
        for _ in range(DWRR_PACKETS_PER_WEIGHT * weight)
    ]
    generator.shuffle(fill)
    templates = {}
    for index, (module, size) in enumerate(fill):
        frame = templates.setdefault((module, size), bytearray(tagged_frame(module, size, generator)))
        frame[6:12] = (0x0200_0000_0000 | index).to_bytes(6, "big")
        env.send_nowait(bytes(frame), port=index % N_PORTS)
    env.log.info("cycle %d: %d frames queued for outputs 1 and 3", env.cycle, len(fill))
    await env.wait_rx_idle()
    await ClockCycles(dut.clk, 200)
    held = await env.read(c.REG_BUFFER_HELD)
    env.log.info("cycle %d: %d cells held, %d packets sent while the queues were held", env.cycle, held, env.tx_count)
    assert env.tx_count == 0, f"{env.tx_count} packets left a queue with a zero quantum"

    # Serve the queues with their weights
    await env.restore_quanta(quanta)
    start = env.cycle
    await env.finish(modules=[*DWRR_GROUPS[1], *DWRR_GROUPS[3], c.OPERATOR_MODULE])

    # Shares from the restore until the first queue of the output runs empty
    failures = []
    for output, modules in DWRR_GROUPS.items():
        sent = [(timing.last, outcome.module, len(outcome.packet)) for outcome, timing in env.tx_checked if timing.port == output]
        end = min(max(last for last, module, _ in sent if module == owner) for owner in modules)
        delivered = {owner: sum(length for last, module, length in sent if module == owner and start <= last <= end) for owner in modules}
        total = sum(delivered.values())
        weight_sum = sum(DWRR_WEIGHTS[output])
        for module, weight in zip(modules, DWRR_WEIGHTS[output]):
            share, target = delivered[module] / total, weight / weight_sum
            deviation = share / target - 1
            dut._log.info(
                "output %d, module %d weight %d: %d bytes in cycles %d to %d, share %.4f, target %.4f, deviation %+.2f%%",
                output,
                module,
                weight,
                delivered[module],
                start,
                end,
                share,
                target,
                100 * deviation,
            )
            if abs(deviation) > SHARE_TOLERANCE:
                failures.append(f"output {output} module {module}: share {share:.4f}, target {target:.4f}")
    failures.extend(unprocessed(env))
    assert not failures, "; ".join(failures)


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with a frame open on all eight streams and records in flight, then the rest of each frame after init."""
    seeds = TrafficSeeds(TENANT_SEED, TENANT_IMAGE, IMAGE_DIR)
    before_reset = [seeds.generator(60 + port, lane=port) for port in range(N_PORTS)]
    generator = seeds.generator(6, lane=N_PORTS)
    after_reset = [seeds.generator(70 + port, lane=N_PORTS + 1 + port) for port in range(N_PORTS)]
    seeds.log(dut._log)
    env = await SwitchEnv.create(dut)
    await env.start()
    await env.load_image(forward_image(IMAGE_DIR / "forward_reset.img"))
    members = seeds.tenants()
    senders = [
        cocotb.start_soon(random_frames(env, port, 300, before_reset[port], members[:16], 1.0, 0.5))
        for port in range(N_PORTS)
    ]
    updates = ImageBuilder()
    for _ in range(60):
        updates.policer(31, packet_rate=1 << 16, packet_burst=100)
    cocotb.start_soon(env.configure(updates, wait=False))
    await ClockCycles(dut.clk, 900)

    # Hold each output inside a packet, then reset while every receive port is inside a frame
    held = set()
    while len(held) < N_PORTS or not all(state.open_frame is not None for state in env.ports):
        assert not all(sender.done() for sender in senders), "no moment with a frame open on all eight streams"
        for port in range(N_PORTS):
            if port not in held and env.tx_open[port] is not None:
                env.tx_ports[port].pause = True
                held.add(port)
        await FallingEdge(dut.clk)
    open_packets = [env.tx_open[port] is not None for port in range(N_PORTS)]
    dut._log.info("cycle %d: reset with a frame open on every port, packets open on outputs %s", env.cycle, open_packets)
    assert all(open_packets), f"outputs inside a packet at the reset: {open_packets}"
    for sender in senders:
        sender.cancel()
    sent_before = len(env.tx_checked)
    env.check_tx = False
    await env.reset(cycles=6, flush=True)
    for sink in env.tx_ports:
        sink.pause = False
    env.check_tx = True
    leftover = await env.count_tx(100)
    assert leftover == 0, f"{leftover} packets left in the 100 cycles after reset"

    # Hold the rest of a frame on every port, a leftover record word, then frames behind them
    for port in range(N_PORTS):
        await env.send_stray(bytes(range(100 + 20 * port)), port=port)
        env.model.stray_run()
    env.mgmt.send_nowait(record_frame([(c.OP_SYNC << 60, False, True)]))
    await env.wait_init()
    await ClockCycles(dut.clk, 8)
    for port in range(N_PORTS):
        first_ready, accepted_at = env.first_ready[f"rx{port}"], env.first_accept[f"rx{port}"]
        dut._log.info("rx%d after reset: first ready in cycle %s, first transfer in cycle %s", port, first_ready, accepted_at)
        assert accepted_at is not None and accepted_at == first_ready, f"rx{port} did not take its held beat at once"
    await ClockCycles(dut.clk, 200)

    # Reset values
    assert await env.read(c.REG_SYNC_COUNT) == 0, "a leftover word was decoded after reset"
    assert await env.read(c.REG_MGMT_ERROR_COUNT) == 0, "a leftover word was counted as malformed"
    assert await env.read(c.REG_ACTIVE_BANK_LO) == 0
    await env.audit_cells()
    dut._log.info("%d packets checked before the reset", sent_before)

    # Restart with the image
    await env.load_image(seeds.image())
    for port in range(N_PORTS):
        for module in (5, 11, 17, 23):
            await env.send(frame_for(members[module], generator, 200), note="after reset", port=port)
    senders = [
        cocotb.start_soon(random_frames(env, port, 60, after_reset[port], members, 1.2)) for port in range(N_PORTS)
    ]
    for sender in senders:
        await sender
    await env.finish()
    env.report_outcomes()
    assert env.model.counters[c.OPERATOR_MODULE][3 + c.DROP_MAC_ERROR] >= N_PORTS


@cocotb.test()
async def invalid_egress_port(dut):
    """M1 naming an output of 4 or more drops the packet as an invalid egress port, counted against its module."""
    env = await SwitchEnv.create(dut)
    env.log_frames = True
    await env.start()
    builder = ImageBuilder()
    ports = {1: 4, 2: 5, 3: 63, 4: 3, 6: 0}
    macs = {0x020000000010: 255, 0x020000000011: 4, 0x020000000012: 2, 0x020000000013: 8}
    classify_all(builder, [*ports, 7])
    programs = [PortForward(module, module % c.N_STAGES, port) for module, port in ports.items()]
    programs.append(L2Forward(7, 7, macs))
    build_image(programs, builder)
    await env.load_image(builder.save(IMAGE_DIR / "invalid_port.img", "modules forwarding to outputs 0 to 255"))
    generator = random.Random(13)
    for port in range(N_PORTS):
        for module in ports:
            await env.send(tagged_frame(module, 60 + 70 * port, generator), port=port)
        for mac in macs:
            await env.send(tagged_frame(7, 300 * port + 61, generator, dst=mac_text(mac)), port=port)
    await env.finish()
    env.report_outcomes()
    invalid = {module: env.model.counters[module][3 + c.DROP_INVALID_PORT] for module in (*ports, 7)}
    dut._log.info("invalid egress port drops per module: %s", invalid)
    assert invalid == {1: 4, 2: 4, 3: 4, 4: 0, 6: 0, 7: 12}, f"model counts {invalid}"
