"""NIC top-level tests"""

import random
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether

from dv.common.harness import build_root
from dv.common.seeds import TrafficSeeds
from dv.model import egress_programs as ep
from dv.model.image import ImageBuilder, key_bits, vliw_row
from dv.model.mns_model import constants as c
from dv.model.mns_model.records import Record
from dv.model.mns_model.egress_pass import PROCESSED
from dv.model.programs import Acl, L2Forward, PassThrough, build_image, parse_graph, write_parse_graph
from dv.model.traffic import TENANT_IMAGE_NAME, frame_for, pad, random_size, tenant_set
from dv.top.top_env import CREDIT_MAX, NicEnv, record_frame

CASES_DIR = Path(__file__).resolve().parents[1] / "tests" / "cases"
TENANT_IMAGE = CASES_DIR / TENANT_IMAGE_NAME
IMAGE_DIR = build_root() / "top_nic" / "images"
TENANT_SEED = 1

# 200 Gb/s at 2.5 ns is 500 bits per cycle on the wire
WIRE_BITS_PER_CYCLE = 500
# Header path, doc/units.rst "Header path timing", and the most a 60-byte
# packet may take from o_enq_valid to its last beat through idle egress,
# doc/egress_pipeline.rst "Packet timing"
ENQUEUE_VALID_AFTER_FIRST_BEAT = 105
EGRESS_IDLE_LAST_BEAT = 75
LATENCY_LIMIT = 110
# Longer than the model's bound on a freed cell's wait in the release path
RELEASE_SETTLE_CYCLES = 1300

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}


def wire_cycles(stream_bytes: int) -> float:
    return (stream_bytes + c.FCS_BYTES + c.WIRE_OVERHEAD_BYTES) * 8 / WIRE_BITS_PER_CYCLE


def tagged_frame(module: int, size: int, generator: random.Random, dport: int = 80) -> bytes:
    packet = Ether(src="02:00:00:00:00:fe", dst="02:00:00:00:00:fd")
    if module < c.N_TENANTS:
        packet = packet / Dot1Q(vlan=100 + module)
    packet = packet / IP(src="10.9.9.9", dst="10.8.8.8") / UDP(sport=generator.randrange(1024, 65535), dport=dport)
    return pad(packet, size)


def tenants():
    return tenant_set(TENANT_SEED)


def by_kind(kind: str):
    return [tenant for tenant in tenants() if tenant.kind == kind]


async def random_frames(env: NicEnv, count: int, generator: random.Random, members, long_share=0.1, gaps=True):
    for _ in range(count):
        tenant = generator.choice(members)
        frame = frame_for(tenant, generator, random_size(generator, long_share), hit=generator.random() < 0.85)
        await env.send(frame, note=f"module {tenant.module}")
        if gaps and generator.random() < 0.1:
            await ClockCycles(env.dut.clk, generator.randrange(1, 30))


def pass_through_image(path: Path, modules=range(c.N_MODULES)) -> Path:
    builder = ImageBuilder()
    builder.classify_modules(modules)
    build_image([PassThrough(module, module % c.N_STAGES) for module in modules], builder)
    return builder.save(path, "every module passes its frames through")


@cocotb.test()
async def first_cycle_after_reset(dut):
    """A transfer on every port in the first cycle after reset, or after init done for the streams."""
    env = await NicEnv.create(dut, connect_axil=False)

    # Hold a frame, a sync record and a credit of two for queue 5 from reset on
    generator = random.Random(1)
    env.send_nowait(tagged_frame(5, 60, generator))
    env.mgmt.send_nowait(record_frame(Record(c.OP_SYNC).words()))
    env.model.load_words(Record(c.OP_SYNC).words())
    env.credit_source.send_nowait(env.credit_frame(5, 2))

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
    assert await env.read_counter(32, 0) == 0
    await env.wait_init()
    await ClockCycles(dut.clk, 4)
    for name in ("rx", "mgmt", "credit"):
        first_ready, accepted_at = env.first_ready[name], env.first_accept[name]
        dut._log.info("%s: first ready in cycle %s, first transfer in cycle %s", name, first_ready, accepted_at)
        assert not env.accepted_in_reset[name], f"{name} accepted a transfer in reset"
        assert first_ready is not None and first_ready > sweeping, f"{name} was ready during the init sweep"
        assert accepted_at == first_ready, f"{name} did not take its first transfer in its first ready cycle"
    await env.write(c.REG_IRQ_ENABLE, 0)

    # The held frame was unclassified, the sync counted, the credit allows two packets of module 5
    await ClockCycles(dut.clk, 200)
    assert await env.read(c.REG_SYNC_COUNT) == 1
    builder = ImageBuilder()
    builder.vlan_map(105, 5)
    builder.module_enable(5)
    build_image([PassThrough(5, 0)], builder)
    await env.configure(builder)
    for _ in range(3):
        await env.send(tagged_frame(5, 60, generator))
    await ClockCycles(dut.clk, 400)
    assert len(env.tx_checked) == 2, f"{len(env.tx_checked)} packets left on two credits"
    await env.post_credits(5, 1)
    await env.finish()


