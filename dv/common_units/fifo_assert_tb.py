"""mns_fifo assertions on misuse. Each test stops the simulator, so each runs alone."""

import cocotb
from cocotb.regression import SimFailure
from cocotb.triggers import FallingEdge

from dv.common_units.fifo_tb import FifoBench


@cocotb.test(expect_error=SimFailure)
async def push_when_full_is_flagged(dut):
    bench = FifoBench(dut)
    await bench.start()
    for _ in range(bench.depth):
        await bench.cycle(1.0, 0.0)
    await FallingEdge(dut.i_clk)
    bench.check()
    dut.i_push.value = 1
    for _ in range(4):
        await FallingEdge(dut.i_clk)


@cocotb.test(expect_error=SimFailure)
async def pop_when_empty_is_flagged(dut):
    bench = FifoBench(dut)
    await bench.start()
    await FallingEdge(dut.i_clk)
    bench.check()
    dut.i_pop.value = 1
    for _ in range(4):
        await FallingEdge(dut.i_clk)
