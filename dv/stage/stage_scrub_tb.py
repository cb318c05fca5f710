"""Scrub bus of the match-action stage, against doc/units.rst (Scrub bus) and doc/stage.rst (ECC)."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from dv.common.tb import parameter, reset, start_clock
from dv.stage import stage_model as sm
from dv.stage.stage_env import Bench

STAGE_ID = parameter("STAGE_ID", 0)
EGRESS = parameter("EGRESS", 0)
SIZES = sm.Sizes.from_parameters(
    {name: parameter(name, default) for name, default in sm.INGRESS_SIZES.parameters().items()}
)
ANSWER_LIMIT = 12

# Scrub classes of the stage tables
SCRUB_KEY_EXTRACT, SCRUB_KEY_MASK, SCRUB_SEGMENT, SCRUB_VLIW, SCRUB_BUCKET, SCRUB_ACTION = 3, 4, 5, 6, 7, 8


def scrub_request(ram_class, stage, row, egress=EGRESS):
    """scrub_req_t: egress, valid, class, stage, row from the top bit down."""
    return egress << 24 | 1 << 23 | ram_class << 19 | stage << 16 | row


async def start(dut):
    start_clock(dut.i_clk)
    bench = Bench(dut, STAGE_ID, bool(EGRESS))
    bench.idle_inputs()
    await reset(dut.i_clk, dut.i_rst_n)
    await bench.wait_init()
    return bench


async def write(dut, res, index, data, module=0, bank=0, inject=None, egress=EGRESS):
    await FallingEdge(dut.i_clk)
    dut.i_cfg.value = sm.CFG.pack(valid=1, egress=egress, res=res, stage=STAGE_ID, module_id=module, bank=bank,
                                  index=index, inject_single=int(inject == "single"),
                                  inject_double=int(inject == "double"), data=data)
    await FallingEdge(dut.i_clk)
    dut.i_cfg.value = 0
    for _ in range(3):
        await FallingEdge(dut.i_clk)


async def scrub(dut, ram_class, row, stage=STAGE_ID, egress=EGRESS):
    """One request; returns (single, double, data) of its one answer, or None."""
    await FallingEdge(dut.i_clk)
    dut.i_scrub.value = scrub_request(ram_class, stage, row, egress)
    await FallingEdge(dut.i_clk)
    dut.i_scrub.value = 0
    answers = []
    for _ in range(ANSWER_LIMIT):
        await FallingEdge(dut.i_clk)
        value = int(dut.o_scrub.value)
        if value >> 130 & 1:
            answers.append((value >> 129 & 1, value >> 128 & 1, value & (1 << 128) - 1))
    assert len(answers) <= 1, f"{len(answers)} answers to one request"
    return answers[0] if answers else None


@cocotb.test()
async def scrub_every_stage_table(dut):
    """Each stage class answers once, corrects a single-bit error in place
    and keeps reporting a double-bit error."""
    await start(dut)
    rng = random.Random(7)
    cases = [
        (sm.RES_KEY_EXTRACT, 0, 5, 1, SCRUB_KEY_EXTRACT, 11),
        (sm.RES_KEY_MASK, 0, 9, 0, SCRUB_KEY_MASK, 18),
        (sm.RES_SEGMENT, 0, 32, 1, SCRUB_SEGMENT, 65),
        (sm.RES_VLIW, 3, 5, 1, SCRUB_VLIW, (5 * 2 + 1) * 16 + 3),
        (sm.RES_EXACT_BUCKET, 7, 0, 0, SCRUB_BUCKET, 7),
        (sm.RES_EXACT_BUCKET, SIZES.buckets + 7, 0, 0, SCRUB_BUCKET, SIZES.buckets + 7),
        (sm.RES_ACTION, SIZES.action_rows - 164, 0, 0, SCRUB_ACTION, SIZES.action_rows - 164),
    ]
    for res, index, module, bank, ram_class, row in cases:
        data = rng.getrandbits(16) | 1 << 8
        await write(dut, res, index, data, module, bank, inject="single")
        assert await scrub(dut, ram_class, row) == (1, 0, data if ram_class == SCRUB_SEGMENT else 0), (
            f"class {ram_class} row {row} single")
        assert await scrub(dut, ram_class, row) == (0, 0, data if ram_class == SCRUB_SEGMENT else 0), (
            f"class {ram_class} row {row} not written back")
        await write(dut, res, index, data, module, bank, inject="double")
        for _ in range(2):
            single, double, _ = await scrub(dut, ram_class, row)
            assert (single, double) == (0, 1), f"class {ram_class} row {row} double"
        dut._log.info("class %d row %d: single corrected, double kept", ram_class, row)


@cocotb.test()
async def scrub_other_stage_ignored(dut):
    """A request for another stage or a class outside the stage gets no answer."""
    await start(dut)
    other = (STAGE_ID + 1) % 8
    assert await scrub(dut, SCRUB_VLIW, 0, stage=other) is None
    for ram_class in (0, 1, 2, 9):
        assert await scrub(dut, ram_class, 0) is None, f"class {ram_class} answered"
    assert await scrub(dut, SCRUB_VLIW, 0) == (0, 0, 0)
    dut._log.info("only this stage's table classes answer")


@cocotb.test()
async def scrub_other_pipeline_ignored(dut):
    """A request or a record with the other pipeline's egress bit is ignored."""
    await start(dut)
    other = 1 - EGRESS
    for ram_class in (SCRUB_KEY_EXTRACT, SCRUB_SEGMENT, SCRUB_VLIW, SCRUB_BUCKET, SCRUB_ACTION):
        assert await scrub(dut, ram_class, 0, egress=other) is None, f"class {ram_class} answered the other pipeline"
    await write(dut, sm.RES_VLIW, 2, 0x77, 4, 1, inject="double", egress=other)
    await write(dut, sm.RES_SEGMENT, 0, 0x55, 4, 1, inject="single", egress=other)
    assert await scrub(dut, SCRUB_VLIW, (4 * 2 + 1) * 16 + 2) == (0, 0, 0), "record of the other pipeline written"
    assert await scrub(dut, SCRUB_SEGMENT, 4 * 2 + 1) == (0, 0, 0), "record of the other pipeline written"
    await write(dut, sm.RES_SEGMENT, 0, 0x55, 4, 1, inject="single")
    assert await scrub(dut, SCRUB_SEGMENT, 4 * 2 + 1) == (1, 0, 0x55)
    dut._log.info("%s stage: only records and requests with egress bit %d are taken",
                  "egress" if EGRESS else "ingress", EGRESS)
