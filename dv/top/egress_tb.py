"""NIC top-level tests of the egress pipeline"""

import random

import cocotb
from cocotb.triggers import ClockCycles
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.l2 import Dot1Q, Ether

from dv.model.image import ImageBuilder, imm, key_bits, source, vliw_row
from dv.model.mns_model import constants as c
from dv.model.mns_model.egress_pass import PASSED, PROCESSED
from dv.model.programs import IPV4, PassThrough, build_image, parse_graph, write_parse_graph
from dv.model.traffic import pad
from dv.top.top_env import NicEnv

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}

ACL_MODULE = 7
MARK_MODULE = 13
DISABLED_MODULE = 14
INGRESS_ONLY_MODULE = 20
MODULES = (ACL_MODULE, MARK_MODULE, DISABLED_MODULE, INGRESS_ONLY_MODULE)
DENIED_ADDRESS = "10.0.0.9"
ALLOWED_ADDRESSES = ("10.0.0.8", "10.0.0.10", "10.0.1.9")
ACTION_DROP, ACTION_MARK = 1, 2
ALL_BITS_32 = 0xFFFFFFFF
ECN_CE = 3
FRAMES = 240
SIZES = (60, 64, 128, 255, 256, 257, 300, 700, 1500)


def ternary_row(entry: int) -> int:
    """Action row of an egress ternary entry, after the exact slots and the stash."""
    return c.EGRESS_SIZES.action_ternary_first + entry


def egress_acl(egress: ImageBuilder, module: int, entry: int):
    """Drop every IPv4 packet to DENIED_ADDRESS as a program drop, in egress stage 0."""
    write_parse_graph(egress, module, 0, *parse_graph({IPV4: (("W1", 16),)}))
    egress.key_extract(0, module, 0, w1_sel=1)
    egress.key_mask(0, module, 0, key_bits(w1=ALL_BITS_32))
    egress.vliw(0, module, 0, ACTION_DROP, vliw_row({"M1": ("or", source("M1"), imm(c.M1_DROP))}))
    egress.action(0, ternary_row(entry), ACTION_DROP)
    denied = int.from_bytes(bytes(int(part) for part in DENIED_ADDRESS.split(".")), "big")
    egress.ternary(0, entry, module, key_bits(w1=denied), key_bits(w1=ALL_BITS_32))
    egress.segment(0, module, 0, ternary_base=entry, ternary_count=1)


def egress_mark(egress: ImageBuilder, module: int, entry: int, stage: int = 1):
    """Set both ECN bits of every IPv4 packet, in one egress stage."""
    write_parse_graph(egress, module, 0, *parse_graph({IPV4: (("H2", 0),)}))
    egress.vliw(stage, module, 0, ACTION_MARK, vliw_row({"H2": ("or", source("H2"), imm(ECN_CE))}))
    egress.action(stage, ternary_row(entry), ACTION_MARK)
    egress.ternary(stage, entry, module, 0, 0)
    egress.segment(stage, module, 0, ternary_base=entry, ternary_count=1)


def egress_image() -> ImageBuilder:
    """Pass-through ingress programs, and three egress programs of which two are enabled."""
    builder = ImageBuilder()
    builder.classify_modules(MODULES)
    build_image([PassThrough(module, module % c.N_STAGES) for module in MODULES], builder)
    egress = builder.egress_view()
    egress_acl(egress, ACL_MODULE, 0)
    egress_mark(egress, MARK_MODULE, 1)
    egress_mark(egress, DISABLED_MODULE, 2)
    builder.egress_enable(ACL_MODULE, 0)
    builder.egress_enable(MARK_MODULE, 0)
    builder.egress_enable(DISABLED_MODULE, 0, enable=False)
    return builder


def egress_frame(module: int, size: int, generator: random.Random, destination: str) -> bytes:
    packet = Ether(src="02:00:00:00:00:fe", dst="02:00:00:00:00:fd") / Dot1Q(vlan=100 + module)
    transport = UDP(sport=generator.randrange(1024, 65535), dport=80) if generator.random() < 0.5 else TCP(sport=7, dport=8)
    packet = packet / IP(src="10.9.9.9", dst=destination, tos=0x28) / transport
    return pad(packet, size)


@cocotb.test()
async def egress_acl_and_marking(dut):
    """Egress programs on two modules beside a disabled one and an ingress-only one, every byte and counter checked."""
    env = await NicEnv.create(dut)
    await env.start()
    builder = egress_image()
    await env.configure(builder)
    assert not env.model.mgmt_errors, f"the model refused records of the image: {env.model.mgmt_errors}"
    await env.post_all_credits(modules=MODULES)
    generator = random.Random(21)

    # Random sizes, with a denied destination on a share of the ACL module's frames
    denied = 0
    for _ in range(FRAMES):
        module = generator.choice(MODULES)
        destination = generator.choice(ALLOWED_ADDRESSES)
        if module == ACL_MODULE and generator.random() < 0.4:
            destination = DENIED_ADDRESS
            denied += 1
        await env.send(egress_frame(module, generator.choice(SIZES), generator, destination), note=f"module {module}")
        if generator.random() < 0.2:
            await ClockCycles(dut.clk, generator.randrange(1, 40))
    await env.finish()
    env.report_outcomes()

    # Every launch was seen, and each module got the treatment of its program
    treatments = {module: {} for module in MODULES}
    for frame in env.rx_done:
        outcome = frame.outcome
        if outcome is None or outcome.egress is None:
            continue
        counts = treatments[outcome.module]
        counts[outcome.egress.treatment] = counts.get(outcome.egress.treatment, 0) + 1
    launched = sum(sum(counts.values()) for counts in treatments.values())
    dut._log.info("%d launches observed, treatments per module %s", len(env.launches), treatments)
    assert launched == len(env.launches) == FRAMES, f"{len(env.launches)} launches seen, {launched} given to the model"
    assert set(treatments[ACL_MODULE]) == {PROCESSED}
    assert env.model.counters[ACL_MODULE][c.EGRESS_DROP_COUNTER[c.DROP_PROGRAM]] == denied
    assert set(treatments[MARK_MODULE]) == {PROCESSED}
    assert set(treatments[DISABLED_MODULE]) == {PASSED}
    assert set(treatments[INGRESS_ONLY_MODULE]) == {PASSED}
    assert denied, "no frame of the ACL module was denied"
