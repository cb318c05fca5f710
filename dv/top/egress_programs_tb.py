"""NIC top-level tests of egress programs"""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.layers.vxlan import VXLAN

from dv.model import egress_programs as ep
from dv.model.image import ImageBuilder, imm, key_bits, source, vliw_row
from dv.model.mns_model import constants as c
from dv.model.mns_model import scrub
from dv.model.mns_model.egress_pass import DROPPED, PASSED, PROCESSED
from dv.model.programs import TCP as TCP_STATE
from dv.model.programs import IPV4, PassThrough, VxlanDecap, VxlanEncap, build_image, parse_graph, write_parse_graph
from dv.model.traffic import frame_for, pad, random_size, stats_fields, stats_frame, tenant_set
from dv.top.isolation_tb import ecc_log_value
from dv.top.port_set import PortSet
from dv.top.top_env import NicEnv, record_frame, split_records
from dv.top.top_tb import TENANT_IMAGE, TENANT_SEED

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {
    "full_reload_with_backlog": "the largest latency of the other modules differs by 2.9% between the runs with and without"
    " the reload (1,570 and 1,615 cycles), over the 1% of the check, while the bytes are equal and the means differ by"
    " 0.03%. The drain of the backlog starts in a different cycle in the two runs (README, known issues)",
}

# Modules of the egress program set
ECN_DELAY = 5
ECN_USAGE = 6
ACL = 7
PUSH = 9
POP = 10
BRIDGED = 11
COUNTER = 12
DISABLED = 14
INGRESS_ONLY = 20
PROGRAM_MODULES = (ECN_DELAY, ECN_USAGE, ACL, PUSH, POP, BRIDGED, COUNTER, DISABLED, INGRESS_ONLY)
ENABLED = (ECN_DELAY, ECN_USAGE, ACL, PUSH, POP, BRIDGED, COUNTER)
HELD = (ECN_DELAY, ECN_USAGE, COUNTER)

DENIED = "10.0.0.9"
ALLOWED = ("10.0.0.8", "10.0.0.10", "10.0.1.9")
# Marking thresholds: cycles in the queue (M3) and cells of the module (M4)
DELAY_THRESHOLD = 400
USAGE_THRESHOLD = 16
HOLD_CYCLES = 900
INGRESS_VNI = 0x4321
PUSH_REMOTE, PUSH_VNI = 0xC0A80105, 0x777
TUNNEL_MAC = 0x020000000077
TUNNELS = {TUNNEL_MAC: (0xC0A80009, 0xABCDE)}
BRIDGED_VALUE = 0x0A0B0C0D
BRIDGED_INGRESS_ENTRY = 60
COUNTER_OFFSET, COUNTER_WORDS = 100, 8
COUNTER_INITIAL = ((0, 3, 1000), (1, 3, 7))
STATS_OUTPUT_ENTRY = 56
# Type of service of a tagged frame's IPv4 header, whose low bits are ECN
TOS_BYTE = 19
SIZES = (60, 64, 128, 200, 255, 256, 257, 300, 700, 1000, 1500)
EGRESS_COUNTERS = range(c.N_COUNTERS, c.N_ALL_COUNTERS)
RELEASE_FRAMES = 500
WINDOW_SIZES = (257, 258, 300, 384, 511, 512, 513, 700, 1000, 1200, 1499, 1500)


class NicBuild:
    """What the shared sequences ask of the NIC build."""

    name = "NIC"
    env_class = NicEnv
    outputs = 1
    # Most cycles from o_enq_valid to the last beat of a 60-byte packet in idle egress, doc/egress_pipeline.rst "Packet timing"
    idle_last_beat = 75
    # A single queue of 60-byte packets leaves at one packet per cycle
    queue_rate = 1.0
    # The output whose transmit stream a test holds
    held_output = 0

    def __init__(self):
        self.ports = PortSet()

    def sink(self, env, output: int):
        return env.tx

    def sinks(self, env) -> list:
        return [env.tx]

    def sent_on(self, env, output: int) -> int:
        return env.tx_count

    def classify(self, builder: ImageBuilder, modules):
        builder.classify_modules(modules)

    def forward(self, module: int, stage: int):
        return PassThrough(module, stage)

    def output_of(self, module: int) -> int:
        return 0

    def stats_ingress(self, builder: ImageBuilder, module: int):
        build_image([PassThrough(module, 4)], builder)

    async def serve(self, env, modules, quanta=None):
        """Give the modules' queues the reset quantum, or the one in quanta, and every credit."""
        builder = ImageBuilder()
        for module in modules:
            builder.dwrr_quantum(module, (quanta or {}).get(module, c.QUANTUM_RESET))
        await env.configure(builder)
        await env.post_all_credits(modules=modules)

    async def hold(self, env, modules):
        """A zero quantum, which is never served, doc/egress.rst "Scheduling"."""
        builder = ImageBuilder()
        for module in modules:
            builder.dwrr_quantum(module, 0)
        await env.configure(builder)


async def start(build, dut, builder: ImageBuilder):
    env = await build.env_class.create(dut)
    await env.start()
    await env.configure(builder)
    assert not env.model.mgmt_errors, f"the model refused records of the image: {env.model.mgmt_errors}"
    return env


async def finish(env, modules=range(c.N_MODULES)):
    """Drain, all 27 counters of every module and the cell audit."""
    await env.drain()
    await env.check_counters(modules)
    await env.audit_cells()
    env.report_launches()
    env.assert_clean()


def egress_outcomes(env, module: int) -> list:
    return [frame.outcome for frame in env.rx_done if frame.outcome is not None and frame.outcome.module == module and frame.outcome.egress is not None]


def treatments(env, module: int) -> set:
    return {outcome.egress.treatment for outcome in egress_outcomes(env, module)}


# Frames of the program set
def tagged(module: int, size: int, generator: random.Random, destination: str = "10.1.0.2", dst_mac: str = "02:00:00:00:00:fd", tos: int = 0x28) -> bytes:
    packet = Ether(src="02:00:00:00:00:fe", dst=dst_mac) / Dot1Q(vlan=100 + module)
    transport = UDP(sport=generator.randrange(1024, 65535), dport=80) if generator.random() < 0.5 else TCP(sport=7, dport=8)
    return pad(packet / IP(src="10.1.0.1", dst=destination, tos=tos) / transport, size)


def vxlan_frame(size: int, generator: random.Random) -> bytes:
    """A VXLAN frame of INGRESS_VNI whose inner frame is size - 50 bytes."""
    inner = pad(Ether(dst="02:00:00:00:00:05") / IP(src="1.1.1.1", dst="2.2.2.2") / TCP(dport=generator.randrange(1, 1000)), max(60, size - 50))
    outer = Ether() / IP(src="9.9.9.9", dst="8.8.8.8") / UDP(sport=5555, dport=4789, chksum=0) / VXLAN(vni=INGRESS_VNI)
    return bytes(outer / inner)


def program_frame(module: int, generator: random.Random, size: int | None = None, phase: str = "") -> tuple:
    size = size or generator.choice(SIZES)
    if module == ACL:
        destination = DENIED if generator.random() < 0.3 else generator.choice(ALLOWED)
        return tagged(module, size, generator, destination), f"module {module} to {destination} {phase}"
    if module == PUSH:
        return vxlan_frame(size, generator), f"module {module} VXLAN {phase}"
    if module == POP:
        tunnel = generator.random() < 0.9
        mac = "02:00:00:00:00:77" if tunnel else "02:00:00:00:00:78"
        return tagged(module, min(size, 1400), generator, dst_mac=mac), f"module {module} {'tunnel' if tunnel else 'no tunnel'} {phase}"
    if module == COUNTER:
        command = generator.randrange(4)
        index = generator.randrange(4)
        return stats_frame(100 + module, command, index, generator.randrange(1, 1 << 20), size=generator.choice((60, 100))), f"module {module} word {index} {phase}"
    return tagged(module, size, generator), f"module {module} {phase}"


