"""NIC top-level scrubber tests"""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from dv.model.image import ImageBuilder, key_bits
from dv.model.mns_model import constants as c
from dv.model.mns_model import layouts as lay
from dv.model.mns_model import scrub
from dv.model.mns_model.stage import bucket_numbers
from dv.model.programs import COUNT, COUNT_READ
from dv.model.traffic import frame_for, stats_frame
from dv.stage import stage_model as sm
from dv.top.egress_programs_tb import ecc_flags, inject_egress_double
from dv.top.isolation_tb import IsolationEnv, Offered, placed_tenants
from dv.top.port_set import PortSet
from dv.top.top_tb import (
    ENQUEUE_VALID_AFTER_FIRST_BEAT,
    TENANT_IMAGE,
    pass_through_image,
    tagged_frame,
)

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}

POLL_CYCLES = 200
RACE_INTERVAL = 256
RACE_OFFSETS = range(-40, -16)
RACE_SETTLE = 120
SLOT_INTERVAL = 400
SLOT_ROUNDS = 12
SLOT_BURST = (150, 450)

# The walk of the egress RAMs follows the ingress one in a pass, so the tests
# of the ingress RAMs turn it off
REG_SCRUB_EGRESS_SELECT = 0x00A0
REG_SCRUB_EGRESS_UNCORRECTABLE = 0x01C0
SCRUB_EGRESS_STAGE_LSB = 16
SCRUB_LAST_EGRESS = 1 << 30
EGRESS_ALU_BIT = 13

# Width of the egress segment entry and its stateful fields as (lsb, width), at full size and under MNS_LAYOUT_SMALL
EGRESS_STATEFUL_FIELDS = {
    False: (
        109,
        {
            "sf0_offset": (43, 13),
            "sf0_range": (56, 14),
            "sf0_container": (70, 6),
            "sf1_offset": (76, 13),
            "sf1_range": (89, 14),
            "sf1_container": (103, 6),
        },
    ),
    True: (
        83,
        {
            "sf0_offset": (29, 10),
            "sf0_range": (39, 11),
            "sf0_container": (50, 6),
            "sf1_offset": (56, 10),
            "sf1_range": (66, 11),
            "sf1_container": (77, 6),
        },
    ),
}

# Module 0 holds words of array 0 of egress stage 0, and module 1 words of array 1
OWNER_STAGE = 0
FIRST_PARTITION = {"sf0_offset": 3, "sf0_range": 180, "sf0_container": 63}
SECOND_PARTITION = {"sf1_offset": 6, "sf1_range": 5, "sf1_container": 63}
FIRST_WORD = 10
FIRST_ROW_LIMIT = 12
# Findings of one walk must be this many rows apart, so that each is read before the next
FINDING_SPACING = 4
FINDING_POLL_CYCLES = 40


