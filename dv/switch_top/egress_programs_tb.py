"""Switch top-level tests of egress programs"""

import cocotb

from dv.model import egress_programs as ep
from dv.model.image import ImageBuilder
from dv.model.mns_model import BlockModel
from dv.model.mns_model import constants as c
from dv.switch_top.switch_env import N_PORTS, HeldQueuesEnv
from dv.top.top_env import CREDIT_MAX
from dv.switch_top.switch_ports import SwitchPorts
from dv.switch_top.switch_tb import PortForward, classify_all
from dv.top import egress_programs_tb as nic

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}


class EgressSwitchEnv(HeldQueuesEnv):
    """The switch environment with queues held by a zero quantum and M4 outside the model's bounds logged."""

    def new_model(self) -> BlockModel:
        model = super().new_model()
        model.check_usage = False
        return model


class SwitchBuild:
    """What the shared sequences ask of the switch build."""

    name = "switch"
    env_class = EgressSwitchEnv
    outputs = N_PORTS

    def __init__(self):
        self.ports = SwitchPorts()

    def classify(self, builder: ImageBuilder, modules):
        classify_all(builder, modules)

    def forward(self, module: int, stage: int):
        return PortForward(module, stage, self.output_of(module))

    def output_of(self, module: int) -> int:
        return module % N_PORTS

    def stats_ingress(self, builder: ImageBuilder, module: int):
        ep.stats_output(builder, module, nic.STATS_OUTPUT_ENTRY, N_PORTS)

    async def serve(self, env, modules):
        """Give the modules' queues the reset quantum on every output, and the model their credit.

        The model gets the credit in the cycle in which the first quantum
        record was accepted, because its cells may be freed from then on.
        """
        builder = ImageBuilder()
        for module in modules:
            for output in range(N_PORTS):
                builder.dwrr_quantum(module, c.QUANTUM_RESET, output)
        first = len(env.mgmt_headers)
        await env.configure(builder)
        accepted = env.mgmt_headers[first][0]
        for module in sorted(set(modules)):
            env.model.credit(module, CREDIT_MAX, accepted)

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
    await nic.usage_at_issue_sequence(SwitchBuild(), dut, HeldQueuesEnv)