@cocotb.test()
async def random_traffic(dut):
    """Random frames of every tenant program from all 33 modules, checked packet by packet."""
    seeds = TrafficSeeds(TENANT_SEED, TENANT_IMAGE, IMAGE_DIR)
    generator = seeds.generator(2)
    seeds.log(dut._log)
    env = await NicEnv.create(dut)
    await env.start()
    await env.load_image(seeds.image())
    await env.post_all_credits()
    await random_frames(env, 1200, generator, seeds.tenants())
    await env.finish()
    env.report_outcomes()

    # Every stateful ALU of every stage served some module
    used = {(update.stage, update.alu) for _, update in env.model.stateful_log}
    dut._log.info("%d stateful updates on %d of 16 stateful ALUs", len(env.model.stateful_log), len(used))
    unused = sorted({(stage, alu) for stage in range(c.N_STAGES) for alu in range(2)} - used)
    assert not unused, f"(stage, ALU) pairs that no packet used: {unused}"


@cocotb.test()
async def host_backpressure(dut):
    """Random host tready and a long stall, which stall only egress."""
    seeds = TrafficSeeds(TENANT_SEED, TENANT_IMAGE, IMAGE_DIR)
    generator = seeds.generator(3)
    seeds.log(dut._log)
    env = await NicEnv.create(dut)
    await env.start()
    await env.load_image(seeds.image())
    await env.post_all_credits()
    members = seeds.tenants()
    env.tx.set_pause_generator(iter(lambda: generator.random() < 0.5, None))
    await random_frames(env, 300, generator, members)

    # Stall the host for 3,000 cycles under traffic
    env.tx.set_pause_generator(None)
    env.tx.pause = True
    stalled_at = len(env.tx_checked)
    sender = cocotb.start_soon(random_frames(env, 300, generator, members, gaps=False))
    await ClockCycles(dut.clk, 3000)
    assert len(env.tx_checked) <= stalled_at + 2, "packets left while the host held tready low"
    env.tx.pause = False
    await sender
    await env.finish()
    env.report_outcomes()
    assert env.rx_ready_low == 0, f"rx tready fell in {env.rx_ready_low} cycles under host backpressure"


@cocotb.test()
async def credits(dut):
    """No packet without a credit, one packet per credit, a queue without credit holds up no other."""
    env = await NicEnv.create(dut)
    await env.start()
    await env.load_image(TENANT_IMAGE)
    generator = random.Random(4)
    first, second = by_kind("pass")[:2]

    # Zero credits after reset
    for _ in range(10):
        await env.send(frame_for(first, generator, 60))
        await env.send(frame_for(second, generator, 300))
    await ClockCycles(dut.clk, 1500)
    assert not env.tx_checked, "a packet left without a credit"

    # Three credits, three packets, and the other queue waits without blocking
    await env.post_credits(first.module, 3)
    await env.post_credits(40, 100)
    await ClockCycles(dut.clk, 500)
    sent = [outcome.module for outcome, _ in env.tx_checked]
    assert sent == [first.module] * 3, f"modules sent on three credits: {sent}"

    # One credit per cycle to both queues while they are scheduled
    for _ in range(7):
        await env.post_credits(first.module, 1)
        await env.post_credits(second.module, 1)
    await ClockCycles(dut.clk, 500)
    sent = [outcome.module for outcome, _ in env.tx_checked]
    assert sent.count(first.module) == 10 and sent.count(second.module) == 7, f"sent {sent}"

    # Saturating returns
    await env.post_credits(second.module, CREDIT_MAX)
    await env.post_credits(second.module, CREDIT_MAX)
    await env.finish()