class ScrubEnv(IsolationEnv):
    """The NIC environment with the scrubber's registers and error injection."""

    async def scrubber(self, select: int, row_limit: int, interval: int = scrub.INTERVAL_MIN):
        """Program the walk and start it, failing at once if the registers are missing."""
        await self.write(scrub.REG_SCRUB_INTERVAL, interval)
        await self.write(REG_SCRUB_EGRESS_SELECT, 0)
        await self.write(scrub.REG_SCRUB_SELECT, select)
        await self.write(scrub.REG_SCRUB_ROW_LIMIT, row_limit)
        readback = (
            await self.read(scrub.REG_SCRUB_INTERVAL),
            await self.read(scrub.REG_SCRUB_SELECT),
            await self.read(scrub.REG_SCRUB_ROW_LIMIT),
        )
        assert readback == (interval, select, row_limit), f"scrubber registers read back {readback}"
        await self.write(scrub.REG_SCRUB_CONTROL, scrub.SCRUB_ENABLE)
        self.log.info(
            "cycle %d: scrubber on, select %#x, rows 0 to %d, interval %d, %d rows a pass",
            self.cycle,
            select,
            row_limit,
            interval,
            scrub.pass_rows(select, row_limit),
        )

    async def egress_stateful_scrubber(self, stage: int, row_limit: int):
        """Walk the stateful words of one egress stage and nothing else."""
        egress_select = 1 << scrub.STATEFUL | 1 << (SCRUB_EGRESS_STAGE_LSB + stage)
        await self.write(scrub.REG_SCRUB_SELECT, 0)
        await self.write(REG_SCRUB_EGRESS_SELECT, egress_select)
        await self.write(scrub.REG_SCRUB_ROW_LIMIT, row_limit)
        await self.write(scrub.REG_SCRUB_INTERVAL, scrub.INTERVAL_MIN)
        await self.write(scrub.REG_SCRUB_CONTROL, scrub.SCRUB_ENABLE)
        self.log.info(
            "cycle %d: egress scrubber on, select %#x, words 0 to %d of each array", self.cycle, egress_select, row_limit
        )

    async def stop_scrubber(self, timeout: int = 4000):
        await self.write(scrub.REG_SCRUB_CONTROL, 0)
        started = self.cycle
        while await self.read(scrub.REG_SCRUB_STATUS) & scrub.SCRUB_STATUS_ACTIVE:
            if self.cycle - started > timeout:
                raise AssertionError(f"SCRUB_STATUS.ACTIVE still set {timeout} cycles after the enable was cleared")
            await ClockCycles(self.dut.clk, FINDING_POLL_CYCLES)

    async def egress_findings(self, count: int, base: int, timeout: int) -> list:
        """SCRUB_LAST and ECC_DOUBLE after each egress stateful finding past base, the flags cleared after each."""
        counter = REG_SCRUB_EGRESS_UNCORRECTABLE + 4 * scrub.STATEFUL
        started = self.cycle
        seen = []
        while len(seen) < count:
            found = await self.read(counter) - base
            if found == len(seen):
                if self.cycle - started > timeout:
                    raise AssertionError(f"{len(seen)} of {count} egress stateful findings in {timeout} cycles")
                await ClockCycles(self.dut.clk, FINDING_POLL_CYCLES)
                continue
            assert found == len(seen) + 1, f"{found - len(seen)} findings between two reads of the counter"
            seen.append((await self.read(scrub.REG_SCRUB_LAST), await ecc_flags(self)))
            await self.write(c.REG_ECC_DOUBLE_LO, 0xFFFFFFFF)
            await self.write(c.REG_ECC_DOUBLE_HI, 1)
            self.log.info("cycle %d: finding %d, SCRUB_LAST %#x, ECC_DOUBLE %#x", self.cycle, len(seen), *seen[-1])
        return seen

    async def wait_passes(self, count: int, timeout: int) -> int:
        started = self.cycle
        while self.cycle - started < timeout:
            passes = await self.read(scrub.REG_SCRUB_PASS_COUNT)
            if passes >= count:
                return passes
            await ClockCycles(self.dut.clk, POLL_CYCLES)
        raise AssertionError(f"SCRUB_PASS_COUNT did not reach {count} in {timeout} cycles")

    async def pass_end(self) -> int:
        """Clear the pass cause and return the cycle in which o_irq rises again.

        Only the pass cause may be enabled, so the rise marks the end of a pass.
        """
        await self.write(c.REG_IRQ_STATUS, scrub.IRQ_SCRUB_PASS)
        while self.dut.irq.value:
            await FallingEdge(self.dut.clk)
        while not self.dut.irq.value:
            await FallingEdge(self.dut.clk)
        return self.cycle

    async def class_counts(self):
        corrected = [await self.read(scrub.reg_corrected(ram_class)) for ram_class in range(scrub.N_CLASSES)]
        uncorrectable = [await self.read(scrub.reg_uncorrectable(ram_class)) for ram_class in range(scrub.N_CLASSES)]
        return corrected, uncorrectable

    async def inject(self, builder: ImageBuilder, double: bool = False):
        """Write the single record of builder with one or two check bits flipped."""
        record = builder.records[-1]
        kind = c.ERR_INJECT_DOUBLE if double else c.ERR_INJECT_SINGLE
        await self.write(c.REG_ERR_INJECT, record.resource | record.stage << 8 | kind | c.ERR_INJECT_ARM)
        self.model.arm_injection(record.resource, record.stage, single=not double, double=double)
        await self.configure(builder)
        assert not await self.read(c.REG_ERR_INJECT) & c.ERR_INJECT_ARM, "ERR_INJECT still armed after the write"
        ram_class, row = scrub.row_of_write(record.resource, record.module, record.bank, record.index)
        return ram_class, record.stage if ram_class in scrub.STAGE_CLASSES else 0, row


class StageInputProbe:
    """Vectors and maintenance slots at the input of one stage, by cycle."""

    def __init__(self, env, stage: int):
        self.env = env
        self.entries = {}
        scope = env.find_scope(["g_stage"])
        assert scope is not None, "no scope with the stages"
        self.side = scope.g_stage[stage].u_stage.i_side
        self.stage = stage
        env.log.info("stage input probe on %s", self.side._path)
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await FallingEdge(self.env.dut.clk)
            if not self.env.dut.rst_n.value:
                continue
            side = sm.SIDE.unpack(int(self.side.value))
            maint = sm.MAINT.unpack(side["maint"])
            if side["valid"]:
                self.entries[self.env.cycle] = {"module": side["module_id"], "op": None, "alu": None, "addr": None}
            elif maint["op"] != sm.MAINT_NONE and maint["stage"] == self.stage:
                self.entries[self.env.cycle] = {"module": None, "op": maint["op"], "alu": maint["alu"], "addr": maint["addr"]}


def pass_timeout(select: int, row_limit: int, passes: int, interval: int = scrub.INTERVAL_MIN) -> int:
    """Generous cycles for some passes: every row at its interval plus the longest stateful wait."""
    rows = scrub.pass_rows(select, row_limit)
    return passes * rows * (interval + scrub.STATEFUL_WAIT + 16) + 4000


def single_bit_rows():
    """Writes to rows that pass-through traffic never reads, one per class, in stages 0 and 5."""
    writes = []

    def add(build):
        builder = ImageBuilder()
        build(builder)
        writes.append(builder)

    add(lambda b: b.vlan_map(9, 0, valid=False))
    add(lambda b: b.parse_state(0, 1, 3, 0))
    add(lambda b: b.deparse(1, 1))
    add(lambda b: b.key_extract(0, 2, 1))
    add(lambda b: b.key_mask(5, 3, 1, 0))
    add(lambda b: b.segment(0, 4, 1))
    add(lambda b: b.vliw(5, 0, 0, 7, 0))
    add(lambda b: b.exact_bucket(0, 0, 12, [None] * c.EXACT_SLOTS))
    add(lambda b: b.action(5, 3, 0))
    add(lambda b: b.stateful_word(0, 0, 2, 0x1234_5678))
    add(lambda b: b.stateful_word(5, 1, 10, 0x0BAD_F00D))
    return writes


