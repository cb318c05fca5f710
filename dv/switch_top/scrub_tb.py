"""Switch top-level scrubber tests"""

import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.model.image import ImageBuilder
from dv.model.mns_model import constants as c
from dv.model.mns_model import scrub
from dv.model.traffic import frame_for
from dv.switch_top.switch_env import N_PORTS, PortOffered, SwitchEnv, operator_on_every_port
from dv.switch_top.switch_tb import ENQUEUE_VALID_AFTER_FIRST_BEAT, START_WAIT_LIMIT, TENANT_IMAGE
from dv.top.isolation_tb import placed_tenants
from dv.switch_top.switch_ports import SwitchPorts
from dv.top.scrub_tb import (
    ScrubEnv,
    correction_race_sequence,
    double_bit_sequence,
    egress_owner_sequence,
    pass_timeout,
    single_bit_sequence,
    slot_race_sequence,
)

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}

LINE_SIZE = 60
SCRUB_PASSES = 2
SCRUB_STAGES = (0, 3)
SCRUB_ROW_LIMIT = 3


class SwitchScrubEnv(SwitchEnv, ScrubEnv):
    """The switch environment with the scrubber's registers and error injection of the NIC one."""


def wire_bits(frame) -> int:
    return (len(frame.data) + c.FCS_BYTES + c.WIRE_OVERHEAD_BYTES) * 8


@cocotb.test()
async def scrub_under_line_rate(dut):
    """Whole scrub passes under 64-byte frames at 50 Gb/s on every port change no latency, rate or packet.

    The decapsulation tenants are left out, and so is any frame that a
    tenant builds longer than 60 bytes, so that every frame is one word
    and the module's descriptors follow its frames in ingress order.
    """
    env = await SwitchScrubEnv.create(dut)
    await env.start()
    await env.load_image(TENANT_IMAGE)
    await env.configure(operator_on_every_port())
    probed = await env.watch_enqueue()
    members = [tenant for tenant in placed_tenants() if tenant.kind != "decap"]

    # Idle rows with single-bit errors, so that write-backs meet the traffic
    injected = []
    for build in (
        lambda b: b.vlan_map(2, 0, valid=False),
        lambda b: b.parse_state(0, 1, 5, 0),
        lambda b: b.key_extract(3, 1, 1),
        lambda b: b.segment(0, 1, 1),
    ):
        builder = ImageBuilder()
        build(builder)
        injected.append(await env.inject(builder))
    select = scrub.select_value(range(scrub.N_CLASSES), SCRUB_STAGES)

    # Every module on every port at 50 Gb/s, the scrubber started under it
    generator = random.Random(23)

    def choose(port, index):
        while True:
            tenant = generator.choice(members)
            frame = frame_for(tenant, generator, LINE_SIZE, hit=generator.random() < 0.9)
            if len(frame) == LINE_SIZE:
                return frame, f"{tenant.module}:line"

    traffic = PortOffered(env, choose)
    sender = cocotb.start_soon(traffic.run())
    await ClockCycles(dut.clk, 500)
    await env.scrubber(select, SCRUB_ROW_LIMIT)
    await env.wait_passes(SCRUB_PASSES, pass_timeout(select, SCRUB_ROW_LIMIT, SCRUB_PASSES))
    traffic.stopped = True
    await sender
    pass_cycles = await env.read(scrub.REG_SCRUB_PASS_CYCLES)
    passes = await env.read(scrub.REG_SCRUB_PASS_COUNT)
    corrected, uncorrectable = await env.class_counts()
    await env.write(scrub.REG_SCRUB_CONTROL, 0)
    await env.finish()
    env.report_outcomes()

    # Offered rate of all ports and of each port
    frames = env.rx_done
    span = frames[-1].beats[0] - frames[0].beats[0]
    offered = sum(wire_bits(frame) for frame in frames[:-1]) / (span * 2.5)
    per_port = []
    for port in range(N_PORTS):
        mine = [frame for frame in frames if frame.port == port]
        per_port.append(sum(wire_bits(frame) for frame in mine[:-1]) / ((mine[-1].beats[0] - mine[0].beats[0]) * 2.5))

    # First beat to descriptor of every delivered frame, paired in ingress order per module
    latencies = set()
    for module in range(c.N_MODULES):
        starts = [frame.beats[0] for frame in frames if frame.outcome.module == module and not frame.outcome.dropped]
        enqueued = [cycle for cycle, owner in env.enqueues if owner == module]
        assert len(starts) == len(enqueued), f"module {module}: {len(starts)} frames delivered, {len(enqueued)} enqueued"
        latencies |= {cycle - start for cycle, start in zip(enqueued, starts)}
    delivered = len(env.tx_checked)
    env.log.info(
        "%d frames offered at %.1f Gb/s (per port %s), %d delivered, first beat to o_enq_valid %s cycles, "
        "%d scrub passes, the last of %d cycles, corrected per class %s",
        len(frames),
        offered,
        " ".join(f"{rate:.1f}" for rate in per_port),
        delivered,
        sorted(latencies),
        passes,
        pass_cycles,
        corrected,
    )
    env.check_ready(START_WAIT_LIMIT)
    env.assert_clean()
    assert probed is not None, "the buffer's o_enq_valid is not visible"
    assert offered >= 199.0 and min(per_port) >= 49.5, f"offered {offered:.1f} Gb/s, per port {per_port}"
    assert latencies == {ENQUEUE_VALID_AFTER_FIRST_BEAT}, f"enqueue latency {sorted(latencies)} under scrubbing"
    expected = [0] * scrub.N_CLASSES
    for ram_class, _, _ in injected:
        expected[ram_class] += 1
    assert corrected == expected and uncorrectable == [0] * scrub.N_CLASSES, f"corrected {corrected}"


@cocotb.test()
async def single_bit_errors_corrected(dut):
    """Single-bit errors in idle rows are corrected within one pass and stay corrected, with traffic on four ports."""
    await single_bit_sequence(await SwitchScrubEnv.create(dut), SwitchPorts())


@cocotb.test()
async def double_bit_error_flags_owner(dut):
    """Double-bit errors in idle rows flag only the module that owns each row, with traffic on four ports."""
    await double_bit_sequence(await SwitchScrubEnv.create(dut), SwitchPorts())


@cocotb.test()
async def correction_races_configuration_write(dut):
    """A configuration write of a row that the scrubber is correcting wins, each round's packet on the next port."""
    await correction_race_sequence(await SwitchScrubEnv.create(dut), SwitchPorts())


@cocotb.test()
async def scrub_slot_races_stateful_updates(dut):
    """A scrub write-back of a word between two updates of it, the counter's frames dealt over four ports."""
    await slot_race_sequence(await SwitchScrubEnv.create(dut), SwitchPorts())


@cocotb.test()
async def egress_stateful_word_owner(dut):
    """A double-bit error in an egress stateful word names and flags the module whose partition holds it, on four ports."""
    await egress_owner_sequence(await SwitchScrubEnv.create(dut))
