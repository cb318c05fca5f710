"""Configuration controller tests on tb_cfg."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from cocotbext.axi import AxiResp

from dv.cfg import cfg_model as m
from dv.cfg.cfg_env import CfgEnv, control_record, record_words, write_record

P = m.PIPE_DRAIN


def random_words(rng, count):
    return [rng.getrandbits(64) for _ in range(count)]


def random_write(rng, res=None, module=None, bank=None):
    res = res if res is not None else rng.choice([r for r in m.RESOURCE_ROWS if r != m.RES_STATEFUL])
    rows = m.RESOURCE_ROWS[res]
    index = rng.choice([0, rows - 1, rng.randrange(rows)])
    length = rng.choice([0, 1, m.MAX_WORDS, rng.randrange(m.MAX_WORDS + 1)])
    return write_record(
        res,
        index,
        random_words(rng, length),
        module=rng.randrange(m.N_MODULES) if module is None else module,
        bank=rng.randrange(2) if bank is None else bank,
        stage=rng.randrange(8),
    )


def stateful_write(rng, stage=None, index=None, module=None, bank=0):
    return write_record(
        m.RES_STATEFUL,
        rng.randrange(1 << 16) if index is None else index,
        [rng.getrandbits(64)],
        module=rng.randrange(m.N_MODULES) if module is None else module,
        bank=bank,
        stage=rng.randrange(8) if stage is None else stage,
    )


def first_after(changes, cycle, level=1):
    """First cycle at or after cycle in which the irq output took level."""
    return next((c for c, value in changes if c >= cycle and value == level), None)


# Cycles a record may take from the stream to the use of an armed injection
USE_TIMEOUT = 2000


# Reset, first access and init


async def raw_access(
    env, write_address=None, write_value=0, strobe=0xF, read_address=None, first_cycle=False, reset_cycles=4
):
    """Drive the AXI4-Lite pins by hand, before the master is connected.
    With first_cycle the transfer is presented in the first cycle after a
    reset of reset_cycles cycles, and both ready signals must be high in
    that cycle."""
    dut = env.dut
    for signal in ("awvalid", "wvalid", "arvalid"):
        getattr(dut, f"s_axil_{signal}").value = 0
    dut.s_axil_bready.value = 1
    dut.s_axil_rready.value = 1
    dut.s_axil_awprot.value = 0
    dut.s_axil_arprot.value = 0
    if first_cycle:
        dut.rst_n.value = 0
        env.in_reset = True
        await ClockCycles(dut.clk, reset_cycles)
    await FallingEdge(dut.clk)
    if first_cycle:
        env.decoder.reset()
        dut.rst_n.value = 1
        env.in_reset = False
    if write_address is not None:
        dut.s_axil_awvalid.value = 1
        dut.s_axil_awaddr.value = write_address
        dut.s_axil_wvalid.value = 1
        dut.s_axil_wdata.value = write_value
        dut.s_axil_wstrb.value = strobe
    if read_address is not None:
        dut.s_axil_arvalid.value = 1
        dut.s_axil_araddr.value = read_address

    await Timer(100, "ps")
    if first_cycle and write_address is not None:
        assert int(dut.s_axil_awready.value) and int(dut.s_axil_wready.value), "write not accepted in the first cycle"
    if first_cycle and read_address is not None:
        assert int(dut.s_axil_arready.value), "read not accepted in the first cycle"

    data = None
    for _ in range(20):
        await FallingEdge(dut.clk)
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        dut.s_axil_arvalid.value = 0
        if read_address is not None and int(dut.s_axil_rvalid.value):
            assert int(dut.s_axil_rresp.value) == 0
            data = int(dut.s_axil_rdata.value)
            read_address = None
        if write_address is not None and int(dut.s_axil_bvalid.value):
            assert int(dut.s_axil_bresp.value) == 0
            write_address = None
        if read_address is None and write_address is None:
            await FallingEdge(dut.clk)
            return data
    raise AssertionError("no AXI4-Lite response")


@cocotb.test()
async def test_first_cycle_and_reset_values(dut):
    """AXI4-Lite answers in the first cycle after reset, during the init
    sweep, and every register holds its reset value."""
    env = CfgEnv(dut, seed=1, connect_axil=False)
    dut.unit_init_done.value = 0

    data = await raw_access(env, read_address=m.REG_ID, first_cycle=True)
    assert data == m.ID_VALUE, f"ID read in the first cycle returned {data:#x}"
    dut._log.info("ID read in the first cycle after reset: %#x", data)

    await raw_access(env, write_address=m.REG_IRQ_ENABLE, write_value=0x15, first_cycle=True)
    dut._log.info("IRQ_ENABLE written in the first cycle after reset")

    # Byte lanes without strobe are ignored, for RW and W1C registers alike
    await raw_access(env, write_address=m.REG_IRQ_ENABLE, write_value=0xFFFFFF0A, strobe=0xE)
    assert await raw_access(env, read_address=m.REG_IRQ_ENABLE) == 0x15
    env.ecc_queue = [[{"single": 1}, None, None, None]]
    await ClockCycles(dut.clk, 4)
    assert await raw_access(env, read_address=m.REG_IRQ_STATUS) == m.IRQ_ECC_CORRECTED
    await raw_access(env, write_address=m.REG_IRQ_STATUS, write_value=m.IRQ_ALL, strobe=0x2)
    assert await raw_access(env, read_address=m.REG_IRQ_STATUS) == m.IRQ_ECC_CORRECTED
    await raw_access(env, write_address=m.REG_IRQ_STATUS, write_value=m.IRQ_ALL, strobe=0x1)
    assert await raw_access(env, read_address=m.REG_IRQ_STATUS) == 0
    dut._log.info("byte strobes checked on RW and W1C registers")

    env.connect_axil()
    await ClockCycles(dut.clk, 2)
    assert await env.read(m.REG_IRQ_ENABLE) == 0x15

    # A reset with the unit flags held low, so init stays pending
    await env.reset(units_ready_after=900)
    env.tready_before_init = 0
    status = await env.read(m.REG_STATUS)
    assert not status & m.STATUS_INIT_DONE, "init done during the sweep"
    for name, offset, access, reset_value, _ in m.REGISTERS:
        value = await env.read(offset)
        if reset_value is not None:
            assert value == reset_value, f"{name} resets to {value:#x}, expected {reset_value:#x}"
    dut._log.info("%d registers hold their reset values", len(m.REGISTERS))

    # Counters read zero while the sweep runs and after it
    for module, index in ((0, 0), (32, 20), (17, 9), (5, 15)):
        value, _ = await env.read64(m.counter_address(module, index))
        assert value == 0, f"counter {module}/{index} reads {value:#x} after reset"

    # Stream stays closed until every unit reports init done
    dut.s_axis_tvalid.value = 0
    await env.send(write_record(m.RES_VNI_MAP, 3, [0x1234], module=2))
    await ClockCycles(dut.clk, 500)
    assert not int(dut.init_done.value), "init done before the units"
    assert await env.read(m.REG_STATUS) & m.STATUS_INIT_DONE == 0
    await env.wait_init()
    assert env.init_cycle > env.units_ready_cycle, "init done before the last unit flag"
    assert env.tready_before_init == 0, "tready was high before init done"
    assert await env.read(m.REG_STATUS) & m.STATUS_INIT_DONE
    await env.drain_stream()
    env.check_outputs()
    dut._log.info("init done after the units, first record decoded after it")


# Records


@cocotb.test()
async def test_responses_withdrawn_in_reset(dut):
    """A write or read response that the master has not taken is low in
    every cycle with reset low and is not given again after the reset, so
    the master takes no response on a reset edge."""
    env = CfgEnv(dut, seed=16, connect_axil=False)
    await env.start()
    for signal in ("awvalid", "wvalid", "arvalid", "awprot", "arprot"):
        getattr(dut, f"s_axil_{signal}").value = 0

    for kind in ("write", "read"):
        for cycles in (1, 2, 5):
            # Post one access and hold its response
            dut.s_axil_bready.value = 0
            dut.s_axil_rready.value = 0
            await FallingEdge(dut.clk)
            if kind == "write":
                dut.s_axil_awaddr.value = m.REG_IRQ_ENABLE
                dut.s_axil_wdata.value = 0x5
                dut.s_axil_wstrb.value = 0xF
                dut.s_axil_awvalid.value = 1
                dut.s_axil_wvalid.value = 1
                response = dut.s_axil_bvalid
            else:
                dut.s_axil_araddr.value = m.REG_ID
                dut.s_axil_arvalid.value = 1
                response = dut.s_axil_rvalid
            await FallingEdge(dut.clk)
            for signal in ("awvalid", "wvalid", "arvalid"):
                getattr(dut, f"s_axil_{signal}").value = 0
            for _ in range(8):
                await FallingEdge(dut.clk)
                if int(response.value):
                    break
            assert int(response.value), f"no {kind} response before the reset"

            # Reset with the response pending and check it in every cycle
            reset = cocotb.start_soon(env.reset(cycles=cycles))
            low_cycles = 0
            for _ in range(cycles + 4):
                await Timer(100, "ps")
                assert not int(response.value), (
                    f"{kind} response valid with reset {'low' if low_cycles else 'released'}, "
                    f"{cycles}-cycle reset, cycle {env.cycle}"
                )
                low_cycles += not int(dut.rst_n.value)
                await FallingEdge(dut.clk)
            await reset
            assert low_cycles == cycles, f"reset low in {low_cycles} checked cycles"
            dut.s_axil_bready.value = 1
            dut.s_axil_rready.value = 1
            await env.wait_init()
            dut._log.info("%s response withdrawn in a %d-cycle reset", kind, cycles)


@cocotb.test()
async def test_every_record_type(dut):
    """Random writes to every resource, stateful writes, commits, drop mode
    and sync, checked in order and value against the model, with the
    maintenance port throttled."""
    env = CfgEnv(dut, seed=2)
    await env.start()
    rng = env.rng
    env.maint_ready_rate = 0.4

    records = []
    for res in m.RESOURCE_ROWS:
        if res != m.RES_STATEFUL:
            records.append(random_write(rng, res))
    for _ in range(160):
        choice = rng.random()
        if choice < 0.55:
            records.append(random_write(rng))
        elif choice < 0.7:
            records.append(stateful_write(rng))
        elif choice < 0.8:
            records.append(control_record(m.OP_COMMIT, rng.randrange(m.N_MODULES)))
        elif choice < 0.86:
            records.append(control_record(m.OP_DROP_ON, rng.randrange(m.N_MODULES)))
        elif choice < 0.94:
            records.append(control_record(m.OP_DROP_OFF, rng.randrange(m.N_MODULES)))
        else:
            records.append(control_record(m.OP_SYNC))
    dut._log.info("sending %d records", len(records))
    await env.send_records(records)
    await env.drain_stream(limit=60000)

    env.check_outputs()
    assert env.check_timing() > 0
    await env.check_errors()
    assert not env.expected_errors
    bank = await env.read(m.REG_ACTIVE_BANK_LO) | (await env.read(m.REG_ACTIVE_BANK_HI)) << 32
    drop = await env.read(m.REG_DROP_MODE_LO) | (await env.read(m.REG_DROP_MODE_HI)) << 32
    assert bank == sum(b << i for i, b in enumerate(env.seq.active_bank))
    assert drop == sum(d << i for i, d in enumerate(env.seq.drop_mode))
    assert await env.read(m.REG_SYNC_COUNT) == env.seq.sync_count
    done = await env.read(m.REG_COMMIT_DONE_LO) | (await env.read(m.REG_COMMIT_DONE_HI)) << 32
    committed = {header.module for _, kind, header in env.effects if kind == "flip"}
    assert done == sum(1 << module for module in committed), f"COMMIT_DONE {done:#x}"
    dut._log.info("%d records applied, %d syncs", env.record_count, env.seq.sync_count)


@cocotb.test()
async def test_back_to_back_records(dut):
    """Records sent as one frame per record without gaps keep the bus busy
    and lose nothing."""
    env = CfgEnv(dut, seed=3)
    await env.start()
    rng = env.rng
    records = [random_write(rng, module=rng.randrange(m.N_MODULES)) for _ in range(60)]
    await env.send_records(records)
    await env.drain_stream()
    env.check_outputs()
    env.check_timing()
    words = sum(len(record) for record in records)
    span = env.cfg_seen[-1][0] - env.cfg_seen[0][0]
    dut._log.info("%d words in %d cycles", words, span)
    assert span <= words + 4 * len(records), "decoder stalls between records"


# Malformed records


async def expect_malformed(env, items, cause, logged_word, enable_irq=True, count=1, writes=1):
    """Send items followed by a good record, and check the error log, the
    interrupt and that the good record still passes."""
    before = await env.read(m.REG_MGMT_ERROR_COUNT)
    writes_before = len(env.cfg_seen)
    await env.write(m.REG_IRQ_STATUS, m.IRQ_ALL)
    good = write_record(m.RES_PORT_DEFAULT, 1, [0xABCD], module=4)
    await env.send(items + good)
    await env.drain_stream()
    assert await env.read(m.REG_MGMT_ERROR_COUNT) == before + count
    assert await env.read(m.REG_MGMT_ERROR_CAUSE) == cause
    low = await env.read(m.REG_MGMT_ERROR_HEADER_LO)
    high = await env.read(m.REG_MGMT_ERROR_HEADER_HI)
    assert high << 32 | low == logged_word, f"logged {high << 32 | low:#018x}, expected {logged_word:#018x}"
    assert await env.read(m.REG_IRQ_STATUS) & m.IRQ_MGMT_ERROR
    if enable_irq:
        assert int(env.dut.irq.value) == 1
    assert len(env.cfg_seen) == writes_before + writes, "malformed record reached the bus or good record lost"
    assert env.cfg_seen[-1][1]["res"] == m.RES_PORT_DEFAULT
    await env.check_errors()
    env.check_outputs()


@cocotb.test()
async def test_malformed_records(dut):
    """Each malformed-record rule discards the record, logs its header word
    and cause, counts it and raises the interrupt."""
    env = CfgEnv(dut, seed=4)
    await env.start()
    await env.write(m.REG_IRQ_ENABLE, m.IRQ_MGMT_ERROR)
    H = m.Header

    cases = []
    for opcode in (0, 6, 15):
        word = H(opcode=opcode, module=1).pack()
        cases.append((f"opcode {opcode}", [(word, 1, 1)], m.ERR_BAD_OPCODE, word))
    for bit in (49, 51, 32, 37, 5, 15):
        word = H(m.OP_WRITE, m.RES_VNI_MAP, index=1, length=0, reserved=1 << bit).pack()
        cases.append((f"reserved bit {bit}", [(word, 1, 1)], m.ERR_RESERVED_BITS, word))
    for module in (33, 63):
        word = H(m.OP_COMMIT, module=module).pack()
        cases.append((f"module {module}", [(word, 1, 1)], m.ERR_BAD_MODULE, word))
    for res in (0x00, 0x09, 0x12, 0x29, 0x31, 0xFF):
        word = H(m.OP_WRITE, res).pack()
        cases.append((f"resource {res:#x}", [(word, 1, 1)], m.ERR_BAD_RESOURCE, word))
    word = H(m.OP_WRITE, m.RES_VLIW, length=17).pack()
    cases.append(("length 17", [(word, 1, 0)] + [(0, 0, 0)] * 16 + [(0, 0, 1)], m.ERR_BAD_LENGTH, word))
    for opcode in (m.OP_COMMIT, m.OP_DROP_ON, m.OP_DROP_OFF, m.OP_SYNC):
        word = H(opcode, length=1).pack()
        cases.append((f"opcode {opcode} with data", [(word, 1, 0), (7, 0, 1)], m.ERR_BAD_LENGTH, word))
    for res, rows in m.RESOURCE_ROWS.items():
        if rows < 65536:
            word = H(m.OP_WRITE, res, index=rows).pack()
            cases.append((f"index {rows} of {res:#x}", [(word, 1, 1)], m.ERR_BAD_INDEX, word))
    word = H(m.OP_WRITE, m.RES_TERNARY, index=5, length=2).pack()
    cases.append(("tlast on header", [(word, 1, 1)], m.ERR_EARLY_LAST, word))
    cases.append(("tlast on first of two", [(word, 1, 0), (1, 0, 1)], m.ERR_EARLY_LAST, word))
    cases.append(("no tlast on last word", [(word, 1, 0), (1, 0, 0), (2, 0, 0), (3, 0, 1)], m.ERR_MISSING_LAST, word))
    commit = H(m.OP_COMMIT, module=9).pack()
    cases.append(("no tlast on commit", [(commit, 1, 0), (4, 0, 1)], m.ERR_MISSING_LAST, commit))
    cases.append(("start inside record", [(word, 1, 0), (1, 0, 0)], m.ERR_START_IN_RECORD, word))

    for name, items, cause, logged in cases:
        dut._log.info("malformed: %s", name)
        await expect_malformed(env, items, cause, logged)

    # A stray word after a complete record has no start bit
    good = write_record(m.RES_VNI_MAP, 2, [5], module=1)
    stray = 0x1122334455667788
    dut._log.info("malformed: word without start after a record")
    await expect_malformed(env, good + [(stray, 0, 1)], m.ERR_MISSING_START, stray, writes=2)

    # Two errors in one word: a start word that is itself malformed ends a partial record
    bad = H(opcode=7).pack()
    dut._log.info("malformed: bad header inside a record")
    await expect_malformed(env, [(word, 1, 0), (bad, 1, 1)], m.ERR_BAD_OPCODE, bad, count=2)

    # Fields that only writes check are ignored by control records
    await env.send(record_words(H(m.OP_COMMIT, res=0xEE, stage=5, module=3, bank=1, index=0xFFFF)))
    await env.drain_stream()
    await env.check_errors()
    env.check_outputs()
    assert env.flips_seen[-1][1:] == (3, 1)
    dut._log.info("%d malformed records logged", len(env.expected_errors))


@cocotb.test()
async def test_reset_mid_record(dut):
    """After a reset in mid-record, words left from the interrupted record
    are discarded until a start word, even one that looks like a header."""
    env = CfgEnv(dut, seed=5)
    await env.start()
    fake = m.Header(m.OP_WRITE, m.RES_VNI_MAP, module=6, index=9, length=1).pack()
    header = m.Header(m.OP_WRITE, m.RES_VLIW, module=2, index=3, length=4).pack()
    items = [(header, 1, 0), (0x11, 0, 0), (0x22, 0, 0), (fake, 0, 0), (0x33, 0, 1)]

    env.mgmt.pause = False
    await env.send(items)
    while env.words_accepted < 3:
        await FallingEdge(dut.clk)
    env.mgmt.pause = True
    dut._log.info("reset after %d words of a %d-word record", env.words_accepted, len(items))
    await env.reset()
    env.reset_models()
    env.decoder.state = "discard"
    env.mgmt.pause = False
    await env.wait_init()
    good = write_record(m.RES_VNI_MAP, 1, [0x77], module=6)
    await env.send(good)
    await env.drain_stream()

    assert env.words_accepted >= 5
    assert len(env.cfg_seen) == 1, f"bus writes after reset: {env.cfg_seen}"
    assert env.cfg_seen[0][1]["index"] == 1 and env.cfg_seen[0][1]["data"] == 0x77
    assert await env.read(m.REG_MGMT_ERROR_COUNT) == 0, "leftover words were logged as errors"
    env.check_outputs()
    dut._log.info("leftover words discarded silently, next record decoded")


# Commit, drop mode and sync


@cocotb.test()
async def test_commit_sequencing(dut):
    """A commit flips the bank after earlier writes, holds writes to the old
    bank until commit done, and posts commit done PIPE_DRAIN cycles after
    the flip."""
    env = CfgEnv(dut, seed=6)
    await env.start()
    rng = env.rng
    await env.write(m.REG_IRQ_ENABLE, m.IRQ_COMMIT_DONE)

    module = 5
    records = [write_record(m.RES_SEGMENT, 0, random_words(rng, 3), module=module, bank=1) for _ in range(3)]
    records.append(control_record(m.OP_COMMIT, module))
    records.append(write_record(m.RES_SEGMENT, 0, random_words(rng, 2), module=module, bank=0))
    records.append(write_record(m.RES_KEY_MASK, 0, random_words(rng, 4), module=module, bank=1))
    await env.send_records(records)
    await env.drain_stream()
    env.check_outputs()
    env.check_timing()

    flip = env.flips_seen[0][0]
    last_write = env.cfg_seen[2][0]
    held = env.cfg_seen[3][0]
    gap = flip - last_write
    assert m.WRITE_TO_FLIP <= gap <= m.WRITE_TO_FLIP + 2, f"flip {gap} cycles after the last write"
    assert held == flip + P + 1, f"old-bank write in cycle {held}, flip in cycle {flip}"
    irq_rise = first_after(env.irq_changes, flip)
    assert irq_rise == flip + P + 1, f"commit-done interrupt in cycle {irq_rise}, flip in cycle {flip}"
    assert await env.read(m.REG_COMMIT_DONE_LO) == 1 << module
    dut._log.info("flip %d cycles after the write, held write and commit done %d cycles after it", gap, P + 1)

    # W1C of the module flag and of the cause
    await env.write(m.REG_COMMIT_DONE_LO, 1 << module)
    assert await env.read(m.REG_COMMIT_DONE_LO) == 0
    await env.write(m.REG_IRQ_STATUS, m.IRQ_COMMIT_DONE)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0

    # The pending flag is visible, a second commit of the module waits
    env.irq_changes.clear()
    await env.send_records([control_record(m.OP_COMMIT, module), control_record(m.OP_COMMIT, module)])
    for _ in range(20):
        await ClockCycles(dut.clk, 1)
        if len(env.flips_seen) > 1:
            break
    assert await env.read(m.REG_COMMIT_PENDING_LO) == 1 << module
    await env.drain_stream()
    first, second = env.flips_seen[1][0], env.flips_seen[2][0]
    assert second == first + P + 1, f"second commit flipped {second - first} cycles after the first"

    # A stateful write to the old bank waits as well
    start = len(env.flips_seen)
    await env.send_records([control_record(m.OP_COMMIT, 6), stateful_write(rng, module=6, bank=0)])
    await env.drain_stream()
    flip = env.flips_seen[start][0]
    assert env.maint_seen[-1][0] == flip + P + 1, "stateful write to the old bank was not held"

    # Commits to other modules overlap, the operator module flags the high word
    start = len(env.flips_seen)
    await env.send_records([control_record(m.OP_COMMIT, 1), control_record(m.OP_COMMIT, 32)])
    await env.drain_stream()
    a, b = env.flips_seen[start][0], env.flips_seen[start + 1][0]
    assert b - a <= 3, "commits of different modules were serialized"
    assert await env.read(m.REG_COMMIT_DONE_HI) == 1
    env.check_outputs()
    env.check_timing()
    dut._log.info("commits of one module serialize, of different modules overlap")


@cocotb.test()
async def test_drop_mode(dut):
    """Drop-mode on sets the module flag and holds later records for
    PIPE_DRAIN cycles, drop-mode off clears it at once."""
    env = CfgEnv(dut, seed=7)
    await env.start()
    rng = env.rng
    records = [
        control_record(m.OP_DROP_ON, 7),
        write_record(m.RES_PARSE_STATE, 4, random_words(rng, 5), module=7),
        control_record(m.OP_DROP_OFF, 7),
        write_record(m.RES_PARSE_STATE, 5, random_words(rng, 1), module=7),
        control_record(m.OP_DROP_ON, 32),
        control_record(m.OP_COMMIT, 32),
    ]
    await env.send_records(records)
    await env.drain_stream()
    env.check_outputs()
    env.check_timing()
    on, off = env.drops_seen[0][0], env.drops_seen[1][0]
    first_write, second_write = env.cfg_seen[0][0], env.cfg_seen[1][0]
    assert first_write == on + P + 1, f"write {first_write - on} cycles after drop-mode on"
    assert off > first_write and second_write - off <= 4, "drop-mode off held the stream"
    operator_on = env.drops_seen[2][0]
    assert env.flips_seen[0][0] == operator_on + P + 1
    assert await env.read(m.REG_DROP_MODE_HI) == 1
    assert await env.read(m.REG_DROP_MODE_LO) == 0
    dut._log.info("drain of %d cycles after drop-mode on, none after drop-mode off", P)


@cocotb.test()
async def test_operator_commit_done_clear(dut):
    """COMMIT_DONE_HI bit 0 is set by a commit of module 32 and cleared only
    by writing 1 to it, without touching COMMIT_DONE_LO."""
    env = CfgEnv(dut, seed=12)
    await env.start()

    # Commit modules 3 and 32
    await env.send_records([control_record(m.OP_COMMIT, 3), control_record(m.OP_COMMIT, 32)])
    await env.drain_stream()
    await ClockCycles(dut.clk, P + 4)
    env.check_outputs()
    assert await env.read(m.REG_COMMIT_DONE_HI) == 1
    assert await env.read(m.REG_COMMIT_DONE_LO) == 1 << 3

    # Write 0, then 1, to the high word
    await env.write(m.REG_COMMIT_DONE_HI, 0)
    assert await env.read(m.REG_COMMIT_DONE_HI) == 1, "writing 0 cleared COMMIT_DONE_HI"
    await env.write(m.REG_COMMIT_DONE_HI, 1)
    assert await env.read(m.REG_COMMIT_DONE_HI) == 0, "writing 1 left COMMIT_DONE_HI set"
    assert await env.read(m.REG_COMMIT_DONE_LO) == 1 << 3, "clearing the high word changed the low word"
    dut._log.info("module 32 commit-done flag set by its commit and cleared by a write of 1")


@cocotb.test()
async def test_sync(dut):
    """Sync waits for earlier commits and maintenance writes to take effect,
    then counts and raises its interrupt."""
    env = CfgEnv(dut, seed=8)
    await env.start()
    rng = env.rng
    await env.write(m.REG_IRQ_ENABLE, m.IRQ_SYNC)

    await env.send_records([random_write(rng, module=3), control_record(m.OP_COMMIT, 3), control_record(m.OP_SYNC)])
    await env.drain_stream()
    flip = env.flips_seen[0][0]
    rise = first_after(env.irq_changes, 0)
    assert rise is not None and rise >= flip + P + 3, f"sync interrupt in cycle {rise}, flip in cycle {flip}"
    assert await env.read(m.REG_SYNC_COUNT) == 1
    assert await env.read(m.REG_IRQ_STATUS) == m.IRQ_SYNC | m.IRQ_COMMIT_DONE
    await env.write(m.REG_IRQ_STATUS, m.IRQ_SYNC)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0

    # Hold the maintenance port for a while, sync must wait for the handshake and the drain
    env.irq_changes.clear()
    env.maint_ready_rate = 0.0
    await env.send_records([stateful_write(rng), control_record(m.OP_SYNC)])
    await ClockCycles(dut.clk, 60)
    assert await env.read(m.REG_SYNC_COUNT) == 1, "sync passed a pending maintenance write"
    env.maint_ready_rate = 1.0
    await env.drain_stream()
    handshake = env.maint_seen[-1][1]
    rise = first_after(env.irq_changes, 0)
    assert rise is not None and rise >= handshake + P + 4, f"sync interrupt {rise}, handshake {handshake}"
    assert await env.read(m.REG_SYNC_COUNT) == 2
    env.check_outputs()
    dut._log.info("sync waited for commit done and for the maintenance drain")


@cocotb.test()
async def test_stateful_backpressure(dut):
    """Stateful writes leave as maintenance slots in order, with the port
    throttled, while the stream waits."""
    env = CfgEnv(dut, seed=9)
    await env.start()
    rng = env.rng
    env.maint_ready_rate = 0.25
    records = [stateful_write(rng, index=index) for index in (0, 0x7FFF, 0x8000, 0xFFFF)]
    records += [stateful_write(rng) for _ in range(40)]
    records += [random_write(rng) for _ in range(5)]
    await env.send_records(records)
    await env.drain_stream()
    env.check_outputs()
    env.check_timing()
    waits = sum(handshake - first for first, handshake, _ in env.maint_seen)
    assert waits > 0, "the maintenance port never pushed back"
    dut._log.info("%d maintenance slots, %d cycles of backpressure", len(env.maint_seen), waits)


@cocotb.test()
async def test_error_injection(dut):
    """An armed injection marks the next write to its resource and stage,
    then disarms."""
    env = CfgEnv(dut, seed=10)
    await env.start()
    rng = env.rng

    inj = m.Injection(armed=True, res=m.RES_ACTION, stage=3, single=True)
    await env.write(m.REG_ERR_INJECT, inj.word())
    assert await env.read(m.REG_ERR_INJECT) == inj.word()
    env.seq.injection = inj
    records = [
        write_record(m.RES_ACTION, 10, [1], stage=2),
        write_record(m.RES_TERNARY, 10, [2], stage=3),
        write_record(m.RES_ACTION, 11, [3], stage=3),
        write_record(m.RES_ACTION, 12, [4], stage=3),
    ]
    await env.send_records(records)
    await env.drain_stream()
    env.check_outputs()
    assert [w["inject_single"] for _, w in env.cfg_seen] == [0, 0, 1, 0]
    assert await env.read(m.REG_ERR_INJECT) == inj.word() & ~(1 << 31), "injection stayed armed"

    inj = m.Injection(armed=True, res=m.RES_STATEFUL, stage=1, double=True)
    await env.write(m.REG_ERR_INJECT, inj.word())
    env.seq.injection = inj
    await env.send_records([stateful_write(rng, stage=0), stateful_write(rng, stage=1), stateful_write(rng, stage=1)])
    await env.drain_stream()
    env.check_outputs()
    assert [s["inject_double"] for _, _, s in env.maint_seen] == [0, 1, 0]

    # Both flags set give a double-bit error only
    inj = m.Injection(armed=True, res=m.RES_VLAN_MAP, stage=0, single=True, double=True)
    await env.write(m.REG_ERR_INJECT, inj.word())
    env.seq.injection = inj
    await env.send(write_record(m.RES_VLAN_MAP, 100, [5]))
    await env.drain_stream()
    env.check_outputs()
    assert (env.cfg_seen[-1][1]["inject_single"], env.cfg_seen[-1][1]["inject_double"]) == (0, 1)

    # Writing the arm bit as zero disarms
    inj = m.Injection(armed=True, res=m.RES_VLAN_MAP, stage=0, single=True)
    await env.write(m.REG_ERR_INJECT, inj.word())
    await env.write(m.REG_ERR_INJECT, inj.word() & ~(1 << 31))
    await env.send(write_record(m.RES_VLAN_MAP, 101, [6]))
    await env.drain_stream()
    env.check_outputs()
    dut._log.info("injection marks exactly one write per arming")


@cocotb.test()
async def test_injection_use_meets_partial_write(dut):
    """A write of ERR_INJECT without byte 3 in the cycle a record uses the injection leaves it disarmed."""
    env = CfgEnv(dut, seed=12)
    await env.start()
    armed = m.Injection(armed=True, res=m.RES_ACTION, stage=3, single=True).word()
    fields = armed.to_bytes(4, "little")[:3]
    regs = dut.u_cfg.u_regs
    meetings = []

    # Rewrite the fields back to back while a matching record arrives a few cycles later each round
    for delay in range(8):
        await env.write(m.REG_ERR_INJECT, armed)
        env.seq.injection = m.Injection.from_word(armed)
        used = []

        async def partial_writes():
            while not used:
                await env.axil.write(m.REG_ERR_INJECT, fields)

        async def watch():
            for _ in range(USE_TIMEOUT):
                await FallingEdge(dut.clk)
                if int(dut.u_cfg.inject_used.value):
                    used.append(int(regs.write_go.value))
                    return
            used.append(None)

        writer = cocotb.start_soon(partial_writes())
        watcher = cocotb.start_soon(watch())
        await ClockCycles(dut.clk, delay)
        await env.send(write_record(m.RES_ACTION, 20 + delay, [delay], stage=3))
        await watcher
        await writer
        assert used[0] is not None, f"round {delay}: the record did not use the injection"
        await env.drain_stream()
        env.check_outputs()
        assert env.cfg_seen[-1][1]["inject_single"] == 1, f"round {delay}: the record was not marked"
        word = await env.read(m.REG_ERR_INJECT)
        assert word == armed & ~(1 << 31), f"round {delay}: ERR_INJECT reads {word:#x}"
        meetings.append(used[0])
    dut._log.info("register write in the cycle of the use, per round: %s", meetings)
    assert any(meetings), "no round placed a register write in the cycle of the use"


# Registers, interrupts and ECC


@cocotb.test()
async def test_register_access(dut):
    """RW, W1C, RO and unmapped offsets behave as documented, byte strobes
    included."""
    env = CfgEnv(dut, seed=11)
    await env.start()

    # RO registers ignore writes
    for name, offset, access, reset_value, _ in m.REGISTERS:
        if access == "RO" and reset_value is not None:
            await env.write(offset, 0xFFFFFFFF)
            assert await env.read(offset) == reset_value, f"{name} changed on a write"

    # Scrubber counters are read-only
    for offset in m.SCRUB_COUNTERS:
        await env.write(offset, 0xFFFFFFFF)
        assert await env.read(offset) == 0, f"scrub counter {offset:#x} changed on a write"

    # RW registers keep exactly their writable bits
    for name, offset, access, _, writable in m.REGISTERS:
        if access == "RW":
            await env.write(offset, 0xFFFFFFFF)
            assert await env.read(offset) == writable, f"{name} reads {await env.read(offset):#x}"
            await env.write(offset, 0)
            assert await env.read(offset) == 0

    # Byte strobes
    response = await env.axil.write(m.REG_ERR_INJECT + 1, b"\x05")
    assert response.resp == AxiResp.OKAY
    assert await env.read(m.REG_ERR_INJECT) == 0x500
    response = await env.axil.write(m.REG_ERR_INJECT + 3, b"\x80")
    assert await env.read(m.REG_ERR_INJECT) == 0x80000500
    await env.write(m.REG_ERR_INJECT, 0)

    # Unmapped offsets answer SLVERR, counters are read-only
    for offset in (0x0070, 0x00A4, 0x0128, 0x0168, 0x0180, 0x01C0, 0x01E8, 0x0FFC, 0x10D8, 0x10FC, 0x3100,
                   0x3000 + 27 * 8, 0xFFFC):
        assert not m.is_mapped(offset)
        assert await env.read(offset, AxiResp.SLVERR) == 0
        await env.write(offset, 1, AxiResp.SLVERR)
    await env.write(m.counter_address(3, 2), 0x1234)
    value, _ = await env.read64(m.counter_address(3, 2))
    assert value == 0

    # Buffer occupancy follows its inputs
    dut.buffer_free_cells.value = 8000
    dut.buffer_reserved_cells.value = 150
    dut.buffer_held_cells.value = 42
    await ClockCycles(dut.clk, 2)
    assert await env.read(m.REG_BUFFER_FREE) == 8000
    assert await env.read(m.REG_BUFFER_RESERVED) == 150
    assert await env.read(m.REG_BUFFER_HELD) == 42

    # Pause holds the stream
    await env.write(m.REG_CONTROL, m.CONTROL_MGMT_PAUSE)
    await env.send(write_record(m.RES_VNI_MAP, 1, [1]))
    await ClockCycles(dut.clk, 50)
    assert env.words_accepted == 0 and not env.cfg_seen, "stream moved while paused"
    await env.write(m.REG_CONTROL, 0)
    await env.drain_stream()
    env.check_outputs()
    assert len(env.cfg_seen) == 1
    dut._log.info("register access types, strobes, SLVERR and pause checked")


@cocotb.test()
async def test_interrupts_and_ecc(dut):
    """ECC reports set the corrected count, module flags and log, and each
    cause drives the interrupt only when enabled."""
    env = CfgEnv(dut, seed=12)
    await env.start()

    # Three corrected errors in one cycle and one the next
    single = {"single": 1, "module_valid": 1, "module": 4, "ram": 2, "row": 7}
    env.ecc_queue = [[single, single, None, single], [None, single, None, None]]
    await ClockCycles(dut.clk, 6)
    assert await env.read(m.REG_ECC_CORRECTED) == 4
    assert await env.read(m.REG_IRQ_STATUS) == m.IRQ_ECC_CORRECTED
    assert int(dut.irq.value) == 0, "irq raised while disabled"
    await env.write(m.REG_IRQ_ENABLE, m.IRQ_ECC_CORRECTED)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 1
    await env.write(m.REG_IRQ_STATUS, m.IRQ_ECC_CORRECTED)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0
    assert await env.read(m.REG_ECC_CORRECTED) == 4, "W1C of the cause touched the count"

    # Two double-bit errors in one cycle: both modules flagged, the lowest source logged
    env.ecc_queue = [
        [
            None,
            {"double": 1, "module_valid": 1, "module": 32, "ram": 0x41, "row": 0x1234},
            {"double": 1, "module_valid": 1, "module": 9, "ram": 0x42, "row": 0x55},
            {"single": 1, "module_valid": 1, "module": 1},
        ]
    ]
    await env.write(m.REG_IRQ_ENABLE, m.IRQ_ECC_DOUBLE)
    await ClockCycles(dut.clk, 6)
    assert int(dut.irq.value) == 1
    assert await env.read(m.REG_ECC_DOUBLE_LO) == 1 << 9
    assert await env.read(m.REG_ECC_DOUBLE_HI) == 1
    assert await env.read(m.REG_ECC_LOG) == m.ecc_log_word(0x41, 0x1234, 32, 1)
    assert await env.read(m.REG_ECC_CORRECTED) == 5
    assert await env.read(m.REG_IRQ_STATUS) == m.IRQ_ECC_DOUBLE | m.IRQ_ECC_CORRECTED

    # A report without a module logs but flags nobody
    env.ecc_queue = [[None, None, {"double": 1, "module_valid": 0, "module": 3, "ram": 7, "row": 99}, None]]
    await ClockCycles(dut.clk, 6)
    assert await env.read(m.REG_ECC_LOG) == m.ecc_log_word(7, 99, 3, 0)
    assert await env.read(m.REG_ECC_DOUBLE_LO) == 1 << 9

    # Flags clear one by one
    await env.write(m.REG_ECC_DOUBLE_LO, 1 << 9)
    await env.write(m.REG_ECC_DOUBLE_HI, 1)
    assert await env.read(m.REG_ECC_DOUBLE_LO) == 0
    assert await env.read(m.REG_ECC_DOUBLE_HI) == 0
    await env.write(m.REG_IRQ_STATUS, m.IRQ_ALL)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0
    assert await env.read(m.REG_IRQ_STATUS) == 0

    # A clear in the same cycle as a new event keeps the event
    env.ecc_before_write = [single, None, None, None]
    await env.write(m.REG_IRQ_STATUS, m.IRQ_ECC_CORRECTED)
    assert env.ecc_with_write_cycle is not None, "the report did not meet the write"
    await ClockCycles(dut.clk, 4)
    assert await env.read(m.REG_IRQ_STATUS) == m.IRQ_ECC_CORRECTED, "a clear lost an event of its own cycle"
    assert await env.read(m.REG_ECC_CORRECTED) == 6
    dut._log.info("ECC counts, flags, log and interrupt gating checked")


# Counters


@cocotb.test()
async def test_counters(dut):
    """Events on every port in every cycle, register reads interleaved,
    each read checked exactly against the model at its accept cycle."""
    env = CfgEnv(dut, seed=13)
    await env.start()
    rng = env.rng

    # Start some counters near the 32-bit carry and the 64-bit wrap
    presets = {
        (0, m.CTR_RX_BYTES): (1 << 32) - 20000,
        (32, m.CTR_TX_BYTES): (1 << 64) - 9000,
        (5, m.CTR_RX_PACKETS): (1 << 32) - 3,
        (7, m.drop_index(4)): (1 << 64) - 2,
        (12, m.drop_index(15)): 0x1234_5678_9ABC_DEF0,
        (9, m.egress_drop_index(16)): (1 << 64) - 1,
        (31, m.egress_drop_index(3)): (1 << 32) - 1,
    }
    for (module, index), value in presets.items():
        env.preset_counter(module, index, value)
    for (module, index) in presets:
        await env.check_counter(module, index)

    # The high word returns what the last low-word read latched
    await env.read(m.counter_address(12, m.drop_index(15)))
    assert await env.read(m.counter_address(0, m.CTR_RX_BYTES, high=True)) == 0x1234_5678
    assert await env.read(m.counter_address(0, m.CTR_RX_BYTES, high=True)) == 0x1234_5678

    env.event_rate = 1.0
    reads = 0
    targets = list(presets) + [(0, 0), (32, 20), (16, 4)]
    for _ in range(150):
        if rng.random() < 0.5:
            module, index = rng.choice(targets)
        else:
            module, index = rng.randrange(m.N_MODULES), rng.randrange(m.N_COUNTERS)
        await env.check_counter(module, index)
        reads += 1
    dut._log.info("%d counter reads checked under events every cycle", reads)

    # Count ECC drops from the ingress and the pipeline in the same cycles
    for module in (12, 32):
        env.ecc_drop_module = module
        await ClockCycles(dut.clk, 40)
        env.ecc_drop_module = None
        await ClockCycles(dut.clk, m.COUNTER_READ_LAG + 1)
        value = await env.check_counter(module, m.drop_index(m.ECC_REASON))
        dut._log.info("module %d ECC drops read %#x after 40 cycles on both ports", module, value)

    # Events that name no counter are ignored
    env.bad_event_rate = 0.3
    await ClockCycles(dut.clk, 300)
    env.event_rate = 0.0
    await ClockCycles(dut.clk, m.COUNTER_READ_LAG + 1)

    for module in range(m.N_MODULES):
        for index in range(m.N_COUNTERS):
            value = await env.check_counter(module, index)
            if (module, index) == (32, m.CTR_TX_BYTES):
                assert value < 1 << 32, "byte counter did not wrap"
    wrapped = env.counters.value(32, m.CTR_TX_BYTES)
    dut._log.info("all %d counters match after traffic, wrapped counter at %#x", m.N_MODULES * m.N_COUNTERS, wrapped)


# Reset under traffic


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset with records, events and register reads in flight returns
    every output and register to its reset value."""
    env = CfgEnv(dut, seed=14)
    await env.start()
    rng = env.rng
    await env.write(m.REG_IRQ_ENABLE, m.IRQ_ALL)
    env.event_rate = 0.8
    env.maint_ready_rate = 0.5
    records = [control_record(m.OP_COMMIT, 4), control_record(m.OP_DROP_ON, 8)]
    records += [random_write(rng) if rng.random() < 0.7 else stateful_write(rng) for _ in range(40)]
    await env.send_records(records)
    cocotb.start_soon(env.axil.read(m.counter_address(4, 1), 8))
    await ClockCycles(dut.clk, 150)
    assert env.cfg_seen or env.maint_seen, "no traffic before the reset"
    dut._log.info("reset in cycle %d with %d words accepted", env.cycle, env.words_accepted)

    env.event_rate = 0.0
    env.mgmt.pause = True
    await env.reset()
    await ClockCycles(dut.clk, 1)
    assert int(dut.active_bank.value) == 0 and int(dut.drop_mode.value) == 0
    assert int(dut.irq.value) == 0 and int(dut.maint_valid.value) == 0 and int(dut.cfg_valid.value) == 0
    await env.wait_init()
    env.reset_models()
    env.mgmt.pause = False

    for name, offset, access, reset_value, _ in m.REGISTERS:
        if reset_value is not None:
            value = await env.read(offset)
            assert value == reset_value, f"{name} reads {value:#x} after reset"
    for module in range(m.N_MODULES):
        for index in (m.CTR_RX_PACKETS, m.CTR_TX_BYTES, m.drop_index(3), m.drop_index(16)):
            value, _ = await env.read64(m.counter_address(module, index))
            assert value == 0, f"counter {module}/{index} reads {value:#x} after reset"

    # The source still holds words of the interrupted frame, which the
    # decoder discards up to the next start word
    env.decoder.state = "discard"
    await env.drain_stream()
    await env.send(write_record(m.RES_DWRR_QUANTUM, 2, [0x99], module=32))
    await env.drain_stream()
    env.check_outputs()
    await env.check_errors()
    assert env.cfg_seen and env.cfg_seen[-1][1]["res"] == m.RES_DWRR_QUANTUM
    env.event_rate = 0.5
    await ClockCycles(dut.clk, 100)
    env.event_rate = 0.0
    await ClockCycles(dut.clk, 5)
    for module in range(0, m.N_MODULES, 8):
        await env.check_counter(module, m.CTR_RX_BYTES)
    dut._log.info("registers, counters and outputs at reset values, traffic resumed")


