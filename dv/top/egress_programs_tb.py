"""NIC top-level tests of egress programs"""

import random

import cocotb
from cocotb.triggers import ClockCycles
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.layers.vxlan import VXLAN

from dv.model import egress_programs as ep
from dv.model.image import ImageBuilder
from dv.model.mns_model import BlockModel
from dv.model.mns_model import constants as c
from dv.model.mns_model.egress_pass import DROPPED, PASSED, PROCESSED
from dv.model.programs import PassThrough, VxlanDecap, VxlanEncap, build_image
from dv.model.traffic import pad, stats_fields, stats_frame
from dv.top.port_set import PortSet
from dv.top.top_env import CREDIT_MAX, NicEnv

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}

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


class EgressNicEnv(NicEnv):
    """The NIC environment with M4 outside the model's bounds logged rather than failing the launch.

    The launch itself and every byte it decides are still checked. Only
    usage_at_issue fails on an M4 outside the bounds.
    """

    def new_model(self) -> BlockModel:
        model = super().new_model()
        model.check_usage = False
        return model


class NicBuild:
    """What the shared sequences ask of the NIC build."""

    name = "NIC"
    env_class = EgressNicEnv
    outputs = 1

    def __init__(self):
        self.ports = PortSet()

    def classify(self, builder: ImageBuilder, modules):
        builder.classify_modules(modules)

    def forward(self, module: int, stage: int):
        return PassThrough(module, stage)

    def output_of(self, module: int) -> int:
        return 0

    def counter_output(self, command: int) -> int:
        return 0

    def stats_ingress(self, builder: ImageBuilder, module: int):
        build_image([PassThrough(module, 4)], builder)

    async def serve(self, env, modules):
        """Let the queues of the modules be served from now on."""
        await env.post_all_credits(modules=modules)

    async def hold(self, env, modules):
        """Keep the queues of the modules from being served. After reset they have no credit."""
        return


async def start(build, dut, builder: ImageBuilder):
    env = await build.env_class.create(dut)
    await env.start()
    await env.configure(builder)
    assert not env.model.mgmt_errors, f"the model refused records of the image: {env.model.mgmt_errors}"
    return env


async def check_egress_counters(env, modules):
    """Egress drop counters 21 to 26 of each module against the model."""
    checked = 0
    for module in modules:
        for index in EGRESS_COUNTERS:
            seen = await env.read_counter(module, index)
            expected = env.model.counters[module][index]
            if seen != expected:
                env.error(f"egress counter {index} of module {module} reads {seen}, model {expected}")
            checked += 1
    env.log.info("%d egress drop counters checked against the model", checked)


async def finish(env, modules=range(c.N_MODULES)):
    """Drain, every counter of every module, the cell audit, and the M4 readings outside the model's bounds."""
    await env.drain()
    await env.check_counters(modules)
    await check_egress_counters(env, modules)
    await env.audit_cells()
    outside = env.model.usage_outside
    if outside:
        env.log.warning("%d launches showed M4 outside the model's bounds, first: %s", len(outside), outside[0])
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
