"""Scrub bus of the deparser program, against doc/units.rst (Scrub bus)."""

import cocotb
from cocotb.triggers import FallingEdge

from dv.common.scrub_port import scrub, wait_init
from dv.common.tb import parameter, reset, start_clock
from dv.parser import mns_types as t

RES_DEPARSE = 0x30
SCRUB_DEPARSER = 2
INPUTS = ("i_ahead", "i_hv", "i_side", "i_cfg", "i_scrub", "i_hc_window", "i_hc_window_len", "i_hc_record")


async def write_program(dut, module, bank, inject=None, egress=0):
    await FallingEdge(dut.i_clk)
    dut.i_cfg.value = t.CFG.pack(egress=egress, valid=1, res=RES_DEPARSE, module_id=module, bank=bank, index=0, data=0x5,
                                 inject_single=int(inject == "single"), inject_double=int(inject == "double"))
    await FallingEdge(dut.i_clk)
    dut.i_cfg.value = 0
    for _ in range(3):
        await FallingEdge(dut.i_clk)


@cocotb.test()
async def scrub_program_rows(dut):
    """A single-bit error is corrected in place, a double-bit error stays,
    and other classes get no answer from the deparser."""
    start_clock(dut.i_clk)
    for name in INPUTS:
        getattr(dut, name).value = 0
    await reset(dut.i_clk, dut.i_rst_n)
    await wait_init(dut, 500)
    for module, bank in ((0, 0), (13, 1), (32, 1)):
        row = module * 2 + bank
        await write_program(dut, module, bank, inject="single")
        assert await scrub(dut, SCRUB_DEPARSER, row) == (1, 0, 0), f"row {row} single"
        assert await scrub(dut, SCRUB_DEPARSER, row) == (0, 0, 0), f"row {row} not written back"
        await write_program(dut, module, bank, inject="double")
        for _ in range(2):
            assert await scrub(dut, SCRUB_DEPARSER, row) == (0, 1, 0), f"row {row} double"
        dut._log.info("row %d: single corrected, double kept", row)
    for ram_class in (0, 1, 3, 9):
        assert await scrub(dut, ram_class, 0) is None, f"class {ram_class} answered"
    dut._log.info("only the deparser class answers")


@cocotb.test()
async def scrub_egress_select(dut):
    """Only requests and records whose egress bit matches the unit's mode
    reach its program rows."""
    own = parameter("EGRESS", 0)
    other = 1 - own
    own_bit = t.SCRUB_EGRESS if own else 0
    other_bit = t.SCRUB_EGRESS if other else 0
    start_clock(dut.i_clk)
    for name in INPUTS:
        getattr(dut, name).value = 0
    await reset(dut.i_clk, dut.i_rst_n)
    await wait_init(dut, 500)

    # A single-bit error written by the unit's own record
    await write_program(dut, 17, 0, inject="single", egress=own)
    assert await scrub(dut, SCRUB_DEPARSER, 34 | other_bit) is None, "request of the other pipeline answered"
    assert await scrub(dut, SCRUB_DEPARSER, 34 | own_bit) == (1, 0, 0), "own request not answered"
    assert await scrub(dut, SCRUB_DEPARSER, 34 | own_bit) == (0, 0, 0), "row not corrected"

    # A double-bit error written by the other pipeline's record is not taken
    await write_program(dut, 17, 0, inject="double", egress=other)
    assert await scrub(dut, SCRUB_DEPARSER, 34 | own_bit) == (0, 0, 0), "record of the other pipeline taken"
    dut._log.info("unit with EGRESS = %d answered only its own requests and records", own)
