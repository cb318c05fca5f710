"""mns_tcam against an entry model."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from dv.common.tb import parameter, reset, start_clock, value


class TcamModel:
    """Mask bit 1 compares the key bit. A search sees the entries before a same-cycle write."""

    def __init__(self, depth: int):
        self.depth = depth
        self.valid = [False] * depth
        self.value: list[int | None] = [None] * depth
        self.mask: list[int | None] = [None] * depth
        self.hit = 0

    def reset(self):
        self.valid = [False] * self.depth
        self.hit = 0

    def match(self, key: int) -> int:
        hit = 0
        for entry in range(self.depth):
            if self.valid[entry] and (key ^ self.value[entry]) & self.mask[entry] == 0:
                hit |= 1 << entry
        return hit

    def clock(self, wr_en, wr_addr, wr_valid, wr_value, wr_mask, search_en, key):
        if search_en:
            self.hit = self.match(key)
        if wr_en:
            self.valid[wr_addr] = bool(wr_valid)
            self.value[wr_addr] = wr_value
            self.mask[wr_addr] = wr_mask


class TcamBench:
    def __init__(self, dut):
        self.dut = dut
        self.depth = parameter("DEPTH")
        self.width = parameter("WIDTH")
        self.model = TcamModel(self.depth)
        self.hits_seen = 0
        self.checked = 0
        start_clock(dut.i_clk)

    async def start(self):
        self.idle()
        await reset(self.dut.i_clk, self.dut.i_rst_n)
        self.model.reset()

    def idle(self):
        self.dut.i_wr_en.value = 0
        self.dut.i_wr_addr.value = 0
        self.dut.i_wr_valid.value = 0
        self.dut.i_wr_value.value = 0
        self.dut.i_wr_mask.value = 0
        self.dut.i_search_en.value = 0
        self.dut.i_search_key.value = 0

    def check(self):
        actual = value(self.dut.o_hit)
        assert actual == self.model.hit, f"hit {actual:#x}, expected {self.model.hit:#x}"
        self.checked += 1
        if actual:
            self.hits_seen += 1

    def random_mask(self) -> int:
        density = random.choice([0.0, 0.1, 0.5, 0.9, 1.0])
        mask = 0
        for bit in range(self.width):
            if random.random() < density:
                mask |= 1 << bit
        return mask

    def key_near(self, entry: int) -> int:
        """A key that matches the entry, or one that differs in a compared bit."""
        stored = self.model.value[entry]
        mask = self.model.mask[entry]
        if stored is None:
            return random.getrandbits(self.width)
        key = stored ^ (random.getrandbits(self.width) & ~mask & ((1 << self.width) - 1))
        if mask and random.random() < 0.3:
            compared = [bit for bit in range(self.width) if mask >> bit & 1]
            key ^= 1 << random.choice(compared)
        return key

    async def cycle(self, write=None, search_key=None):
        await FallingEdge(self.dut.i_clk)
        self.step(write, search_key)

    def step(self, write=None, search_key=None):
        """Check the hit vector, then drive one cycle. write is (addr, valid, value, mask)."""
        self.check()
        wr_en = write is not None
        wr_addr, wr_valid, wr_value, wr_mask = write if wr_en else (0, 0, 0, 0)
        search_en = search_key is not None
        key = search_key if search_en else random.getrandbits(self.width)
        self.dut.i_wr_en.value = int(wr_en)
        self.dut.i_wr_addr.value = wr_addr
        self.dut.i_wr_valid.value = wr_valid
        self.dut.i_wr_value.value = wr_value
        self.dut.i_wr_mask.value = wr_mask
        self.dut.i_search_en.value = int(search_en)
        self.dut.i_search_key.value = key
        self.model.clock(wr_en, wr_addr, wr_valid, wr_value, wr_mask, search_en, key)

    def random_write(self, valid_share=0.9):
        return (
            random.randrange(self.depth),
            int(random.random() < valid_share),
            random.getrandbits(self.width),
            self.random_mask(),
        )

    async def fill(self):
        for entry in range(self.depth):
            await self.cycle(write=(entry, 1, random.getrandbits(self.width), self.random_mask()))


@cocotb.test()
async def no_hits_after_reset(dut):
    bench = TcamBench(dut)
    await bench.start()
    for _ in range(8):
        await bench.cycle(search_key=random.getrandbits(bench.width))
    await bench.cycle(search_key=0)
    await bench.cycle()
    assert bench.hits_seen == 0


@cocotb.test()
async def random_entries_and_keys(dut):
    bench = TcamBench(dut)
    await bench.start()
    await bench.fill()
    for _ in range(1500):
        entry = random.randrange(bench.depth)
        write = bench.random_write() if random.random() < 0.3 else None
        key = bench.key_near(entry) if random.random() < 0.85 else None
        await bench.cycle(write=write, search_key=key)
    await bench.cycle()
    dut._log.info("%d searches checked, %d with hits", bench.checked, bench.hits_seen)
    assert bench.hits_seen > 300


@cocotb.test()
async def search_sees_entry_before_same_cycle_write(dut):
    bench = TcamBench(dut)
    await bench.start()
    await bench.fill()
    for _ in range(200):
        entry = random.randrange(bench.depth)
        key = bench.key_near(entry)
        # Rewrite, invalidate or revalidate the entry that the key aims at
        write = (entry, random.randrange(2), random.getrandbits(bench.width), bench.random_mask())
        await bench.cycle(write=write, search_key=key)
        await bench.cycle(search_key=key)
    await bench.cycle()
    assert bench.hits_seen > 50


@cocotb.test()
async def hit_vector_holds_without_search(dut):
    bench = TcamBench(dut)
    await bench.start()
    await bench.fill()
    entry = random.randrange(bench.depth)
    await bench.cycle(search_key=bench.model.value[entry])
    held = bench.model.match(bench.model.value[entry])
    for _ in range(20):
        await bench.cycle(write=bench.random_write())
        assert bench.model.hit == held
    await bench.cycle()
    assert held != 0


@cocotb.test()
async def reset_under_traffic_clears_entries(dut):
    bench = TcamBench(dut)
    await bench.start()
    await bench.fill()
    for _ in range(50):
        await bench.cycle(write=bench.random_write(), search_key=bench.key_near(random.randrange(bench.depth)))
    await FallingEdge(dut.i_clk)
    bench.check()

    # Reset with a write and a search still driven
    dut.i_wr_en.value = 1
    dut.i_search_en.value = 1
    dut.i_rst_n.value = 0
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    bench.model.reset()

    # First cycle after reset: a search finds nothing, a write lands
    bench.step(write=(1, 1, 0, 0), search_key=bench.model.value[0])
    for _ in range(20):
        await bench.cycle(search_key=bench.key_near(random.randrange(bench.depth)))
    await bench.cycle()
    assert bench.model.valid.count(True) == 1
