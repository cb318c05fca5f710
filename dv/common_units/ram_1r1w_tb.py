"""mns_ram_1r1w against a row model."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from dv.common.tb import parameter, start_clock, value


class Ram1r1wModel:
    """Rows start unknown, a read returns the row before a same-cycle write."""

    def __init__(self, depth: int):
        self.rows: list[int | None] = [None] * depth
        self.read_data: int | None = None

    def clock(self, wr_en, wr_addr, wr_data, rd_en, rd_addr):
        if rd_en:
            self.read_data = self.rows[rd_addr]
        if wr_en:
            self.rows[wr_addr] = wr_data


class Ram1r1wBench:
    def __init__(self, dut):
        self.dut = dut
        self.depth = parameter("DEPTH")
        self.width = parameter("WIDTH")
        self.model = Ram1r1wModel(self.depth)
        self.checked = 0
        start_clock(dut.i_clk)

    def check(self):
        expected = self.model.read_data
        if expected is not None:
            actual = value(self.dut.o_rd_data)
            assert actual == expected, f"read data {actual:#x}, expected {expected:#x}"
            self.checked += 1

    async def cycle(self, wr_en=0, wr_addr=None, wr_data=None, rd_en=0, rd_addr=None):
        """Check the output, then drive one cycle of inputs. Unused inputs get random values."""
        wr_addr = random.randrange(self.depth) if wr_addr is None else wr_addr
        wr_data = self.data() if wr_data is None else wr_data
        rd_addr = random.randrange(self.depth) if rd_addr is None else rd_addr
        await FallingEdge(self.dut.i_clk)
        self.check()
        self.dut.i_wr_en.value = wr_en
        self.dut.i_wr_addr.value = wr_addr
        self.dut.i_wr_data.value = wr_data
        self.dut.i_rd_en.value = rd_en
        self.dut.i_rd_addr.value = rd_addr
        self.model.clock(wr_en, wr_addr, wr_data, rd_en, rd_addr)

    async def settle(self):
        await self.cycle()
        await self.cycle()

    def data(self) -> int:
        return random.getrandbits(self.width)


@cocotb.test()
async def write_then_read_every_row(dut):
    bench = Ram1r1wBench(dut)
    dut._log.info("writing %d rows of %d bits", bench.depth, bench.width)
    for row in range(bench.depth):
        await bench.cycle(wr_en=1, wr_addr=row, wr_data=bench.data())
    for row in random.sample(range(bench.depth), bench.depth):
        await bench.cycle(rd_en=1, rd_addr=row)
    await bench.settle()
    assert bench.checked >= bench.depth


@cocotb.test()
async def read_during_write_returns_old_data(dut):
    bench = Ram1r1wBench(dut)
    rows = random.sample(range(bench.depth), min(bench.depth, 8))
    for row in rows:
        await bench.cycle(wr_en=1, wr_addr=row, wr_data=bench.data())
    for row in rows:
        old = bench.model.rows[row]
        await bench.cycle(wr_en=1, wr_addr=row, wr_data=bench.data(), rd_en=1, rd_addr=row)
        assert bench.model.read_data == old
        await bench.cycle(rd_en=1, rd_addr=row)
    await bench.settle()
    assert bench.checked >= 2 * len(rows)


@cocotb.test()
async def output_holds_between_reads(dut):
    bench = Ram1r1wBench(dut)
    row = random.randrange(bench.depth)
    await bench.cycle(wr_en=1, wr_addr=row, wr_data=bench.data())
    await bench.cycle(rd_en=1, rd_addr=row)
    held = bench.model.rows[row]

    # Overwrite the row that was read and others, with no read
    for _ in range(6):
        await bench.cycle(wr_en=1, wr_addr=row, wr_data=bench.data())
        await bench.cycle(wr_en=1, wr_addr=random.randrange(bench.depth), wr_data=bench.data())
        assert bench.model.read_data == held
    await bench.settle()
    assert bench.checked >= 12


@cocotb.test()
async def random_traffic(dut):
    bench = Ram1r1wBench(dut)
    for row in range(bench.depth):
        await bench.cycle(wr_en=1, wr_addr=row, wr_data=bench.data())

    # Alternate a narrow window, which makes the ports collide, with the full range
    for phase in range(4):
        base = random.randrange(bench.depth - 3)
        for _ in range(400):
            if phase % 2 == 0:
                wr_addr = base + random.randrange(4)
                rd_addr = base + random.randrange(4)
            else:
                wr_addr = random.randrange(bench.depth)
                rd_addr = random.randrange(bench.depth)
            await bench.cycle(
                wr_en=int(random.random() < 0.6),
                wr_addr=wr_addr,
                wr_data=bench.data(),
                rd_en=int(random.random() < 0.6),
                rd_addr=rd_addr,
            )
    await bench.settle()
    dut._log.info("%d reads checked", bench.checked)
    assert bench.checked > 500
