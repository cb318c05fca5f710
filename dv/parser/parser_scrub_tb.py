"""Scrub bus of the parser program, against doc/units.rst (Scrub bus)."""

import cocotb
from cocotb.triggers import FallingEdge

from dv.common.scrub_port import scrub, wait_init
from dv.common.tb import parameter, reset, start_clock
from dv.parser import mns_types as t

SCRUB_PARSER = 1
INPUTS = ("i_ahead", "i_window", "i_window_len", "i_side", "i_meta", "i_cfg", "i_scrub", "i_rd_en", "i_rd_slot")


async def write_entry(dut, res, index, module, bank, inject=None, egress=0):
    await FallingEdge(dut.i_clk)
    dut.i_cfg.value = t.CFG.pack(egress=egress, valid=1, res=res, module_id=module, bank=bank, index=index, data=0x5,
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
    await write_entry(dut, t.RES_PARSE_STATE, 2, 11, 1, inject="single", egress=own)
    assert await scrub(dut, SCRUB_PARSER, 23 | other_bit) is None, "request of the other pipeline answered"
    assert await scrub(dut, SCRUB_PARSER, 23 | own_bit) == (1, 0, 0), "own request not answered"
    assert await scrub(dut, SCRUB_PARSER, 23 | own_bit) == (0, 0, 0), "row not corrected"

    # A double-bit error written by the other pipeline's record is not taken
    await write_entry(dut, t.RES_PARSE_TRANS, 6, 11, 1, inject="double", egress=other)
    assert await scrub(dut, SCRUB_PARSER, 23 | own_bit) == (0, 0, 0), "record of the other pipeline taken"
    dut._log.info("unit with EGRESS = %d answered only its own requests and records", own)