def background_choice(generator, load: float):
    if generator.random() >= load:
        return None, None
    module = generator.randrange(c.N_MODULES)
    return tagged_frame(module, generator.choice((60, 100, 200, 600)), generator), f"{module}:background"


@cocotb.test()
async def single_bit_errors_corrected(dut):
    """Single-bit errors in rows that traffic does not read are corrected within one pass, and stay corrected."""
    await single_bit_sequence(await ScrubEnv.create(dut), PortSet())


async def single_bit_sequence(env: ScrubEnv, ports: PortSet):
    """Single-bit errors in idle rows, scrubbed under sparse traffic over the ports."""
    dut = env.dut
    await env.start()
    await ports.load_image(env, pass_through_image(ports.image_dir / "pass_through.img"))
    await ports.post_credits(env)

    # One error per class, two in the stateful arrays
    injected = []
    for builder in single_bit_rows():
        injected.append(await env.inject(builder))
    dut._log.info("single-bit errors in %s", injected)
    select = scrub.select_value(range(scrub.N_CLASSES), (0, 5))
    row_limit = 15
    walk = list(scrub.walk(select, row_limit))
    assert all(location in walk for location in injected), "an injected row is outside the walk"

    # Traffic of every module while the scrubber runs
    generator = random.Random(21)
    traffic = ports.offer(env, lambda index: background_choice(generator, 0.3))
    sender = cocotb.start_soon(traffic.run())
    await env.write(c.REG_IRQ_ENABLE, c.IRQ_ECC_CORRECTED | scrub.IRQ_SCRUB_PASS)
    started = env.cycle
    await env.scrubber(select, row_limit)
    await env.wait_passes(1, pass_timeout(select, row_limit, 1))
    first_pass = env.cycle - started
    corrected, uncorrectable = await env.class_counts()
    pass_cycles = await env.read(scrub.REG_SCRUB_PASS_CYCLES)
    rows = len(walk)
    dut._log.info(
        "first pass of %d rows in %d cycles (polled within %d), corrected per class %s, uncorrectable %s",
        rows,
        pass_cycles,
        first_pass,
        corrected,
        uncorrectable,
    )

    # Every error corrected and counted once, none flagged as double
    expected = [0] * scrub.N_CLASSES
    for ram_class, _, _ in injected:
        expected[ram_class] += 1
    assert corrected == expected, f"corrected per class {corrected}, expected {expected}"
    assert uncorrectable == [0] * scrub.N_CLASSES
    assert await env.read(c.REG_ECC_CORRECTED) == len(injected)
    assert await env.read(c.REG_ECC_DOUBLE_LO) == 0 and await env.read(c.REG_ECC_DOUBLE_HI) == 0
    status = await env.read(c.REG_IRQ_STATUS)
    assert status & c.IRQ_ECC_CORRECTED and status & scrub.IRQ_SCRUB_PASS, f"IRQ_STATUS {status:#x}"
    assert dut.irq.value, "o_irq low with the correction and pass causes enabled"
    last_class, last_stage, last_row = max(injected, key=walk.index)
    owner = scrub.owner(env.model.config, last_class, last_stage, last_row)
    expected_last = scrub.last_value(last_class, last_stage, last_row, owner, False)
    last = await env.read(scrub.REG_SCRUB_LAST)
    assert last == expected_last, f"SCRUB_LAST {last:#x}, expected {expected_last:#x}"
    assert pass_cycles >= rows * scrub.INTERVAL_MIN, f"a pass of {rows} rows took {pass_cycles} cycles"

    # The next pass reads every row back clean
    await env.wait_passes(2, pass_timeout(select, row_limit, 1))
    again, _ = await env.class_counts()
    assert again == corrected, f"rows read with errors again after correction: {again}"
    assert await env.read(c.REG_ECC_CORRECTED) == len(injected)
    dut._log.info("second pass found every corrected row clean")
    traffic.stopped = True
    await sender
    await env.write(scrub.REG_SCRUB_CONTROL, 0)
    await env.finish()


@cocotb.test()
async def double_bit_error_flags_owner(dut):
    """Double-bit errors in idle rows flag only the module that owns each row, in every pass."""
    await double_bit_sequence(await ScrubEnv.create(dut), PortSet())