@cocotb.test()
async def test_one_cycle_reset_with_irq_raised(dut):
    """A one-cycle reset while the sync interrupt is raised and events flow
    clears IRQ_STATUS and IRQ_ENABLE and holds irq low from the first cycle
    after it."""
    env = CfgEnv(dut, seed=17)
    await env.start()

    # Raise the sync interrupt
    await env.write(m.REG_IRQ_ENABLE, m.IRQ_SYNC)
    await env.send(control_record(m.OP_SYNC))
    await env.drain_stream()
    assert await env.read(m.REG_IRQ_STATUS) == m.IRQ_SYNC
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 1, "sync interrupt not raised"

    # Reset for one cycle with events on every port
    env.event_rate = 0.8
    await ClockCycles(dut.clk, 20)
    await FallingEdge(dut.clk)
    await env.reset(cycles=1)
    reset_cycle = env.cycle
    assert int(dut.irq.value) == 0, "irq high in the first cycle after the reset"
    dut._log.info("one-cycle reset ended in cycle %d with the sync interrupt raised", reset_cycle)
    env.event_rate = 0.0
    env.reset_models()

    # Check the interrupt state after the sweep
    await env.wait_init()
    assert await env.read(m.REG_IRQ_STATUS) == 0, "IRQ_STATUS kept a cause over the reset"
    assert await env.read(m.REG_IRQ_ENABLE) == 0, "IRQ_ENABLE kept its value over the reset"
    raised = [cycle for cycle, level in env.irq_changes if cycle >= reset_cycle and level]
    assert not raised, f"irq high after the reset in cycles {raised}"
    assert int(dut.irq.value) == 0
    dut._log.info("IRQ_STATUS and IRQ_ENABLE zero and irq low after the sweep")