@cocotb.test()
async def drop_reasons(dut):
    """Every drop reason of the NIC build, with its counter and its module."""
    env = await NicEnv.create(dut)
    env.log_frames = True
    await env.start()
    generator = random.Random(5)
    builder = ImageBuilder()
    programs = []

    # Modules 1 to 17, one reason each
    for module in range(1, 18):
        builder.vlan_map(100 + module, module)
        if module != 2:
            builder.module_enable(module)
    for module in (1, 3, 4, 6, 8, 9, 10, 11, 12, 13, 16):
        programs.append(PassThrough(module, module % c.N_STAGES))
    programs.append(L2Forward(17, 1, {0x020000000011: 0}))
    builder.reserved_port(7777)
    builder.policer(4, packet_rate=0, packet_burst=3)
    builder.policer(6, byte_rate=0, byte_burst=1000)
    builder.buffer_quota(7, 0)
    write_parse_graph(builder, 7, 0, *parse_graph())

    # Module 15: a partition past the end of the exact table, module 16: a stateful ALU with no words
    write_parse_graph(builder, 15, 0, *parse_graph({0: (("H0", 0), ("W0", 2))}))
    builder.key_extract(0, 15, 0, h0_sel=0, w0_sel=0)
    builder.key_mask(0, 15, 0, key_bits(h0=0xFFFF, w0=0xFFFFFFFF))
    builder.segment(0, 15, 0, exact_base=1016, exact_count=16)
    build_image(programs, builder)
    builder.segment(4, 16, 0, default_action=5)
    builder.vliw(4, 16, 0, 5, vliw_row(stateful=({"op": "add", "operand": 0x41}, None)))
    path = builder.save(IMAGE_DIR / "drop_reasons.img", "one module per drop reason")
    await env.load_image(path)
    await env.post_all_credits(modules=[module for module in range(c.N_MODULES) if module not in range(8, 13)])

    # Module 13: a double-bit error injected into its deparser program
    await env.write(c.REG_ERR_INJECT, c.RES_DEPARSE | c.ERR_INJECT_DOUBLE | c.ERR_INJECT_ARM)
    env.model.arm_injection(c.RES_DEPARSE, 0, double=True)
    injected = ImageBuilder()
    injected.deparse(13, 0)
    await env.configure(injected)
    assert not await env.read(c.REG_ERR_INJECT) & c.ERR_INJECT_ARM, "ERR_INJECT still armed after the write"

    # Module 3 in drop mode
    await env.configure_words(Record(c.OP_DROP_ON, module=3).words())

    # Ingress reasons
    await env.send(pad(Ether() / IP() / UDP(), 60), note="untagged, no port default")
    await env.send(tagged_frame(2, 60, generator), note="disabled")
    await env.send(tagged_frame(3, 60, generator), note="reloading")
    await env.send(tagged_frame(1, 60, generator, dport=7777), note="reserved port")
    await env.send(tagged_frame(1, 60, generator), mac_error=True, note="MAC error")
    await env.send(tagged_frame(1, 1000, generator), mac_error=True, note="MAC error on a long frame")
    await env.send(tagged_frame(1, 59, generator), note="runt")
    for _ in range(5):
        await env.send(tagged_frame(4, 60, generator), note="packet policer")
    for _ in range(4):
        await env.send(tagged_frame(6, 400, generator), note="byte policer")
    await env.send(tagged_frame(7, 60, generator), note="quota")
    await env.send(tagged_frame(7, 2000, generator), note="quota on a long frame")

    # Pipeline reasons
    await env.send(tagged_frame(13, 60, generator), note="ECC")
    await env.send(tagged_frame(14, 60, generator), note="parse error")
    for index in range(24):
        frame = bytearray(tagged_frame(15, 60, generator))
        frame[0:6] = (index << 40 | 0x0200_0000_0000).to_bytes(6, "big")
        await env.send(bytes(frame), note="partition")
    await env.send(tagged_frame(16, 60, generator), note="stateful range")
    await env.send(tagged_frame(17, 60, generator), note="program drop")
    await env.wait_rx_idle()

    # Let every cell come back, so that the model knows the free count of each bank again
    await env.drain()
    await ClockCycles(dut.clk, RELEASE_SETTLE_CYCLES)

    # Fill the buffer with jumbo frames that have no credit, doc/buffer.rst "Admission"
    for module, count in ((8, 204), (9, 23), (10, 1), (11, 1)):
        for _ in range(count):
            env.send_nowait(tagged_frame(module, 9212, generator), note="fill")
    await env.wait_rx_idle()
    await ClockCycles(dut.clk, 300)
    await env.send(tagged_frame(12, 9212, generator), note="buffer full")
    await env.send(tagged_frame(12, 60, generator), note="fits")
    await env.wait_rx_idle()
    await ClockCycles(dut.clk, 300)
    reserved = await env.read(c.REG_BUFFER_RESERVED)
    held = await env.read(c.REG_BUFFER_HELD)
    expected_reserved, expected_held = env.model.buffer.totals()
    dut._log.info(
        "buffer at the limit: reserved %d, held %d, model %d, %d", reserved, held, expected_reserved, expected_held
    )
    assert (reserved, held) == (expected_reserved, expected_held)
    await env.post_all_credits(modules=range(8, 13))

    # Error flags and logs
    await env.drain()
    assert (await env.read(c.REG_ECC_DOUBLE_LO)) == 1 << 13
    log = await env.read(c.REG_ECC_LOG)
    expected_log = 1 << 31 | 1 << 30 | 13 << 24 | c.RES_DEPARSE << 16 | 13 * 2
    assert log == expected_log, f"ECC_LOG {log:#x}, expected {expected_log:#x}"
    assert await env.read(c.REG_IRQ_STATUS) & c.IRQ_ECC_DOUBLE

    # A malformed record is discarded and logged
    bad = (6 << 60) | 1
    await env.configure_words([(bad, True, True)], wait=False)
    await env.sync()
    assert await env.read(c.REG_MGMT_ERROR_COUNT) == 1
    assert await env.read(c.REG_MGMT_ERROR_CAUSE) == 1
    assert await env.read(c.REG_MGMT_ERROR_HEADER_LO) == bad & 0xFFFFFFFF
    assert await env.read(c.REG_MGMT_ERROR_HEADER_HI) == bad >> 32
    await env.configure_words(Record(c.OP_DROP_OFF, module=3).words())
    await env.finish()
    env.report_outcomes()
    # Oversize frames are sent by cut_and_oversize_frames, the switch build alone has invalid ports
    for reason in range(1, c.N_DROP_REASONS):
        if reason != c.DROP_OVERSIZE:
            assert any(counters[3 + reason] for counters in env.model.counters), f"reason {reason} was not reached"