async def double_bit_sequence(env: ScrubEnv, ports: PortSet):
    """Double-bit errors in idle rows of several owners, scrubbed under sparse traffic over the ports."""
    dut = env.dut
    await env.start()
    await ports.load_image(env, TENANT_IMAGE)
    await ports.post_credits(env)
    members = placed_tenants({0: "l2", 8: "router", 24: "tracker"})
    config = env.model.config
    tables = config.stages[0]

    # An empty slot in module 0's buckets, a bucket row and a stateful word of modules kept idle
    part = members[0].program.partition
    empty = next(
        (bucket, slot)
        for bucket in range(part.exact_base, part.exact_base + 12)
        for slot in range(c.EXACT_SLOTS)
        if not lay.bucket_slot(tables.bucket.get(bucket, 0), slot)["valid"]
    )
    action_row = empty[0] * 4 + empty[1]
    bucket_row = members[8].program.partition.exact_base + 4
    segment = lay.SEGMENT.unpack(tables.segment[(24, 0)])
    word = segment["sf1_offset"] + 5
    writes = []
    for build in (
        lambda b: b.vlan_map(9, 0, valid=False),
        lambda b: b.segment(0, 3, 1),
        lambda b: b.vliw(0, 1, 0, 9, 0),
        lambda b: b.write(c.RES_EXACT_BUCKET, tables.bucket.get(bucket_row, 0), stage=0, index=bucket_row),
        lambda b: b.write(c.RES_ACTION, tables.action.get(action_row, 0), stage=0, index=action_row),
        lambda b: b.stateful_word(0, 1, word, 0x5A5A_0001, module=24),
    ):
        builder = ImageBuilder()
        build(builder)
        writes.append(builder)
    injected = [await env.inject(builder, double=True) for builder in writes]
    owners = [scrub.owner(config, *location) for location in injected]
    dut._log.info("double-bit errors in %s, owners %s", injected, owners)

    # Traffic of every module except those whose packets would read the rows
    select = scrub.select_value((0, 5, 6, 7, 8, 9), (0,))
    row_limit = 47
    walk = list(scrub.walk(select, row_limit))
    assert all(location in walk for location in injected)
    idle = {8, 24}
    generator = random.Random(22)
    busy = [tenant for tenant in members if tenant.module not in idle]

    def choose(index):
        if generator.random() >= 0.3:
            return None, None
        tenant = generator.choice(busy)
        return frame_for(tenant, generator, generator.choice((60, 100, 200)), hit=generator.random() < 0.9), (
            f"{tenant.module}:background"
        )

    traffic = ports.offer(env, choose)
    sender = cocotb.start_soon(traffic.run())
    await env.write(c.REG_IRQ_ENABLE, c.IRQ_ECC_DOUBLE)
    await env.scrubber(select, row_limit)
    await env.wait_passes(1, pass_timeout(select, row_limit, 1))

    # Flags of the owners only, counts per class and the last location
    flags = await env.read(c.REG_ECC_DOUBLE_LO) | await env.read(c.REG_ECC_DOUBLE_HI) << 32
    expected_flags = sum(1 << module for module in set(owners))
    corrected, uncorrectable = await env.class_counts()
    dut._log.info("ECC_DOUBLE %#x (expected %#x), uncorrectable per class %s", flags, expected_flags, uncorrectable)
    assert flags == expected_flags, f"ECC_DOUBLE {flags:#x}, the owners give {expected_flags:#x}"
    # The next pass starts at once and may have found the first rows again by now
    expected = [0] * scrub.N_CLASSES
    for ram_class, _, _ in injected:
        expected[ram_class] += 1
    within = all(one <= count <= 2 * one for count, one in zip(uncorrectable, expected))
    assert within, f"uncorrectable per class {uncorrectable}, expected {expected} from one pass"
    assert corrected == [0] * scrub.N_CLASSES
    locations = {scrub.last_value(*location, owner, True) for location, owner in zip(injected, owners)}
    last = await env.read(scrub.REG_SCRUB_LAST)
    assert last in locations, f"SCRUB_LAST {last:#x} names no injected row"
    assert await env.read(c.REG_IRQ_STATUS) & c.IRQ_ECC_DOUBLE and dut.irq.value
    dut._log.info("ECC_LOG after the pass reads %#x", await env.read(c.REG_ECC_LOG))

    # The rows stay in error, so a whole pass after the clear counts and flags them again
    await env.write(c.REG_ECC_DOUBLE_LO, 0xFFFFFFFF)
    await env.write(c.REG_ECC_DOUBLE_HI, 1)
    await env.wait_passes(await env.read(scrub.REG_SCRUB_PASS_COUNT) + 2, pass_timeout(select, row_limit, 3))
    _, again = await env.class_counts()
    flags = await env.read(c.REG_ECC_DOUBLE_LO) | await env.read(c.REG_ECC_DOUBLE_HI) << 32
    assert flags == expected_flags, f"second pass: ECC_DOUBLE {flags:#x}, expected {expected_flags:#x}"
    assert all(count >= 2 * one for count, one in zip(again, expected)), f"second pass counts {again}"
    traffic.stopped = True
    await sender
    await env.write(scrub.REG_SCRUB_CONTROL, 0)
    await env.finish()
    drops = [frame for frame in env.rx_done if frame.outcome.reason == c.DROP_ECC]
    assert not drops, f"{len(drops)} packets read a row that the test meant to keep idle"


