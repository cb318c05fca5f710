"""Switch top-level reset tests"""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge
from cocotbext.axi import AxiStreamFrame

from dv.model.image import ImageBuilder
from dv.model.mns_model import constants as c
from dv.model.programs import build_image
from dv.switch_top.switch_env import N_PORTS, SwitchEnv, beat_tuser
from dv.switch_top.switch_ports import SwitchPorts
from dv.switch_top.switch_tb import IMAGE_DIR, PortForward, classify_all, forward_image, tagged_frame
from dv.top.fast_axis import StartBitSink
from dv.top.reset_tb import (
    RESET_LENGTHS,
    SETTLE_CYCLES,
    SYNC_WORDS,
    ResetWatch,
    check_held,
    cut_packet_sequence,
    irq_reset_sequence,
    pulse_reset,
    short_resets_sequence,
    writes_reset_sequence,
)
from dv.top.top_env import SentFrame, record_frame

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}

READIES = (*(f"rx{port}_tready" for port in range(N_PORTS)), "mgmt_tready")
VALIDS = (*(f"rx{port}_tvalid" for port in range(N_PORTS)), "mgmt_tvalid")
HELD_MODULE = 5
AFTER_MODULES = (5, 6, 7, 8)
CUT_OUTPUT = 1


class HeldHostSwitchEnv(SwitchEnv):
    """Switch environment whose stream models hold their state through the block's reset."""

    source_reset = False


@cocotb.test()
async def readies_low_in_reset(dut):
    """Every ready low in every cycle with i_rst_n low, for resets of 1 to 5 cycles, with a frame on every port and a record offered."""
    env = await HeldHostSwitchEnv.create(dut)
    await env.start()
    watch = ResetWatch(env, READIES, VALIDS)
    generator = random.Random(34)
    for length in RESET_LENGTHS:
        # Offer a frame on every port and a sync record from the cycle before the reset
        await FallingEdge(dut.clk)
        frames = [tagged_frame(HELD_MODULE, 60 + 40 * port, generator) for port in range(N_PORTS)]
        for port, frame in enumerate(frames):
            env.rx_ports[port].send_nowait(AxiStreamFrame(frame, tuser=beat_tuser(len(frame))))
        env.mgmt.send_nowait(record_frame(SYNC_WORDS))
        await pulse_reset(env, length, watch)
        dut._log.info("cycle %d: released after %d cycles of reset with every stream offering a transfer", env.cycle, length)

        # The held transfers belong to the run after the reset
        for port, frame in enumerate(frames):
            env.ports[port].sent.append(SentFrame(frame, note="held"))
        env.model.load_words(SYNC_WORDS)
        await env.wait_init()
        await ClockCycles(dut.clk, SETTLE_CYCLES)
        check_held(env, (*(f"rx{port}" for port in range(N_PORTS)), "mgmt"), length)
        sync_count = await env.read(c.REG_SYNC_COUNT)
        if sync_count != 1:
            env.error(f"SYNC_COUNT {sync_count} after the sync record held through a {length}-cycle reset")
    for line in watch.failures("readies"):
        env.error(line)
    env.assert_clean()

    # Traffic on every port after the last reset
    await env.load_image(forward_image(IMAGE_DIR / "forward_readies.img"))
    for port in range(N_PORTS):
        for module in AFTER_MODULES:
            await env.send(tagged_frame(module, 60 + 30 * port, generator), note="after", port=port)
    await env.finish()
    env.report_outcomes()
    unclassified = env.model.counters[c.OPERATOR_MODULE][3 + c.DROP_UNCLASSIFIED]
    assert unclassified == N_PORTS, f"the model counts {unclassified} held frames as unclassified after the last reset"
    assert len(env.tx_checked) == N_PORTS * len(AFTER_MODULES), f"{len(env.tx_checked)} packets left"


@cocotb.test()
async def short_resets_under_traffic(dut):
    """Resets of 1 to 5 cycles in the middle of traffic on four ports, each followed by the sweep, then checked traffic."""
    name = "forward_short_resets_small.img" if c.LAYOUT_SMALL else "forward_short_resets.img"
    await short_resets_sequence(await SwitchEnv.create(dut), SwitchPorts(), forward_image(IMAGE_DIR / name))


class CutReceiverSwitchEnv(SwitchEnv):
    """Switch environment whose receivers are not reset with the block and discard a cut packet at the next start beat."""

    sink_reset = False
    tx_sink_class = StartBitSink


def forward_module(module: int) -> ImageBuilder:
    builder = ImageBuilder()
    classify_all(builder, [module])
    build_image([PortForward(module, module % c.N_STAGES, CUT_OUTPUT)], builder)
    return builder


@cocotb.test()
async def reset_cuts_transmit_packet(dut):
    """Resets of 1 to 5 cycles after 3 to 10 beats of a 9,000-byte packet on one output, with receivers that are not reset."""
    env = await CutReceiverSwitchEnv.create(dut)
    valids = [f"tx{port}_tvalid" for port in range(N_PORTS)]
    await cut_packet_sequence(env, SwitchPorts(), forward_module, env.tx_ports[CUT_OUTPUT], f"tx{CUT_OUTPUT}", valids)


@cocotb.test()
async def one_cycle_reset_with_irq_raised(dut):
    """A one-cycle reset with o_irq high on the sync cause and frames of module 1 in flight on four ports."""
    await irq_reset_sequence(await SwitchEnv.create(dut), SwitchPorts(), forward_module)


@cocotb.test()
async def one_cycle_reset_during_writes(dut):
    """A one-cycle reset 80 cycles into 300 back-to-back VLAN map writes, with module 1 on bank 1."""
    await writes_reset_sequence(await SwitchEnv.create(dut), SwitchPorts(), forward_module)