@cocotb.test()
async def cut_and_oversize_frames(dut):
    """Long frames cut by a new start beat, frames over 9,212 bytes and MAC errors, alone and at line rate."""
    env = await NicEnv.create(dut)
    env.log_frames = True
    await env.start()
    await env.load_image(pass_through_image(IMAGE_DIR / "pass_through.img"))
    await env.post_all_credits()
    generator = random.Random(9)
    for beats in (1, 2, 3, 8, 72):
        module = generator.randrange(33)
        partial = tagged_frame(module, beats * c.WORD_BYTES + 40, generator)[: beats * c.WORD_BYTES]
        await env.send_cut(partial, tagged_frame(module, 300, generator), note=f"cut after {beats} beats")
    await env.wait_rx_idle()
    await ClockCycles(dut.clk, 200)
    for size in (9213, 9400, 9340):
        await env.send(tagged_frame(generator.randrange(33), size, generator), note="oversize")
        await env.send(tagged_frame(generator.randrange(33), 200, generator), note="after oversize")
    await env.drain()
    await env.audit_cells()
    for reason in (c.DROP_MAC_ERROR, c.DROP_OVERSIZE):
        assert any(counters[3 + reason] for counters in env.model.counters), f"reason {reason} was not reached"

    # Repeat the cases for one module between the other modules' frames at 200 Gb/s
    module = 5
    others = [other for other in range(c.N_MODULES) if other != module]
    cases = [("cut", beats) for beats in (1, 2, 3, 4, 5, 8, 72)]
    cases += [("oversize", size) for size in (9213, 9340, 9400)] + [("error", size) for size in (700, 3000, 9212)]
    generator.shuffle(cases)
    dut._log.info("%d cut, oversize and MAC error frames of module %d among line-rate traffic", len(cases), module)
    start = env.cycle + 10
    offset = 0.0
    for index in range(40 * len(cases) + 20):
        await env.wait_until(start + int(offset) - 1)
        if index % 40 == 20:
            kind, value = cases.pop()
            if kind == "cut":
                partial = tagged_frame(module, value * c.WORD_BYTES + 40, generator)[: value * c.WORD_BYTES]
                following = tagged_frame(module, 300, generator)
                await env.send_cut(partial, following, note=f"cut after {value} beats at line rate")
                offset += wire_cycles(len(partial)) + wire_cycles(len(following))
            else:
                frame = tagged_frame(module, value, generator)
                await env.send(frame, mac_error=kind == "error", note=f"{kind} at line rate")
                offset += wire_cycles(value)
            continue
        size = generator.choice((60, 60, 61, 128, 129, 256, 257, 600, 1500))
        env.send_nowait(tagged_frame(generator.choice(others), size, generator))
        offset += wire_cycles(size)
    await env.finish()