@cocotb.test()
async def scrub_under_line_rate(dut):
    """Whole scrub passes under 64-byte line rate, with write-backs, change no latency, rate or packet.

    The decapsulation tenants are left out, because their frames are longer
    than 60 bytes. A few router frames with IPv4 options are too, and they
    are left out of the latency figure.
    """
    env = await ScrubEnv.create(dut)
    await env.start()
    await env.load_image(TENANT_IMAGE)
    await env.post_all_credits()
    probed = await env.watch_enqueue()
    members = [tenant for tenant in placed_tenants() if tenant.kind != "decap"]

    # Idle rows with single-bit errors, so that write-backs meet the traffic
    injected = []
    for build in (
        lambda b: b.vlan_map(2, 0, valid=False),
        lambda b: b.parse_state(0, 1, 5, 0),
        lambda b: b.key_extract(3, 1, 1),
        lambda b: b.segment(0, 1, 1),
    ):
        builder = ImageBuilder()
        build(builder)
        injected.append(await env.inject(builder))
    select = scrub.select_value(range(scrub.N_CLASSES), (0, 3))
    row_limit = 3

    # Every module at 64-byte line rate, the scrubber started under it
    generator = random.Random(23)

    def choose(index):
        tenant = generator.choice(members)
        return frame_for(tenant, generator, 60, hit=generator.random() < 0.9), f"{tenant.module}:line"

    traffic = Offered(env, choose)
    sender = cocotb.start_soon(traffic.run())
    await ClockCycles(dut.clk, 500)
    await env.scrubber(select, row_limit)
    await env.wait_passes(2, pass_timeout(select, row_limit, 2))
    traffic.stopped = True
    await sender
    pass_cycles = await env.read(scrub.REG_SCRUB_PASS_CYCLES)
    corrected, uncorrectable = await env.class_counts()
    await env.write(scrub.REG_SCRUB_CONTROL, 0)
    await env.finish()
    env.report_outcomes()

    # Rate, latency and corrections
    frames = env.rx_done
    span = frames[-1].beats[0] - frames[0].beats[0]
    offered = sum((len(frame.data) + c.FCS_BYTES + c.WIRE_OVERHEAD_BYTES) * 8 for frame in frames[:-1]) / (span * 2.5)
    starts = {frame.outcome.sequence: frame.beats[0] for frame in frames if len(frame.data) == 60}
    delivered = [outcome for outcome, _ in env.tx_checked]
    enqueue = set()
    for module in range(c.N_MODULES):
        cycles = [cycle for cycle, owner in env.enqueues if owner == module]
        outcomes = [outcome for outcome in delivered if outcome.module == module]
        assert len(cycles) == len(outcomes), f"module {module}: {len(cycles)} enqueued, {len(outcomes)} delivered"
        enqueue |= {
            cycle - starts[outcome.sequence] for cycle, outcome in zip(cycles, outcomes) if outcome.sequence in starts
        }
    enqueue = sorted(enqueue)
    dut._log.info(
        "%d frames offered at %.1f Gb/s, %d delivered, enqueue latency %s, scrub pass of %d cycles, corrected %s",
        len(frames),
        offered,
        len(delivered),
        enqueue,
        pass_cycles,
        corrected,
    )
    assert probed is not None, "the buffer's o_enq_valid is not visible"
    assert offered >= 199.0, f"offered {offered:.1f} Gb/s only"
    assert env.rx_ready_low == 0, f"rx tready fell in {env.rx_ready_low} cycles"
    assert enqueue == [ENQUEUE_VALID_AFTER_FIRST_BEAT], f"enqueue latency {enqueue} under scrubbing"
    expected = [0] * scrub.N_CLASSES
    for ram_class, _, _ in injected:
        expected[ram_class] += 1
    assert corrected == expected and uncorrectable == [0] * scrub.N_CLASSES, f"corrected {corrected}"


@cocotb.test()
async def correction_races_configuration_write(dut):
    """A configuration write of a row that the scrubber is correcting wins, in each cycle around the scrub read.

    The walk is the one action row, read once every RACE_INTERVAL cycles,
    so the pass interrupt marks the phase of the next read. Each round
    writes the row with a single-bit error, then with new action data at
    the next offset from the interrupt, and sends a packet through the
    entry, which must carry the data of the last write. The scrubber
    counts the error only when the new data lands in the cycle of its read
    or later, so the first round that counts it is the write in the cycle
    of the read, and the rounds after it are the write one and two cycles
    later, which the write-back must also yield to.
    """
    await correction_race_sequence(await ScrubEnv.create(dut), PortSet())


