"""Switch top-level test of drop mode on a large backlog"""

import cocotb

from dv.model import egress_programs as ep
from dv.model.image import ImageBuilder
from dv.switch_top.egress_programs_tb import SwitchBuild
from dv.switch_top.switch_env import N_PORTS
from dv.top import drop_backlog_tb as nic

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}


class SwitchBacklogBuild(SwitchBuild):
    """The switch build, with the backlog held by a zero quantum and spread over the four outputs.

    A zero quantum is never served, also in drop mode, so it is written back
    behind the drop mode record.

    An output held by tready would also hold the backlog, but the model
    cannot tell when such an output frees the cells of the packets it has
    read ahead, and this backlog takes the buffer close to the module's
    dynamic threshold (README known issues, switch limit tests).
    """

    def check_receive(self, env):
        """tready low only in front of a start beat, doc/switch.rst "Line rate"."""
        env.check_ready()
        env.assert_clean()

    def spread(self, builder: ImageBuilder, module: int, bank: int):
        ep.stats_output(builder, module, nic.SPREAD_ENTRIES[bank], N_PORTS, bank=bank)

    async def serve_reloaded(self, env, module: int):
        """Nothing: the quantum is back since drop mode on."""


@cocotb.test()
async def drop_mode_on_large_backlog(dut):
    """Drop mode on a module with about 7,000 cells queued over four outputs while the others run, an early drop mode off refused, then the reload."""
    await nic.drop_backlog_sequence(SwitchBacklogBuild(), dut)
