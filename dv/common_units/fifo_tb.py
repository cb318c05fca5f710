"""mns_fifo against a deque."""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge

from dv.common.tb import parameter, reset, start_clock, value


class FifoBench:
    def __init__(self, dut):
        self.dut = dut
        self.depth = parameter("DEPTH")
        self.width = parameter("WIDTH")
        self.model: deque[int] = deque()
        self.pushed = 0
        self.popped = 0
        start_clock(dut.i_clk)

    async def start(self):
        self.dut.i_push.value = 0
        self.dut.i_pop.value = 0
        self.dut.i_push_data.value = 0
        await reset(self.dut.i_clk, self.dut.i_rst_n)
        self.model.clear()

    def check(self):
        count = len(self.model)
        assert value(self.dut.o_count) == count, f"count {value(self.dut.o_count)}, expected {count}"
        assert value(self.dut.o_empty) == int(count == 0)
        assert value(self.dut.o_full) == int(count == self.depth)
        if count:
            head = value(self.dut.o_pop_data)
            assert head == self.model[0], f"head {head:#x}, expected {self.model[0]:#x}"

    async def cycle(self, push_share: float, pop_share: float):
        await FallingEdge(self.dut.i_clk)
        self.step(push_share, pop_share)

    def step(self, push_share: float, pop_share: float):
        """Check, then push and pop at random where the model allows it."""
        self.check()
        push = len(self.model) < self.depth and random.random() < push_share
        pop = len(self.model) > 0 and random.random() < pop_share
        data = random.getrandbits(self.width)
        self.dut.i_push.value = int(push)
        self.dut.i_push_data.value = data
        self.dut.i_pop.value = int(pop)
        if pop:
            self.model.popleft()
            self.popped += 1
        if push:
            self.model.append(data)
            self.pushed += 1


@cocotb.test()
async def empty_after_reset(dut):
    bench = FifoBench(dut)
    await bench.start()
    for _ in range(4):
        await bench.cycle(0.0, 0.0)
    await bench.cycle(1.0, 0.0)
    await bench.cycle(0.0, 0.0)
    assert bench.pushed == 1


@cocotb.test()
async def fill_and_drain(dut):
    bench = FifoBench(dut)
    await bench.start()
    for _ in range(3):
        for _ in range(bench.depth + 4):
            await bench.cycle(1.0, 0.0)
        assert len(bench.model) == bench.depth
        for _ in range(bench.depth + 4):
            await bench.cycle(0.0, 1.0)
        assert len(bench.model) == 0
    await bench.cycle(0.0, 0.0)


@cocotb.test()
async def random_push_pop(dut):
    bench = FifoBench(dut)
    await bench.start()
    for push_share, pop_share in [(0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (1.0, 1.0)]:
        for _ in range(500):
            await bench.cycle(push_share, pop_share)
    await bench.cycle(0.0, 0.0)
    dut._log.info("%d pushed, %d popped", bench.pushed, bench.popped)
    assert bench.popped > 1000


@cocotb.test()
async def reset_under_traffic(dut):
    bench = FifoBench(dut)
    await bench.start()
    for _ in range(3 * bench.depth):
        await bench.cycle(0.7, 0.4)
    assert len(bench.model) > 0

    # Reset while pushing, then push in the first cycle after it
    dut.i_rst_n.value = 0
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    bench.model.clear()
    bench.step(1.0, 0.0)
    for _ in range(200):
        await bench.cycle(0.6, 0.6)
    await bench.cycle(0.0, 0.0)
