"""Switch top-level tests of egress programs"""

import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.model import egress_programs as ep
from dv.model.image import ImageBuilder
from dv.model.mns_model import constants as c
from dv.model.programs import build_image
from dv.switch_top.switch_env import N_PORTS, HeldQueuesEnv
from dv.switch_top.switch_ports import SwitchPorts
from dv.switch_top.switch_tb import PortForward, classify_all
from dv.top import egress_programs_tb as nic
from dv.top.top_env import CREDIT_MAX

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}


class SwitchBuild:
    """What the shared sequences ask of the switch build."""

    name = "switch"
    env_class = HeldQueuesEnv
    outputs = N_PORTS
    # Most cycles from o_enq_valid to the last beat of a 60-byte packet in idle egress, doc/egress_pipeline.rst "Packet timing"
    idle_last_beat = 76
    # 64-byte frames at 50 Gb/s on one output, doc/egress_pipeline.rst "Landing buffer and output join"
    queue_rate = 0.19
    held_output = 1

    def __init__(self):
        self.ports = SwitchPorts()

    def sink(self, env, output: int):
        return env.tx_ports[output]

    def sinks(self, env) -> list:
        return list(env.tx_ports)

    def sent_on(self, env, output: int) -> int:
        return env.tx_port_count[output]

    def classify(self, builder: ImageBuilder, modules):
        classify_all(builder, modules)

    def forward(self, module: int, stage: int):
        return PortForward(module, stage, self.output_of(module))

    def output_of(self, module: int) -> int:
        return module % N_PORTS

    def stats_ingress(self, builder: ImageBuilder, module: int):
        ep.stats_output(builder, module, nic.STATS_OUTPUT_ENTRY, N_PORTS)

    async def serve(self, env, modules, quanta=None):
        """Give the modules' queues the reset quantum, or the one in quanta, on every output, and the model their credit.

        The model gets the credit in the cycle in which the first quantum
        record was accepted, because its cells may be freed from then on.
        """
        builder = ImageBuilder()
        for module in modules:
            for output in range(N_PORTS):
                builder.dwrr_quantum(module, (quanta or {}).get(module, c.QUANTUM_RESET), output)
        await env.configure_serving(builder, modules)

    def credit_backlog(self, env, module: int):
        """Nothing: the switch build has no credits."""

    def credit_model(self, env, module: int, cycle: int):
        """The model sees the quantum written back as the queue's credit, from the cycle its record was taken."""
        env.model.credit(module, CREDIT_MAX, cycle)

    async def hold(self, env, modules):
        """A zero quantum on every output, which is never served."""
        builder = ImageBuilder()
        for module in modules:
            for output in range(N_PORTS):
                builder.dwrr_quantum(module, 0, output)
        await env.configure(builder)


@cocotb.test()
async def egress_programs(dut):
    """Egress programs on all modules at once over four ports and outputs, each checked byte by byte."""
    await nic.egress_programs_sequence(SwitchBuild(), dut)


@cocotb.test()
async def release_image(dut):
    """A release 1.0 image, and then egress tables with every enable clear, give the bytes, drops and counters of release 1.0."""
    await nic.release_image_sequence(SwitchBuild(), dut)


@cocotb.test()
async def window_length_after_ingress_edits(dut):
    """Frames of 257 to 1,500 bytes popped or pushed at ingress, through pass-through and editing egress programs."""
    await nic.window_length_sequence(SwitchBuild(), dut)


@cocotb.test()
async def egress_errors(dut):
    """An egress partition violation, stateful indices on the segment and array limits, and double-bit errors, each for its owner."""
    await nic.egress_errors_sequence(SwitchBuild(), dut)


@cocotb.test()
async def usage_at_issue(dut):
    """M4 of every launch of a module whose long frames arrive while its backlog issues, against the model's bounds."""
    await nic.usage_at_issue_sequence(SwitchBuild(), dut)


@cocotb.test()
async def single_queue_rate(dut):
    """The idle latency of a 60-byte packet from Q, and one queue of 60-byte packets at the output's rate, through an editing program."""
    await nic.queue_rate_sequence(SwitchBuild(), dut)