# A stage-7 ACL of one module that drops one UDP destination port
LAST_STAGE = c.N_STAGES - 1
ACL_MODULE = 21
ACL_DROP_PORT = 4242
ACL_PASS_PORT = 80
# Payload cells of a 9,212-byte frame, doc/buffer.rst "Admission"
JUMBO_PAYLOAD_CELLS = 35
# Frames of the ACL module among the others at line rate, by kind
LAST_STAGE_MIX = {"dropped jumbo": 12, "passed jumbo": 6, "dropped short": 6, "passed short": 6}
LAST_STAGE_OTHERS_PER_FRAME = 8
LAST_STAGE_OTHER_SIZES = (60, 129, 256, 1496, 9212)


@cocotb.test()
async def jumbo_drops_in_last_stage(dut):
    """Jumbo frames dropped by a stage-7 action after their payload is in the buffer, among frames that pass.

    The ACL module gets exactly one credit per frame that passes, so a drop
    that spent a credit would hold back its last packet.
    """
    env = await NicEnv.create(dut)
    await env.start()
    builder = ImageBuilder()
    builder.classify_modules(range(c.N_MODULES))
    programs = []
    for module in range(c.N_MODULES):
        if module == ACL_MODULE:
            programs.append(Acl(module, LAST_STAGE, [({"protocol": 17, "port": ACL_DROP_PORT}, True)]))
        else:
            programs.append(PassThrough(module, module % c.N_STAGES))
    build_image(programs, builder)
    await env.load_image(builder.save(IMAGE_DIR / "last_stage_drop.img", "module 21 drops one UDP port in stage 7"))
    others = [module for module in range(c.N_MODULES) if module != ACL_MODULE]
    await env.post_all_credits(modules=others)
    await env.post_credits(ACL_MODULE, LAST_STAGE_MIX["passed jumbo"] + LAST_STAGE_MIX["passed short"])
    generator = random.Random(10)

    # One dropped jumbo frame alone, with the held cells sampled until it has gone
    samples = []
    sampling = True

    async def sample_held():
        while sampling:
            samples.append(await env.read(c.REG_BUFFER_HELD))

    sampler = cocotb.start_soon(sample_held())
    await env.send(tagged_frame(ACL_MODULE, c.MAX_STREAM_BYTES, generator, ACL_DROP_PORT), note="dropped jumbo alone")
    await env.wait_rx_idle()
    await ClockCycles(dut.clk, 400)
    sampling = False
    await sampler
    alone = env.rx_done[-1].outcome
    dut._log.info("dropped jumbo frame alone: %d samples of BUFFER_HELD, highest %d, last %d", len(samples),
                  max(samples), samples[-1])
    assert alone.reason == c.DROP_PROGRAM, f"the frame alone was {c.DROP_NAMES.get(alone.reason, 'transmitted')}"
    assert max(samples) == JUMBO_PAYLOAD_CELLS, f"{max(samples)} cells held at most, the payload takes {JUMBO_PAYLOAD_CELLS}"
    assert samples[-1] == 0, f"{samples[-1]} cells still held after the drop"

    # The ACL module's frames spread among the other modules' frames at 200 Gb/s
    kinds = [kind for kind, count in LAST_STAGE_MIX.items() for _ in range(count)]
    generator.shuffle(kinds)
    schedule = []
    for kind in kinds:
        for _ in range(LAST_STAGE_OTHERS_PER_FRAME):
            module = generator.choice(others)
            schedule.append((tagged_frame(module, generator.choice(LAST_STAGE_OTHER_SIZES), generator), "other"))
        if kind.endswith("jumbo"):
            size = generator.choice((c.MAX_STREAM_BYTES, generator.randrange(4000, c.MAX_STREAM_BYTES)))
        else:
            size = generator.choice((60, 129, 256))
        port = ACL_DROP_PORT if kind.startswith("dropped") else ACL_PASS_PORT
        schedule.append((tagged_frame(ACL_MODULE, size, generator, port), kind))
    first = len(env.rx_done)
    dut._log.info("%d frames at 200 Gb/s, %d of module %d", len(schedule), len(kinds), ACL_MODULE)
    start = env.cycle + 10
    offset = 0.0
    for frame, note in schedule:
        await env.wait_until(start + int(offset) - 1)
        env.send_nowait(frame, note=note)
        offset += wire_cycles(len(frame))
    await env.finish()
    env.report_outcomes()

    # Offered rate and no stall of the receive stream
    frames = env.rx_done[first:]
    bits = sum((len(frame.data) + c.FCS_BYTES + c.WIRE_OVERHEAD_BYTES) * 8 for frame in frames[:-1])
    offered = bits / ((frames[-1].beats[0] - frames[0].beats[0]) * 2.5)
    dut._log.info("offered %.1f Gb/s, rx tready low in %d cycles", offered, env.rx_ready_low)
    assert offered >= 199.0, f"stream offered at {offered:.1f} Gb/s only"
    assert env.rx_ready_low == 0, f"rx tready fell in {env.rx_ready_low} cycles"

    # Each frame of the ACL module dropped by its program or delivered, and the drop counter
    for frame in frames:
        if frame.note == "other":
            assert not frame.outcome.dropped, f"a frame of module {frame.outcome.module} was dropped"
            continue
        reason = frame.outcome.reason
        if frame.note.startswith("dropped"):
            assert reason == c.DROP_PROGRAM, f"{frame.note} of {len(frame.data)} bytes: reason {reason}"
        else:
            assert reason is None, f"{frame.note} of {len(frame.data)} bytes: reason {reason}"
    passed = sum(1 for kind in kinds if kind.startswith("passed"))
    dropped = 1 + len(kinds) - passed
    delivered = sum(1 for outcome, _ in env.tx_checked if outcome.module == ACL_MODULE)
    counted = await env.read_counter(ACL_MODULE, 3 + c.DROP_PROGRAM)
    dut._log.info("module %d: %d packets delivered on as many credits, %d program drops counted", ACL_MODULE,
                  delivered, counted)
    assert delivered == passed, f"{delivered} packets of module {ACL_MODULE} delivered, {passed} sent to pass"
    assert counted == dropped, f"program drop counter {counted}, {dropped} frames sent to port {ACL_DROP_PORT}"
    jumbos = [frame for frame in frames if frame.note == "dropped jumbo"]
    assert any(len(frame.data) == c.MAX_STREAM_BYTES for frame in jumbos), "no 9,212-byte frame was dropped"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with frames, records and credits in flight, then a clean restart."""
    seeds = TrafficSeeds(TENANT_SEED, TENANT_IMAGE, IMAGE_DIR)
    generator = seeds.generator(6)
    seeds.log(dut._log)
    image = seeds.image()
    env = await NicEnv.create(dut)
    await env.start()
    await env.load_image(image)
    await env.post_all_credits()
    members = seeds.tenants()
    sender = cocotb.start_soon(random_frames(env, 400, generator, members, long_share=0.3, gaps=False))
    updates = ImageBuilder()
    for _ in range(60):
        updates.policer(31, packet_rate=1 << 16, packet_burst=100)
    cocotb.start_soon(env.configure(updates, wait=False))
    await ClockCycles(dut.clk, 900)

    # Reset in the middle of a long frame. The sender queues all of its
    # frames at once, so the receive source, not the sender, shows that
    # frames are left.
    while not (env.open_frame is not None and len(env.open_frame.data) > 2 * c.WORD_BYTES):
        assert not env.rx.idle(), "no long frame to cut"
        await FallingEdge(dut.clk)
    sender.cancel()
    sent_before = len(env.tx_checked)
    env.check_tx = False
    await env.reset(cycles=6, flush=True)
    env.check_tx = True
    leftover = await env.count_tx(100)
    assert leftover == 0, f"{leftover} packets left in the 100 cycles after reset"

    # Hold a stray rest of a frame, a leftover record word and a credit from reset on
    await env.send_stray(bytes(range(200)))
    env.model.stray_run()
    env.mgmt.send_nowait(record_frame([(c.OP_SYNC << 60, False, True)]))
    env.credit_source.send_nowait(env.credit_frame(5, 1))
    await env.wait_init()
    await ClockCycles(dut.clk, 200)

    # Reset values
    assert await env.read(c.REG_SYNC_COUNT) == 0, "a leftover word was decoded after reset"
    assert await env.read(c.REG_MGMT_ERROR_COUNT) == 0, "a leftover word was counted as malformed"
    assert await env.read(c.REG_ACTIVE_BANK_LO) == 0
    await env.audit_cells()
    dut._log.info("%d packets checked before the reset", sent_before)
    assert env.first_accept["credit"] == env.first_ready["credit"]

    # Restart with the image, credits posted again
    await env.load_image(image)
    await env.post_all_credits()
    await random_frames(env, 300, generator, members)
    await env.finish()
    env.report_outcomes()


@cocotb.test()
async def latency(dut):
    """First beat to transmit of a 60-byte frame, idle and under load from every other module, with an egress program on every module."""
    env = await NicEnv.create(dut)
    await env.start()
    await env.load_image(TENANT_IMAGE)
    await env.configure(ep.mark_every_module(ImageBuilder()))
    probe = by_kind("pass")[0]
    probed = await env.watch_enqueue()
    await env.post_credits(probe.module, CREDIT_MAX)
    generator = random.Random(7)
    others = [tenant for tenant in tenants() if tenant.module != probe.module]

    # Idle pipeline
    for _ in range(10):
        await env.send(frame_for(probe, generator, 60), note="probe")
        await ClockCycles(dut.clk, 300)
    await ClockCycles(dut.clk, 200)

    # Every other module at line rate, with no credit so that egress stays free for the probe
    period = wire_cycles(60)
    start = env.cycle + 10
    for index in range(1200):
        await env.wait_until(start + int(index * period) - 1)
        if index % 40 == 20:
            env.send_nowait(frame_for(probe, generator, 60), note="probe")
        else:
            tenant = generator.choice(others)
            env.send_nowait(frame_for(tenant, generator, 60, hit=generator.random() < 0.9), note="load")
    await env.wait_rx_idle()
    await ClockCycles(dut.clk, 400)

    # Latency of every probe, at the transmit port and at the enqueue probe
    probes = [(outcome, timing) for outcome, timing in env.tx_checked if outcome.module == probe.module]
    starts = [env.frames[outcome.sequence].beats[0] for outcome, _ in probes]
    transmit = [timing.first - start for (_, timing), start in zip(probes, starts)]
    enqueued = [cycle for cycle, module in env.enqueues if module == probe.module]
    enqueue = [cycle - start for cycle, start in zip(enqueued, starts)]
    expected = ENQUEUE_VALID_AFTER_FIRST_BEAT + EGRESS_IDLE_LAST_BEAT
    dut._log.info(
        "60-byte frame, first beat accepted to first transmit beat: idle %s, loaded %s cycles (at most %d)",
        sorted(set(transmit[:10])),
        sorted(set(transmit[10:])),
        expected,
    )
    dut._log.info(
        "first beat accepted to o_enq_valid: idle %s, loaded %s cycles (%d expected, linked one cycle later)",
        sorted(set(enqueue[:10])),
        sorted(set(enqueue[10:])),
        ENQUEUE_VALID_AFTER_FIRST_BEAT,
    )
    await env.post_all_credits(modules=[tenant.module for tenant in others])
    await env.finish()
    assert probed is not None, "the buffer's o_enq_valid is not visible, so the enqueue latency cannot be measured"
    assert len(transmit) == len(enqueue) == 10 + 30, f"{len(transmit)} probes sent, {len(enqueue)} enqueued"
    idle = sorted(set(transmit[:10]))
    assert len(idle) == 1, f"idle latency {idle} cycles is not a constant"
    assert idle[0] <= expected, f"idle latency {idle[0]} cycles, the specification allows {expected}"
    assert set(enqueue) == {ENQUEUE_VALID_AFTER_FIRST_BEAT}, (
        f"enqueue latency {sorted(set(enqueue))} cycles, the specification gives {ENQUEUE_VALID_AFTER_FIRST_BEAT}"
    )
    assert max(enqueue) + 1 <= LATENCY_LIMIT
    processed = {frame.outcome.egress.treatment for frame in env.rx_done if frame.outcome is not None and frame.outcome.egress is not None}
    assert processed == {PROCESSED}, f"treatments at egress {processed}, every module has an egress program"


LINE_RATE_SIZES = (60, 61, 124, 125, 128, 129, 252, 256, 257, 1496, 9212)


@cocotb.test()
async def line_rate(dut):
    """Frames offered at 200 Gb/s from all 33 modules for a sweep of sizes, none dropped, with an egress program on every module."""
    env = await NicEnv.create(dut)
    await env.start()
    await env.load_image(pass_through_image(IMAGE_DIR / "pass_through.img"))
    await env.configure(ep.mark_every_module(ImageBuilder()))
    await env.post_all_credits()
    generator = random.Random(8)
    rows = []
    for size in LINE_RATE_SIZES:
        count = max(40, min(300, 40000 // size))
        first_sent = len(env.rx_done)
        first_checked = len(env.tx_checked)
        period = wire_cycles(size)
        start = env.cycle + 10
        for index in range(count):
            await env.wait_until(start + int(index * period) - 1)
            env.send_nowait(tagged_frame(index % c.N_MODULES, size, generator))
        await env.drain()
        frames = env.rx_done[first_sent:]
        checked = env.tx_checked[first_checked:]
        offered_cycles = frames[-1].beats[0] - frames[0].beats[0] + period
        sent_cycles = checked[-1][1].first - checked[0][1].first + period
        latencies = [timing.last - env.frames[outcome.sequence].beats[0] for outcome, timing in checked]
        bits = count * (size + c.FCS_BYTES + c.WIRE_OVERHEAD_BYTES) * 8
        offered = bits / (offered_cycles * 2.5)
        delivered = bits / (sent_cycles * 2.5)
        rows.append((size, count, offered, delivered, min(latencies), max(latencies), len(checked)))
        dut._log.info(
            "stream %d bytes (frame %d): %d frames, offered %.1f Gb/s, delivered %.1f Gb/s, latency %d to %d cycles",
            size,
            size + c.FCS_BYTES,
            count,
            offered,
            delivered,
            min(latencies),
            max(latencies),
        )
    await env.finish()
    assert env.rx_ready_low == 0, f"rx tready fell in {env.rx_ready_low} cycles"
    for size, count, offered, delivered, low, high, sent in rows:
        assert sent == count, f"{size} bytes: {sent} of {count} frames delivered"
        assert offered >= 199.0, f"{size} bytes offered at {offered:.1f} Gb/s only"
        assert delivered >= 0.98 * offered, f"{size} bytes: delivered {delivered:.1f} of {offered:.1f} Gb/s"
        assert high - low <= 64, f"{size} bytes: latency grows from {low} to {high} cycles"
    marked = sum(1 for outcome, _ in env.tx_checked if outcome.egress is not None and outcome.egress.treatment == PROCESSED)
    assert marked == len(env.tx_checked), f"{marked} of {len(env.tx_checked)} packets processed by their egress program"
