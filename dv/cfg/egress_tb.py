"""Configuration controller tests of the egress pipeline's records, bank counts and holds on tb_cfg."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from dv.cfg import cfg_model as m
from dv.cfg.cfg_env import CfgEnv, record_words, write_record
from dv.cfg.cfg_tb import expect_malformed, random_words

P = m.PIPE_DRAIN
ENTER, LEAVE_INGRESS, LEAVE_EGRESS = 0, 1, 2

# Cycles from an egress maintenance handshake to the flip of a waiting commit
EGRESS_WRITE_TO_FLIP = P + 2


def egress_write(rng, res, module=None, bank=None, stage=None, index=None, words=None):
    rows = m.EGRESS_RESOURCE_ROWS[res]
    stage = rng.randrange(m.N_EGRESS_STAGES) if stage is None else stage
    index = rng.choice([0, rows - 1, rng.randrange(rows)]) if index is None else index
    words = random_words(rng, rng.choice([0, 1, 3, m.MAX_WORDS])) if words is None else words
    return write_record(
        res,
        index,
        words,
        module=rng.randrange(m.N_MODULES) if module is None else module,
        bank=rng.randrange(2) if bank is None else bank,
        stage=stage,
        egress=1,
    )


def control(opcode, module=0, egress=0, tag=0):
    """A control record. The tag goes into the index field, which control
    records ignore, so that two records of one kind have different words."""
    return record_words(m.Header(opcode=opcode, module=module, egress=egress, index=tag))


def header_word(items):
    return items[0][0]


async def wait_for(env, condition, limit, what):
    for _ in range(limit):
        if condition():
            return env.cycle
        await FallingEdge(env.dut.clk)
    raise AssertionError(f"{what} not seen within {limit} cycles")


async def flip_of(env, count_before, limit=2000):
    """Cycle of the next bank flip after count_before flips."""
    await wait_for(env, lambda: len(env.flips_seen) > count_before, limit, "bank flip")
    return env.flips_seen[count_before][0]


async def fill_bank(env, module, bank, packets):
    """Count packets of a module and bank in, one per cycle, and wait until they are counted."""
    start = env.cycle + 2
    for offset in range(packets):
        env.bank_event(start + offset, ENTER, module, bank)
    await ClockCycles(env.dut.clk, packets + 4)


def status_busy(value):
    return bool(value & m.STATUS_BUSY)


# Records


@cocotb.test()
async def test_egress_records(dut):
    """Egress writes to every egress resource reach the bus with the egress
    bit, egress stateful writes take the egress maintenance port with the ALU
    in index bit 13, and commit, drop mode and sync ignore the select."""
    env = CfgEnv(dut, seed=21)
    await env.start()
    rng = env.rng
    env.maint_ready_rate = 0.5
    env.egress_maint_ready_rate = 0.5

    records = []
    for res in m.EGRESS_RESOURCE_ROWS:
        records.append(egress_write(rng, res))
    for index in (0, 0x1FFF, 0x2000, 0x3FFF):
        records.append(egress_write(rng, m.RES_STATEFUL, index=index, words=[rng.getrandbits(64)]))
    for _ in range(120):
        choice = rng.random()
        if choice < 0.4:
            records.append(egress_write(rng, rng.choice(list(m.EGRESS_RESOURCE_ROWS))))
        elif choice < 0.55:
            records.append(egress_write(rng, m.RES_STATEFUL, words=[rng.getrandbits(64)]))
        elif choice < 0.7:
            res = rng.choice([r for r in m.RESOURCE_ROWS if r != m.RES_STATEFUL])
            records.append(write_record(res, rng.randrange(m.RESOURCE_ROWS[res]), random_words(rng, 2),
                                        module=rng.randrange(m.N_MODULES), bank=rng.randrange(2),
                                        stage=rng.randrange(8)))
        elif choice < 0.78:
            records.append(write_record(m.RES_STATEFUL, rng.randrange(1 << 16), [rng.getrandbits(64)],
                                        module=rng.randrange(m.N_MODULES), stage=rng.randrange(8)))
        else:
            opcode = rng.choice([m.OP_COMMIT, m.OP_DROP_ON, m.OP_DROP_OFF, m.OP_SYNC])
            records.append(control(opcode, rng.randrange(m.N_MODULES), egress=rng.randrange(2)))
    await env.send_records(records)
    await env.drain_stream(limit=60000)

    env.check_outputs()
    assert env.check_timing() > 0
    await env.check_errors()
    assert not env.expected_errors
    egress_writes = [w for _, w in env.cfg_seen if w["egress"]]
    egress_slots = [s for _, _, s in env.egress_maint_seen]
    assert egress_writes and egress_slots and env.maint_seen
    assert {s["alu"] for s in egress_slots} == {0, 1}
    assert await env.read(m.REG_SYNC_COUNT) == env.seq.sync_count
    dut._log.info("%d egress bus writes, %d egress and %d ingress stateful writes, %d flips",
                  len(egress_writes), len(egress_slots), len(env.maint_seen), len(env.flips_seen))


@cocotb.test()
async def test_egress_malformed_records(dut):
    """Reserved bits 51:49, resource codes without an egress table, egress
    depths and stages above 3 on a stage resource are malformed, with the
    lowest code logged."""
    env = CfgEnv(dut, seed=22)
    await env.start()
    await env.write(m.REG_IRQ_ENABLE, m.IRQ_MGMT_ERROR)
    H = m.Header

    cases = []
    for bit in (49, 50, 51):
        word = H(m.OP_WRITE, m.RES_SEGMENT, index=0, egress=1, reserved=1 << bit).pack()
        cases.append((f"reserved bit {bit}", [(word, 1, 1)], m.ERR_RESERVED_BITS, word))
    for res in (0x01, 0x02, 0x03, 0x05, 0x06, 0x07, 0x08, 0x12, 0x29, 0x31):
        word = H(m.OP_WRITE, res, egress=1).pack()
        cases.append((f"egress resource {res:#x}", [(word, 1, 1)], m.ERR_BAD_RESOURCE, word))
    for res, rows in m.EGRESS_RESOURCE_ROWS.items():
        word = H(m.OP_WRITE, res, index=rows, egress=1).pack()
        cases.append((f"egress index {rows} of {res:#x}", [(word, 1, 1)], m.ERR_BAD_INDEX, word))
    for res in range(m.RES_KEY_EXTRACT, m.RES_STATEFUL + 1):
        for stage in (4, 7):
            word = H(m.OP_WRITE, res, stage=stage, egress=1).pack()
            cases.append((f"egress stage {stage} of {res:#x}", [(word, 1, 1)], m.ERR_EGRESS_STAGE, word))

    # Lower codes win over cause 11
    word = H(m.OP_WRITE, m.RES_TERNARY, stage=6, index=64, egress=1).pack()
    cases.append(("stage 6 and index 64", [(word, 1, 1)], m.ERR_BAD_INDEX, word))
    word = H(m.OP_WRITE, m.RES_ACTION, stage=5, length=2, egress=1).pack()
    cases.append(("stage 5 and tlast on header", [(word, 1, 1)], m.ERR_EARLY_LAST, word))
    word = H(m.OP_WRITE, m.RES_VLIW, stage=4, egress=1).pack()
    cases.append(("stage 4 without tlast", [(word, 1, 0), (3, 0, 1)], m.ERR_MISSING_LAST, word))
    word = H(m.OP_WRITE, m.RES_KEY_MASK, stage=7, length=1, egress=1).pack()
    cases.append(("stage 7 with a data word", [(word, 1, 0), (5, 0, 1)], m.ERR_EGRESS_STAGE, word))

    for name, items, cause, logged in cases:
        dut._log.info("malformed: %s", name)
        await expect_malformed(env, items, cause, logged)

    # The stage field of a resource outside the stages, and of an ingress record, is not limited
    records = [
        egress_write(env.rng, m.RES_PARSE_STATE, stage=7, module=3),
        egress_write(env.rng, m.RES_DEPARSE, stage=5, module=4),
        write_record(m.RES_EXACT_BUCKET, 2047, [1], module=2, stage=7),
        control(m.OP_SYNC, egress=1),
    ]
    await env.send_records(records)
    await env.drain_stream()
    await env.check_errors()
    env.check_outputs()
    assert [w["stage"] for _, w in env.cfg_seen[-3:]] == [7, 5, 7]
    dut._log.info("%d malformed egress records logged", len(env.expected_errors))


# Egress maintenance port


@cocotb.test()
async def test_egress_stateful_port(dut):
    """Egress stateful writes go one at a time to the egress maintenance port,
    the stream waits behind them, and a commit or sync waits for the
    handshake and the drain."""
    env = CfgEnv(dut, seed=23)
    await env.start()
    rng = env.rng

    # One outstanding, the stream waits behind the second
    env.egress_maint_ready_rate = 0.0
    first = egress_write(rng, m.RES_STATEFUL, index=0x2005, words=[0x11], stage=1, module=3)
    second = egress_write(rng, m.RES_STATEFUL, index=0x0007, words=[0x22], stage=3, module=3)
    after = write_record(m.RES_VNI_MAP, 5, [0x33], module=1)
    await env.send_records([first, second, after])
    await ClockCycles(dut.clk, 80)
    assert int(dut.egress_maint_valid.value) == 1 and int(dut.egress_maint_addr.value) == 5
    assert int(dut.egress_maint_alu.value) == 1 and int(dut.egress_maint_stage.value) == 1
    assert not env.cfg_seen, "a record passed a waiting egress stateful write"
    assert int(dut.maint_valid.value) == 0, "an egress write reached the ingress port"
    env.egress_maint_ready_rate = 1.0
    await env.drain_stream()
    env.check_outputs()
    assert env.cfg_seen[0][0] > env.egress_maint_seen[1][0], "the bus write passed the second egress write"

    # A commit and a sync that follow wait for the drain of the last handshake
    env.egress_maint_ready_rate = 0.3
    await env.write(m.REG_IRQ_ENABLE, m.IRQ_SYNC)
    env.irq_changes.clear()
    flips = len(env.flips_seen)
    records = [egress_write(rng, m.RES_STATEFUL, words=[rng.getrandbits(64)]) for _ in range(3)]
    records += [control(m.OP_COMMIT, 8)]
    await env.send_records(records)
    flip = await flip_of(env, flips)
    handshake = env.egress_maint_seen[-1][1]
    assert flip == handshake + EGRESS_WRITE_TO_FLIP, f"flip in cycle {flip}, egress handshake in cycle {handshake}"
    await env.drain_stream()
    await env.send_records([egress_write(rng, m.RES_STATEFUL, words=[7]), control(m.OP_SYNC)])
    await env.drain_stream()
    handshake = env.egress_maint_seen[-1][1]
    rise = next(c for c, level in env.irq_changes if level and c > handshake)
    assert rise == handshake + P + 4, f"sync interrupt in cycle {rise}, egress handshake in cycle {handshake}"
    env.check_outputs()
    env.check_timing()
    dut._log.info("egress writes one at a time, commit and sync after their drain")


@cocotb.test()
async def test_egress_injection(dut):
    """ERR_INJECT.EGRESS selects the pipeline whose write is marked, on the
    bus and on the egress maintenance port."""
    env = CfgEnv(dut, seed=24)
    await env.start()
    rng = env.rng

    for egress in (1, 0):
        inj = m.Injection(armed=True, res=m.RES_STATEFUL, stage=2, double=True, egress=bool(egress))
        await env.write(m.REG_ERR_INJECT, inj.word())
        assert await env.read(m.REG_ERR_INJECT) == inj.word()
        env.seq.injection = inj
        other = 1 - egress
        await env.send_records([
            write_record(m.RES_STATEFUL, 0x10, [1], stage=2, egress=other),
            write_record(m.RES_STATEFUL, 0x11, [2], stage=2, egress=egress),
            write_record(m.RES_STATEFUL, 0x12, [3], stage=2, egress=egress),
        ])
        await env.drain_stream()
        env.check_outputs()
        assert await env.read(m.REG_ERR_INJECT) == inj.word() & ~(1 << 31)
    marked = [s["inject_double"] for _, _, s in env.egress_maint_seen]
    assert marked == [1, 0, 0], f"egress slots marked {marked}"
    assert [s["inject_double"] for _, _, s in env.maint_seen] == [0, 1, 0]

    inj = m.Injection(armed=True, res=m.RES_ACTION, stage=3, single=True, egress=True)
    await env.write(m.REG_ERR_INJECT, inj.word())
    env.seq.injection = inj
    await env.send_records([
        write_record(m.RES_ACTION, 4, [rng.getrandbits(64)], stage=3),
        write_record(m.RES_ACTION, 5, [rng.getrandbits(64)], stage=3, egress=1),
    ])
    await env.drain_stream()
    env.check_outputs()
    assert [(w["egress"], w["inject_single"]) for _, w in env.cfg_seen[-2:]] == [(0, 0), (1, 1)]
    dut._log.info("injection marks only the selected pipeline's write")


# Bank counts and commit done


@cocotb.test()
async def test_commit_done_waits_for_counts(dut):
    """Commit done is posted in max(F + 105, X + 2), with rises and falls of
    one cycle all applied, and STATUS.BUSY shows the wait."""
    env = CfgEnv(dut, seed=25)
    await env.start()
    rng = env.rng
    await env.write(m.REG_IRQ_ENABLE, m.IRQ_COMMIT_DONE)
    module = 5
    bank = 0

    async def commit_round(last_leave):
        """Commit the module with a packet on the old bank for each leave
        event, given as offsets from the flip, and an old-bank write behind
        the commit."""
        nonlocal bank
        old = bank
        await fill_bank(env, module, old, len(last_leave))
        flips = len(env.flips_seen)
        writes = len(env.cfg_seen)
        await env.write(m.REG_IRQ_STATUS, m.IRQ_ALL)
        await env.write(m.REG_COMMIT_DONE_LO, 1 << module)
        env.irq_changes.clear()
        await env.send_records([
            control(m.OP_COMMIT, module),
            write_record(m.RES_KEY_MASK, 0, random_words(rng, 2), module=module, bank=old),
        ])
        flip = await flip_of(env, flips)
        bank = 1 - old
        for offset, port in last_leave:
            env.bank_event(flip + offset, port, module, old)
        x = flip + max(offset for offset, _ in last_leave)
        await env.drain_stream()
        held = env.cfg_seen[writes][0]
        rise = next(c for c, level in env.irq_changes if level and c > flip)
        done = max(flip + P, x + 2)
        assert held == done + 1, f"held write in cycle {held}, expected {done + 1} (flip {flip}, X {x})"
        assert rise == done + 1, f"commit-done interrupt in cycle {rise}, expected {done + 1}"
        assert await env.read(m.REG_COMMIT_DONE_LO) == 1 << module
        dut._log.info("flip in cycle %d, X = F + %d, commit done in F + %d", flip, x - flip, done - flip)

    # Emptied well before the drain ends, and in the two cycles around its end
    await commit_round([(10, LEAVE_INGRESS), (20, LEAVE_EGRESS), (50, LEAVE_EGRESS)])
    await commit_round([(P - 2, LEAVE_EGRESS)])
    await commit_round([(P - 1, LEAVE_INGRESS)])

    # Emptied long after the drain. Rises and falls in one cycle all apply,
    # and packets of the new bank or of another module do not count.
    old = bank
    await fill_bank(env, module, old, 3)
    env.bank_event(env.cycle + 3, ENTER, 9, old)
    await env.write(m.REG_IRQ_STATUS, m.IRQ_ALL)
    env.irq_changes.clear()
    flips = len(env.flips_seen)
    await env.send_records([control(m.OP_COMMIT, module)])
    flip = await flip_of(env, flips)
    bank = 1 - old
    events = [(120, ENTER, old), (120, LEAVE_INGRESS, old), (120, LEAVE_EGRESS, old),
              (125, ENTER, old), (125, LEAVE_EGRESS, old), (160, ENTER, bank),
              (180, LEAVE_INGRESS, old), (190, LEAVE_EGRESS, old)]
    for offset, port, event_bank in events:
        env.bank_event(flip + offset, port, module, event_bank)
    await ClockCycles(dut.clk, P + 10)
    assert status_busy(await env.read(m.REG_STATUS)), "STATUS.BUSY clear while the old bank holds packets"
    assert await env.read(m.REG_COMMIT_PENDING_LO) == 1 << module
    assert not any(level for _, level in env.irq_changes), "commit done before the old bank emptied"
    await wait_for(env, lambda: any(level for _, level in env.irq_changes), 400, "commit done")
    rise = next(c for c, level in env.irq_changes if level)
    assert rise == flip + 190 + 3, f"commit-done interrupt {rise - flip} cycles after the flip, expected 193"
    assert not status_busy(await env.read(m.REG_STATUS))
    assert await env.read(m.REG_COMMIT_PENDING_LO) == 0
    env.check_outputs()
    env.check_timing()
    dut._log.info("commit done waits for the old bank's count")


# Held records and the hold limit


@cocotb.test()
async def test_hold_limit_cycle_rule(dut):
    """A held write is issued when commit done comes in w + LIMIT and
    refused as bank busy in w + LIMIT when commit done comes in
    w + LIMIT + 1, and the next record of another module is taken in the
    cycle after the refusal."""
    env = CfgEnv(dut, seed=26)
    await env.start()
    rng = env.rng
    limit = 64
    await env.write(m.REG_BANK_HOLD_LIMIT, limit)
    assert await env.read(m.REG_BANK_HOLD_LIMIT) == limit
    await env.write(m.REG_IRQ_ENABLE, m.IRQ_MGMT_ERROR)
    module = 5
    bank = 0

    for late in (0, 1):
        old = bank
        await fill_bank(env, module, old, 1)
        flips = len(env.flips_seen)
        drops = len(env.drops_seen)
        writes = len(env.cfg_seen)
        errors = await env.read(m.REG_MGMT_ERROR_COUNT)
        held = write_record(m.RES_SEGMENT, 0, random_words(rng, 2), module=module, bank=old)
        # A record without data words is ready in the cycle after the one ahead of it leaves
        behind = write_record(m.RES_VNI_MAP, 7 + late, [], module=11)
        if late:
            env.expect_refused.append(header_word(held))

        # The drain after drop mode on keeps the write back until w
        await env.send_records([control(m.OP_COMMIT, module), control(m.OP_DROP_ON, 9), held, behind])
        await flip_of(env, flips)
        await wait_for(env, lambda: len(env.drops_seen) > drops, 100, "drop mode on")
        w = env.drops_seen[drops][0] + P
        x = w + limit - 2 + late
        env.bank_event(x, LEAVE_EGRESS, module, old)
        bank = 1 - old
        await env.drain_stream()

        issued = [cycle for cycle, _ in env.cfg_seen[writes:]]
        if late:
            assert len(issued) == 1, f"bus writes {issued} after a refusal"
            assert issued[0] == w + limit + 2, f"next record on the bus in cycle {issued[0]}, refusal in {w + limit}"
            assert await env.read(m.REG_MGMT_ERROR_COUNT) == errors + 1
            assert await env.read(m.REG_MGMT_ERROR_CAUSE) == m.ERR_BANK_BUSY
            low = await env.read(m.REG_MGMT_ERROR_HEADER_LO)
            high = await env.read(m.REG_MGMT_ERROR_HEADER_HI)
            assert high << 32 | low == header_word(held)
            assert await env.read(m.REG_IRQ_STATUS) & m.IRQ_MGMT_ERROR
            assert int(dut.irq.value) == 1
            await env.write(m.REG_IRQ_STATUS, m.IRQ_ALL)
            dut._log.info("commit done in w + LIMIT + 1: write refused in cycle %d, next record on the bus in %d",
                          w + limit, issued[0])
        else:
            assert issued == [w + limit + 1, w + limit + 2], f"writes in {issued}, w {w}"
            dut._log.info("commit done in w + LIMIT: write issued in cycle %d", issued[0])
        await env.send_records([control(m.OP_DROP_OFF, 9)])
        await env.drain_stream()
    env.check_outputs()
    env.check_timing()
    await env.check_errors()


@cocotb.test()
async def test_held_records_refused(dut):
    """A second commit, drop mode off and sync are held and refused like
    writes, with no effect. A limit written while a record waits applies to
    it. Drop mode off waits until both counts are zero."""
    env = CfgEnv(dut, seed=27)
    await env.start()
    rng = env.rng
    limit = 20
    await env.write(m.REG_BANK_HOLD_LIMIT, limit)
    module = 6

    # Second commit and sync while the first commit waits for the old bank
    await fill_bank(env, module, 0, 1)
    second = control(m.OP_COMMIT, module, tag=1)
    sync = control(m.OP_SYNC, tag=1)
    env.expect_refused += [header_word(second), header_word(sync)]
    passing = write_record(m.RES_VNI_MAP, 9, [4], module=2)
    flips = len(env.flips_seen)
    await env.send_records([control(m.OP_COMMIT, module), second, sync, passing])
    flip = await flip_of(env, flips)
    await wait_for(env, lambda: env.cfg_seen, 400, "the record behind the refusals")
    assert len(env.flips_seen) == flips + 1, "a refused commit flipped"
    assert await env.read(m.REG_SYNC_COUNT) == 0, "a refused sync counted"
    assert await env.read(m.REG_COMMIT_PENDING_LO) == 1 << module
    env.bank_event(env.cycle + 2, LEAVE_INGRESS, module, 0)
    passed = env.cfg_seen[0][0]
    await env.drain_stream()
    await env.check_errors()
    assert passed < flip + P, "the record behind the refusals waited for commit done"

    # Drop mode off waits until both counts are zero
    await env.write(m.REG_BANK_HOLD_LIMIT, 4096)
    await fill_bank(env, 7, 0, 2)
    await fill_bank(env, 7, 1, 1)
    drops = len(env.drops_seen)
    await env.send_records([control(m.OP_DROP_ON, 7), control(m.OP_DROP_OFF, 7)])
    await wait_for(env, lambda: len(env.drops_seen) > drops, 100, "drop mode on")
    on = env.drops_seen[drops][0]
    env.bank_event(on + 150, LEAVE_EGRESS, 7, 0)
    env.bank_event(on + 150, LEAVE_INGRESS, 7, 0)
    env.bank_event(on + 200, LEAVE_EGRESS, 7, 1)
    await env.drain_stream()
    off = env.drops_seen[drops + 1][0]
    assert off == on + 200 + 3, f"drop mode off {off - on} cycles after drop mode on, expected 203"

    # Drop mode off refused, and a limit lowered while the record waits
    await fill_bank(env, 7, 1, 1)
    drops = len(env.drops_seen)
    refused = control(m.OP_DROP_OFF, 7, tag=1)
    env.expect_refused.append(header_word(refused))
    errors = await env.read(m.REG_MGMT_ERROR_COUNT)
    await env.send_records([control(m.OP_DROP_ON, 7), refused])
    await wait_for(env, lambda: len(env.drops_seen) > drops, 100, "drop mode on")
    await ClockCycles(dut.clk, P + 100)
    assert await env.read(m.REG_MGMT_ERROR_COUNT) == errors, "refused before the limit"
    await env.write(m.REG_BANK_HOLD_LIMIT, limit)
    await ClockCycles(dut.clk, 4)
    assert await env.read(m.REG_MGMT_ERROR_COUNT) == errors + 1, "a lowered limit did not apply to the waiting record"
    assert await env.read(m.REG_MGMT_ERROR_CAUSE) == m.ERR_BANK_BUSY
    assert await env.read(m.REG_DROP_MODE_LO) == 1 << 7, "a refused drop mode off left drop mode"
    env.bank_event(env.cycle + 2, LEAVE_EGRESS, 7, 1)
    await env.send_records([control(m.OP_DROP_OFF, 7)])
    await env.drain_stream()
    assert await env.read(m.REG_DROP_MODE_LO) == 0

    # A malformed record right behind a refused one is logged in the same
    # cycle, and as the later of the two its word is the one kept
    await env.write(m.REG_BANK_HOLD_LIMIT, limit)
    await fill_bank(env, module, 1, 1)
    errors = await env.read(m.REG_MGMT_ERROR_COUNT)
    held = write_record(m.RES_KEY_EXTRACT, 0, [9], module=module, bank=1, stage=2, egress=1)
    malformed = m.Header(opcode=7, module=3).pack()
    env.expect_refused.append(header_word(held))
    await env.send_records([control(m.OP_COMMIT, module), held, [(malformed, 1, 1)]])
    await wait_for(env, lambda: int(dut.u_cfg.u_banks.refused_r.value), 400, "the refusal")
    assert int(dut.u_cfg.decoder_error.value) == 1, "the malformed record was not logged with the refusal"
    env.bank_event(env.cycle + 2, LEAVE_EGRESS, module, 1)
    await env.drain_stream()
    assert await env.read(m.REG_MGMT_ERROR_COUNT) == errors + 2
    assert await env.read(m.REG_MGMT_ERROR_CAUSE) == m.ERR_BAD_OPCODE
    env.check_outputs()
    env.check_timing()
    await env.check_errors()
    dut._log.info("held commit, sync and drop mode off refused without effect")


# Reset


@cocotb.test()
async def test_reset_clears_counts_and_holds(dut):
    """A reset with packets counted, a commit waiting for them, a held write
    and an egress stateful write waiting on its port clears the counts and
    the holds, drops the slot and returns the new registers to their reset
    values."""
    env = CfgEnv(dut, seed=28)
    await env.start()
    rng = env.rng
    module = 4
    await env.write(m.REG_BANK_HOLD_LIMIT, 77)
    await env.write(m.REG_SCRUB_EGRESS_SELECT, 0x00030012)
    inj = m.Injection(armed=True, res=m.RES_STATEFUL, stage=1, single=True, egress=True)
    await env.write(m.REG_ERR_INJECT, inj.word())
    await fill_bank(env, module, 0, 3)
    await fill_bank(env, module, 1, 2)
    env.egress_maint_ready_rate = 0.0
    flips = len(env.flips_seen)
    await env.send_records([
        egress_write(rng, m.RES_STATEFUL, words=[5], stage=2, module=9),
        control(m.OP_COMMIT, module),
        write_record(m.RES_SEGMENT, 0, random_words(rng, 2), module=module, bank=0, egress=1),
    ])
    await wait_for(env, lambda: int(dut.egress_maint_valid.value), 200, "egress stateful write")
    env.egress_maint_ready_rate = 1.0
    await flip_of(env, flips)
    await ClockCycles(dut.clk, 20)
    assert await env.read(m.REG_COMMIT_PENDING_LO) == 1 << module
    dut._log.info("reset in cycle %d with a commit waiting for 3 packets", env.cycle)

    env.egress_maint_ready_rate = 0.0
    env.mgmt.pause = True
    await env.reset()
    await ClockCycles(dut.clk, 1)
    assert int(dut.egress_maint_valid.value) == 0 and int(dut.active_bank.value) == 0
    await env.wait_init()
    env.reset_models()
    env.egress_maint_ready_rate = 1.0
    for name in ("BANK_HOLD_LIMIT", "SCRUB_EGRESS_SELECT", "ERR_INJECT", "COMMIT_PENDING_LO"):
        _, offset, _, reset_value, _ = next(r for r in m.REGISTERS if r[0] == name)
        value = await env.read(offset)
        assert value == reset_value, f"{name} reads {value:#x} after reset"

    # The source still holds the words of the records it had not sent, which
    # the decoder takes up to the next start word
    env.decoder.state = "discard"
    env.mgmt.pause = False
    await env.drain_stream()
    env.cfg_seen.clear()
    env.egress_maint_seen.clear()
    env.flips_seen.clear()
    env.drops_seen.clear()
    env.seq = m.SequencerModel()
    env.effects.clear()
    env.expected_errors.clear()
    errors = await env.read(m.REG_MGMT_ERROR_COUNT)

    # Counts start from zero: commit done in F + 105 and drop mode off at once
    await env.write(m.REG_IRQ_ENABLE, m.IRQ_COMMIT_DONE)
    env.irq_changes.clear()
    await env.send_records([
        control(m.OP_COMMIT, module),
        write_record(m.RES_SEGMENT, 0, random_words(rng, 2), module=module, bank=0),
        control(m.OP_DROP_ON, module),
        control(m.OP_DROP_OFF, module),
        egress_write(rng, m.RES_STATEFUL, words=[6], stage=1, module=9),
    ])
    await env.drain_stream()
    flip = env.flips_seen[0][0]
    assert env.cfg_seen[0][0] == flip + P + 1, "old-bank write after reset waited for packets counted before it"
    on, off = env.drops_seen[0][0], env.drops_seen[1][0]
    assert off == on + P + 1, f"drop mode off {off - on} cycles after drop mode on"
    assert env.egress_maint_seen[-1][2]["inject_single"] == 0, "injection armed across reset"
    assert await env.read(m.REG_MGMT_ERROR_COUNT) == errors
    env.check_outputs()
    dut._log.info("counts, holds and egress registers at reset values, records flow after reset")
