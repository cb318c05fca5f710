"""Switch top-level reset probe"""

import cocotb

from dv.model.image import ImageBuilder
from dv.switch_top.switch_env import N_PORTS, SwitchEnv
from dv.switch_top.switch_ports import SwitchPorts
from dv.switch_top.switch_tb import PortForward, classify_all
from dv.top.reset_probe import AXIL_WATCHED, INIT_DONE_CYCLE, probe_activity



class SwitchProbeBuild:
    """What the probe asks of the switch build."""

    name = "switch"
    env_class = SwitchEnv
    credits = False
    watched = (
        *(f"rx{port}_tready" for port in range(N_PORTS)),
        "mgmt_tready",
        *AXIL_WATCHED,
        *(f"tx{port}_tvalid" for port in range(N_PORTS)),
    )
    # Receive port p is first ready in the first cycle of its phase
    first_ready = {**{f"rx{port}_tready": INIT_DONE_CYCLE + port for port in range(N_PORTS)}, "mgmt_tready": INIT_DONE_CYCLE}

    def ports(self):
        return SwitchPorts()

    def sinks(self, env) -> list:
        return list(env.tx_ports)

    def classify(self, builder: ImageBuilder, modules):
        classify_all(builder, modules)

    def forward(self, module: int, stage: int, bank: int = 0):
        return PortForward(module, stage, module % N_PORTS, bank)


@cocotb.test()
async def probe_traffic(dut):
    """Resets of 1 to 3 cycles under traffic of five modules on four ports."""
    await probe_activity(SwitchProbeBuild(), dut, "traffic")


@cocotb.test()
async def probe_transmit_backpressure(dut):
    """Resets of 1 to 3 cycles with every output holding tready low two cycles in three under traffic."""
    await probe_activity(SwitchProbeBuild(), dut, "transmit_backpressure")


@cocotb.test()
async def probe_commit(dut):
    """Resets of 1 to 3 cycles around a commit pending and done, with the module's packets in the pipeline."""
    await probe_activity(SwitchProbeBuild(), dut, "commit")


@cocotb.test()
async def probe_drop_mode(dut):
    """Resets of 1 to 3 cycles in the drain after drop mode on, in drop mode and after drop mode off."""
    await probe_activity(SwitchProbeBuild(), dut, "drop_mode")


@cocotb.test()
async def probe_sync_records(dut):
    """Resets of 1 to 3 cycles among sync records and stateful writes of both pipelines."""
    await probe_activity(SwitchProbeBuild(), dut, "sync_records")


@cocotb.test()
async def probe_record_burst(dut):
    """Resets of 1 to 3 cycles in a burst of records of every type."""
    await probe_activity(SwitchProbeBuild(), dut, "record_burst")


@cocotb.test()
async def probe_egress_writes(dut):
    """Resets of 1 to 3 cycles among egress configuration and stateful writes, with the stateful words updated by traffic."""
    await probe_activity(SwitchProbeBuild(), dut, "egress_writes")


@cocotb.test()
async def probe_register_access(dut):
    """Resets of 1 to 3 cycles with AXI4-Lite reads and writes in flight."""
    await probe_activity(SwitchProbeBuild(), dut, "register_access")


@cocotb.test()
async def probe_scrub_passes(dut):
    """Resets of 1 to 3 cycles in scrub passes over single-bit and double-bit errors."""
    await probe_activity(SwitchProbeBuild(), dut, "scrub_passes")


@cocotb.test()
async def probe_counter_reads(dut):
    """Resets of 1 to 3 cycles with counter reads in flight under traffic."""
    await probe_activity(SwitchProbeBuild(), dut, "counter_reads")


@cocotb.test()
async def probe_interrupts_raised(dut):
    """Resets of 1 to 3 cycles with every interrupt cause raised and none enabled."""
    await probe_activity(SwitchProbeBuild(), dut, "interrupts_raised")


@cocotb.test()
async def probe_interrupts_enabled(dut):
    """Resets of 1 to 3 cycles with every interrupt cause raised and enabled."""
    await probe_activity(SwitchProbeBuild(), dut, "interrupts_enabled")


@cocotb.test()
async def probe_writes_after_commit(dut):
    """Resets of 1 to 3 cycles among configuration writes to a module on bank 1."""
    await probe_activity(SwitchProbeBuild(), dut, "writes_after_commit")
