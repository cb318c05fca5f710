"""Scrub bus of the parser program, against doc/units.rst (Scrub bus)."""

import cocotb
from cocotb.triggers import FallingEdge

from dv.common.scrub_port import scrub, wait_init
from dv.common.tb import reset, start_clock
from dv.parser import mns_types as t

SCRUB_PARSER = 1
INPUTS = ("i_ahead", "i_window", "i_side", "i_cfg", "i_scrub", "i_rd_en", "i_rd_slot")


async def write_entry(dut, res, index, module, bank, inject=None):
    await FallingEdge(dut.i_clk)
    dut.i_cfg.value = t.CFG.pack(valid=1, res=res, module_id=module, bank=bank, index=index, data=0x5,
                                 inject_single=int(inject == "single"), inject_double=int(inject == "double"))
    await FallingEdge(dut.i_clk)
    dut.i_cfg.value = 0
    for _ in range(3):
        await FallingEdge(dut.i_clk)


@cocotb.test()
async def scrub_program_rows(dut):
    """One request reads a module's whole program row: errors in any state
    or transition entry are answered, single-bit ones corrected in place."""
    start_clock(dut.i_clk)
    for name in INPUTS:
        getattr(dut, name).value = 0
    await reset(dut.i_clk, dut.i_rst_n)
    await wait_init(dut, 500)
    for module, bank, res, index in ((0, 0, t.RES_PARSE_STATE, 0), (7, 1, t.RES_PARSE_STATE, 15),
                                     (32, 1, t.RES_PARSE_TRANS, 31), (20, 0, t.RES_PARSE_TRANS, 4)):
        row = module * 2 + bank
        await write_entry(dut, res, index, module, bank, inject="single")
        assert await scrub(dut, SCRUB_PARSER, row) == (1, 0, 0), f"row {row} single"
        assert await scrub(dut, SCRUB_PARSER, row) == (0, 0, 0), f"row {row} not written back"
        await write_entry(dut, res, index, module, bank, inject="double")
        for _ in range(2):
            assert await scrub(dut, SCRUB_PARSER, row) == (0, 1, 0), f"row {row} double"
        dut._log.info("row %d entry %#x/%d: single corrected, double kept", row, res, index)

    # Both kinds in one row answer as a double-bit error, and the single is corrected
    await write_entry(dut, t.RES_PARSE_STATE, 3, 9, 0, inject="single")
    await write_entry(dut, t.RES_PARSE_TRANS, 5, 9, 0, inject="double")
    assert await scrub(dut, SCRUB_PARSER, 18) == (0, 1, 0)
    await write_entry(dut, t.RES_PARSE_TRANS, 5, 9, 0)
    assert await scrub(dut, SCRUB_PARSER, 18) == (0, 0, 0), "single entry not corrected with the double"
    for ram_class in (0, 2, 3, 9):
        assert await scrub(dut, ram_class, 18) is None, f"class {ram_class} answered"
    dut._log.info("mixed row answered as double, other classes ignored")