async def correction_race_sequence(env: ScrubEnv, ports: PortSet):
    """Rounds of an error write and a new write of one action row around its scrub read, a packet on the next port each."""
    dut = env.dut
    await env.start()
    await ports.load_image(env, TENANT_IMAGE)
    await ports.post_credits(env)
    members = placed_tenants({2: "router"})
    router = members[2]
    stage = router.stage
    config = env.model.config
    tables = config.stages[stage]

    # An entry of the router in slot 0 of its first way-0 bucket, so that its action row is row 0 of a bucket
    base = router.program.partition.exact_base
    row0 = tables.bucket.get(base, 0)
    slot = lay.bucket_slot(row0, 0)
    if slot["valid"]:
        destination = slot["key"] >> 64 & 0xFFFFFFFF
    else:
        destination = next(
            address
            for address in range(0x0A_10_02_00, 0x0A_10_03_00)
            if bucket_numbers(key_bits(w1=address) | 2 << c.KEY_BITS, base, router.program.partition.exact_count)[0]
            == base
        )
        builder = ImageBuilder()
        builder.action(stage, base * 4, 2, 0)
        entry = lay.SLOT.pack(valid=1, key=key_bits(w1=destination), module_id=2)
        builder.write(c.RES_EXACT_BUCKET, (row0 & ~((1 << 232) - 1)) | entry, stage=stage, index=base)
        await env.configure(builder)
    action_row = base * 4
    assert action_row == 0, f"the router's first action row is {action_row}, the walk must be that row alone"
    select = scrub.select_value((scrub.ACTION,), (stage,))
    await env.write(c.REG_IRQ_ENABLE, scrub.IRQ_SCRUB_PASS)
    await env.scrubber(select, action_row, RACE_INTERVAL)
    generator = random.Random(24)
    router.addresses = [destination]

    def action_data(mac: int, address: int) -> int:
        return (mac >> 32) | 0x0100 << 16 | (mac & 0xFFFFFFFF) << 32 | address << 64

    async def send_record(builder) -> int:
        """Send one record and return the cycle in which its header is accepted."""
        headers = len(env.mgmt_headers)
        await env.configure(builder, wait=False)
        while len(env.mgmt_headers) == headers:
            await FallingEdge(dut.clk)
        return env.mgmt_headers[headers][0]

    # Rounds: after a pass that read the row clean, the error write, then the new data at the next offset
    outcomes = []
    corrected_before = 0
    for round_number, offset in enumerate(RACE_OFFSETS):
        await env.pass_end()
        clean_end = await env.pass_end()
        await env.write(c.REG_ERR_INJECT, c.RES_ACTION | stage << 8 | c.ERR_INJECT_SINGLE | c.ERR_INJECT_ARM)
        env.model.arm_injection(c.RES_ACTION, stage, single=True)
        stale = ImageBuilder()
        stale.action(stage, action_row, 2, action_data(0x02_EE_00_00_00_00 | round_number, destination))
        await send_record(stale)
        send_at = clean_end + RACE_INTERVAL + offset
        assert env.cycle < send_at - 8, f"round {round_number}: the error write ended at {env.cycle}, after {send_at}"
        await env.wait_until(send_at)
        fresh = ImageBuilder()
        fresh.action(stage, action_row, 2, action_data(0x02_CC_00_00_00_00 | round_number, destination ^ 0x100))
        header = await send_record(fresh)
        await env.wait_until(clean_end + RACE_INTERVAL + RACE_SETTLE)
        await env.sync()
        assert not await env.read(c.REG_ERR_INJECT) & c.ERR_INJECT_ARM, "ERR_INJECT still armed after the write"
        await ports.send(env, frame_for(router, generator, 100), note=f"2:round {round_number}")
        await ClockCycles(dut.clk, c.PIPE_DRAIN + 20)
        corrected = await env.read(scrub.reg_corrected(scrub.ACTION))
        outcomes.append((header - clean_end, corrected - corrected_before))
        corrected_before = corrected
    dut._log.info("new data header cycle after the pass interrupt, and corrections: %s", outcomes)

    # The error is counted from one header cycle on, and never before it
    offsets = [offset for offset, _ in outcomes]
    assert offsets == list(range(offsets[0], offsets[0] + len(offsets))), f"header cycles {offsets} not consecutive"
    counted = [offset for offset, count in outcomes if count]
    assert all(count in (0, 1) for _, count in outcomes), f"corrections per round {outcomes}"
    assert counted and counted[0] > offsets[0], "no round placed the new data before the scrub read"
    assert counted == offsets[offsets.index(counted[0]):], f"corrections not monotone in the offset: {outcomes}"
    assert len(counted) >= 3, f"only {len(counted)} rounds at or after the scrub read"
    dut._log.info(
        "the new data met the scrub read with its header %d cycles after the interrupt, and %d and %d cycles",
        counted[0],
        counted[1],
        counted[2],
    )
    await env.write(scrub.REG_SCRUB_CONTROL, 0)
    await env.finish()


@cocotb.test()
async def scrub_slot_races_stateful_updates(dut):
    """A scrub write-back of a word between two packets that update it in the cycles before and after the slot.

    The walk is word 0 of both arrays of the counter's stage at a long
    interval, so the pass interrupt marks when the next slot for word 0 is
    offered. Each round writes the word with a single-bit error after a
    pass end and then offers only the counter's frames on word 0 at 64-byte
    line rate across the slot, so that the slot can only enter a gap
    between two of them. The frames ahead of the slot read the word, which
    leaves the error in place for the slot to correct, and the frame right
    behind it adds. The first round, with reads only, finds how many frames
    go ahead of the slot. A probe on the stage's input shows the slot and
    the vectors in the cycles before and after it. Every packet returns the
    word, so a lost update or a write-back of an older value shows in the
    packet after it.
    """
    await slot_race_sequence(await ScrubEnv.create(dut), PortSet())