def program_image(build) -> ImageBuilder:
    """Every program of the set at once, with the disabled and ingress-only modules beside them."""
    builder = ImageBuilder()
    plain = [module for module in PROGRAM_MODULES if module not in (PUSH, COUNTER)]
    build.classify(builder, plain + [COUNTER])
    builder.vni_map(0, INGRESS_VNI, PUSH)
    builder.module_enable(PUSH)

    # Ingress programs
    forwarded = [build.forward(module, module % c.N_STAGES) for module in (ECN_DELAY, ECN_USAGE, ACL, DISABLED, INGRESS_ONLY)]
    build_image([*forwarded, VxlanDecap(PUSH, 1, [INGRESS_VNI]), VxlanEncap(POP, 0, TUNNELS)], builder)
    ep.bridged_source(builder, BRIDGED, BRIDGED_INGRESS_ENTRY, BRIDGED_VALUE)
    build.stats_ingress(builder, COUNTER)

    # Egress programs
    egress = builder.egress_view()
    ep.acl(egress, ACL, 0, DENIED)
    ep.ecn_mark(egress, ECN_DELAY, 5, "M3", DELAY_THRESHOLD)
    ep.ecn_mark(egress, ECN_USAGE, 6, "M4", USAGE_THRESHOLD)
    ep.vxlan_push(egress, PUSH, 9, PUSH_REMOTE, PUSH_VNI)
    ep.vxlan_pop(egress, POP, 10)
    ep.bridged_destination(egress, BRIDGED, 11)
    ep.stats_counter(egress, COUNTER, 12, COUNTER_OFFSET, COUNTER_WORDS, initial=COUNTER_INITIAL)
    ep.mark_all(egress, DISABLED, 14)
    for module in ENABLED:
        builder.egress_enable(module, 0)
    builder.egress_enable(DISABLED, 0, enable=False)
    return builder


def consecutive_launches(env, module: int) -> int:
    cycles = sorted(launch.cycle for launch in env.launches if launch.module == module)
    return sum(1 for first, second in zip(cycles, cycles[1:]) if second == first + 1)


async def egress_programs_sequence(build, dut):
    env = await start(build, dut, program_image(build))
    generator = random.Random(31)
    others = [module for module in PROGRAM_MODULES if module not in HELD]
    await build.serve(env, others)
    await build.hold(env, HELD)

    # Traffic of every module, with the marking and counter modules held
    def choose_mixed(phase):
        def choose(index):
            return program_frame(generator.choice(PROGRAM_MODULES), generator, phase=phase)

        return choose

    await build.ports.offer(env, choose_mixed("held"), 160).run()
    await ClockCycles(dut.clk, HOLD_CYCLES)
    dut._log.info("cycle %d: serving the held modules", env.cycle)
    await build.serve(env, HELD)

    # The counter module back to back, then everything again
    await build.ports.offer_list(env, [program_frame(COUNTER, generator, phase="burst") for _ in range(40)])
    await build.ports.offer(env, choose_mixed("served"), 200).run()
    await ClockCycles(dut.clk, 2000)
    for _ in range(12):
        for module in (ECN_DELAY, ECN_USAGE):
            await build.ports.send(env, *program_frame(module, generator, size=100, phase="idle"))
        await ClockCycles(dut.clk, 150)
    await finish(env)
    env.report_outcomes()

    # Each module got the treatment of its program
    summary = {module: sorted(treatments(env, module)) for module in PROGRAM_MODULES}
    dut._log.info("treatments per module: %s", summary)
    for module in ENABLED:
        assert PROCESSED in treatments(env, module), f"module {module} was never processed at egress"
    assert treatments(env, DISABLED) == {PASSED} and treatments(env, INGRESS_ONLY) == {PASSED}
    launched = sum(len(egress_outcomes(env, module)) for module in PROGRAM_MODULES)
    assert launched == len(env.launches), f"{len(env.launches)} launches seen, {launched} given to the model"

    # Both outcomes of each marking program
    for module in (ECN_DELAY, ECN_USAGE):
        results = [outcome.egress for outcome in egress_outcomes(env, module) if not outcome.egress.dropped]
        marked = sum(1 for result in results if result.packet[TOS_BYTE] & ep.ECN_CE == ep.ECN_CE)
        dut._log.info("module %d: %d of %d packets marked", module, marked, len(results))
        assert 0 < marked < len(results), f"module {module}: {marked} of {len(results)} packets marked"

    # ACL drops, pushes, pops and program drops of pops without a tunnel
    denied = env.model.counters[ACL][c.EGRESS_DROP_COUNTER[c.DROP_PROGRAM]]
    popped = [outcome for outcome in egress_outcomes(env, POP) if outcome.egress.correction == -50]
    pushed = [outcome for outcome in egress_outcomes(env, PUSH) if outcome.egress.correction == 50]
    dut._log.info("ACL drops %d, pops %d, pushes %d", denied, len(popped), len(pushed))
    assert denied and popped and pushed

    # The bridged word reached the egress destination address
    for outcome in egress_outcomes(env, BRIDGED):
        assert outcome.egress.packet[34:38] == BRIDGED_VALUE.to_bytes(4, "big"), "bridged word not written at egress"

    # Stateful updates on consecutive cycles, in launch order
    launches = {outcome.sequence: outcome.egress.launch for outcome in egress_outcomes(env, COUNTER)}
    updates = sorted((update.alu, launches[sequence], update.address) for sequence, update in env.model.egress_stateful_log)
    same_word = sum(1 for one, two in zip(updates, updates[1:]) if two[1] == one[1] + 1 and (one[0], one[2]) == (two[0], two[2]))
    back_to_back = consecutive_launches(env, COUNTER)
    dut._log.info(
        "module %d: %d egress stateful updates, %d launches one cycle after another, %d of them on the word before",
        COUNTER,
        len(updates),
        back_to_back,
        same_word,
    )
    assert back_to_back >= 5, f"only {back_to_back} launches of module {COUNTER} in consecutive cycles"
    assert same_word, f"no two launches of module {COUNTER} in consecutive cycles updated one word"


@cocotb.test()
async def egress_programs(dut):
    """Egress programs on all modules at once, each checked byte by byte against the model."""
    await egress_programs_sequence(NicBuild(), dut)


# Release 1.0 image, doc/egress_pipeline.rst "Data flow"
def tenant_frames(generator: random.Random, tenants, count: int) -> list:
    frames = []
    for _ in range(count):
        tenant = generator.choice(tenants)
        frame = frame_for(tenant, generator, random_size(generator, 0.15), hit=generator.random() < 0.85)
        frames.append((frame, f"module {tenant.module}"))
    return frames


def disabled_egress_tables(tenants) -> ImageBuilder:
    """Egress tables that would mark or drop every packet, for several modules, with their enables written clear."""
    builder = ImageBuilder()
    egress = builder.egress_view()
    for entry, tenant in enumerate(tenants[:12]):
        ep.mark_all(egress, tenant.module, entry, stage=entry % c.N_EGRESS_STAGES)
        ep.acl(egress, tenant.module, 32 + entry, "10.0.0.1", stage=(entry + 1) % c.N_EGRESS_STAGES)
        for bank in range(2):
            builder.egress_enable(tenant.module, bank, enable=False)
    return builder


