"""mns_ram_sp against a row model."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from dv.common.tb import parameter, start_clock, value


class RamSpModel:
    """Rows start unknown, the output changes only on a read."""

    def __init__(self, depth: int):
        self.rows: list[int | None] = [None] * depth
        self.read_data: int | None = None

    def clock(self, enable, write, addr, wr_data):
        if enable and write:
            self.rows[addr] = wr_data
        elif enable:
            self.read_data = self.rows[addr]


class RamSpBench:
    def __init__(self, dut):
        self.dut = dut
        self.depth = parameter("DEPTH")
        self.width = parameter("WIDTH")
        self.model = RamSpModel(self.depth)
        self.checked = 0
        start_clock(dut.i_clk)

    def check(self):
        expected = self.model.read_data
        if expected is not None:
            actual = value(self.dut.o_rd_data)
            assert actual == expected, f"read data {actual:#x}, expected {expected:#x}"
            self.checked += 1

    async def cycle(self, enable=0, write=0, addr=None, wr_data=None):
        """Check the output, then drive one cycle of inputs. Unused inputs get random values."""
        addr = random.randrange(self.depth) if addr is None else addr
        wr_data = self.data() if wr_data is None else wr_data
        await FallingEdge(self.dut.i_clk)
        self.check()
        self.dut.i_en.value = enable
        self.dut.i_we.value = write
        self.dut.i_addr.value = addr
        self.dut.i_wr_data.value = wr_data
        self.model.clock(enable, write, addr, wr_data)

    async def settle(self):
        await self.cycle()
        await self.cycle()

    def data(self) -> int:
        return random.getrandbits(self.width)


@cocotb.test()
async def write_then_read_every_row(dut):
    bench = RamSpBench(dut)
    dut._log.info("writing %d rows of %d bits", bench.depth, bench.width)
    for row in range(bench.depth):
        await bench.cycle(enable=1, write=1, addr=row, wr_data=bench.data())
    for row in random.sample(range(bench.depth), bench.depth):
        await bench.cycle(enable=1, addr=row)
    await bench.settle()
    assert bench.checked >= bench.depth


@cocotb.test()
async def output_holds_through_writes(dut):
    bench = RamSpBench(dut)
    row = random.randrange(bench.depth)
    await bench.cycle(enable=1, write=1, addr=row, wr_data=bench.data())
    await bench.cycle(enable=1, addr=row)
    held = bench.model.rows[row]

    # Writes to the row that was read, idle cycles and a disabled write
    for _ in range(6):
        await bench.cycle(enable=1, write=1, addr=row, wr_data=bench.data())
        await bench.cycle()
        await bench.cycle(enable=0, write=1)
        assert bench.model.read_data == held
    await bench.cycle(enable=1, addr=row)
    await bench.settle()
    assert bench.checked >= 18


@cocotb.test()
async def random_traffic(dut):
    bench = RamSpBench(dut)
    for row in range(bench.depth):
        await bench.cycle(enable=1, write=1, addr=row, wr_data=bench.data())
    for _ in range(1500):
        await bench.cycle(
            enable=int(random.random() < 0.8),
            write=int(random.random() < 0.4),
            addr=random.randrange(bench.depth),
            wr_data=bench.data(),
        )
    await bench.settle()
    dut._log.info("%d reads checked", bench.checked)
    assert bench.checked > 500