async def slot_race_sequence(env: ScrubEnv, ports: PortSet):
    """Rounds of a stateful word in error and its scrub slot among the counter's frames at 200 Gb/s over the ports."""
    dut = env.dut
    await env.start()
    await ports.load_image(env, TENANT_IMAGE)
    await ports.post_credits(env)
    members = placed_tenants({17: "counter"})
    counter = members[17]
    stage = counter.stage
    address = counter.program.address(0, 0)
    assert address == 0, f"the counter's word 0 is word {address}, the walk must start with it"
    probe = StageInputProbe(env, stage)
    await env.write(c.REG_IRQ_ENABLE, scrub.IRQ_SCRUB_PASS)
    await env.scrubber(scrub.select_value((scrub.STATEFUL,), (stage,)), address, SLOT_INTERVAL)
    generator = random.Random(25)
    ahead = None

    # The counter's frames on word 0 only, reads ahead of the slot and an add right behind it
    def choose(index):
        if ahead is None or index < ahead:
            command = COUNT_READ
        elif index == ahead:
            command = COUNT
        else:
            command = COUNT if generator.random() < 0.5 else COUNT_READ
        return stats_frame(counter.vlan, command, 0, generator.getrandbits(8), 60), "17:word"

    placements = []
    corrected_before = 0
    for round_number in range(SLOT_ROUNDS):
        await env.pass_end()
        pass_end = await env.pass_end()

        # Word 0 of ALU 0 with a single-bit error, written before the next slot
        await env.write(c.REG_ERR_INJECT, c.RES_STATEFUL | stage << 8 | c.ERR_INJECT_SINGLE | c.ERR_INJECT_ARM)
        env.model.arm_injection(c.RES_STATEFUL, stage, single=True)
        builder = ImageBuilder()
        builder.stateful_word(stage, 0, address, 0x7000_0000 + round_number * 0x100, module=17)
        await env.configure(builder, wait=False)

        # Frames from well before the slot is offered until well after it
        await env.wait_until(pass_end + SLOT_BURST[0])
        traffic = ports.offer(env, choose)
        sender = cocotb.start_soon(traffic.run())
        await env.wait_until(pass_end + SLOT_BURST[1])
        traffic.stopped = True
        await sender
        await ClockCycles(dut.clk, c.PIPE_DRAIN)
        assert not await env.read(c.REG_ERR_INJECT) & c.ERR_INJECT_ARM, "ERR_INJECT still armed after the write"

        # The error write, the slot for word 0 of ALU 0, the vectors around it and the frames ahead of it
        def maintenance(op):
            return [
                cycle
                for cycle, entry in probe.entries.items()
                if cycle > pass_end and entry["op"] == op and entry["alu"] == 0 and entry["addr"] == address
            ]

        slots = maintenance(sm.MAINT_SCRUB)
        writes = maintenance(sm.MAINT_WRITE)
        dut._log.info("round %d: error write at %s, scrub slots at %s", round_number, writes, slots)
        assert len(slots) == 1, f"round {round_number}: scrub slots for word {address} at {slots}"
        slot = slots[0]
        assert len(writes) == 1 and writes[0] < slot, f"round {round_number}: error write at {writes}, slot at {slot}"
        behind = min(cycle for cycle, entry in probe.entries.items() if cycle > slot and entry["module"] is not None)
        around = [probe.entries.get(slot - 1, {}).get("module"), probe.entries[behind]["module"]]
        frames_ahead = sum(
            1 for cycle, entry in probe.entries.items() if pass_end < cycle < slot and entry["module"] == 17
        )

        # The owner lookup of the corrected word ends before the pass does
        await env.pass_end()
        corrected = await env.read(scrub.reg_corrected(scrub.STATEFUL))
        placements.append((slot - pass_end, frames_ahead, around, behind - slot, corrected - corrected_before))
        assert around == [17, 17], f"round {round_number}: vectors around the slot in cycle {slot} are {around}"
        assert behind - slot <= ports.idle_run, f"round {round_number}: the next vector came {behind - slot} cycles after the slot"
        assert corrected - corrected_before == 1, f"round {round_number}: the slot did not correct the word"
        if ahead is None:
            ahead = frames_ahead
        assert frames_ahead == ahead, f"round {round_number}: {frames_ahead} frames ahead of the slot, not {ahead}"
        corrected_before = corrected
    dut._log.info(
        "slot cycle after the pass interrupt, frames ahead, modules around, cycles to the next vector, corrections: %s",
        placements,
    )
    await env.write(scrub.REG_SCRUB_CONTROL, 0)
    await env.finish()
    words = [frame for frame in env.rx_done if frame.note == "17:word"]
    assert words and all(not frame.outcome.dropped for frame in words)


def check_egress_segment_layout():
    """The model packs the stateful fields of the egress segment entry where the row tables place them at this size."""
    width, fields = EGRESS_STATEFUL_FIELDS[c.LAYOUT_SMALL]
    packed = {name: lay.EGRESS_SEGMENT.fields[name] for name in fields}
    assert lay.EGRESS_SEGMENT.width == width, f"egress segment entry of {lay.EGRESS_SEGMENT.width} bits, not {width}"
    assert packed == fields, f"egress stateful fields at {packed}, not {fields}"


def egress_word_owner(config, stage: int, alu: int, word: int) -> int:
    """The lowest module with an egress segment entry of the stage, in either bank, whose range holds the word."""
    tables = config.egress.stages[stage]
    for module in range(c.N_MODULES):
        for bank in range(2):
            segment = lay.EGRESS_SEGMENT.unpack(tables.segment.get((module, bank), 0))
            offset = segment[f"sf{alu}_offset"]
            if offset <= word < offset + segment[f"sf{alu}_range"]:
                return module
    return c.OPERATOR_MODULE


def egress_finding(stage: int, alu: int, word: int, owner: int) -> tuple:
    """SCRUB_LAST and ECC_DOUBLE after a double-bit error in an egress stateful word."""
    row = alu << EGRESS_ALU_BIT | word
    return scrub.last_value(scrub.STATEFUL, stage, row, owner, True) | SCRUB_LAST_EGRESS, 1 << owner


def egress_timeout(row_limit: int) -> int:
    """Generous cycles for a whole pass over both arrays of one egress stage."""
    return 2 * (row_limit + 1) * (scrub.INTERVAL_MIN + scrub.STATEFUL_WAIT + 16) + 4000