async def release_image_sequence(build, dut):
    env = await build.env_class.create(dut)
    await env.start()
    await build.ports.load_image(env, TENANT_IMAGE)
    await build.serve(env, range(c.N_MODULES))
    generator = random.Random(32)
    tenants = tenant_set(TENANT_SEED)

    # Tenant traffic on the release 1.0 image, then with egress tables loaded and left disabled
    await build.ports.offer_list(env, tenant_frames(generator, tenants, RELEASE_FRAMES // 2))
    await env.drain()
    tables = disabled_egress_tables(tenants)
    await env.configure(tables)
    await build.ports.offer_list(env, tenant_frames(generator, tenants, RELEASE_FRAMES // 2))
    await finish(env)
    env.report_outcomes()

    # The same frames through a model of release 1.0, which has no egress pass
    reference = build.ports.reference_model(TENANT_IMAGE)
    reference.load_words(tables.words())
    differences = 0
    for frame in env.rx_done:
        expected = build.ports.reference_receive(reference, frame)
        outcome = frame.outcome
        if outcome is None:
            continue
        if outcome.egress is not None and outcome.egress.treatment != PASSED:
            env.error(f"frame {outcome.sequence} of module {outcome.module} was {outcome.egress.treatment} at egress")
        if (expected.reason, expected.packet) != (outcome.reason, outcome.sent):
            differences += 1
            env.error(f"frame {outcome.sequence} of module {outcome.module}: reason {outcome.reason}, release 1.0 gives {expected.reason}")
    reference.drain()
    for module in range(c.N_MODULES):
        if env.model.counters[module] != reference.counters[module]:
            env.error(f"counters of module {module} differ from release 1.0: {env.model.counters[module]}, {reference.counters[module]}")
    launched = sum(1 for frame in env.rx_done if frame.outcome is not None and frame.outcome.egress is not None)
    dut._log.info("%d frames, %d launched at egress and passed through, %d differ from release 1.0", len(env.rx_done), launched, differences)
    env.assert_clean()
    assert launched == len(env.launches) and launched > RELEASE_FRAMES // 2


@cocotb.test()
async def release_image(dut):
    """A release 1.0 image, and then egress tables with every enable clear, give the bytes, drops and counters of release 1.0."""
    await release_image_sequence(NicBuild(), dut)


# Window length after an ingress pop or push, design review of the egress pipeline
POP_PASS, PUSH_PASS, POP_EDIT, PUSH_EDIT = 17, 18, 21, 22


def window_image(build) -> ImageBuilder:
    """Ingress pops on two modules and pushes on two, each pair through a pass-through and an editing egress program."""
    builder = ImageBuilder()
    for entry, module in enumerate((POP_PASS, POP_EDIT)):
        builder.vni_map(entry, INGRESS_VNI + entry, module)
    build.classify(builder, (PUSH_PASS, PUSH_EDIT))
    for module in (POP_PASS, POP_EDIT):
        builder.module_enable(module)
    decap = [VxlanDecap(module, 1, [INGRESS_VNI + entry]) for entry, module in enumerate((POP_PASS, POP_EDIT))]
    encap = [VxlanEncap(module, 0, TUNNELS) for module in (PUSH_PASS, PUSH_EDIT)]
    build_image([*decap, *encap], builder)
    egress = builder.egress_view()
    for module in (POP_PASS, PUSH_PASS):
        ep.pass_through(egress, module)
    ep.vxlan_push(egress, POP_EDIT, 1, PUSH_REMOTE, PUSH_VNI)
    ep.mark_all(egress, PUSH_EDIT, 2, stage=3)
    for module in (POP_PASS, PUSH_PASS, POP_EDIT, PUSH_EDIT):
        builder.egress_enable(module, 0)
    return builder


def window_frame(module: int, size: int, generator: random.Random) -> bytes:
    if module in (POP_PASS, POP_EDIT):
        vni = INGRESS_VNI + (module == POP_EDIT)
        inner = pad(Ether(dst="02:00:00:00:00:05") / IP(src="1.1.1.1", dst="2.2.2.2") / TCP(dport=generator.randrange(1, 999)), size - 50)
        outer = Ether() / IP(src="9.9.9.9", dst="8.8.8.8") / UDP(sport=5555, dport=4789, chksum=0) / VXLAN(vni=vni)
        return bytes(outer / inner)
    return tagged(module, size, generator, dst_mac="02:00:00:00:00:77")


async def window_length_sequence(build, dut):
    modules = (POP_PASS, PUSH_PASS, POP_EDIT, PUSH_EDIT)
    env = await start(build, dut, window_image(build))
    await build.serve(env, modules)
    generator = random.Random(33)
    frames = []
    for _ in range(4):
        for size in WINDOW_SIZES:
            for module in modules:
                frames.append((window_frame(module, size, generator), f"module {module} {size} bytes"))
    generator.shuffle(frames)
    await build.ports.offer_list(env, frames)
    await finish(env)
    env.report_outcomes()

    # Header lengths off byte 256 at egress, with every byte checked by the scoreboard
    for module in modules:
        outcomes = egress_outcomes(env, module)
        windows = sorted({outcome.egress.window_length for outcome in outcomes})
        corrections = sorted({outcome.egress.correction for outcome in outcomes})
        dut._log.info("module %d: %d packets, egress window lengths %s, corrections %s", module, len(outcomes), windows, corrections)
        assert len(outcomes) == 4 * len(WINDOW_SIZES) and all(not outcome.egress.dropped for outcome in outcomes)
        expected_window = 206 if module in (POP_PASS, POP_EDIT) else 256
        assert windows == [expected_window], f"module {module}: window lengths {windows}"
    assert {outcome.egress.correction for outcome in egress_outcomes(env, POP_EDIT)} == {50}


@cocotb.test()
async def window_length_after_ingress_edits(dut):
    """Frames of 257 to 1,500 bytes popped or pushed at ingress, through pass-through and editing egress programs."""
    await window_length_sequence(NicBuild(), dut)


# Partition, stateful limit and double-bit errors at egress, each owned by one module
PARTITION, LIMIT, EDGE, ECC_ACTION, ECC_WORD, BYSTANDER = 23, 24, 25, 26, 27, 5
ERROR_MODULES = (PARTITION, LIMIT, EDGE, ECC_ACTION, ECC_WORD, BYSTANDER, INGRESS_ONLY)
LIMIT_OFFSET, EDGE_OFFSET, ECC_WORD_OFFSET = 100, c.EGRESS_SIZES.stateful_words - 2, 200
LIMIT_WORDS = 16
ECC_STAGE = 2
ECC_WORD_INDEX = 3
# ERR_INJECT.EGRESS, doc/egress_pipeline.rst "Registers"
ERR_INJECT_EGRESS = 1 << 11
ERROR_FRAMES = 240


def error_image(build) -> ImageBuilder:
    builder = ImageBuilder()
    build.classify(builder, ERROR_MODULES)
    build_image([build.forward(module, module % c.N_STAGES) for module in ERROR_MODULES], builder)
    egress = builder.egress_view()

    # Buckets 255 to 510 reach past the 256 buckets of each way
    write_parse_graph(egress, PARTITION, 0, *parse_graph({TCP_STATE: (("H0", 2),)}))
    egress.key_extract(0, PARTITION, 0, h0_sel=0)
    egress.key_mask(0, PARTITION, 0, key_bits(h0=0xFFFF))
    egress.segment(0, PARTITION, 0, exact_base=255, exact_count=256)

    # A range of 16 words, and one that ends past the last word of the array
    ep.stats_counter(egress, LIMIT, LIMIT, LIMIT_OFFSET, LIMIT_WORDS, stage=1)
    ep.stats_counter(egress, EDGE, EDGE, EDGE_OFFSET, LIMIT_WORDS, stage=1)

    # The rows that take the double-bit errors, and a bystander in the same stage
    ep.mark_all(egress, ECC_ACTION, ECC_ACTION, stage=ECC_STAGE)
    ep.stats_counter(egress, ECC_WORD, ECC_WORD, ECC_WORD_OFFSET, 8, stage=ECC_STAGE)
    ep.mark_all(egress, BYSTANDER, BYSTANDER, stage=ECC_STAGE)
    for module in (PARTITION, LIMIT, EDGE, ECC_ACTION, ECC_WORD, BYSTANDER):
        builder.egress_enable(module, 0)
    return builder


def error_frame(generator: random.Random, phase: str) -> tuple:
    module = generator.choice(ERROR_MODULES)
    if module in (LIMIT, EDGE):
        index = generator.randrange(LIMIT_WORDS + 2)
        return stats_frame(100 + module, 0, index, generator.randrange(1 << 16), size=generator.choice((60, 300))), f"module {module} word {index} {phase}"
    if module == ECC_WORD:
        index = generator.randrange(8)
        return stats_frame(100 + module, 0, index, 1, size=100), f"module {module} word {index} {phase}"
    size = generator.choice(SIZES)
    packet = Ether(src="02:00:00:00:00:fe", dst="02:00:00:00:00:fd") / Dot1Q(vlan=100 + module)
    packet = packet / IP(src="10.1.0.1", dst="10.1.0.2", tos=0x28) / TCP(sport=7, dport=generator.randrange(1, 65535))
    return pad(packet, size), f"module {module} {phase}"


async def inject_egress_double(env, builder: ImageBuilder):
    """Send the single egress write of builder with two check bits flipped."""
    record = builder.records[-1]
    value = record.resource | record.stage << 8 | c.ERR_INJECT_DOUBLE | c.ERR_INJECT_ARM | ERR_INJECT_EGRESS
    await env.write(c.REG_ERR_INJECT, value)
    env.model.arm_injection(record.resource, record.stage, double=True, egress=True)
    await env.configure(builder)
    assert not await env.read(c.REG_ERR_INJECT) & c.ERR_INJECT_ARM, "ERR_INJECT still armed after the write"


async def ecc_flags(env) -> int:
    return await env.read(c.REG_ECC_DOUBLE_LO) | await env.read(c.REG_ECC_DOUBLE_HI) << 32


async def error_phase(build, env, generator, phase: str, owner: int):
    """Traffic of every module, then ECC_LOG against the model and the flag of the owner alone."""
    await build.ports.offer_list(env, [error_frame(generator, phase) for _ in range(ERROR_FRAMES)])
    await env.drain()
    log, flags = await env.read(c.REG_ECC_LOG), await ecc_flags(env)
    env.log.info("%s: ECC_LOG %#x, model %s, ECC_DOUBLE %#x", phase, log, env.model.ecc_log, flags)
    assert env.model.ecc_log is not None and env.model.ecc_log[2] == owner, f"model log {env.model.ecc_log}"
    assert env.model.ecc_log[0] & c.EGRESS_RAM_FLAG, f"model log {env.model.ecc_log} names an ingress RAM"
    assert log == ecc_log_value(env.model.ecc_log), f"{phase}: ECC_LOG {log:#x}, expected {ecc_log_value(env.model.ecc_log):#x}"
    assert flags == 1 << owner, f"{phase}: ECC_DOUBLE {flags:#x}, expected module {owner} alone"
    await env.write(c.REG_ECC_DOUBLE_LO, 1 << owner)
    await env.write(c.REG_IRQ_STATUS, c.IRQ_ECC_DOUBLE)


async def egress_errors_sequence(build, dut):
    env = await start(build, dut, error_image(build))
    await build.serve(env, ERROR_MODULES)
    generator = random.Random(34)

    # A double-bit error in the action row of a ternary entry
    action = ImageBuilder()
    action.egress_view().action(ECC_STAGE, ep.ternary_row(ECC_ACTION), ep.ACTION_EDIT)
    await inject_egress_double(env, action)
    await error_phase(build, env, generator, "action row", ECC_ACTION)

    # The row written again without error, then a double-bit error in a stateful word
    await env.configure(action)
    word = ImageBuilder()
    word.egress_view().stateful_word(ECC_STAGE, 0, ECC_WORD_OFFSET + ECC_WORD_INDEX, 5, module=ECC_WORD)
    await inject_egress_double(env, word)
    await error_phase(build, env, generator, "stateful word", ECC_WORD)
    await finish(env)
    env.report_outcomes()

    # Each drop counted for its owner only
    counters = {module: env.model.counters[module][c.N_COUNTERS:] for module in ERROR_MODULES}
    dut._log.info("egress drop counters 21 to 26 per module: %s", counters)
    owners = {
        c.DROP_PARTITION: {PARTITION},
        c.DROP_STATEFUL_RANGE: {LIMIT, EDGE},
        c.DROP_ECC: {ECC_ACTION, ECC_WORD},
    }
    for reason, expected in owners.items():
        index = c.EGRESS_DROP_COUNTER[reason]
        seen = {module for module in range(c.N_MODULES) if env.model.counters[module][index]}
        assert seen == expected, f"egress counter {index} counts modules {sorted(seen)}, expected {sorted(expected)}"
    edge_words = {update.address for sequence, update in env.model.egress_stateful_log if update.address >= EDGE_OFFSET}
    assert edge_words == {EDGE_OFFSET, EDGE_OFFSET + 1}, f"words used at the end of the array: {sorted(edge_words)}"


@cocotb.test()
async def egress_errors(dut):
    """An egress partition violation, stateful indices on the segment and array limits, and double-bit errors, each for its owner."""
    await egress_errors_sequence(NicBuild(), dut)


# M4 at the issue, doc/egress_pipeline.rst "Egress header vector"
USAGE_MODULE = 8
USAGE_BACKLOG = 48
# Cycles from the sampled frame to the long frame, so that its second beat and its end come before and after the sample
USAGE_SWEEP_FIRST, USAGE_SWEEP_LAST = 84, 110


async def usage_at_issue_sequence(build, dut):
    """One module issuing from a backlog of 60-byte packets while its long frames arrive and end.

    Every M4 must lie within the model's bounds of the module's usage at
    the start of the issue cycle, with the reservation of a long frame counted from the
    cycle after its request at the second beat and trimmed one cycle after
    its end request.
    """
    env = await build.env_class.create(dut)
    await env.start()
    builder = ImageBuilder()
    build.classify(builder, [USAGE_MODULE])
    build_image([build.forward(USAGE_MODULE, 0)], builder)
    await env.configure(builder)
    await build.hold(env, [USAGE_MODULE])
    generator = random.Random(35)
    for _ in range(3):
        await build.ports.offer_list(env, [(tagged(USAGE_MODULE, 60, generator), "backlog") for _ in range(USAGE_BACKLOG)])
        await ClockCycles(dut.clk, 200)
        await build.serve(env, [USAGE_MODULE])
        for size in (1500, 300, 700, 257, 1500):
            await build.ports.send(env, tagged(USAGE_MODULE, size, generator), f"long {size}")
            await ClockCycles(dut.clk, 9)
        await env.drain()
        await build.hold(env, [USAGE_MODULE])
    await build.serve(env, [USAGE_MODULE])
    await env.drain()

    # A short frame sampled at its issue in idle egress, with a long frame's reservation granted or trimmed around it
    env.log_frames = True
    for lead in range(USAGE_SWEEP_FIRST, USAGE_SWEEP_LAST):
        await build.ports.send(env, tagged(USAGE_MODULE, 60, generator), f"sampled, long frame {lead} cycles later")
        await ClockCycles(dut.clk, lead)
        await build.ports.send(env, tagged(USAGE_MODULE, 1500, generator), f"long, {lead} cycles later")
        await ClockCycles(dut.clk, 300)
        sampled = env.launches[-2]
        dut._log.info("sampled frame: launch K %d, M3 %d, M4 %d", sampled.cycle, sampled.delay, sampled.usage)
    await env.drain()
    dut._log.info("%d launches, M4 outside the model's bounds in %s", len(env.launches), env.usage_misses[:6])
    await env.check_counters([USAGE_MODULE])
    await env.audit_cells()
    env.assert_clean()
    assert not env.usage_misses, f"{len(env.usage_misses)} launches with M4 outside the model's bounds"


@cocotb.test()
async def usage_at_issue(dut):
    """M4 of every launch of a module whose long frames arrive while its backlog issues, against the model's bounds."""
    await usage_at_issue_sequence(NicBuild(), dut)


# A single queue at one packet per cycle and the idle latency, doc/egress_pipeline.rst "Packet timing"
RATE_MODULE = 3
RATE_BACKLOG = 240
LATENCY_PROBES = 12
# Packets at the start and end of a drained backlog that may wait for the pipeline to fill and empty
RATE_EDGE = 4


async def queue_rate_sequence(build, dut):
    builder = ImageBuilder()
    build.classify(builder, [RATE_MODULE])
    build_image([build.forward(RATE_MODULE, 0)], builder)
    ep.mark_all(builder.egress_view(), RATE_MODULE, 0)
    builder.egress_enable(RATE_MODULE, 0)
    env = await start(build, dut, builder)
    probed = await env.watch_enqueue()
    assert probed is not None, "o_enq_valid of the buffer is not visible, so Q cannot be measured"
    await build.serve(env, [RATE_MODULE])
    generator = random.Random(36)

    # Idle latency from Q to the last beat, through the editing program
    for _ in range(LATENCY_PROBES):
        await build.ports.send(env, tagged(RATE_MODULE, 60, generator), "probe")
        await ClockCycles(dut.clk, 300)
    enqueued = [cycle for cycle, module in env.enqueues if module == RATE_MODULE]
    left = [timing.last for outcome, timing in env.tx_checked if outcome.module == RATE_MODULE]
    latencies = sorted({last - queued for queued, last in zip(enqueued, left)})
    marked = all(outcome.egress.packet[TOS_BYTE] & ep.ECN_CE == ep.ECN_CE for outcome, _ in env.tx_checked)
    dut._log.info("60-byte packets, Q to last beat in idle egress: %s cycles (at most %d), all marked %s", latencies, build.idle_last_beat, marked)

    # A backlog of one queue, served at once
    await build.hold(env, [RATE_MODULE])
    first = len(env.tx_checked)
    await build.ports.offer_list(env, [(tagged(RATE_MODULE, 60, generator), "backlog") for _ in range(RATE_BACKLOG)])
    await ClockCycles(dut.clk, 300)
    await build.serve(env, [RATE_MODULE])
    await finish(env)
    drained = sorted(timing.last for _, timing in env.tx_checked[first:])
    launches = sorted(launch.cycle for launch in env.launches if launch.module == RATE_MODULE)[LATENCY_PROBES:]
    steady = drained[RATE_EDGE:-RATE_EDGE]
    rate = (len(steady) - 1) / (steady[-1] - steady[0])
    launch_rate = (len(launches) - 1 - 2 * RATE_EDGE) / (launches[-1 - RATE_EDGE] - launches[RATE_EDGE])
    dut._log.info(
        "backlog of %d packets of one queue: %.3f packets per cycle on the output, %.3f launches per cycle (%.3f required)",
        len(drained),
        rate,
        launch_rate,
        build.queue_rate,
    )
    assert len(latencies) == 1, f"idle latency {latencies} cycles is not a constant"
    assert latencies[0] <= build.idle_last_beat, f"idle latency {latencies[0]} cycles, at most {build.idle_last_beat} allowed"
    assert marked, "a probe left without the mark of its egress program"
    assert len(drained) == RATE_BACKLOG, f"{len(drained)} of {RATE_BACKLOG} backlog packets left"
    assert rate >= build.queue_rate - 1e-9, f"one queue of 60-byte packets left at {rate:.3f} packets per cycle"


@cocotb.test()
async def single_queue_rate(dut):
    """The idle latency of a 60-byte packet from Q, and one queue of 60-byte packets leaving at one per cycle, through an editing program."""
    await queue_rate_sequence(NicBuild(), dut)


# Reset in mid-traffic, doc/egress_pipeline.rst "Reset"
RESET_FRAMES = 600
RESET_SEARCH_CYCLES = 4000


def in_flight(env, build) -> dict:
    """Packets in each part of the egress path, from the enqueues, the launches seen and the packets that left."""
    now = env.cycle
    admitted = [outcome for outcome in env.model.outcomes if outcome.reason is None and outcome.buffer is not None and not outcome.undecided]
    landed = [launch for launch in env.launches if launch.cycle + c.EGRESS_LANDING_LATENCY <= now]
    return {
        "queued": sum(1 for outcome in admitted if outcome.buffer.enqueue <= now) - len(env.launches),
        "in the egress pipeline": len(env.launches) - len(landed),
        "landed on the held output": sum(1 for launch in landed if launch.output == build.held_output) - build.sent_on(env, build.held_output),
    }


async def reset_sequence(build, dut):
    image = program_image(build)
    env = await start(build, dut, image)
    await build.serve(env, [module for module in PROGRAM_MODULES if module != ECN_DELAY])
    await build.hold(env, [ECN_DELAY])
    generator = random.Random(38)

    # Traffic of every module with one queue held, and then one output held
    frames = [program_frame(generator.choice(PROGRAM_MODULES), generator, phase="before reset") for _ in range(RESET_FRAMES)]
    sender = cocotb.start_soon(build.ports.offer_list(env, frames))
    await ClockCycles(dut.clk, 800)
    sink = build.sink(env, build.held_output)
    sink.pause = True
    await ClockCycles(dut.clk, 200)

    # Reset in a cycle with packets queued, in the egress pipeline and landed
    parts = in_flight(env, build)
    for _ in range(RESET_SEARCH_CYCLES):
        if all(parts.values()):
            break
        await FallingEdge(dut.clk)
        parts = in_flight(env, build)
    dut._log.info("cycle %d: reset with %s", env.cycle, parts)
    assert all(parts.values()), f"no cycle with packets in every part of the egress path: {parts}"
    sender.cancel()
    env.check_tx = False
    await env.reset(cycles=6, flush=True)
    sink.pause = False
    env.check_tx = True
    leftover = await env.count_tx(100)
    assert leftover == 0, f"{leftover} packets left in the 100 cycles after reset"
    await env.wait_init()
    await ClockCycles(dut.clk, 200)

    # Reset values
    assert await env.read(c.REG_BANK_HOLD_LIMIT) == c.BANK_HOLD_LIMIT_RESET, "BANK_HOLD_LIMIT not back at its reset value"
    await env.audit_cells()
    for module in PROGRAM_MODULES:
        for index in EGRESS_COUNTERS:
            assert await env.read_counter(module, index) == 0, f"egress counter {index} of module {module} not cleared"

    # The image again without its enable rows, so every packet passes unchanged, then with them
    enables = [record for record in image.records if record.egress and record.resource == c.RES_EGRESS_ENABLE]
    tables = ImageBuilder()
    tables.records = [record for record in image.records if record not in enables]
    await env.configure(tables)
    await build.serve(env, PROGRAM_MODULES)
    passed_from = len(env.rx_done)
    await build.ports.offer_list(env, [program_frame(module, generator, phase="no enable") for module in ENABLED for _ in range(6)])
    await env.drain()
    passed = {frame.outcome.egress.treatment for frame in env.rx_done[passed_from:] if frame.outcome.egress is not None}
    enabled = ImageBuilder()
    enabled.records = enables
    await env.configure(enabled)
    await build.ports.offer_list(env, [program_frame(generator.choice(PROGRAM_MODULES), generator, phase="after reset") for _ in range(200)])
    await finish(env)
    env.report_outcomes()
    dut._log.info("after reset, without the enable rows: %s", passed)
    assert passed == {PASSED}, f"treatments after reset without the enable rows: {passed}"
    for module in ENABLED:
        assert PROCESSED in treatments(env, module), f"module {module} not processed after its enable was written again"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with packets queued, in the egress pipeline and landed, then the image again."""
    await reset_sequence(NicBuild(), dut)


# Banks, commit and the hold limit, doc/egress_pipeline.rst "Banks, commit and drop mode"
COMMITTED, NEIGHBOUR = 13, 4
BANK_VALUES = (0x0A0B0C0D, 0x0A0B0C0E)
# Bank 1's egress entry sits below bank 0's, so a bank-0 packet that saw it would be caught
BANK_ENTRIES = (20, 19)
BANK_STAGE = 3
SLOW_QUANTUM = 64
BANK_BACKLOG = 40
HOLD_LIMIT = 500
# Cycles from commit done being posted to the interrupt pin, at most
IRQ_DELAY_LIMIT = 4
COMMIT_TIMEOUT = 20000
# Cycles to wait for the next launch of the committed module
LAUNCH_WAIT_CYCLES = 3000
# Cycles from the last frame handed to the model to the commit record, so that the block launches the frame first
COMMIT_AFTER_FRAME = 12


def bank_image(build) -> ImageBuilder:
    """Two banks of the committed module, each bank's ingress setting its own bridged word, bank 1 also marking at egress."""
    builder = ImageBuilder()
    build.classify(builder, (COMMITTED, NEIGHBOUR))
    build_image([build.forward(NEIGHBOUR, 2)], builder)
    egress = builder.egress_view()
    for bank in range(2):
        ep.bridged_source(builder, COMMITTED, BRIDGED_INGRESS_ENTRY + bank, BANK_VALUES[bank], bank=bank)
        extracts = {IPV4: (("H2", 0), ("W1", 16))}
        write_parse_graph(egress, COMMITTED, bank, *parse_graph(extracts))
        alus = {"W1": ("set", source("M2"), 0)}
        if bank:
            alus["H2"] = ("or", source("H2"), imm(ep.ECN_CE))
        ep.match_all(egress, BANK_STAGE, COMMITTED, BANK_ENTRIES[bank], vliw_row(alus), bank=bank)
        builder.egress_enable(COMMITTED, bank)
    ep.mark_all(egress, NEIGHBOUR, 30)
    return builder


class IrqWatch:
    """Cycles in which o_irq rises."""

    def __init__(self, env):
        self.env = env
        self.rises = []
        cocotb.start_soon(self.run())

    async def run(self):
        level = 0
        while True:
            await FallingEdge(self.env.dut.clk)
            now = int(self.env.dut.irq.value)
            if now and not level:
                self.rises.append(self.env.cycle)
            level = now


async def send_raw(env, builder: ImageBuilder) -> int:
    """Records on the management stream that the model does not apply. Returns the cycle they were queued."""
    queued = env.cycle
    for frame_words in split_records(builder.words()):
        await env.mgmt.send(record_frame(frame_words))
    return queued


async def quantum(env, module: int, value: int, outputs: int):
    builder = ImageBuilder()
    for output in range(outputs):
        builder.dwrr_quantum(module, value, output)
    await env.configure(builder, wait=False)
    await env.mgmt.wait()


async def commit_sequence(build, dut):
    env = await start(build, dut, bank_image(build))
    await build.serve(env, (COMMITTED, NEIGHBOUR))
    await env.write(c.REG_IRQ_ENABLE, c.IRQ_COMMIT_DONE)
    irq = IrqWatch(env)
    generator = random.Random(39)

    def neighbour(count):
        return [program_frame(NEIGHBOUR, generator, phase="neighbour") for _ in range(count)]

    def half_load(index):
        return program_frame(NEIGHBOUR, generator, phase="neighbour") if index % 2 else (None, None)

    # A backlog on bank 0, drained slowly beside a busy neighbour on the same output
    await build.hold(env, [COMMITTED])
    await build.ports.offer_list(env, [(tagged(COMMITTED, generator.choice(SIZES), generator), "bank 0 backlog") for _ in range(BANK_BACKLOG)])
    busy = cocotb.start_soon(build.ports.offer(env, half_load, 1800).run())
    await ClockCycles(dut.clk, 300)
    await quantum(env, COMMITTED, SLOW_QUANTUM, build.outputs)
    await ClockCycles(dut.clk, 150)

    # Right after a launch of the module, two frames into the ingress pipeline and then the commit
    launched = sum(1 for launch in env.launches if launch.module == COMMITTED)
    for _ in range(LAUNCH_WAIT_CYCLES):
        if sum(1 for launch in env.launches if launch.module == COMMITTED) > launched:
            break
        await FallingEdge(dut.clk)
    received = len(env.rx_done)
    await build.ports.offer_list(env, [(tagged(COMMITTED, 60, generator), "bank 0 in the ingress pipeline") for _ in range(2)])
    while sum(1 for frame in env.rx_done[received:] if frame.note.startswith("bank 0 in the ingress")) < 2:
        await FallingEdge(dut.clk)
    await ClockCycles(dut.clk, COMMIT_AFTER_FRAME)
    now = env.cycle
    committed = [frame.outcome for frame in env.rx_done if frame.outcome is not None and frame.outcome.module == COMMITTED]
    launches = [launch.cycle for launch in env.launches if launch.module == COMMITTED]
    parts = {
        "queued": sum(1 for outcome in committed if outcome.buffer.enqueue <= now) - len(launches),
        "in the ingress pipeline": sum(1 for outcome in committed if outcome.buffer.enqueue > now),
        "in the egress pipeline": sum(1 for cycle in launches if cycle + c.EGRESS_LANDING_LATENCY > now),
    }
    commit = ImageBuilder()
    commit.commit(COMMITTED)
    await env.configure(commit, wait=False)
    dut._log.info("cycle %d: commit of module %d with %s", now, COMMITTED, parts)
    await ClockCycles(dut.clk, 120)
    pending = await env.read(c.REG_COMMIT_PENDING_LO) >> COMMITTED & 1
    await build.ports.offer_list(env, [(tagged(COMMITTED, generator.choice(SIZES), generator), "bank 1") for _ in range(20)])
    await busy
    for _ in range(0, COMMIT_TIMEOUT, 100):
        if irq.rises:
            break
        await ClockCycles(dut.clk, 100)
    await env.drain()

    # Commit done follows the landing of the last old-bank packet
    old = [outcome for outcome in env.model.outcomes if outcome.module == COMMITTED and outcome.bank == 0 and outcome.egress is not None]
    new = [outcome for outcome in env.model.outcomes if outcome.module == COMMITTED and outcome.bank == 1 and outcome.egress is not None]
    last_landing = max(outcome.egress.landing for outcome in old)
    expected = last_landing + c.COUNT_ZERO_SEEN
    dut._log.info(
        "%d packets on bank 0, %d on bank 1, last old-bank landing in cycle %d, interrupt rises %s, commit done expected from %d",
        len(old),
        len(new),
        last_landing,
        irq.rises,
        expected,
    )
    assert all(parts.values()), f"the commit did not meet packets everywhere: {parts}"
    assert pending, "COMMIT_PENDING clear while old-bank packets were queued"
    assert irq.rises, "no commit done"
    assert expected <= irq.rises[0] <= expected + IRQ_DELAY_LIMIT, f"commit done seen in cycle {irq.rises[0]}, expected from {expected}"
    assert await env.read(c.REG_COMMIT_DONE_LO) >> COMMITTED & 1
    await env.write(c.REG_COMMIT_DONE_LO, 1 << COMMITTED)
    await env.write(c.REG_IRQ_STATUS, c.IRQ_COMMIT_DONE)

    # A second commit held by a queued backlog on bank 1, and a write to that bank refused past the hold limit
    await env.write(c.REG_BANK_HOLD_LIMIT, HOLD_LIMIT)
    assert await env.read(c.REG_BANK_HOLD_LIMIT) == HOLD_LIMIT
    await env.write(c.REG_IRQ_ENABLE, c.IRQ_MGMT_ERROR)
    await build.hold(env, [COMMITTED])
    await build.ports.offer_list(env, [(tagged(COMMITTED, generator.choice(SIZES), generator), "bank 1 backlog") for _ in range(10)])
    await ClockCycles(dut.clk, 200)
    await env.configure(commit, wait=False)
    await ClockCycles(dut.clk, 200)
    refused = ImageBuilder()
    refused.egress_enable(COMMITTED, 1, enable=False)
    record = refused.records[0]
    queued = await send_raw(env, refused)
    passed = ImageBuilder()
    passed.egress_enable(NEIGHBOUR, 0)
    await env.configure(passed, wait=False)
    await env.mgmt.wait()
    await ClockCycles(dut.clk, HOLD_LIMIT + 200)
    env.model.apply_held(record, queued, None)
    errors = await env.read(c.REG_MGMT_ERROR_COUNT)
    cause = await env.read(c.REG_MGMT_ERROR_CAUSE)
    header = await env.read(c.REG_MGMT_ERROR_HEADER_LO) | await env.read(c.REG_MGMT_ERROR_HEADER_HI) << 32
    refused_irq = bool(await env.read(c.REG_IRQ_STATUS) & c.IRQ_MGMT_ERROR)
    dut._log.info("held write of module %d bank 1: MGMT_ERROR_COUNT %d, cause %d, header %#x, interrupt %s", COMMITTED, errors, cause, header, refused_irq)

    # The neighbour's record was issued after the refusal, and the held backlog still runs bank 1 with its enable
    await build.ports.offer_list(env, neighbour(40))
    await build.serve(env, [COMMITTED])
    await finish(env, (COMMITTED, NEIGHBOUR))
    env.report_outcomes()
    assert (errors, cause, header) == (1, 12, record.header()), "the held write was not refused as bank busy"
    assert refused_irq, "no record-error interrupt for the refused write"
    marked = [outcome for outcome in egress_outcomes(env, NEIGHBOUR) if outcome.egress.treatment == PROCESSED]
    assert marked, f"module {NEIGHBOUR}'s enable, issued after the refusal, never applied"
    late = [outcome for outcome in egress_outcomes(env, COMMITTED) if outcome.bank == 1 and outcome.egress.launch > queued]
    assert late and all(outcome.egress.treatment == PROCESSED for outcome in late), "bank 1 lost its enable"


@cocotb.test()
async def commit_with_backlog(dut):
    """A commit with the module's packets queued and in both pipelines, a shadow swap of its egress entries, and an old-bank write refused past the hold limit."""
    await commit_sequence(NicBuild(), dut)


# Full reload with a backlog queued, in drop mode at the egress launch
RELOADED = 16
RELOAD_OTHERS = (1, 2, 3)
RELOAD_BACKLOG = 120
RELOAD_TRAFFIC = 2400
# Other modules' latency with and without the reload, as a share of it
RELOAD_LATENCY_TOLERANCE = 0.01


def reload_image(build) -> ImageBuilder:
    builder = ImageBuilder()
    modules = (RELOADED, *RELOAD_OTHERS)
    build.classify(builder, modules)
    build_image([build.forward(module, module % c.N_STAGES) for module in modules], builder)
    egress = builder.egress_view()
    ep.mark_all(egress, RELOADED, RELOADED)
    for module in modules:
        if module != RELOADED:
            ep.pass_through(egress, module)
        builder.egress_enable(module, 0)
    return builder


def reload_records(build) -> ImageBuilder:
    """Drop mode on, the new program into bank 1, commit and drop mode off."""
    builder = ImageBuilder()
    builder.drop_mode(RELOADED, True)
    program = build.forward(RELOADED, 5)
    program.bank = 1
    build_image([program], builder)
    ep.vxlan_push(builder.egress_view(), RELOADED, RELOADED + 1, PUSH_REMOTE, PUSH_VNI, bank=1)
    builder.egress_enable(RELOADED, 1)
    builder.commit(RELOADED)
    builder.drop_mode(RELOADED, False)
    return builder


async def reload_run(build, env, reload: bool) -> dict:
    label = "with the reload" if reload else "without the reload"
    await env.start()
    first_tx, first_rx = len(env.tx_checked), len(env.rx_done)
    await env.configure(reload_image(build))
    await build.serve(env, RELOAD_OTHERS)
    await build.hold(env, [RELOADED])
    generator = random.Random(40)

    # A backlog of long frames, then the other modules at about half the line rate
    await build.ports.offer_list(env, [(tagged(RELOADED, 1500, generator), "backlog") for _ in range(RELOAD_BACKLOG)])
    await ClockCycles(env.dut.clk, 300)
    first_other = len(env.model.outcomes)

    def others(index):
        if index % 2:
            return None, None
        return program_frame(generator.choice(RELOAD_OTHERS), generator, phase=label)

    traffic = cocotb.start_soon(build.ports.offer(env, others, RELOAD_TRAFFIC).run())
    await ClockCycles(env.dut.clk, 300)
    if reload:
        drop_on = ImageBuilder()
        drop_on.drop_mode(RELOADED, True)
        records = reload_records(build)
        records.records = records.records[1:]
        await env.configure(drop_on)
        await build.serve(env, [RELOADED])
        await env.configure(records, wait=False)
    else:
        await build.serve(env, [RELOADED])
    await traffic
    await env.drain()
    await env.sync(timeout=40000)

    # The module after the reload
    await build.ports.offer_list(env, [(tagged(RELOADED, 300, generator), "after") for _ in range(10)])
    await finish(env)
    env.report_outcomes()
    delivered = [
        (outcome.module, len(outcome.sent), timing.last - env.frames[outcome.sequence].beats[0])
        for outcome, timing in env.tx_checked[first_tx:]
        if outcome.module in RELOAD_OTHERS and outcome.sequence >= first_other
    ]
    reloaded = [frame.outcome for frame in env.rx_done[first_rx:] if frame.outcome is not None and frame.outcome.module == RELOADED]
    return {
        "delivered": delivered,
        "backlog": [outcome.egress.treatment if outcome.egress else c.DROP_NAMES.get(outcome.reason) for outcome in reloaded[:RELOAD_BACKLOG]],
        "after": [outcome.egress.correction if outcome.egress else None for outcome in reloaded[RELOAD_BACKLOG:]],
        "egress drops": env.model.counters[RELOADED][c.EGRESS_DROP_COUNTER[c.DROP_MODULE_RELOAD]],
    }


def latency_summary(delivered) -> tuple:
    latencies = [latency for _, _, latency in delivered]
    return sum(latencies) / len(latencies), max(latencies)


async def full_reload_sequence(build, dut):
    env = await build.env_class.create(dut)
    without = await reload_run(build, env, reload=False)
    with_reload = await reload_run(build, env, reload=True)
    mean_without, max_without = latency_summary(without["delivered"])
    mean_with, max_with = latency_summary(with_reload["delivered"])
    bytes_without = sum(length for _, length, _ in without["delivered"])
    bytes_with = sum(length for _, length, _ in with_reload["delivered"])
    dut._log.info(
        "other modules: %d bytes without the reload, %d with it, latency mean %.1f and max %d cycles without, %.1f and %d with",
        bytes_without,
        bytes_with,
        mean_without,
        max_without,
        mean_with,
        max_with,
    )
    dut._log.info(
        "module %d: backlog %s without the reload, %s with it (%d egress drops), corrections after it %s",
        RELOADED,
        sorted(set(without["backlog"])),
        sorted(set(with_reload["backlog"])),
        with_reload["egress drops"],
        with_reload["after"],
    )
    assert set(without["backlog"]) == {PROCESSED}
    assert set(with_reload["backlog"]) == {DROPPED} and with_reload["egress drops"] == RELOAD_BACKLOG
    assert with_reload["after"] == [50] * 10, "the packets after the reload did not run the new egress program"
    assert bytes_with == bytes_without, "the other modules delivered other bytes during the reload"
    assert abs(mean_with - mean_without) <= RELOAD_LATENCY_TOLERANCE * mean_without
    assert abs(max_with - max_without) <= RELOAD_LATENCY_TOLERANCE * max_without


@cocotb.test()
async def full_reload_with_backlog(dut):
    """A full reload of a module with a backlog of long frames, the others' bytes and latency against a run without it."""
    await full_reload_sequence(NicBuild(), dut)


# Drop mode on a queued backlog
DROPPED_BACKLOG = 10


async def drop_mode_backlog_sequence(build, dut):
    """A few packets queued, drop mode on, then the queue served: each is dropped at its egress launch."""
    env = await start(build, dut, reload_image(build))
    await build.serve(env, RELOAD_OTHERS)
    await build.hold(env, [RELOADED])
    generator = random.Random(41)
    await build.ports.offer_list(env, [(tagged(RELOADED, 300, generator), "backlog") for _ in range(DROPPED_BACKLOG)])
    await ClockCycles(dut.clk, 300)
    drop_on = ImageBuilder()
    drop_on.drop_mode(RELOADED, True)
    await env.configure(drop_on)
    dut._log.info("cycle %d: drop mode on, serving the backlog", env.cycle)
    await build.serve(env, [RELOADED])
    await ClockCycles(dut.clk, 400)
    drop_off = ImageBuilder()
    drop_off.drop_mode(RELOADED, False)
    await env.configure(drop_off)
    await build.ports.offer_list(env, [program_frame(generator.choice(RELOAD_OTHERS), generator, phase="after") for _ in range(20)])
    await finish(env)
    drops = env.model.counters[RELOADED][c.EGRESS_DROP_COUNTER[c.DROP_MODULE_RELOAD]]
    dut._log.info("module %d: %d of %d queued packets dropped at the egress launch", RELOADED, drops, DROPPED_BACKLOG)
    assert drops == DROPPED_BACKLOG


@cocotb.test()
async def drop_mode_with_backlog(dut):
    """Drop mode on with packets of the module queued, each dropped at its egress launch as module reloading."""
    await drop_mode_backlog_sequence(NicBuild(), dut)


# DWRR shares with egress pushes and pops, design review of the egress pipeline
SHARE_WEIGHTS = {24: 1, 25: 2, 26: 4, 27: 8}
SHARE_PUSH, SHARE_POP, SHARE_WIDE_PUSH, SHARE_PLAIN = 24, 25, 26, 27
SHARE_UNIT = 256
SHARE_PACKETS_PER_WEIGHT = 150
SHARE_SIZES = (60, 100, 200, 400, 700, 1000)
WIDE_PUSH = 64
SHARE_TOLERANCE = 0.03


def share_image(build) -> ImageBuilder:
    builder = ImageBuilder()
    build.classify(builder, tuple(SHARE_WEIGHTS))
    programs = [PassThrough(module, 1) for module in (SHARE_PUSH, SHARE_WIDE_PUSH, SHARE_PLAIN)]
    build_image([*programs, VxlanEncap(SHARE_POP, 0, TUNNELS)], builder)
    egress = builder.egress_view()
    ep.vxlan_push(egress, SHARE_PUSH, 0, PUSH_REMOTE, PUSH_VNI)
    ep.vxlan_pop(egress, SHARE_POP, 1)
    ep.vxlan_push(egress, SHARE_WIDE_PUSH, 2, PUSH_REMOTE, PUSH_VNI)
    fields = (("W5", 30), ("W6", 46))
    template = ep.ENCAP_TEMPLATE + bytes(WIDE_PUSH - len(ep.ENCAP_TEMPLATE))
    egress.deparse(SHARE_WIDE_PUSH, 0, template, push_len=WIDE_PUSH, ipv4_offset=14, udp_offset=34, fields=fields)
    ep.mark_all(egress, SHARE_PLAIN, 3)
    for module in SHARE_WEIGHTS:
        builder.egress_enable(module, 0)
    return builder


async def shares_sequence(build, dut):
    env = await start(build, dut, share_image(build))
    modules = tuple(SHARE_WEIGHTS)
    await build.hold(env, modules)
    generator = random.Random(42)

    # A backlog of every module in proportion to its weight, all on one output
    frames = []
    for module, weight in SHARE_WEIGHTS.items():
        mac = "02:00:00:00:00:77" if module == SHARE_POP else "02:00:00:00:00:fd"
        for _ in range(weight * SHARE_PACKETS_PER_WEIGHT):
            frames.append((tagged(module, generator.choice(SHARE_SIZES), generator, dst_mac=mac), f"module {module}"))
    generator.shuffle(frames)
    await build.ports.offer_list(env, frames)
    await ClockCycles(dut.clk, 500)
    first = len(env.tx_checked)
    await build.serve(env, modules, {module: SHARE_UNIT * weight for module, weight in SHARE_WEIGHTS.items()})
    await finish(env, modules)

    # Bytes on the output while every queue still held packets
    sent = env.tx_checked[first:]
    ends = {module: max(timing.last for outcome, timing in sent if outcome.module == module) for module in modules}
    start_cycle = min(timing.first for _, timing in sent)
    window_end = min(ends.values())
    delivered = {module: 0 for module in modules}
    for outcome, timing in sent:
        if timing.last <= window_end:
            delivered[outcome.module] += len(outcome.sent)
    total = sum(delivered.values())
    shares = {module: delivered[module] / total for module in modules}
    targets = {module: weight / sum(SHARE_WEIGHTS.values()) for module, weight in SHARE_WEIGHTS.items()}
    corrections = {module: sorted({outcome.egress.correction for outcome in egress_outcomes(env, module)}) for module in modules}
    dut._log.info(
        "cycles %d to %d with every queue backlogged: delivered bytes %s, shares %s, targets %s, corrections %s",
        start_cycle,
        window_end,
        delivered,
        {module: round(share, 4) for module, share in shares.items()},
        {module: round(target, 4) for module, target in targets.items()},
        corrections,
    )
    assert corrections == {SHARE_PUSH: [50], SHARE_POP: [-50], SHARE_WIDE_PUSH: [WIDE_PUSH], SHARE_PLAIN: [0]}
    for module in modules:
        assert abs(shares[module] - targets[module]) <= SHARE_TOLERANCE * targets[module], (
            f"module {module}: share {shares[module]:.4f}, target {targets[module]:.4f}"
        )


@cocotb.test()
async def shares_with_egress_edits(dut):
    """Weights 1:2:4:8 on one output with egress pushes of 50 and 64 bytes and a pop of 50, each share within 3%."""
    await shares_sequence(NicBuild(), dut)


# The buffer at its limit behind a full landing buffer, design review of the egress pipeline
LIMIT_MODULES = (9, 10, 11, 12)
LIMIT_SIZES = (1500, 4000, 9212)
LIMIT_FRAMES = 440
# Slots of the landing buffer, doc/egress_pipeline.rst "Parameters"
LANDING_SLOTS = 128


async def buffer_limit_sequence(build, dut):
    builder = ImageBuilder()
    build.classify(builder, LIMIT_MODULES)
    build_image([build.forward(module, module % c.N_STAGES) for module in LIMIT_MODULES], builder)
    for module in LIMIT_MODULES:
        ep.mark_all(builder.egress_view(), module, module)
        builder.egress_enable(module, 0)
    env = await start(build, dut, builder)
    await build.serve(env, LIMIT_MODULES)
    generator = random.Random(43)

    # Every output held, so the landing slots fill and the long frames queue behind them up to the buffer's limit
    for sink in build.sinks(env):
        sink.pause = True
    frames = [(tagged(generator.choice(LIMIT_MODULES), generator.choice(LIMIT_SIZES), generator), "fill") for _ in range(LIMIT_FRAMES)]
    await build.ports.offer_list(env, frames)
    await ClockCycles(dut.clk, 500)
    landed = len(env.launches)
    free = await env.read(c.REG_BUFFER_FREE)
    reserved = await env.read(c.REG_BUFFER_RESERVED)
    held = await env.read(c.REG_BUFFER_HELD)
    dut._log.info("outputs held: %d launches, buffer free %d, reserved %d, held %d", landed, free, reserved, held)

    # Release the outputs and check every byte, owner, counter and cell
    for sink in build.sinks(env):
        sink.pause = False
    await finish(env, LIMIT_MODULES)
    env.report_outcomes()
    refused = sum(1 for frame in env.rx_done if frame.outcome is not None and frame.outcome.reason in (c.DROP_BUFFER_FULL, c.DROP_BUFFER_QUOTA))
    dut._log.info("%d frames refused by the buffer, %d packets checked", refused, len(env.tx_checked))
    assert landed == LANDING_SLOTS, f"{landed} launches with every output held, the landing buffer has {LANDING_SLOTS} slots"
    assert refused, "the buffer never reached its limit"


@cocotb.test()
async def buffer_limit_behind_landing(dut):
    """Long frames fill the buffer behind a full landing buffer, then every byte and owner is checked."""
    await buffer_limit_sequence(NicBuild(), dut)


# Egress stateful updates beside configuration writes and scrub reads, doc/egress_pipeline.rst "Where requests meet"
REG_SCRUB_EGRESS_SELECT = 0x00A0
SCRUB_EGRESS_STATEFUL_CLASS = 9
SCRUB_EGRESS_STAGE_LSB = 16
MAINTAINED_STAGE = 1
# Words 0 to 5 of array 0, about 770 cycles a pass because a clean stateful word waits out SCRUB_STATEFUL_WAIT
MAINTAINED_ROWS = 6
HOT_WORD, WRITTEN_WORD = 3, 5
MAINTAINED_ROUNDS = 4
MAINTAINED_FRAMES = 40
MAINTENANCE_WRITES = 3
ROUND_GAP_CYCLES = 300
WRITE_BASE = 0x100
WRITTEN_ADD = 1


def maintained_image(build) -> ImageBuilder:
    builder = ImageBuilder()
    build.classify(builder, [COUNTER])
    build.stats_ingress(builder, COUNTER)
    initial = ((0, HOT_WORD, 1000), (1, HOT_WORD, 7), (0, WRITTEN_WORD, 1))
    ep.stats_counter(builder.egress_view(), COUNTER, 12, 0, 8, stage=MAINTAINED_STAGE, initial=initial)
    builder.egress_enable(COUNTER, 0)
    return builder


async def maintained_sequence(build, dut):
    env = await start(build, dut, maintained_image(build))
    await build.hold(env, [COUNTER])
    generator = random.Random(44)

    # A scrub walk over the first 16 words of array 0 of the counter's egress stage, and nothing else
    await env.write(scrub.REG_SCRUB_INTERVAL, scrub.INTERVAL_MIN)
    await env.write(scrub.REG_SCRUB_SELECT, 0)
    await env.write(REG_SCRUB_EGRESS_SELECT, 1 << SCRUB_EGRESS_STATEFUL_CLASS | 1 << (SCRUB_EGRESS_STAGE_LSB + MAINTAINED_STAGE))
    await env.write(scrub.REG_SCRUB_ROW_LIMIT, MAINTAINED_ROWS - 1)
    await env.write(scrub.REG_SCRUB_CONTROL, scrub.SCRUB_ENABLE)
    passes = await env.read(scrub.REG_SCRUB_PASS_COUNT)

    # Rounds of updates of one word back to back, with configuration writes to a word two away between them
    for round_index in range(MAINTAINED_ROUNDS):
        await build.hold(env, [COUNTER])
        frames = []
        for _ in range(MAINTAINED_FRAMES):
            command = generator.randrange(build.outputs)
            frames.append((stats_frame(100 + COUNTER, command, HOT_WORD, generator.randrange(1, 1 << 16), size=60), "hot word"))
        await build.ports.offer_list(env, frames)
        await ClockCycles(dut.clk, 100)
        await build.serve(env, [COUNTER])
        for value in range(MAINTENANCE_WRITES):
            write = ImageBuilder()
            written_value = WRITE_BASE + round_index * MAINTENANCE_WRITES + value
            write.egress_view().stateful_word(MAINTAINED_STAGE, 0, WRITTEN_WORD, written_value, module=COUNTER)
            await env.configure(write, wait=False)
        await env.drain()
        await env.sync()
        await ClockCycles(dut.clk, ROUND_GAP_CYCLES)

    # The written word holds the last write
    await build.ports.offer_list(env, [(stats_frame(100 + COUNTER, 0, WRITTEN_WORD, WRITTEN_ADD, size=60), "written word") for _ in range(4)])
    await env.drain()
    walked = await env.read(scrub.REG_SCRUB_PASS_COUNT) - passes
    await env.write(scrub.REG_SCRUB_CONTROL, 0)
    await finish(env, [COUNTER])
    back_to_back = consecutive_launches(env, COUNTER)
    written = [stats_fields(outcome.egress.packet)[2] for outcome in egress_outcomes(env, COUNTER) if stats_fields(outcome.egress.packet)[1] == WRITTEN_WORD]
    dut._log.info(
        "%d updates of word %d, %d launches one cycle after another, %d scrub passes meanwhile, word %d returned %s",
        MAINTAINED_ROUNDS * MAINTAINED_FRAMES,
        HOT_WORD,
        back_to_back,
        walked,
        WRITTEN_WORD,
        written,
    )
    assert back_to_back >= 10, f"only {back_to_back} launches in consecutive cycles"
    assert walked >= 2, f"{walked} scrub passes over the words during the updates"
    last_write = WRITE_BASE + MAINTAINED_ROUNDS * MAINTENANCE_WRITES - 1
    assert written[0] == last_write + WRITTEN_ADD, f"word {WRITTEN_WORD} returned {written[0]:#x} after the last write of {last_write:#x}"


@cocotb.test()
async def stateful_with_maintenance(dut):
    """One egress stateful word updated in consecutive cycles with configuration writes and scrub reads of its array between the updates."""
    await maintained_sequence(NicBuild(), dut)
