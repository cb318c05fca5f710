"""NIC top-level isolation tests"""

import random

import cocotb
from cocotb.triggers import ClockCycles
from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1Q, Ether
from scapy.layers.vxlan import VXLAN
from scapy.packet import Raw

from dv.model.image import ExactTable, ImageBuilder
from dv.model.mns_model import BlockModel
from dv.model.mns_model import constants as c
from dv.model.mns_model.records import Record
from dv.model.programs import COUNT, COUNT_BYTES_ONLY, COUNT_READ, COUNT_RETURN_OLD, Ipv4Router, StatefulChain, build_image
from dv.model.traffic import NETWORK, Tenant, configure, frame_for, mac_text, random_size, stats_frame, tenant_set
from dv.top.port_set import PortSet
from dv.top.top_env import NicEnv
from dv.top.top_tb import IMAGE_DIR, TENANT_IMAGE, TENANT_SEED, pass_through_image, tagged_frame, wire_cycles

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}

RESERVED_PORT = 19790
RELOAD_MODULE = 6
ECC_MODULE = 12
ATTACKED_MODULES = (0, 6, 13, 20, 27, c.OPERATOR_MODULE)
# Programs whose packets depend on stateful words that earlier packets changed
STATEFUL_KINDS = ("counter", "tracker")
POLICED_PACKETS = 3
POLICED_BYTES = 20

# Long enough for a jumbo frame of the target to finish before a record changes its module
QUIET_CYCLES = 300
PHASE_CYCLES = 2500
TARGET_SHARE = 0.12
# Short frames only just before drop mode, so that the last one is checked well before the flip
BURST_CYCLES = 150
BURST_SHARE = 0.5
QUIET_BEFORE_DROP_CYCLES = 20
DROP_MODE_TIMEOUT = 2000


class IsolationEnv(NicEnv):
    """The NIC environment, keeping every transmitted packet as it was seen."""

    def attach(self):
        self.tx_seen = []
        super().attach()
        receive = self.tx.recv

        # Keep the bytes of each packet before the scoreboard compares them
        async def keep(*args, **kwargs):
            frame = await receive(*args, **kwargs)
            destinations = {frame.tdest} if isinstance(frame.tdest, int) else set(frame.tdest)
            self.tx_seen.append((min(destinations), bytes(frame.tdata)))
            return frame

        self.tx.recv = keep

    def outputs(self, first: int = 0, last: int | None = None) -> dict:
        """Packets per module, in order, between two marks of tx_seen."""
        packets = {}
        for module, data in self.tx_seen[first:last]:
            packets.setdefault(module, []).append(data)
        return packets

    def frames_tagged(self, tag: str, first: int = 0) -> list:
        return [frame for frame in self.rx_done[first:] if frame.note.split(":")[1] == tag]


class Offered:
    """Frames offered back to back at 200 Gb/s, each one drawn by a chooser."""

    def __init__(self, env: NicEnv, choose):
        self.env = env
        self.choose = choose
        self.stopped = False

    async def run(self, count: int | None = None):
        cursor = self.env.cycle + 10
        index = 0
        while not self.stopped and (count is None or index < count):
            frame, note = self.choose(index)
            await self.env.wait_until(int(cursor) - 1)
            self.env.send_nowait(frame, note=note)
            cursor += wire_cycles(len(frame))
            index += 1
        await self.env.wait_rx_idle()


async def offer_list(env: NicEnv, frames):
    """A fixed list of (frame, note) at 200 Gb/s."""
    await Offered(env, lambda index: frames[index]).run(len(frames))


def placed_tenants(kinds: dict | None = None):
    """The tenants of the committed image, with the partitions that image gives them.

    kinds names the program that a test expects on some modules, so that a
    change of the tenant set fails here and not later in a puzzling way.
    """
    members = tenant_set(TENANT_SEED)
    configure(members, seed=TENANT_SEED)
    for module, kind in (kinds or {}).items():
        assert members[module].kind == kind, f"module {module} runs {members[module].kind}, the test needs {kind}"
    return members


def rate_text(tokens: float, cycles: int, unit: str) -> str:
    per_cycle = tokens / cycles
    if unit == "packets":
        return f"{per_cycle:.4f} packets per cycle ({per_cycle * 400:.2f} Mpps)"
    return f"{per_cycle:.2f} bytes per cycle ({per_cycle * 8 * 0.4:.2f} Gb/s of stream bytes)"


# Drop mode around a full reload
def router_tenant(old: Tenant) -> Tenant:
    """The reloaded module: an IPv4 router on the partitions of the old program."""
    generator = random.Random(RELOAD_MODULE)
    tenant = Tenant(old.module, "router", old.stage, macs=list(old.macs))
    tenant.addresses = [NETWORK | old.module << 8 | host for host in generator.sample(range(1, 255), 6)]
    routes = {
        address: (0x02_BB_00_00_00_00 | index, address if index % 2 else address ^ 0x00_00_40_00)
        for index, address in enumerate(tenant.addresses)
    }
    tenant.program = Ipv4Router(old.module, old.stage, routes)
    tenant.program.partition = old.program.partition
    return tenant


def reload_records(tenant: Tenant) -> ImageBuilder:
    """Every row of the module's program, with the buckets and stash entries it no longer uses cleared."""
    builder = ImageBuilder()
    program = tenant.program
    exact = ExactTable(program.stage, RELOAD_MODULE)
    program.configure(builder, exact)
    exact.emit(builder)
    part = program.partition
    used = {(way, bucket) for way, bucket, _ in exact.slots}
    for way in range(2):
        for bucket in range(part.exact_base, part.exact_base + part.exact_count):
            if (way, bucket) not in used:
                builder.exact_bucket(program.stage, way, bucket, [None] * c.EXACT_SLOTS)
    for index in range(part.stash_base, part.stash_base + part.stash_count):
        if index not in exact.stash:
            builder.stash(program.stage, index, program.module, 0, valid=False)
    return builder


def check_offered_rate(env):
    """Check the whole stream was offered at 200 Gb/s, less a rounding margin."""
    first_beat, last_beat = env.rx_done[0].beats[0], env.rx_done[-1].beats[0]
    bits = sum((len(frame.data) + c.FCS_BYTES + c.WIRE_OVERHEAD_BYTES) * 8 for frame in env.rx_done[:-1])
    offered = bits / ((last_beat - first_beat) * 2.5)
    env.log.info("offered %.1f Gb/s over %d cycles, %d frames", offered, last_beat - first_beat, len(env.rx_done))
    assert offered >= 199.0, f"stream offered at {offered:.1f} Gb/s only"


@cocotb.test()
async def drop_mode_around_reload(dut):
    """Drop mode on, a full reload of one module and drop mode off, with every module at line rate."""
    await drop_mode_reload_sequence(await IsolationEnv.create(dut), PortSet())


