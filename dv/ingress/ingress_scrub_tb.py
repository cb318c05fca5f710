"""Scrub bus of the ingress VLAN map, against doc/units.rst (Scrub bus)."""

import cocotb
from cocotb.triggers import FallingEdge

from dv.common.tb import reset, start_clock
from dv.ingress import ingress_types as t

RES_VLAN_MAP = 0x01
SCRUB_VLAN_MAP = 0
ANSWER_LIMIT = 12
INPUTS = ("i_rx_tvalid", "i_rx_tdata", "i_rx_tkeep", "i_rx_tlast", "i_rx_tuser", "i_cfg", "i_scrub",
          "i_active_bank", "i_drop_mode", "i_maint_valid", "i_maint", "i_admit_result")


async def start(dut):
    start_clock(dut.i_clk)
    for name in INPUTS:
        getattr(dut, name).value = 0
    await reset(dut.i_clk, dut.i_rst_n)
    for _ in range(6000):
        await FallingEdge(dut.i_clk)
        if int(dut.o_init_done.value):
            return
    raise AssertionError("VLAN map sweep did not finish")


async def write_row(dut, vid, data, inject=None):
    await FallingEdge(dut.i_clk)
    dut.i_cfg.value = t.CFG.pack(valid=1, res=RES_VLAN_MAP, index=vid, data=data,
                                 inject_single=int(inject == "single"), inject_double=int(inject == "double"))
    await FallingEdge(dut.i_clk)
    dut.i_cfg.value = 0
    for _ in range(3):
        await FallingEdge(dut.i_clk)


async def scrub(dut, ram_class, row):
    """scrub_req_t is valid, class, stage, row from the top bit down; returns (single, double) or None."""
    await FallingEdge(dut.i_clk)
    dut.i_scrub.value = 1 << 23 | ram_class << 19 | row
    await FallingEdge(dut.i_clk)
    dut.i_scrub.value = 0
    answers = []
    for _ in range(ANSWER_LIMIT):
        await FallingEdge(dut.i_clk)
        value = int(dut.o_scrub.value)
        if value >> 130 & 1:
            answers.append((value >> 129 & 1, value >> 128 & 1))
    assert len(answers) <= 1, f"{len(answers)} answers to one request"
    return answers[0] if answers else None


@cocotb.test()
async def scrub_vlan_map(dut):
    """A single-bit error is corrected in place, a double-bit error stays,
    and other classes get no answer from ingress."""
    await start(dut)
    for vid in (0, 1234, 4095):
        await write_row(dut, vid, 0x5, inject="single")
        assert await scrub(dut, SCRUB_VLAN_MAP, vid) == (1, 0), f"VID {vid} single"
        assert await scrub(dut, SCRUB_VLAN_MAP, vid) == (0, 0), f"VID {vid} not written back"
        await write_row(dut, vid, 0x5, inject="double")
        for _ in range(2):
            assert await scrub(dut, SCRUB_VLAN_MAP, vid) == (0, 1), f"VID {vid} double"
        dut._log.info("VID %d: single corrected, double kept", vid)
    for ram_class in (1, 2, 3, 9):
        assert await scrub(dut, ram_class, 0) is None, f"class {ram_class} answered"
    dut._log.info("only the VLAN map class answers")


@cocotb.test()
async def egress_scrub_ignored(dut):
    """A scrub request with the egress select gets no answer from ingress."""
    await start(dut)
    await write_row(dut, 77, 0x5, inject="single")
    await FallingEdge(dut.i_clk)
    dut.i_scrub.value = 1 << 24 | 1 << 23 | SCRUB_VLAN_MAP << 19 | 77
    await FallingEdge(dut.i_clk)
    dut.i_scrub.value = 0
    for _ in range(ANSWER_LIMIT):
        await FallingEdge(dut.i_clk)
        assert not int(dut.o_scrub.value) >> 130 & 1, "ingress answered an egress scrub request"
    assert await scrub(dut, SCRUB_VLAN_MAP, 77) == (1, 0), "the ingress scrub after it did not find the error"
    dut._log.info("egress scrub ignored, the row still holds its single-bit error")
