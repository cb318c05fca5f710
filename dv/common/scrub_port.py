"""Requests and answers on the scrub bus of one unit, from doc/units.rst (Scrub bus)."""

from cocotb.triggers import FallingEdge

ANSWER_LIMIT = 12


async def scrub(dut, ram_class, row, stage=0):
    """Send one scrub_req_t (valid, class, stage, row from the top bit down)
    and return (single, double, data) of its one answer, or None."""
    await FallingEdge(dut.i_clk)
    dut.i_scrub.value = 1 << 23 | ram_class << 19 | stage << 16 | row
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


async def wait_init(dut, limit):
    for _ in range(limit):
        await FallingEdge(dut.i_clk)
        if int(dut.o_init_done.value):
            return
    raise AssertionError("init sweep did not finish")