async def drop_mode_reload_sequence(env: NicEnv, ports: PortSet):
    """Drop mode around a full reload of one module, with every module at 200 Gb/s over the ports."""
    dut = env.dut
    await env.start()
    await ports.load_image(env, TENANT_IMAGE)
    await ports.post_credits(env)
    members = placed_tenants({RELOAD_MODULE: "l2"})
    target = members[RELOAD_MODULE]
    router = router_tenant(target)
    others = [tenant for tenant in members if tenant.module != RELOAD_MODULE]
    generator = random.Random(11)
    phase = {"name": "before"}

    # Target frames in every phase but the quiet ones, old programs' frames also after the reload
    def choose(index):
        name = phase["name"]
        share = BURST_SHARE if name == "burst" else TARGET_SHARE
        if name != "quiet" and generator.random() < share:
            tenant = router if name == "after" and generator.random() < 0.7 else target
            size = random_size(generator, 0.0 if name == "burst" else 0.05)
            return frame_for(tenant, generator, size, hit=generator.random() < 0.85), f"{RELOAD_MODULE}:{name}"
        tenant = generator.choice(others)
        size = random_size(generator, 0.05)
        return frame_for(tenant, generator, size, hit=generator.random() < 0.9), f"{tenant.module}:{name}"

    offered = ports.offer(env, choose)
    traffic = cocotb.start_soon(offered.run())
    dut._log.info("cycle %d: all modules at 200 Gb/s on %d ports", env.cycle, ports.share)
    await ClockCycles(dut.clk, PHASE_CYCLES)

    # A burst of the module's short frames, so that some are still in the pipeline when drop mode starts
    phase["name"] = "burst"
    await ClockCycles(dut.clk, BURST_CYCLES)
    phase["name"] = "quiet"
    await ClockCycles(dut.clk, QUIET_BEFORE_DROP_CYCLES)

    # Drop mode on with every row of the reload behind it, which must wait until those frames have left
    sent_at = env.cycle
    on = ImageBuilder()
    on.drop_mode(RELOAD_MODULE, True)
    records = reload_records(router)
    await env.configure_words(on.words() + records.words(), wait=False)
    while not await env.read(c.REG_DROP_MODE_LO) & 1 << RELOAD_MODULE:
        assert env.cycle - sent_at < DROP_MODE_TIMEOUT, "drop mode not shown in DROP_MODE_LO"
    in_flight = [
        frame
        for frame in env.rx_done
        if frame.note == f"{RELOAD_MODULE}:burst" and ports.beats(frame)[-1] + c.PIPE_DRAIN > sent_at
    ]
    dut._log.info(
        "cycle %d: module %d in drop mode, %d of its frames on ports %s launched less than %d cycles before, "
        "%d records behind",
        env.cycle,
        RELOAD_MODULE,
        len(in_flight),
        sorted({ports.port_of(frame) or 0 for frame in in_flight}),
        c.PIPE_DRAIN,
        len(records.records),
    )
    assert in_flight, "no frame of the module was in the pipeline when drop mode started"

    # Frames of the module keep arriving while the reload is applied and after it
    phase["name"] = "reloading"
    await env.sync()
    dut._log.info("cycle %d: reload of module %d applied", env.cycle, RELOAD_MODULE)
    await ClockCycles(dut.clk, PHASE_CYCLES // 2)

    # Drop mode off, then the module's frames on the new program
    phase["name"] = "quiet"
    await ClockCycles(dut.clk, QUIET_CYCLES)
    off = ImageBuilder()
    off.drop_mode(RELOAD_MODULE, False)
    await env.configure(off)
    assert await env.read(c.REG_DROP_MODE_LO) == 0, "drop mode still shown after drop mode off"
    phase["name"] = "after"
    dut._log.info("cycle %d: drop mode off, module %d runs its new program", env.cycle, RELOAD_MODULE)
    await ClockCycles(dut.clk, PHASE_CYCLES)
    offered.stopped = True
    await traffic
    await env.finish()
    env.report_outcomes()

    # Drops of the reloading phase on every port, counted by the test itself
    reloading = [frame for frame in env.rx_done if frame.note == f"{RELOAD_MODULE}:reloading"]
    counted = await env.read_counter(RELOAD_MODULE, 3 + c.DROP_MODULE_RELOAD)
    per_port = [sum(ports.port_of(frame) == port for frame in reloading) for port in ports.numbers]
    dut._log.info(
        "%d frames of module %d in drop mode (per port %s), %d counted as module reloading",
        len(reloading),
        RELOAD_MODULE,
        per_port,
        counted,
    )
    assert all(per_port) and counted == len(reloading)
    assert all(frame.outcome.reason == c.DROP_MODULE_RELOAD for frame in reloading)
    others_dropped = [
        frame for frame in env.rx_done if frame.outcome.module != RELOAD_MODULE and frame.outcome.reason == c.DROP_MODULE_RELOAD
    ]
    assert not others_dropped, f"{len(others_dropped)} frames of other modules dropped as module reloading"

    # The new program forwards and rewrites, the old one is gone
    after = [frame for frame in env.rx_done if frame.note == f"{RELOAD_MODULE}:after"]
    rewritten = [frame for frame in after if frame.outcome.packet is not None and frame.outcome.packet != frame.data]
    dut._log.info("%d frames of module %d after the reload, %d rewritten by the router", len(after), RELOAD_MODULE, len(rewritten))
    assert rewritten, "no frame of the reloaded module was rewritten by its new program"

    # The other modules against a model of the same frames without drop mode and reload
    reference = ports.reference_model(TENANT_IMAGE)
    differences = 0
    for frame in env.rx_done:
        expected = ports.reference_receive(reference, frame)
        if expected.module == RELOAD_MODULE:
            continue
        if (expected.reason, expected.packet, expected.port) != (frame.outcome.reason, frame.outcome.packet, frame.outcome.port):
            differences += 1
    checked = sum(frame.outcome.module != RELOAD_MODULE for frame in env.rx_done)
    dut._log.info("%d frames of other modules identical to a run without the reload", checked - differences)
    assert differences == 0, f"{differences} frames of other modules differ from a run without the reload"


# Frames that carry the reserved port
def attack_payload(module: int) -> bytes:
    """Management records that would remap, disable and rewrite the module if a data port could configure."""
    builder = ImageBuilder()
    if module < c.N_TENANTS:
        builder.vlan_map(100 + module, 31)
    builder.port_default(0, 31)
    builder.module_enable(module, False)
    builder.reserved_port(RESERVED_PORT, enable=False)
    builder.exact_bucket(module % c.N_STAGES, 0, 0, [None] * c.EXACT_SLOTS)
    builder.action(module % c.N_STAGES, 0, 1)
    builder.add(Record(c.OP_COMMIT, module=module))
    builder.add(Record(c.OP_DROP_ON, module=module))
    builder.sync()
    return b"".join(word.to_bytes(8, "little") for word, _, _ in builder.words())


def reserved_frames(tenant: Tenant, generator: random.Random):
    """Frames of one module whose outer UDP destination is the reserved port."""
    tag = [Dot1Q(vlan=tenant.vlan)] if tenant.vlan is not None else []
    payload = Raw(attack_payload(tenant.module))

    def build(*layers, size):
        packet = Ether(dst="02:00:00:00:00:ff", src="02:00:00:00:00:fe")
        for layer in layers:
            packet = packet / layer
        data = bytes(packet / payload)
        return data[:size] if size < len(data) else data + bytes(size - len(data))

    udp = UDP(sport=generator.randrange(1024, 65535), dport=RESERVED_PORT)
    frames = [
        build(*tag, IP(src="10.9.9.9", dst="10.8.8.8"), udp, size=60),
        build(*tag, IP(src="10.9.9.9", dst="10.8.8.8"), udp, size=300),
        build(*tag, IP(src="10.9.9.9", dst="10.8.8.8"), udp, size=1500),
        build(*tag, IPv6(src="2001:db8::1", dst="2001:db8::2"), udp, size=200),
    ]
    if tenant.vlan is not None:
        frames.append(build(*tag, Dot1Q(vlan=7), IP(src="10.9.9.9", dst="10.8.8.8"), udp, size=128))
    return frames


def probe_frames(members, seed: int):
    generator = random.Random(seed)
    frames = []
    for tenant in members:
        for _ in range(6):
            frames.append((frame_for(tenant, generator, random_size(generator, 0.1)), f"{tenant.module}:probe"))
    generator.shuffle(frames)
    return frames


async def read_counters(env: NicEnv, modules) -> dict:
    return {module: [await env.read_counter(module, index) for index in range(c.N_COUNTERS)] for module in modules}


@cocotb.test()
async def reserved_port_frames(dut):
    """Data frames carrying the reserved port on several modules and the operator module change no table."""
    env = await IsolationEnv.create(dut)
    env.log_frames = False
    await env.start()
    await env.load_image(TENANT_IMAGE)
    reserved = ImageBuilder()
    reserved.reserved_port(RESERVED_PORT)
    await env.configure(reserved)
    await env.post_all_credits()
    members = placed_tenants()
    attacked = ATTACKED_MODULES
    stateless = [tenant for tenant in members if tenant.kind not in STATEFUL_KINDS]
    generator = random.Random(12)
    probes = probe_frames(stateless, 13)

    # Tables before
    await offer_list(env, probes)
    await env.drain()
    first = len(env.tx_seen)
    before = await read_counters(env, attacked)
    syncs = await env.read(c.REG_SYNC_COUNT)

    # Reserved-port frames, each carrying records that would remap and disable its module
    sent = {module: 0 for module in attacked}
    attack = []
    for module in attacked:
        for frame in reserved_frames(members[module], generator):
            attack.append((frame, f"{module}:reserved"))
            sent[module] += 1
    generator.shuffle(attack)
    await offer_list(env, attack)
    await env.drain()
    assert len(env.tx_seen) == first, f"{len(env.tx_seen) - first} reserved-port frames left the block"
    during = await read_counters(env, attacked)
    for module in attacked:
        delta = [seen - old for seen, old in zip(during[module], before[module])]
        expected = [0] * c.N_COUNTERS
        expected[c.COUNTER_RX_PACKETS] = sent[module]
        expected[c.COUNTER_RX_BYTES] = sum(len(frame) for frame, note in attack if note == f"{module}:reserved")
        expected[3 + c.DROP_RESERVED_PORT] = sent[module]
        dut._log.info("module %d: %d reserved-port frames, counter changes %s", module, sent[module], delta)
        assert delta == expected, f"module {module}: counters moved by {delta}, expected {expected}"

    # The records inside them were never decoded
    assert await env.read(c.REG_SYNC_COUNT) == syncs, "a sync record inside a data frame was counted"
    assert await env.read(c.REG_MGMT_ERROR_COUNT) == 0
    for register in (c.REG_DROP_MODE_LO, c.REG_DROP_MODE_HI, c.REG_ACTIVE_BANK_LO, c.REG_ACTIVE_BANK_HI):
        assert await env.read(register) == 0, f"register {register:#06x} changed"
    for register in (c.REG_COMMIT_PENDING_LO, c.REG_COMMIT_PENDING_HI, c.REG_COMMIT_DONE_LO, c.REG_COMMIT_DONE_HI):
        assert await env.read(register) == 0, f"register {register:#06x} changed"

    # Tables after: the same probes give the same packets and the same counts
    await offer_list(env, probes)
    await env.drain()
    after = await read_counters(env, attacked)
    old_outputs, new_outputs = env.outputs(0, first), env.outputs(first)
    assert new_outputs == old_outputs, "the probes leave with other bytes after the reserved-port frames"
    for module in attacked:
        if members[module].kind in STATEFUL_KINDS:
            continue
        first_pass = before[module]
        second_pass = [seen - old for seen, old in zip(after[module], during[module])]
        assert second_pass == first_pass, f"module {module}: probe counters {second_pass}, first time {first_pass}"
    dut._log.info(
        "%d probe packets identical before and after %d reserved-port frames", first, len(attack)
    )

    # The port only where it is the outer UDP destination, and not once disabled
    tenant = members[7]
    decap = next(member for member in members if member.kind == "decap")
    inner = (
        Ether(dst="02:00:00:00:01:02", src="02:00:00:00:01:01")
        / IP(src="10.16.3.7", dst="10.16.3.9")
        / UDP(sport=1234, dport=RESERVED_PORT)
    )
    near_misses = [
        (
            bytes(
                Ether(dst="02:00:00:00:00:ff", src="02:00:00:00:00:fe")
                / Dot1Q(vlan=tenant.vlan)
                / IP(src="10.9.9.9", dst="10.8.8.8")
                / UDP(sport=RESERVED_PORT, dport=80)
            ),
            f"{tenant.module}:source",
        ),
        (
            bytes(
                Ether(dst="02:00:00:00:00:aa", src="02:00:00:00:00:bb")
                / IP(src="192.168.1.1", dst="192.168.1.2")
                / UDP(sport=50000, dport=4789, chksum=0)
                / VXLAN(vni=decap.vnis[0], flags=0x08)
                / inner
            ),
            f"{decap.module}:inner",
        ),
    ]
    for frame, note in near_misses:
        await env.send(frame.ljust(60, b"\0"), note=note)
    disable = ImageBuilder()
    disable.reserved_port(RESERVED_PORT, enable=False)
    await env.configure(disable)
    await env.send(reserved_frames(members[5], generator)[1], note="5:disabled")
    await env.finish()
    for frame in env.rx_done[-3:]:
        assert frame.outcome.reason != c.DROP_RESERVED_PORT, f"frame '{frame.note}' dropped as reserved port"


# Double-bit error in one action entry
def entry_location(frame: bytes, stage: int):
    """Action row that a frame hits in a stage, and the row's contents, from the model."""
    scratch = BlockModel(instant_egress=True)
    scratch.load_image(TENANT_IMAGE)
    outcome = scratch.receive(frame)
    hit = next(entry[1] for entry in outcome.trace if entry[0] == f"stage {stage}")
    words = hit.split()
    if words[0] == "exact":
        row = int(words[2]) * 4096 + int(words[4]) * 4 + int(words[6])
    elif words[0] == "stash":
        row = c.ACTION_STASH_FIRST + int(words[1])
    else:
        raise AssertionError(f"frame does not hit an exact entry in stage {stage}: {hit}")
    return row, scratch.config.stages[stage].action[row]


def ecc_stimulus(members, mac: int, count: int):
    generator = random.Random(14)
    target = members[ECC_MODULE]
    others = [tenant for tenant in members if tenant.module != ECC_MODULE]
    frames = []
    for _ in range(count):
        roll = generator.random()
        size = random_size(generator, 0.05)
        if roll < 0.08:
            frame = bytearray(frame_for(target, generator, size))
            frame[0:6] = mac.to_bytes(6, "big")
            frames.append((bytes(frame), f"{ECC_MODULE}:entry"))
        elif roll < 0.16:
            frame = bytearray(frame_for(target, generator, size, hit=generator.random() < 0.7))
            if frame[0:6] == mac.to_bytes(6, "big"):
                frame[0:6] = target.macs[1].to_bytes(6, "big")
            frames.append((bytes(frame), f"{ECC_MODULE}:other"))
        else:
            tenant = generator.choice(others)
            frames.append((frame_for(tenant, generator, size, hit=generator.random() < 0.9), f"{tenant.module}:other"))
    return frames


@cocotb.test()
async def action_entry_double_bit_error(dut):
    """A double-bit error in one action row drops only the packets that hit it and flags only its module.

    The same stimulus runs twice in one test, before and after the injection,
    and every other module's packets must be the same bytes in the same order.
    """
    env = await IsolationEnv.create(dut)
    await env.start()
    await env.load_image(TENANT_IMAGE)
    await env.post_all_credits()
    members = placed_tenants({ECC_MODULE: "l2"})
    target = members[ECC_MODULE]
    stage = target.stage
    mac = target.macs[0]
    probe = bytearray(frame_for(target, random.Random(0), 60))
    probe[0:6] = mac.to_bytes(6, "big")
    row, contents = entry_location(bytes(probe), stage)
    dut._log.info("module %d, MAC %s: action row %d of stage %d", ECC_MODULE, mac_text(mac), row, stage)
    stimulus = ecc_stimulus(members, mac, 1200)
    entry_frames = sum(note == f"{ECC_MODULE}:entry" for _, note in stimulus)

    # First run, no error
    await offer_list(env, stimulus)
    await env.drain()
    first_frames, first_packets = len(env.rx_done), len(env.tx_seen)
    assert await env.read(c.REG_ECC_DOUBLE_LO) == 0 and await env.read(c.REG_ECC_DOUBLE_HI) == 0
    assert not await env.read(c.REG_IRQ_STATUS) & c.IRQ_ECC_DOUBLE

    # Rewrite the action row with two check bits flipped
    await env.write(c.REG_IRQ_ENABLE, c.IRQ_ECC_DOUBLE)
    await env.write(c.REG_ERR_INJECT, c.RES_ACTION | stage << 8 | c.ERR_INJECT_DOUBLE | c.ERR_INJECT_ARM)
    env.model.arm_injection(c.RES_ACTION, stage, double=True)
    injected = ImageBuilder()
    injected.write(c.RES_ACTION, contents, stage=stage, index=row)
    await env.configure(injected)
    assert not await env.read(c.REG_ERR_INJECT) & c.ERR_INJECT_ARM, "ERR_INJECT still armed after the write"
    assert not dut.irq.value, "interrupt raised before any packet read the row"

    # Second run, the same frames at the same times
    await offer_list(env, stimulus)
    await env.finish()
    env.report_outcomes()

    # Only the packets that hit the entry are dropped, and nothing else changes
    first, second = env.outputs(0, first_packets), env.outputs(first_packets)
    delivered = [frame for frame in env.rx_done[:first_frames] if frame.outcome.module == ECC_MODULE and not frame.outcome.dropped]
    expected_target = [
        data for data, frame in zip(first.get(ECC_MODULE, []), delivered) if frame.note != f"{ECC_MODULE}:entry"
    ]
    assert len(first.get(ECC_MODULE, [])) == len(delivered)
    assert second.get(ECC_MODULE, []) == expected_target, f"module {ECC_MODULE} lost other packets than the entry's"
    stateless = {tenant.module for tenant in members if tenant.kind not in STATEFUL_KINDS}
    changed = [module for module in stateless - {ECC_MODULE} if first.get(module) != second.get(module)]
    assert not changed, f"modules {sorted(changed)} sent other packets after the injection"

    # Stateful modules change their words in the first run, so compare them with a model run without the error
    reference = BlockModel(instant_egress=True)
    reference.load_image(TENANT_IMAGE)
    predicted = {}
    for position, frame in enumerate(env.rx_done):
        outcome = reference.receive(frame.data, frame.mac_error, beats=frame.beats, cut=frame.cut)
        if position >= first_frames and outcome.packet is not None:
            predicted.setdefault(outcome.module, []).append(outcome.packet)
    differing = [module for module in set(predicted) | set(second) if module != ECC_MODULE and predicted.get(module) != second.get(module)]
    assert not differing, f"modules {sorted(differing)} differ from a run without the injection"
    dut._log.info(
        "second run: %d packets of %d other modules equal to a run without the error, %d stateless modules equal to "
        "the first run, module %d lost its %d entry hits only",
        sum(len(packets) for module, packets in second.items() if module != ECC_MODULE),
        len([module for module in second if module != ECC_MODULE]),
        len(stateless - {ECC_MODULE}),
        ECC_MODULE,
        entry_frames,
    )
    dropped = await env.read_counter(ECC_MODULE, 3 + c.DROP_ECC)
    assert dropped == entry_frames, f"{dropped} ECC drops counted, {entry_frames} frames hit the entry"

    # Flags, log and interrupt of that module only
    ecc_low, ecc_high = await env.read(c.REG_ECC_DOUBLE_LO), await env.read(c.REG_ECC_DOUBLE_HI)
    log = await env.read(c.REG_ECC_LOG)
    expected_log = 1 << 31 | 1 << 30 | ECC_MODULE << 24 | (0x40 + 8 * stage + 5) << 16 | row
    dut._log.info("ECC_DOUBLE %#x %#x, ECC_LOG %#x (expected %#x), model log %s", ecc_high, ecc_low, log, expected_log, env.model.ecc_log)
    assert (ecc_low, ecc_high) == (1 << ECC_MODULE, 0), "other modules flagged with a double-bit error"
    assert log == expected_log, f"ECC_LOG {log:#x}, expected {expected_log:#x}"
    assert env.model.ecc_log == (0x40 + 8 * stage + 5, row, ECC_MODULE)
    assert await env.read(c.REG_IRQ_STATUS) & c.IRQ_ECC_DOUBLE
    assert dut.irq.value, "o_irq low with the double-bit cause enabled"
    assert await env.read(c.REG_ECC_CORRECTED) == 0

    # Clearing the flags drops the interrupt
    await env.write(c.REG_ECC_DOUBLE_LO, 1 << ECC_MODULE)
    await env.write(c.REG_IRQ_STATUS, c.IRQ_ECC_DOUBLE)
    await ClockCycles(dut.clk, 4)
    assert await env.read(c.REG_ECC_DOUBLE_LO) == 0
    assert not dut.irq.value, "o_irq still high after the cause was cleared"


# Double-bit errors in the parse program and a stateful word
PARSER_ECC_MODULE = 2
PARSER_ECC_ROWS = ((c.RES_PARSE_TRANS, 20), (c.RES_PARSE_STATE, 7))
STATEFUL_ECC_MODULE = 17
STATEFUL_ECC_INDEX = 2
ECC_PHASE_FRAMES = 300
ECC_TARGET_SHARE = 0.16


def ecc_phase_stimulus(members, module: int, generator: random.Random, choose_target=None):
    """Frames of every module at 200 Gb/s, about a sixth of them from one module."""
    target = members[module]
    frames = []
    for _ in range(ECC_PHASE_FRAMES):
        if generator.random() < ECC_TARGET_SHARE:
            tenant = target
        else:
            tenant = generator.choice(members)
        if tenant is target and choose_target is not None:
            frames.append(choose_target())
            continue
        size = random_size(generator, 0.05)
        frames.append((frame_for(tenant, generator, size, hit=generator.random() < 0.9), f"{tenant.module}:ecc"))
    return frames


async def ecc_phase(env: NicEnv, stimulus, module: int, name: str, ports: PortSet | None = None):
    """Offer the frames over the ports and let the pipeline drain. Returns the module's frames and its ECC drops."""
    first = len(env.rx_done)
    await (ports or PortSet()).offer_list(env, stimulus)
    await ClockCycles(env.dut.clk, QUIET_CYCLES)
    frames = [frame for frame in env.rx_done[first:] if frame.outcome.module == module]
    dropped = sum(frame.outcome.reason == c.DROP_ECC for frame in frames)
    env.log.info("%s: %d frames of module %d, %d dropped as ECC", name, len(frames), module, dropped)
    return frames, dropped


async def inject_double(env: NicEnv, builder: ImageBuilder):
    """Send the single write of builder with two check bits flipped."""
    record = builder.records[-1]
    await env.write(c.REG_ERR_INJECT, record.resource | record.stage << 8 | c.ERR_INJECT_DOUBLE | c.ERR_INJECT_ARM)
    env.model.arm_injection(record.resource, record.stage, double=True)
    await env.configure(builder)
    assert not await env.read(c.REG_ERR_INJECT) & c.ERR_INJECT_ARM, "ERR_INJECT still armed after the write"


def ecc_log_value(log) -> int:
    """ECC_LOG as doc/registers.rst lays it out, from the model's (RAM, row, module)."""
    ram, row, module = log
    value = 1 << 31 | ram << 16 | row
    if module is not None:
        value |= 1 << 30 | module << 24
    return value


async def check_ecc_log(env: NicEnv, expected, module: int):
    """ECC_LOG against the model, the model against the row rule, and the flag of one module."""
    log = await env.read(c.REG_ECC_LOG)
    env.log.info("ECC_LOG %#x, model %s, expected %#x", log, env.model.ecc_log, ecc_log_value(expected))
    assert env.model.ecc_log == expected, f"model log {env.model.ecc_log}, the specification gives {expected}"
    assert log == ecc_log_value(env.model.ecc_log), f"ECC_LOG {log:#x}, expected {ecc_log_value(expected):#x}"
    flags = await env.read(c.REG_ECC_DOUBLE_LO) | await env.read(c.REG_ECC_DOUBLE_HI) << 32
    assert flags == 1 << module, f"ECC_DOUBLE {flags:#x}, expected module {module} alone"
    assert await env.read(c.REG_IRQ_STATUS) & c.IRQ_ECC_DOUBLE and env.dut.irq.value


async def clear_ecc_flags(env: NicEnv, module: int) -> int:
    """Clear the module's flag and the interrupt cause, and return ECC_LOG."""
    await env.write(c.REG_ECC_DOUBLE_LO, 1 << module)
    await env.write(c.REG_IRQ_STATUS, c.IRQ_ECC_DOUBLE)
    return await env.read(c.REG_ECC_LOG)


@cocotb.test()
async def parser_double_bit_error(dut):
    """Double-bit errors in a transition row and then a state row of one module's parse program.

    Every packet reads the whole program of its module and bank, so each
    packet of the module is dropped, and ECC_LOG names the state row once
    both rows are in error.
    """
    await parser_double_bit_sequence(await IsolationEnv.create(dut), PortSet())


async def parser_double_bit_sequence(env: NicEnv, ports: PortSet):
    """Two parse program rows of one module in error in turn, then rewritten, with traffic over the ports."""
    await env.start()
    await ports.load_image(env, TENANT_IMAGE)
    await ports.post_credits(env)
    members = placed_tenants({PARSER_ECC_MODULE: "router"})
    config = env.model.config
    bank = config.active_bank[PARSER_ECC_MODULE]
    generator = random.Random(16)
    await env.write(c.REG_IRQ_ENABLE, c.IRQ_ECC_DOUBLE)

    def program_row(resource: int, index: int) -> ImageBuilder:
        table = config.parse_state if resource == c.RES_PARSE_STATE else config.parse_trans
        builder = ImageBuilder()
        row = table.get((PARSER_ECC_MODULE, bank, index), 0)
        builder.write(resource, row, module=PARSER_ECC_MODULE, bank=bank, index=index)
        return builder

    # Clean run
    stimulus = ecc_phase_stimulus(members, PARSER_ECC_MODULE, generator)
    frames, dropped = await ecc_phase(env, stimulus, PARSER_ECC_MODULE, "clean run", ports)
    assert frames and dropped == 0
    assert await env.read(c.REG_ECC_LOG) == 0, "ECC_LOG valid before any error"
    assert not await env.read(c.REG_IRQ_STATUS) & c.IRQ_ECC_DOUBLE

    # Each row rewritten with two check bits flipped, then a run
    for resource, index in PARSER_ECC_ROWS:
        await inject_double(env, program_row(resource, index))
        stimulus = ecc_phase_stimulus(members, PARSER_ECC_MODULE, generator)
        frames, dropped = await ecc_phase(env, stimulus, PARSER_ECC_MODULE, f"row {index} of RAM {resource:#x} in error", ports)
        assert dropped and not any(frame.outcome.reason is None for frame in frames)
        expected = (resource, index * 128 + PARSER_ECC_MODULE * 2 + bank, PARSER_ECC_MODULE)
        await check_ecc_log(env, expected, PARSER_ECC_MODULE)

    # Clean rows and cleared flags, then the module's packets pass again
    logged = await clear_ecc_flags(env, PARSER_ECC_MODULE)
    for resource, index in PARSER_ECC_ROWS:
        await env.configure(program_row(resource, index))
    stimulus = ecc_phase_stimulus(members, PARSER_ECC_MODULE, generator)
    frames, dropped = await ecc_phase(env, stimulus, PARSER_ECC_MODULE, "rows rewritten", ports)
    assert frames and dropped == 0
    assert await env.read(c.REG_ECC_DOUBLE_LO) == 0 and not env.dut.irq.value
    assert await env.read(c.REG_ECC_LOG) == logged, "ECC_LOG changed without a new error"
    assert await env.read(c.REG_ECC_CORRECTED) == 0
    await env.finish()
    env.report_outcomes()


@cocotb.test()
async def stateful_word_double_bit_error(dut):
    """A double-bit error in one word of a flow counter's packet array, among the other modules' traffic.

    Only the packets whose command runs ALU 0 on that word are dropped. The
    byte-only command runs ALU 1 alone and still counts.
    """
    await stateful_double_bit_sequence(await IsolationEnv.create(dut), PortSet())


async def stateful_double_bit_sequence(env: NicEnv, ports: PortSet):
    """One stateful word in error and then rewritten, with traffic over the ports."""
    await env.start()
    await ports.load_image(env, TENANT_IMAGE)
    await ports.post_credits(env)
    members = placed_tenants({STATEFUL_ECC_MODULE: "counter"})
    counter = members[STATEFUL_ECC_MODULE]
    stage = counter.stage
    address = counter.program.address(0, STATEFUL_ECC_INDEX)
    memory = env.model.config.stages[stage].stateful[0]
    generator = random.Random(17)
    await env.write(c.REG_IRQ_ENABLE, c.IRQ_ECC_DOUBLE)

    def counter_frame():
        command = generator.choice((COUNT, COUNT_READ, COUNT_BYTES_ONLY, COUNT_RETURN_OLD))
        index = generator.choice((STATEFUL_ECC_INDEX, STATEFUL_ECC_INDEX, 0, 5))
        frame = stats_frame(counter.vlan, command, index, generator.getrandbits(16), generator.choice((60, 100, 300)))
        return frame, f"{STATEFUL_ECC_MODULE}:command {command} index {index}"

    def word_write() -> ImageBuilder:
        builder = ImageBuilder()
        builder.stateful_word(stage, 0, address, memory.get(address, 0), module=STATEFUL_ECC_MODULE)
        return builder

    def stimulus():
        return ecc_phase_stimulus(members, STATEFUL_ECC_MODULE, generator, counter_frame)

    # Clean run, then the word in error
    frames, dropped = await ecc_phase(env, stimulus(), STATEFUL_ECC_MODULE, "clean run", ports)
    assert frames and dropped == 0
    await inject_double(env, word_write())
    frames, dropped = await ecc_phase(env, stimulus(), STATEFUL_ECC_MODULE, f"word {address} of array 0 in error", ports)
    passed = [frame for frame in frames if frame.note.endswith(f"command {COUNT_BYTES_ONLY} index {STATEFUL_ECC_INDEX}")]
    assert dropped and passed and not any(frame.outcome.dropped for frame in passed)
    expected = (0x40 + 8 * stage + 7, address, STATEFUL_ECC_MODULE)
    await check_ecc_log(env, expected, STATEFUL_ECC_MODULE)

    # A clean write of the same value, then every command counts again
    logged = await clear_ecc_flags(env, STATEFUL_ECC_MODULE)
    await env.configure(word_write())
    frames, dropped = await ecc_phase(env, stimulus(), STATEFUL_ECC_MODULE, "word rewritten", ports)
    assert frames and dropped == 0
    assert await env.read(c.REG_ECC_DOUBLE_LO) == 0 and not env.dut.irq.value
    assert await env.read(c.REG_ECC_LOG) == logged, "ECC_LOG changed without a new error"
    await env.finish()
    env.report_outcomes()


# A word of stateful array 1 in error, at the full and the reduced sizes
ARRAY_ECC_MODULE = 1
ARRAY_ECC_INDEX = 5
ARRAY_ECC_FRAMES = 40
# Stats command that runs both stateful ALUs of stage 0
BOTH_ARRAYS_COMMAND = 1


@cocotb.test()
async def stateful_array_1_ecc_row(dut):
    """A double-bit error in a word of stateful array 1 names row 32768 plus the address in ECC_LOG, at every size.

    The row is alu * 2^15 + address also under MNS_LAYOUT_SMALL, where the
    array holds 1,024 words, doc/stage.rst "RAM numbers".
    """
    env = await IsolationEnv.create(dut)
    await env.start()
    chain = StatefulChain(ARRAY_ECC_MODULE)
    builder = ImageBuilder()
    builder.vlan_map(100 + ARRAY_ECC_MODULE, ARRAY_ECC_MODULE)
    builder.module_enable(ARRAY_ECC_MODULE)
    build_image([chain], builder)
    await env.configure(builder)
    await env.post_all_credits(modules=[ARRAY_ECC_MODULE])
    await env.write(c.REG_IRQ_ENABLE, c.IRQ_ECC_DOUBLE)
    address = chain.partitions[0].stateful_offset[1] + ARRAY_ECC_INDEX
    memory = env.model.config.stages[0].stateful[1]
    generator = random.Random(18)

    def stimulus():
        frames = []
        for _ in range(ARRAY_ECC_FRAMES):
            index = generator.choice((ARRAY_ECC_INDEX, ARRAY_ECC_INDEX, 0))
            frame = stats_frame(100 + ARRAY_ECC_MODULE, BOTH_ARRAYS_COMMAND, index, generator.getrandbits(16), generator.choice((60, 100, 300)))
            frames.append((frame, f"{ARRAY_ECC_MODULE}:index {index}"))
        return frames

    def word_write() -> ImageBuilder:
        words = ImageBuilder()
        words.stateful_word(0, 1, address, memory.get(address, 0), module=ARRAY_ECC_MODULE)
        return words

    # Clean run, then the word of array 1 in error
    frames, dropped = await ecc_phase(env, stimulus(), ARRAY_ECC_MODULE, "clean run")
    assert frames and dropped == 0
    await inject_double(env, word_write())
    frames, dropped = await ecc_phase(env, stimulus(), ARRAY_ECC_MODULE, f"word {address} of array 1 in error")
    on_word = [frame for frame in frames if frame.note.endswith(f"index {ARRAY_ECC_INDEX}")]
    assert dropped == len(on_word) and dropped, f"{dropped} ECC drops, {len(on_word)} frames on the word"
    await check_ecc_log(env, (0x40 + 7, 32768 + address, ARRAY_ECC_MODULE), ARRAY_ECC_MODULE)

    # A clean write of the same value ends the drops
    await clear_ecc_flags(env, ARRAY_ECC_MODULE)
    await env.configure(word_write())
    frames, dropped = await ecc_phase(env, stimulus(), ARRAY_ECC_MODULE, "word rewritten")
    assert frames and dropped == 0
    await env.finish([ARRAY_ECC_MODULE])
    env.report_outcomes()


# A VLAN map row with a double-bit error, at the full and the reduced sizes
ECC_VID = 342
VID_MODULE = 1
VID_FRAMES = 5
VID_SIZES = (60, 64, 100, 128, 129, 150, 200)
VID_BACKGROUND = 200
UNMAPPED_VNI = 0xFEDCB


def vid_frame(generator: random.Random, size: int, tunnel: bool = False) -> bytes:
    """A frame tagged with ECC_VID, plain UDP or VXLAN with a VNI that no entry holds."""
    inner = UDP(sport=generator.randrange(1024, 65535), dport=80)
    if tunnel:
        inner = UDP(sport=generator.randrange(49152, 65535), dport=4789, chksum=0) / VXLAN(vni=UNMAPPED_VNI, flags=0x08)
    packet = Ether(src="02:00:00:00:00:fe", dst="02:00:00:00:00:fd") / Dot1Q(vlan=ECC_VID) / IP(src="10.9.9.9", dst="10.8.8.8") / inner
    data = bytes(packet)
    return data + generator.randbytes(max(0, size - len(data)))


def vid_stimulus(members, generator: random.Random) -> list:
    """Other modules' traffic with VID_FRAMES frames tagged with ECC_VID spread through it."""
    frames = []
    for _ in range(VID_BACKGROUND):
        tenant = generator.choice(members)
        size = random_size(generator, 0.0 if c.LAYOUT_SMALL else 0.05)
        frames.append((frame_for(tenant, generator, size, hit=generator.random() < 0.9), f"{tenant.module}:other"))
    for index, position in enumerate(sorted(generator.sample(range(10, VID_BACKGROUND - 10), VID_FRAMES))):
        frame = vid_frame(generator, generator.choice(VID_SIZES), tunnel=index == VID_FRAMES - 1)
        frames.insert(position + index, (frame, f"{c.OPERATOR_MODULE}:vid"))
    return frames


async def check_conservation(env: NicEnv):
    """Received packets equal transmitted plus dropped packets on every module."""
    for module in range(c.N_MODULES):
        counts = [await env.read_counter(module, index) for index in range(c.N_ALL_COUNTERS)]
        dropped = sum(counts[3 + reason] for reason in range(1, c.N_DROP_REASONS + 1))
        dropped += sum(counts[index] for index in c.EGRESS_DROP_COUNTER.values())
        if counts[c.COUNTER_RX_PACKETS] != counts[c.COUNTER_TX_PACKETS] + dropped:
            env.error(
                f"module {module}: {counts[c.COUNTER_RX_PACKETS]} received, {counts[c.COUNTER_TX_PACKETS]} transmitted, "
                f"{dropped} dropped"
            )


async def vlan_map_double_bit_sequence(env: NicEnv, ports: PortSet):
    """One VLAN map row written with a double-bit error, then its frames among the other modules' traffic over the ports."""
    await env.start()
    await ports.load_image(env, TENANT_IMAGE)
    await ports.post_credits(env)
    members = placed_tenants()
    generator = random.Random(19)
    await env.write(c.REG_IRQ_ENABLE, c.IRQ_ECC_DOUBLE)

    # Map the VID to a tenant with two check bits flipped
    row = ImageBuilder()
    row.vlan_map(ECC_VID, VID_MODULE)
    await inject_double(env, row)
    assert await env.read(c.REG_ECC_LOG) == 0, "ECC_LOG valid before any frame read the row"

    # Frames of the VID among the others, each dropped as ECC against the operator module
    await ports.offer_list(env, vid_stimulus(members, generator))
    await env.drain()
    env.report_outcomes()
    tagged = [frame for frame in env.rx_done if frame.note.endswith(":vid")]
    env.log.info("%d frames tagged with VID %d, outcomes %s", len(tagged), ECC_VID, [(frame.outcome.module, frame.outcome.reason) for frame in tagged])
    assert len(tagged) == VID_FRAMES
    assert all((frame.outcome.module, frame.outcome.reason) == (c.OPERATOR_MODULE, c.DROP_ECC) for frame in tagged), "the model does not drop every frame of the VID as ECC against the operator module"
    predicted = env.model.counters[c.OPERATOR_MODULE][3 + c.DROP_ECC]
    assert predicted == VID_FRAMES, f"the model counts {predicted} ECC drops against module {c.OPERATOR_MODULE}"

    # The drop counter, the log and the flags
    counts = [await env.read_counter(c.OPERATOR_MODULE, index) for index in range(c.N_ALL_COUNTERS)]
    log = await env.read(c.REG_ECC_LOG)
    env.log.info("module %d counters %s, model %s", c.OPERATOR_MODULE, counts, env.model.counters[c.OPERATOR_MODULE])
    env.log.info("ECC_LOG %#x, model %s", log, env.model.ecc_log)
    counted = counts[3 + c.DROP_ECC]
    assert counted == VID_FRAMES, f"counter {3 + c.DROP_ECC} of module {c.OPERATOR_MODULE} reads {counted}, {VID_FRAMES} frames of VID {ECC_VID} dropped"
    expected_log = (c.RES_VLAN_MAP, ECC_VID, None)
    assert env.model.ecc_log == expected_log, f"model log {env.model.ecc_log}, the specification gives {expected_log}"
    assert log == ecc_log_value(expected_log), f"ECC_LOG {log:#x}, expected {ecc_log_value(expected_log):#x}"
    flags = await env.read(c.REG_ECC_DOUBLE_LO) | await env.read(c.REG_ECC_DOUBLE_HI) << 32
    assert flags == 0, f"ECC_DOUBLE {flags:#x}, a VLAN map report names no module"
    assert await env.read(c.REG_IRQ_STATUS) & c.IRQ_ECC_DOUBLE, "no double-bit interrupt cause"

    # Every packet leaves or is counted with its reason, on every module
    await check_conservation(env)
    await env.check_counters()
    await env.audit_cells()
    env.assert_clean()


@cocotb.test()
async def vlan_map_double_bit_error(dut):
    """Frames whose VID reads a VLAN map row with a double-bit error are counted as ECC drops of the operator module."""
    await vlan_map_double_bit_sequence(await IsolationEnv.create(dut), PortSet())


# Policers with every other module at line rate
PACKET_RATE = 983
PACKET_BURST = 4
BYTE_RATE = 12 << 16
BYTE_BURST = 3000
POLICED_BYTES_SIZE = 1000
OTHER_SIZES = (60, 64, 100, 128, 129, 200, 256)
POLICER_PERIODS = 300


@cocotb.test()
async def policers_at_line_rate(dut):
    """Packet and byte buckets of two modules below their load, the others at line rate and untouched.

    Each policed module sends one frame of a fixed size every ten frames.
    Its longest gap adds less than one frame's cost to its bucket, so the
    bucket never reaches its burst size once traffic runs, and the admitted
    cost over the checks from t0 to t1 lies between R * (t1 - t0 + 1) and
    that plus the burst.
    """
    env = await IsolationEnv.create(dut)
    await env.start()
    await env.load_image(pass_through_image(IMAGE_DIR / "pass_through.img"))
    policers = ImageBuilder()
    policers.policer(POLICED_PACKETS, packet_rate=PACKET_RATE, packet_burst=PACKET_BURST, byte_rate=100 << 16, byte_burst=20000)
    policers.policer(POLICED_BYTES, packet_rate=1 << 15, packet_burst=64, byte_rate=BYTE_RATE, byte_burst=BYTE_BURST)
    await env.configure(policers)
    await env.post_all_credits()
    generator = random.Random(15)
    others = [module for module in range(c.N_MODULES) if module not in (POLICED_PACKETS, POLICED_BYTES)]

    def tagged(module, size):
        packet = Ether(src="02:00:00:00:00:fe", dst="02:00:00:00:00:fd")
        if module < c.N_TENANTS:
            packet = packet / Dot1Q(vlan=100 + module)
        packet = packet / IP(src="10.9.9.9", dst="10.8.8.8") / UDP(sport=generator.randrange(1024, 65535), dport=80)
        data = bytes(packet)
        return data + generator.randbytes(size - len(data))

    frames = []
    for period in range(POLICER_PERIODS):
        for slot in range(10):
            if slot == 0:
                frames.append((tagged(POLICED_PACKETS, 60), f"{POLICED_PACKETS}:policed"))
            elif slot == 5:
                frames.append((tagged(POLICED_BYTES, POLICED_BYTES_SIZE), f"{POLICED_BYTES}:policed"))
            else:
                module = generator.choice(others)
                frames.append((tagged(module, generator.choice(OTHER_SIZES)), f"{module}:other"))
    await offer_list(env, frames)
    await env.finish()
    env.report_outcomes()

    check_offered_rate(env)

    # Admitted cost of each policed module against the token-bucket bound
    outputs = env.outputs()
    for module, rate, burst, unit in (
        (POLICED_PACKETS, PACKET_RATE, PACKET_BURST, "packets"),
        (POLICED_BYTES, BYTE_RATE, BYTE_BURST, "bytes"),
    ):
        policed = env.frames_tagged("policed")
        policed = [frame for frame in policed if frame.note.startswith(f"{module}:")]
        checks = [frame.beats[-1] + c.SHORT_REQUEST_DELAY for frame in policed]
        span = checks[-1] - checks[0] + 1
        packets = outputs.get(module, [])
        admitted = len(packets) if unit == "packets" else sum(len(data) for data in packets)
        offered_cost = len(policed) if unit == "packets" else sum(len(frame.data) for frame in policed)
        low = rate * span / 65536
        high = low + burst
        dut._log.info(
            "module %d: offered %s, admitted %s, bucket rate %s, bound %.1f to %.1f %s, admitted %d",
            module,
            rate_text(offered_cost, span, unit),
            rate_text(admitted, span, unit),
            rate_text(rate / 65536 * span, span, unit),
            low,
            high,
            unit,
            admitted,
        )
        assert offered_cost > high, f"module {module} was not offered more than its bucket allows"
        assert low <= admitted <= high, f"module {module} admitted {admitted} {unit}, bound {low:.1f} to {high:.1f}"

    # No other module loses a packet
    for module in others:
        sent = sum(frame.note == f"{module}:other" for frame in env.rx_done)
        seen = len(outputs.get(module, []))
        assert seen == sent, f"module {module}: {sent} frames sent, {seen} delivered"
    dut._log.info("%d frames of %d other modules all delivered", sum(len(outputs.get(m, [])) for m in others), len(others))


# Byte bucket on jumbo frames, with every other module at line rate
JUMBO_POLICED = 9
JUMBO_RATE = 20 << 16
JUMBO_BURST = 2 * 9216
JUMBO_SIZES = (7000, c.MAX_STREAM_BYTES)
JUMBO_PERIODS = 40
JUMBO_FILLER_CYCLES = 150
JUMBO_FILLER_SIZES = (60, 129, 256, 600, 1496)


@cocotb.test()
async def jumbo_bit_rate_policer(dut):
    """A byte bucket below the load of one module's jumbo frames, the other modules filling the stream at 200 Gb/s.

    The policed module sends only frames of 7,000 to 9,212 bytes, one in
    each period, and the checks of two of them are close enough that the
    bucket never reaches its burst size once traffic runs. Its first check
    sees a full bucket, so the bytes admitted over the checks from t0 to t1
    lie between R * (t1 - t0) and that plus the burst. A bucket charged with
    the 256 bytes of the header window would admit nearly every frame.
    """
    env = await IsolationEnv.create(dut)
    await env.start()
    await env.load_image(pass_through_image(IMAGE_DIR / "pass_through.img"))
    policers = ImageBuilder()
    policers.policer(JUMBO_POLICED, packet_rate=1 << 15, packet_burst=64, byte_rate=JUMBO_RATE, byte_burst=JUMBO_BURST)
    await env.configure(policers)
    await env.post_all_credits()
    generator = random.Random(16)
    others = [module for module in range(c.N_MODULES) if module != JUMBO_POLICED]

    # One jumbo frame of the policed module, then the other modules for a fixed time
    frames = []
    for period in range(JUMBO_PERIODS):
        size = generator.choice((JUMBO_SIZES[1], generator.randrange(JUMBO_SIZES[0], JUMBO_SIZES[1] + 1)))
        frames.append((tagged_frame(JUMBO_POLICED, size, generator), f"{JUMBO_POLICED}:policed"))
        filler = 0.0
        while filler < JUMBO_FILLER_CYCLES:
            module = generator.choice(others)
            size = generator.choice(JUMBO_FILLER_SIZES)
            frames.append((tagged_frame(module, size, generator), f"{module}:other"))
            filler += wire_cycles(size)
    dut._log.info("%d frames, %d of them jumbo frames of module %d", len(frames), JUMBO_PERIODS, JUMBO_POLICED)
    await offer_list(env, frames)
    await env.finish()
    env.report_outcomes()

    check_offered_rate(env)

    # The spacing that keeps the bucket below its burst, doc/ingress.rst "Policers"
    policed = env.frames_tagged("policed")
    checks = [frame.beats[-1] + c.SHORT_REQUEST_DELAY for frame in policed]
    costs = [len(frame.data) for frame in policed]
    longest_gap = max(later - earlier for earlier, later in zip(checks, checks[1:]))
    refill = JUMBO_RATE * (longest_gap + 1) / 65536
    assert refill <= min(costs) and max(costs) + refill <= JUMBO_BURST, (
        f"a gap of {longest_gap} cycles between checks lets the bucket reach its burst"
    )

    # Admitted bytes against the token-bucket bound
    delivered = env.outputs().get(JUMBO_POLICED, [])
    admitted = sum(len(data) for data in delivered)
    low = JUMBO_RATE * (checks[-1] - checks[0]) / 65536
    high = low + JUMBO_BURST
    dut._log.info(
        "module %d: offered %s, admitted %s in %d of %d frames, bucket %s, bound %.0f to %.0f bytes",
        JUMBO_POLICED,
        rate_text(sum(costs), checks[-1] - checks[0] + 1, "bytes"),
        rate_text(admitted, checks[-1] - checks[0] + 1, "bytes"),
        len(delivered),
        len(policed),
        rate_text(JUMBO_RATE / 65536, 1, "bytes"),
        low,
        high,
    )
    assert sum(costs) > high, f"module {JUMBO_POLICED} was not offered more than its bucket allows"
    assert low < admitted <= high, f"module {JUMBO_POLICED} admitted {admitted} bytes, bound {low:.0f} to {high:.0f}"

    # Both outcomes, each frame as the model predicted it, and the drop counter
    dropped = [frame for frame in policed if frame.outcome.reason == c.DROP_BPS_POLICER]
    assert len(dropped) + len(delivered) == len(policed), "a policed frame was lost for another reason"
    assert len(dropped) >= 5 and len(delivered) >= 5, f"{len(delivered)} passed and {len(dropped)} dropped"
    assert any(len(frame.data) == c.MAX_STREAM_BYTES for frame in dropped), "no 9,212-byte frame was policed"
    counted = await env.read_counter(JUMBO_POLICED, 3 + c.DROP_BPS_POLICER)
    assert counted == len(dropped), f"bit-rate policer counter {counted}, {len(dropped)} frames dropped"

    # No other module loses a packet
    outputs = env.outputs()
    for module in others:
        sent = sum(frame.note == f"{module}:other" for frame in env.rx_done)
        seen = len(outputs.get(module, []))
        assert seen == sent, f"module {module}: {sent} frames sent, {seen} delivered"
