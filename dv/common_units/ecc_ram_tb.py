"""mns_ecc_ram against a cycle model of the scrub port in doc/units.rst (Scrub bus)."""

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from dv.common.tb import parameter, reset, start_clock, value

CLEAN, SINGLE, DOUBLE = 0, 1, 2

# Register-file macros as (rows, width, area in 0.01 um2), doc/units.rst (RAM wrappers)
MACROS = [(32, 46, 10214), (64, 64, 23408), (128, 64, 28090)]


def ecc_bits(data_width: int) -> int:
    """Check bits of the extended Hamming code."""
    parity = 1
    while (1 << parity) < data_width + parity + 1:
        parity += 1
    return parity + 1


def tile_rows(depth: int, code_width: int) -> int:
    """Rows of the tile that covers the array in the least area."""

    def area(macro):
        rows, width, unit_area = macro
        return -(-depth // rows) * -(-code_width // width) * unit_area

    best = min(MACROS, key=area)
    return min(best[0], depth)


class EccRamModel:
    """Rows hold data and an error kind. Injection flips code bit 0, or bits 0 and 1.

    clock() takes the inputs of one cycle and leaves read_out and scrub_out
    as the outputs of the next one.
    """

    def __init__(self, depth: int):
        self.depth = depth
        self.data = [0] * depth
        self.error = [CLEAN] * depth
        self.read_out = None
        self.scrub_pending = None
        self.scrub_out = None
        self.writeback = None

    def stored_data(self, row: int) -> int:
        # A double error leaves data bits 0 and 1 flipped, a single one is corrected
        return self.data[row] ^ 0b11 if self.error[row] == DOUBLE else self.data[row]

    def clock(self, wr, rd, scrub):
        wr_en, wr_addr, wr_data, kind = wr
        rd_en, rd_addr = rd
        row_written = lambda row: wr_en and wr_addr == row  # noqa: E731

        # Write-back: started in the answer cycle, done in a cycle without a write
        writeback_now = None
        if self.scrub_out is not None:
            row, kind_read, data, written_at_read = self.scrub_out
            if kind_read == SINGLE and not written_at_read and not row_written(row):
                next_writeback = (row, data)
            else:
                next_writeback = None
        elif self.writeback is not None:
            row, data = self.writeback
            if row_written(row):
                next_writeback = None
            elif not wr_en:
                writeback_now = self.writeback
                next_writeback = None
            else:
                next_writeback = self.writeback
        else:
            next_writeback = None

        # Scrub read in a cycle with no packet read and no write-back pending
        scrub_out = None
        if self.scrub_pending is not None and not rd_en and self.writeback is None:
            row = self.scrub_pending
            scrub_out = (row, self.error[row], self.stored_data(row), row_written(row))
            self.scrub_pending = None
        if scrub is not None:
            self.scrub_pending = scrub

        self.read_out = (self.stored_data(rd_addr), self.error[rd_addr]) if rd_en else None
        self.scrub_out = scrub_out
        self.writeback = next_writeback

        # Rows at the end of the cycle
        if wr_en:
            self.data[wr_addr] = wr_data
            self.error[wr_addr] = kind
        elif writeback_now is not None:
            row, data = writeback_now
            self.data[row] = data
            self.error[row] = CLEAN


class EccRamBench:
    def __init__(self, dut):
        self.dut = dut
        self.depth = parameter("DEPTH")
        self.width = parameter("DATA_W")
        # A tile sweep writes one row of every tile per cycle
        if parameter("SWEEP_TILES", 0):
            self.sweep_rows = tile_rows(self.depth, self.width + ecc_bits(self.width))
        else:
            self.sweep_rows = self.depth
        self.model = EccRamModel(self.depth)
        self.checked_reads = 0
        self.checked_scrubs = 0
        self.scrub_errors = {CLEAN: 0, SINGLE: 0, DOUBLE: 0}
        start_clock(dut.i_clk)

    async def start(self):
        dut = self.dut
        for name in ("i_wr_en", "i_rd_en", "i_scrub_en", "i_wr_inject_single", "i_wr_inject_double"):
            getattr(dut, name).value = 0
        dut.i_wr_addr.value = 0
        dut.i_wr_data.value = 0
        dut.i_rd_addr.value = 0
        dut.i_scrub_addr.value = 0
        await reset(dut.i_clk, dut.i_rst_n)
        cycles = 0
        while True:
            await RisingEdge(dut.i_clk)
            cycles += 1
            await FallingEdge(dut.i_clk)
            if value(dut.o_init_done):
                break
            assert cycles <= self.sweep_rows + 2, "init sweep too long"
        dut._log.info("init sweep of %d rows done after %d cycles", self.sweep_rows, cycles)
        assert cycles >= self.sweep_rows - 1, f"init sweep done after {cycles} cycles"

    def check_outputs(self):
        dut = self.dut
        model = self.model
        read = model.read_out
        single = value(dut.o_rd_single)
        double = value(dut.o_rd_double)
        if read is None:
            assert not single and not double, "read flags without a read"
        else:
            data, kind = read
            assert single == (kind == SINGLE), f"read single {single}, expected kind {kind}"
            assert double == (kind == DOUBLE), f"read double {double}, expected kind {kind}"
            if kind != DOUBLE:
                assert value(dut.o_rd_data) == data, "read data"
            self.checked_reads += 1
        scrub = model.scrub_out
        assert value(dut.o_scrub_valid) == (scrub is not None), "scrub answer timing"
        if scrub is not None:
            row, kind, data, _ = scrub
            assert value(dut.o_scrub_single) == (kind == SINGLE), f"scrub single of row {row}"
            assert value(dut.o_scrub_double) == (kind == DOUBLE), f"scrub double of row {row}"
            if kind != DOUBLE:
                assert value(dut.o_scrub_data) == data, f"scrub data of row {row}"
            self.checked_scrubs += 1
            self.scrub_errors[kind] += 1
        else:
            assert not value(dut.o_scrub_single) and not value(dut.o_scrub_double), "scrub flags"

    async def cycle(self, wr=None, rd=None, scrub=None):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.check_outputs()
        wr = wr or (0, 0, 0, CLEAN)
        rd = rd or (0, 0)
        wr_en, wr_addr, wr_data, kind = wr
        dut.i_wr_en.value = wr_en
        dut.i_wr_addr.value = wr_addr
        dut.i_wr_data.value = wr_data
        dut.i_wr_inject_single.value = int(kind == SINGLE)
        dut.i_wr_inject_double.value = int(kind == DOUBLE)
        dut.i_rd_en.value = rd[0]
        dut.i_rd_addr.value = rd[1]
        dut.i_scrub_en.value = int(scrub is not None)
        dut.i_scrub_addr.value = 0 if scrub is None else scrub
        self.model.clock(wr, rd, scrub)

    def scrub_idle(self) -> bool:
        model = self.model
        return model.scrub_pending is None and model.scrub_out is None

    def random_write(self, rows, error_rate=0.3):
        kind = CLEAN
        roll = random.random()
        if roll < error_rate / 2:
            kind = SINGLE
        elif roll < error_rate:
            kind = DOUBLE
        return (1, random.choice(rows), random.getrandbits(self.width), kind)


async def run_random(dut, cycles: int, write_rate: float, read_rate: float, rows_used: int):
    bench = EccRamBench(dut)
    await bench.start()
    rows = list(range(min(bench.depth, rows_used)))
    dut._log.info("random traffic for %d cycles on %d rows", cycles, len(rows))
    gap = 0
    for _ in range(cycles):
        wr = bench.random_write(rows) if random.random() < write_rate else None
        rd = (1, random.choice(rows)) if random.random() < read_rate else None
        scrub = None
        gap += 1
        if bench.scrub_idle() and gap >= 4:
            scrub = random.choice(rows)
            gap = 0
        await bench.cycle(wr=wr, rd=rd, scrub=scrub)
    for _ in range(8):
        await bench.cycle()
    dut._log.info("checked %d reads and %d scrubs, scrub outcomes %s",
                  bench.checked_reads, bench.checked_scrubs, bench.scrub_errors)
    return bench


@cocotb.test()
async def scrub_corrects_single_errors(dut):
    bench = EccRamBench(dut)
    await bench.start()
    rows = random.sample(range(bench.depth), min(bench.depth, 8))
    dut._log.info("injecting single errors in rows %s", rows)
    for row in rows:
        await bench.cycle(wr=(1, row, random.getrandbits(bench.width), SINGLE))
    for row in rows:
        await bench.cycle(scrub=row)
        while not bench.scrub_idle():
            await bench.cycle()
        for _ in range(2):
            await bench.cycle()
    for row in rows:
        assert bench.model.error[row] == CLEAN, f"row {row} still in error in the model"
        await bench.cycle(rd=(1, row))
    await bench.cycle()
    await bench.cycle()
    assert bench.scrub_errors[SINGLE] == len(rows)
    assert bench.checked_reads == len(rows)


@cocotb.test()
async def scrub_leaves_double_errors(dut):
    bench = EccRamBench(dut)
    await bench.start()
    row = random.randrange(bench.depth)
    await bench.cycle(wr=(1, row, random.getrandbits(bench.width), DOUBLE))
    for _ in range(2):
        await bench.cycle(scrub=row)
        while not bench.scrub_idle():
            await bench.cycle()
        await bench.cycle()
    await bench.cycle(rd=(1, row))
    await bench.cycle()
    await bench.cycle()
    assert bench.scrub_errors[DOUBLE] == 2
    assert bench.model.error[row] == DOUBLE


@cocotb.test()
async def write_racing_writeback_wins(dut):
    bench = EccRamBench(dut)
    await bench.start()
    row = random.randrange(bench.depth)
    # A write of the row in the read cycle, the answer cycle and the cycle after
    for offset in range(4):
        await bench.cycle(wr=(1, row, random.getrandbits(bench.width), SINGLE))
        await bench.cycle(scrub=row)
        newer = random.getrandbits(bench.width)
        for step in range(5):
            wr = (1, row, newer, CLEAN) if step == offset else None
            await bench.cycle(wr=wr)
        await bench.cycle(rd=(1, row))
        await bench.cycle()
        await bench.cycle()
        assert bench.model.data[row] == newer and bench.model.error[row] == CLEAN
    dut._log.info("a write of the row at four offsets from the scrub read won each time")


@cocotb.test()
async def scrub_waits_for_idle_read_port(dut):
    bench = EccRamBench(dut)
    await bench.start()
    row = random.randrange(bench.depth)
    await bench.cycle(wr=(1, row, random.getrandbits(bench.width), SINGLE))
    await bench.cycle(scrub=row)
    for _ in range(20):
        await bench.cycle(rd=(1, random.randrange(bench.depth)))
        assert bench.model.scrub_out is None
    while not bench.scrub_idle():
        await bench.cycle()
    for _ in range(3):
        await bench.cycle()
    assert bench.scrub_errors[SINGLE] == 1


@cocotb.test()
async def random_traffic_with_scrubs(dut):
    # Check that a forced array is built on macro tiles
    if parameter("FORCE_MACRO", 0):
        dut._log.info("checking that the forced rows are on macro tiles")
        assert hasattr(dut.u_ram, "g_macro") and not hasattr(dut.u_ram, "g_array")
    bench = await run_random(dut, cycles=3000, write_rate=0.4, read_rate=0.5, rows_used=12)
    assert bench.checked_scrubs > 200
    assert bench.scrub_errors[SINGLE] > 10 and bench.scrub_errors[DOUBLE] > 10