@cocotb.test()
async def test_one_cycle_reset_during_writes(dut):
    """A one-cycle reset while bus writes issue every second cycle returns
    a committed module to bank 0, read in the first cycle after the reset,
    and the writes left in the stream are decoded after the sweep."""
    env = CfgEnv(dut, seed=18, connect_axil=False)
    await env.start()
    module = 3

    # Commit the module onto bank 1 and wait for commit done
    await env.send(control_record(m.OP_COMMIT, module))
    for _ in range(200):
        await FallingEdge(dut.clk)
        if env.flips_seen:
            break
    assert env.flips_seen == [(env.flips_seen[0][0], module, 1)], f"flips seen: {env.flips_seen}"
    await ClockCycles(dut.clk, P + 4)
    assert await raw_access(env, read_address=m.REG_COMMIT_PENDING_LO) == 0
    assert await raw_access(env, read_address=m.REG_ACTIVE_BANK_LO) == 1 << module

    # Stream VLAN map writes of one data word each, back to back
    rng = env.rng
    records = [write_record(m.RES_VLAN_MAP, index, [rng.getrandbits(64)]) for index in range(300)]
    await env.send_records(records)
    await ClockCycles(dut.clk, 80)
    await FallingEdge(dut.clk)
    recent = [cycle for cycle, _ in env.cfg_seen if cycle >= env.cycle - 1]
    assert recent, f"no bus write in the two cycles before the reset (cycle {env.cycle})"
    dut._log.info("reset after %d of %d bus writes, the last in cycle %d", len(env.cfg_seen), len(records), recent[-1])

    # Reset for one cycle and read ACTIVE_BANK in the first cycle after it
    bank = await raw_access(env, read_address=m.REG_ACTIVE_BANK_LO, first_cycle=True, reset_cycles=1)
    assert bank == 0, f"ACTIVE_BANK_LO read {bank:#x} in the first cycle after the reset"
    env.reset_models()
    dut._log.info("ACTIVE_BANK_LO read zero in the first cycle after the reset")

    # The rest of the stream follows the model from a discarded partial record
    env.connect_axil()
    await env.wait_init()
    await env.drain_stream()
    env.check_outputs()
    env.check_timing()
    assert env.cfg_seen, "no bus write after the reset"
    assert await env.read(m.REG_ACTIVE_BANK_LO) == 0
    assert await env.read(m.REG_ACTIVE_BANK_HI) == 0
    await env.check_errors()
    dut._log.info("%d writes decoded after the reset, every module on bank 0", len(env.cfg_seen))