def edge_walks():
    """Words in error of the two walks over the partition edges, and the row limit that reaches them all."""
    first, count = FIRST_PARTITION["sf0_offset"], FIRST_PARTITION["sf0_range"]
    second, second_count = SECOND_PARTITION["sf1_offset"], SECOND_PARTITION["sf1_range"]
    walks = (
        [(0, first), (0, first + count // 2), (0, first + count), (1, second), (1, second + second_count)],
        [(0, first - 1), (0, first + count - 1), (1, second - 1), (1, second + second_count - 1)],
    )
    row_limit = first + count
    for words in walks:
        positions = [alu * (row_limit + 1) + word for alu, word in words]
        assert all(later - earlier >= FINDING_SPACING for earlier, later in zip(positions, positions[1:])), words
    return walks, row_limit


def egress_word_write(stage: int, alu: int, word: int) -> ImageBuilder:
    builder = ImageBuilder()
    builder.egress_view().stateful_word(stage, alu, word, 0x5C00_0000 | alu << 16 | word)
    return builder


async def inject_egress_words(env: ScrubEnv, stage: int, words):
    """Write each egress stateful word with two check bits flipped, arming the injection for each."""
    for alu, word in words:
        await inject_egress_double(env, egress_word_write(stage, alu, word))


async def rewrite_egress_words(env: ScrubEnv, stage: int, words):
    """Write the words again without an error, which ends their errors."""
    for alu, word in words:
        await env.configure(egress_word_write(stage, alu, word), wait=False)
    await env.sync()


@cocotb.test()
async def egress_stateful_word_owner(dut):
    """A double-bit error in an egress stateful word names and flags the module whose segment partition holds it.

    The first walk finds one word inside module 0's partition of array 0.
    Two more walks find words on both edges of that partition and of
    module 1's partition of array 1, and the words just outside them,
    which belong to the operator module.
    """
    await egress_owner_sequence(await ScrubEnv.create(dut))


async def egress_owner_sequence(env: ScrubEnv):
    """Egress stateful words in error, one whole pass over the first and walks stopped after the last finding."""
    stage = OWNER_STAGE
    counter = REG_SCRUB_EGRESS_UNCORRECTABLE + 4 * scrub.STATEFUL
    check_egress_segment_layout()
    await env.start()
    config = env.model.config

    # Write module 0's egress segment entry, every other field zero
    builder = ImageBuilder()
    builder.egress_view().segment(stage, 0, 0, **FIRST_PARTITION)
    await env.configure(builder)
    env.log.info("egress segment entry of module 0 in stage %d: %#x", stage, config.egress.stages[stage].segment[(0, 0)])

    # Find one word in error in a whole pass
    await inject_egress_words(env, stage, [(0, FIRST_WORD)])
    await env.egress_stateful_scrubber(stage, FIRST_ROW_LIMIT)
    await env.wait_passes(1, egress_timeout(FIRST_ROW_LIMIT))
    await env.stop_scrubber()
    passes, count = await env.read(scrub.REG_SCRUB_PASS_COUNT), await env.read(counter)
    seen = (await env.read(scrub.REG_SCRUB_LAST), await ecc_flags(env))
    owner = egress_word_owner(config, stage, 0, FIRST_WORD)
    expected = egress_finding(stage, 0, FIRST_WORD, owner)
    env.log.info(
        "word %d of array 0: %d pass, %d found, SCRUB_LAST %#x and ECC_DOUBLE %#x, module %d gives %#x and %#x",
        FIRST_WORD,
        passes,
        count,
        *seen,
        owner,
        *expected,
    )
    assert (passes, count) == (1, 1), f"{count} findings in {passes} passes"
    assert seen == expected, (
        f"SCRUB_LAST {seen[0]:#x} and ECC_DOUBLE {seen[1]:#x}, module {owner} gives {expected[0]:#x} and {expected[1]:#x}"
    )
    await rewrite_egress_words(env, stage, [(0, FIRST_WORD)])
    await env.write(c.REG_ECC_DOUBLE_LO, 0xFFFFFFFF)
    await env.write(c.REG_ECC_DOUBLE_HI, 1)

    # Add module 1's entry, then find the words at the edges of both partitions in two walks
    builder = ImageBuilder()
    builder.egress_view().segment(stage, 1, 0, **SECOND_PARTITION)
    await env.configure(builder)
    walks, row_limit = edge_walks()
    for number, words in enumerate(walks):
        owners = [egress_word_owner(config, stage, alu, word) for alu, word in words]
        expected = [egress_finding(stage, alu, word, owner) for (alu, word), owner in zip(words, owners)]
        env.log.info("walk %d: words (array, word) %s in error, owners %s", number, words, owners)
        await inject_egress_words(env, stage, words)
        base = await env.read(counter)
        await env.egress_stateful_scrubber(stage, row_limit)
        seen = await env.egress_findings(len(words), base, egress_timeout(row_limit))
        await env.stop_scrubber()
        total = await env.read(counter) - base
        wrong = [
            f"word {word} of array {alu}: SCRUB_LAST {last:#x} and ECC_DOUBLE {flags:#x}, "
            f"expected {want:#x} and {want_flags:#x}"
            for (alu, word), (last, flags), (want, want_flags) in zip(words, seen, expected)
            if (last, flags) != (want, want_flags)
        ]
        assert not wrong, f"walk {number}: " + "; ".join(wrong)
        assert total == len(words), f"walk {number}: {total} findings of {len(words)} words in error"
        await rewrite_egress_words(env, stage, words)
    await env.finish((0, 1))