# An output held by tready, doc/egress_pipeline.rst "Landing buffer and output join"
HELD_OUTPUT = 0
OUTPUT_SLOTS = 32
HOLD_MODULES = tuple(range(8))
HOLD_FRAMES = 400


@cocotb.test()
async def output_held_fills_its_slots(dut):
    """An output held by tready takes its 32 landing slots and stops issuing, while the other outputs go on."""
    build = SwitchBuild()
    builder = ImageBuilder()
    build.classify(builder, HOLD_MODULES)
    build_image([build.forward(module, module % c.N_STAGES) for module in HOLD_MODULES], builder)
    egress = builder.egress_view()
    for module in HOLD_MODULES:
        ep.mark_all(egress, module, module)
        builder.egress_enable(module, 0)
    env = await nic.start(build, dut, builder)
    await build.serve(env, HOLD_MODULES)
    generator = random.Random(37)

    # Hold the output, then send to every output
    env.tx_ports[HELD_OUTPUT].pause = True
    frames = [nic.program_frame(generator.choice(HOLD_MODULES), generator, phase="every output") for _ in range(HOLD_FRAMES)]
    await build.ports.offer_list(env, frames)
    await ClockCycles(dut.clk, 500)
    held = sum(1 for launch in env.launches if launch.output == HELD_OUTPUT)
    before = list(env.tx_port_count)

    # Traffic to the other outputs only, while the held one waits
    others = [module for module in HOLD_MODULES if build.output_of(module) != HELD_OUTPUT]
    frames = [nic.program_frame(generator.choice(others), generator, phase="other outputs") for _ in range(HOLD_FRAMES)]
    await build.ports.offer_list(env, frames)
    await ClockCycles(dut.clk, 500)
    still = sum(1 for launch in env.launches if launch.output == HELD_OUTPUT)
    moved = [env.tx_port_count[output] - before[output] for output in range(N_PORTS)]
    dut._log.info(
        "output %d held: %d launches, then %d, while the outputs sent %s packets",
        HELD_OUTPUT,
        held,
        still,
        moved,
    )

    # Let it go, and check every byte
    env.tx_ports[HELD_OUTPUT].pause = False
    await nic.finish(env)
    assert held == still == OUTPUT_SLOTS, f"output {HELD_OUTPUT} launched {held}, then {still} packets while held"
    assert moved[HELD_OUTPUT] == 0, f"output {HELD_OUTPUT} sent {moved[HELD_OUTPUT]} packets with tready low"
    for output in range(N_PORTS):
        if output != HELD_OUTPUT:
            assert moved[output] > HOLD_FRAMES // (2 * N_PORTS), f"output {output} sent {moved[output]} packets while output {HELD_OUTPUT} was held"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with packets queued, in the egress pipeline and landed, then the image again."""
    await nic.reset_sequence(SwitchBuild(), dut)


@cocotb.test()
async def commit_with_backlog(dut):
    """A commit with the module's packets queued and in both pipelines, a shadow swap of its egress entries, and an old-bank write refused past the hold limit."""
    await nic.commit_sequence(SwitchBuild(), dut)


@cocotb.test()
async def full_reload_with_backlog(dut):
    """A full reload of a module with a backlog of long frames, the others' bytes and latency against a run without it."""
    await nic.full_reload_sequence(SwitchBuild(), dut)


@cocotb.test()
async def drop_mode_with_backlog(dut):
    """Drop mode on with packets of the module queued, each dropped at its egress launch as module reloading."""
    await nic.drop_mode_backlog_sequence(SwitchBuild(), dut)


@cocotb.test()
async def shares_with_egress_edits(dut):
    """Weights 1:2:4:8 on one output with egress pushes of 50 and 64 bytes and a pop of 50, each share within 3%."""
    await nic.shares_sequence(SwitchBuild(), dut)


@cocotb.test()
async def buffer_limit_behind_landing(dut):
    """Long frames fill the buffer behind a full landing buffer, then every byte and owner is checked."""
    await nic.buffer_limit_sequence(SwitchBuild(), dut)


@cocotb.test()
async def stateful_with_maintenance(dut):
    """One egress stateful word updated in consecutive cycles with configuration writes and scrub reads of its array between the updates."""
    await nic.maintained_sequence(SwitchBuild(), dut)
