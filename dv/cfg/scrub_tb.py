"""Scrubber of mns_cfg against doc/interface.rst (ECC and scrubbing) and doc/cfg.rst (Scrubber).

The testbench answers the scrub bus like the units do: each request gets one
answer a few cycles later, with the errors and segment entries that the test
placed in its table RAM model. Stateful results are ECC reports from the
stage of the word, placed a fixed time after the scrub slot's handshake.
An egress stage s is keyed as stage s + 8 in the tables and request log.
"""

import os
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from dv.cfg import cfg_model as m
from dv.cfg.cfg_env import N_ECC_SOURCES, CfgEnv, write_record
from dv.stage.stage_model import SEGMENT, Layout

STATEFUL_RESULT_DELAY = 60
RAM_STAGE_STATEFUL = 0x40 | 7

# Egress segment entry, each field as wide as the egress sizes need
EGRESS_SEGMENT = Layout(
    [
        ("exact_base", 8),
        ("exact_count", 9),
        ("stash_base", 4),
        ("stash_count", 5),
        ("ternary_base", 6),
        ("ternary_count", 7),
        ("default_action", 4),
        ("sf0_offset", 13),
        ("sf0_range", 14),
        ("sf0_container", 6),
        ("sf1_offset", 13),
        ("sf1_range", 14),
        ("sf1_container", 6),
    ]
)


# The egress entry of a build with MNS_LAYOUT_SMALL, where each stateful
# array has 1,024 words. test_scrub_small sets MNS_LAYOUT_SMALL=1 for it.
LAYOUT_SMALL = os.environ.get("MNS_LAYOUT_SMALL", "") == "1"
SMALL_EGRESS_SEGMENT = Layout(
    [
        ("exact_base", 8),
        ("exact_count", 9),
        ("stash_base", 1),
        ("stash_count", 2),
        ("ternary_base", 2),
        ("ternary_count", 3),
        ("default_action", 4),
        ("sf0_offset", 10),
        ("sf0_range", 11),
        ("sf0_container", 6),
        ("sf1_offset", 10),
        ("sf1_range", 11),
        ("sf1_container", 6),
    ]
)
assert SMALL_EGRESS_SEGMENT.width == 83


def segment_layout(stage_key):
    if stage_key < m.EGRESS_STAGE_KEY:
        return SEGMENT
    return SMALL_EGRESS_SEGMENT if LAYOUT_SMALL else EGRESS_SEGMENT


class ScrubResponder:
    """Table rows with errors, segment entries, and a log of every request."""

    def __init__(self, env: CfgEnv, seed: int):
        self.env = env
        self.dut = env.dut
        self.rng = random.Random(seed)
        self.errors: dict[tuple[int, int, int], str] = {}
        self.segments: dict[tuple[int, int], int] = {}
        self.requests: list[tuple[int, int, int, int]] = []
        self.answers: list[int] = []
        self.outstanding = None
        self.stateful_errors: dict[tuple[int, int], str] = {}
        self.slots_seen = 0
        self.egress_slots_seen = 0
        cocotb.start_soon(self._run())

    def segment(self, stage, module, bank, **fields):
        self.segments[(stage, module * 2 + bank)] = segment_layout(stage).pack(**fields)

    async def _run(self):
        dut = self.dut
        pending: list[tuple[int, dict]] = []
        while True:
            await FallingEdge(dut.clk)
            cycle = self.env.cycle
            dut.scrub_rsp_valid.value = 0
            dut.scrub_rsp_single.value = 0
            dut.scrub_rsp_double.value = 0
            dut.scrub_rsp_data.value = 0
            if int(dut.scrub_req_valid.value):
                stage = int(dut.scrub_req_stage.value) + m.EGRESS_STAGE_KEY * int(dut.scrub_req_egress.value)
                request = (int(dut.scrub_req_class.value), stage, int(dut.scrub_req_row.value))
                assert self.outstanding is None, f"request {request} while {self.outstanding} has no answer"
                self.outstanding = request
                self.requests.append((cycle, *request))
                pending.append((cycle + self.rng.randrange(3, 9), request))
            for item in list(pending):
                due, request = item
                if due == cycle:
                    pending.remove(item)
                    self._answer(request, cycle)
            self._stateful_results()

    def _answer(self, request, cycle):
        dut = self.dut
        ram_class, stage, row = request
        kind = self.errors.get(request)
        dut.scrub_rsp_valid.value = 1
        dut.scrub_rsp_single.value = int(kind == "single")
        dut.scrub_rsp_double.value = int(kind == "double")
        if ram_class == m.SCRUB_SEGMENT:
            dut.scrub_rsp_data.value = self.segments.get((stage, row), 0)
        # A single-bit error is written back corrected
        if kind == "single":
            del self.errors[request]
        self.outstanding = None
        self.answers.append(cycle)

    def _stateful_results(self):
        seen = self.env.maint_seen
        while self.slots_seen < len(seen):
            _, handshake, slot = seen[self.slots_seen]
            self.slots_seen += 1
            self._stateful_result(slot, egress=False)
        seen = self.env.egress_maint_seen
        while self.egress_slots_seen < len(seen):
            _, handshake, slot = seen[self.egress_slots_seen]
            self.egress_slots_seen += 1
            self._stateful_result(slot, egress=True)

    def _stateful_result(self, slot, egress):
        if slot["op"] == m.MAINT_SCRUB:
            words = m.EGRESS_STATEFUL_WORDS if egress else m.STATEFUL_WORDS
            row = slot["alu"] * words + slot["addr"]
            key = (slot["stage"] + m.EGRESS_STAGE_KEY * egress, row)
            kind = self.stateful_errors.get(key)
            if kind is None:
                return
            if kind == "single":
                del self.stateful_errors[key]
            ram = RAM_STAGE_STATEFUL | slot["stage"] << 3 | (m.RAM_EGRESS if egress else 0)
            report = dict(single=int(kind == "single"), double=int(kind == "double"), module_valid=0, module=0,
                          ram=ram, row=row)
            queue = self.env.ecc_queue
            while len(queue) < STATEFUL_RESULT_DELAY:
                queue.append([None] * N_ECC_SOURCES)
            queue[STATEFUL_RESULT_DELAY - 1] = [None, None, report, None]


def expected_requests(walk, errors, stateful_errors, segments):
    """Walk requests with the owner searches that errors start, and the results in order.

    A segment entry that an owner search corrects is a result of its own,
    ahead of the row whose owner is searched.
    """
    requests = []
    results = []
    errors = dict(errors)
    stateful_errors = dict(stateful_errors)
    for ram_class, stage, row in walk:
        if ram_class == m.SCRUB_STATEFUL:
            kind = stateful_errors.pop((stage, row), None)
        else:
            requests.append((ram_class, stage, row))
            kind = errors.get((ram_class, stage, row))
            if kind == "single":
                del errors[(ram_class, stage, row)]
        if kind is None:
            continue
        owner = m.scrub_owner_from_row(ram_class, row)
        egress = stage >= m.EGRESS_STAGE_KEY
        holds = m.egress_segment_holds if egress else m.segment_holds
        if owner is None:
            owner = m.OPERATOR_MODULE
            for segment_row in range(66):
                requests.append((m.SCRUB_SEGMENT, stage, segment_row))
                segment_kind = errors.get((m.SCRUB_SEGMENT, stage, segment_row))
                if segment_kind == "single":
                    del errors[(m.SCRUB_SEGMENT, stage, segment_row)]
                    results.append((m.SCRUB_SEGMENT, stage, segment_row, segment_row >> 1, False))
                fields = segment_layout(stage).unpack(segments.get((stage, segment_row), 0))
                if segment_kind != "double" and holds(ram_class, row, fields):
                    owner = segment_row >> 1
                    break
        results.append((ram_class, stage, row, owner, kind == "double"))
    return requests, results


async def start_env(dut, seed, egress_select=0):
    """Start the controller, with the egress walk off unless a test selects it."""
    env = CfgEnv(dut, seed=seed)
    await env.start()
    responder = ScrubResponder(env, seed)
    await env.write(m.REG_SCRUB_EGRESS_SELECT, egress_select)
    return env, responder


async def wait_passes(env, count, limit):
    for _ in range(limit // 16):
        await ClockCycles(env.dut.clk, 16)
        if await env.read(m.REG_SCRUB_PASS_COUNT) >= count:
            return
    raise AssertionError(f"fewer than {count} scrub passes in {limit} cycles")


async def check_results(env, results, egress=False):
    corrected = [[0] * m.N_SCRUB_CLASSES for _ in range(2)]
    uncorrectable = [[0] * m.N_SCRUB_CLASSES for _ in range(2)]
    flagged = 0
    for ram_class, stage, _, owner, double in results:
        egress = int(stage >= m.EGRESS_STAGE_KEY)
        if double:
            uncorrectable[egress][ram_class] += 1
            flagged |= 1 << owner
        else:
            corrected[egress][ram_class] += 1
    for ram_class in range(m.N_SCRUB_CLASSES):
        assert await env.read(m.REG_SCRUB_CORRECTED + 4 * ram_class) == corrected[0][ram_class], ram_class
        assert await env.read(m.REG_SCRUB_UNCORRECTABLE + 4 * ram_class) == uncorrectable[0][ram_class], ram_class
    egress_corrected = corrected[1]
    egress_uncorrectable = uncorrectable[1]
    corrected = [a + b for a, b in zip(*corrected)]
    assert await env.read(m.REG_ECC_CORRECTED) == sum(corrected)
    assert await env.read(m.REG_ECC_DOUBLE_LO) == flagged & 0xFFFFFFFF
    assert await env.read(m.REG_ECC_DOUBLE_HI) == flagged >> 32
    if results:
        ram_class, stage, row, owner, double = results[-1]
        egress = stage >= m.EGRESS_STAGE_KEY
        expected = m.scrub_last_word(ram_class, stage % m.EGRESS_STAGE_KEY, row, owner, double, egress)
        assert await env.read(m.REG_SCRUB_LAST) == expected
    status = await env.read(m.REG_IRQ_STATUS)
    assert status & m.IRQ_SCRUB_PASS
    assert bool(status & m.IRQ_ECC_CORRECTED) == (sum(corrected) > 0)
    assert bool(status & m.IRQ_ECC_DOUBLE) == (flagged != 0)

    # The egress counters last, so that a test that keeps walking reads the others in time
    if egress:
        for ram_class in m.EGRESS_SCRUB_CLASSES:
            value = await env.read(m.REG_SCRUB_EGRESS_CORRECTED + 4 * ram_class)
            assert value == egress_corrected[ram_class], ram_class
            value = await env.read(m.REG_SCRUB_EGRESS_UNCORRECTABLE + 4 * ram_class)
            assert value == egress_uncorrectable[ram_class], ram_class


@cocotb.test()
async def test_scrub_walk_order_and_rate(dut):
    """One pass over selected classes and stages, rows up to the limit, in
    the documented order, one request at a time and no faster than the
    interval."""
    env, responder = await start_env(dut, seed=31)
    class_select = 1 << m.SCRUB_VLAN_MAP | 1 << m.SCRUB_DEPARSER | 1 << m.SCRUB_VLIW | 1 << m.SCRUB_ACTION
    stage_select = 0b10010010
    await env.write(m.REG_SCRUB_SELECT, class_select | stage_select << 16)
    await env.write(m.REG_SCRUB_ROW_LIMIT, 5)
    await env.write(m.REG_SCRUB_INTERVAL, 20)
    await env.write(m.REG_IRQ_ENABLE, m.IRQ_SCRUB_PASS)
    await env.write(m.REG_SCRUB_CONTROL, 1)
    walk = m.scrub_walk(class_select, stage_select, 5)
    dut._log.info("walking %d rows", len(walk))
    await wait_passes(env, 1, 40 * len(walk) + 500)
    requests = [request[1:] for request in responder.requests[: len(walk)]]
    assert requests == walk, "walk order"
    cycles = [request[0] for request in responder.requests[: len(walk)]]
    gaps = [b - a for a, b in zip(cycles, cycles[1:])]
    assert min(gaps) >= 20, f"requests {min(gaps)} cycles apart"
    for answer, request in zip(responder.answers, cycles[1:]):
        assert request > answer, "request before the previous answer"
    pass_cycles = await env.read(m.REG_SCRUB_PASS_CYCLES)
    assert 20 * (len(walk) - 1) <= pass_cycles <= cycles[-1] - cycles[0] + 40, f"pass of {pass_cycles} cycles"
    assert int(dut.irq.value), "pass interrupt not raised"
    await check_results(env, [])

    # The interval floor, and the next pass starting at the first row
    await env.write(m.REG_SCRUB_INTERVAL, 3)
    await wait_passes(env, 3, 40 * len(walk) * 2 + 500)
    third = responder.requests[2 * len(walk):3 * len(walk)]
    assert [request[1:] for request in third] == walk
    gaps = [b[0] - a[0] for a, b in zip(third, third[1:])]
    assert min(gaps) >= m.SCRUB_INTERVAL_MIN, f"requests {min(gaps)} cycles apart under the floor"


    # The first row of a pass also waits for the interval after the last row of the one before
    await env.write(m.REG_SCRUB_INTERVAL, 40)
    await wait_passes(env, 5, 60 * len(walk) * 2 + 500)
    edge = 4 * len(walk)
    across = responder.requests[edge][0] - responder.requests[edge - 1][0]
    assert across >= 40, f"first row of pass 5 issued {across} cycles after the last row of pass 4"
    dut._log.info("first row of a pass %d cycles after the last row of the one before", across)
    dut._log.info("%d passes in order, gaps from %d cycles", await env.read(m.REG_SCRUB_PASS_COUNT), min(gaps))


@cocotb.test()
async def test_scrub_errors_and_owners(dut):
    """Single-bit errors are counted once, double-bit errors every pass and
    against their owner only, found from the row or from the segment
    entries of the stage."""
    env, responder = await start_env(dut, seed=32)
    class_select = (1 << m.N_SCRUB_CLASSES) - 1 & ~(1 << m.SCRUB_STATEFUL)
    stage_select = 0b00000101
    limit = 12
    errors = {
        (m.SCRUB_VLAN_MAP, 0, 12): "double",
        (m.SCRUB_PARSER, 0, 9): "single",
        (m.SCRUB_DEPARSER, 0, 3): "double",
        (m.SCRUB_KEY_EXTRACT, 2, 9): "single",
        (m.SCRUB_VLIW, 0, 11): "double",
        (m.SCRUB_BUCKET, 0, 5): "double",
        (m.SCRUB_BUCKET, 2, 1): "single",
        (m.SCRUB_ACTION, 2, 10): "double",
        (m.SCRUB_ACTION, 0, 2): "double",
        (m.SCRUB_SEGMENT, 0, 4): "double",
    }
    responder.errors = dict(errors)
    # Bucket 5 of stage 0 in module 3 bank 1, behind a broken entry of module 2
    responder.segment(0, 2, 0, exact_base=4, exact_count=4)
    responder.segment(0, 3, 1, exact_base=4, exact_count=4)
    responder.segment(0, 9, 0, exact_base=0, exact_count=1)
    # Action row 10 of stage 2 is bucket 2, held by module 20 bank 0
    responder.segment(2, 20, 0, exact_base=2, exact_count=1, stash_base=0, stash_count=16)
    await env.write(m.REG_SCRUB_SELECT, class_select | stage_select << 16)
    await env.write(m.REG_SCRUB_ROW_LIMIT, limit)
    await env.write(m.REG_SCRUB_INTERVAL, 16)
    await env.write(m.REG_SCRUB_CONTROL, 1)
    walk = m.scrub_walk(class_select, stage_select, limit)
    requests, results = expected_requests(walk, errors, {}, {k: v for k, v in responder.segments.items()})
    await wait_passes(env, 1, 40 * len(requests) + 500)
    seen = [request[1:] for request in responder.requests[: len(requests)]]
    assert seen == requests, "requests with owner searches"
    owners = {(r[0], r[1], r[2]): r[3] for r in results}
    assert owners[(m.SCRUB_BUCKET, 0, 5)] == 3
    assert owners[(m.SCRUB_ACTION, 2, 10)] == 20
    assert owners[(m.SCRUB_ACTION, 0, 2)] == 9
    assert owners[(m.SCRUB_VLAN_MAP, 0, 12)] == m.OPERATOR_MODULE
    # Stop before the next pass reaches its first error row
    await env.write(m.REG_SCRUB_CONTROL, 0)
    await check_results(env, results)
    dut._log.info("pass 1: %d results, owners %s", len(results), sorted(set(owners.values())))

    # A second pass counts the double-bit errors again and no single-bit one
    await env.write(m.REG_ECC_DOUBLE_LO, 0xFFFFFFFF)
    await env.write(m.REG_ECC_DOUBLE_HI, 1)
    await env.write(m.REG_SCRUB_CONTROL, 1)
    await wait_passes(env, 2, 40 * len(requests) + 500)
    second = [(c, s, r, o, d) for c, s, r, o, d in results if d]
    totals = results + second
    await check_results(env, totals)
    dut._log.info("pass 2 flagged the %d double-bit rows again", len(second))


@cocotb.test()
async def test_scrub_owner_lookup_corrections(dut):
    """A segment entry corrected by an owner lookup counts once in
    SCRUB_CORRECTED of the segment class and in ECC_CORRECTED, and a
    double-bit entry that the lookup passes over is not counted."""
    env, responder = await start_env(dut, seed=35)
    class_select = 1 << m.SCRUB_BUCKET | 1 << m.SCRUB_ACTION
    stage_select = 1 << 1
    limit = 12
    single_entry = (m.SCRUB_SEGMENT, 1, 3)
    double_entry = (m.SCRUB_SEGMENT, 1, 1)
    errors = {
        (m.SCRUB_BUCKET, 1, 11): "double",
        (m.SCRUB_ACTION, 1, 9): "single",
        single_entry: "single",
        double_entry: "double",
    }
    responder.errors = dict(errors)

    # Buckets 2 to 11 in module 1 bank 1, behind a broken entry of module 0 that also holds them
    responder.segment(1, 0, 1, exact_base=2, exact_count=10)
    responder.segment(1, 1, 1, exact_base=2, exact_count=10)
    await env.write(m.REG_SCRUB_SELECT, class_select | stage_select << 16)
    await env.write(m.REG_SCRUB_ROW_LIMIT, limit)
    await env.write(m.REG_SCRUB_INTERVAL, 16)
    await env.write(m.REG_IRQ_ENABLE, m.IRQ_ECC_CORRECTED)

    # The walk leaves the segment class out, so only a lookup reads the entries
    walk = m.scrub_walk(class_select, stage_select, limit)
    assert all(ram_class != m.SCRUB_SEGMENT for ram_class, _, _ in walk)
    requests, results = expected_requests(walk, errors, {}, dict(responder.segments))
    lookup_reads = [request for request in requests if request[0] == m.SCRUB_SEGMENT]
    dut._log.info("pass 1: %d requests, %d of them owner lookups", len(requests), len(lookup_reads))
    assert lookup_reads.count(single_entry) == 2 and lookup_reads.count(double_entry) == 2
    await env.write(m.REG_SCRUB_CONTROL, 1)
    await wait_passes(env, 1, 40 * len(requests) + 500)

    # Stop before the next pass reaches bucket row 11
    await env.write(m.REG_SCRUB_CONTROL, 0)
    seen = [request[1:] for request in responder.requests[: len(requests)]]
    assert seen == requests, "requests with owner lookups"
    assert single_entry not in responder.errors, "the lookup did not answer the entry with its single-bit error"
    await check_results(env, results)
    corrected = await env.read(m.REG_SCRUB_CORRECTED + 4 * m.SCRUB_SEGMENT)
    uncorrectable = await env.read(m.REG_SCRUB_UNCORRECTABLE + 4 * m.SCRUB_SEGMENT)
    assert (corrected, uncorrectable) == (1, 0), f"segment class counts {corrected}, {uncorrectable}"
    assert await env.read(m.REG_ECC_CORRECTED) == 2
    assert int(dut.irq.value), "correction interrupt not raised"
    dut._log.info("pass 1: segment entry corrected by a lookup and counted once, broken entry not counted")

    # The next pass looks the owner up again and finds the entry clean
    await env.write(m.REG_SCRUB_CONTROL, 1)
    await wait_passes(env, 2, 40 * len(requests) + 500)
    second = [result for result in results if result[0] == m.SCRUB_BUCKET]
    await check_results(env, results + second)
    assert await env.read(m.REG_SCRUB_CORRECTED + 4 * m.SCRUB_SEGMENT) == 1
    assert await env.read(m.REG_SCRUB_UNCORRECTABLE + 4 * m.SCRUB_SEGMENT) == 0
    dut._log.info("pass 2: no further segment counts, bucket row counted again")


@cocotb.test()
async def test_scrub_stateful_words(dut):
    """Stateful words go out as scrub slots, a stateful write goes first on
    the maintenance port, and results come back as ECC reports that the
    scrubber alone counts."""
    env, responder = await start_env(dut, seed=33)
    class_select = 1 << m.SCRUB_STATEFUL
    stage_select = 1 << 3
    limit = 2
    stateful_errors = {(3, 1 * m.STATEFUL_WORDS + 1): "single", (3, 2): "double"}
    responder.stateful_errors = dict(stateful_errors)
    responder.segment(3, 5, 0, sf1_offset=0, sf1_range=16)
    responder.segment(3, 12, 1, sf0_offset=1, sf0_range=2)
    await env.write(m.REG_SCRUB_SELECT, class_select | stage_select << 16)
    await env.write(m.REG_SCRUB_ROW_LIMIT, limit)
    await env.write(m.REG_SCRUB_INTERVAL, 16)

    # Hold the port, let the first slot wait, then send a stateful write
    env.maint_ready_rate = 0.0
    await env.write(m.REG_SCRUB_CONTROL, 1)
    for _ in range(200):
        await FallingEdge(dut.clk)
        if int(dut.maint_valid.value):
            break
    assert int(dut.maint_op.value) == m.MAINT_SCRUB
    await env.send(write_record(m.RES_STATEFUL, 0x8123, [0xCAFE], stage=6))
    for _ in range(50):
        await FallingEdge(dut.clk)
        assert int(dut.maint_valid.value), "maintenance valid dropped while a slot waited"
        if int(dut.maint_op.value) == m.MAINT_WRITE:
            break
    assert int(dut.maint_op.value) == m.MAINT_WRITE, "stateful write did not take the port"
    env.maint_ready_rate = 1.0

    walk = m.scrub_walk(class_select, stage_select, limit)
    requests, results = expected_requests(walk, {}, stateful_errors, dict(responder.segments))
    await wait_passes(env, 1, 200 * len(walk) + 2000)
    slots = [slot for _, _, slot in env.maint_seen]
    assert slots[0]["op"] == m.MAINT_WRITE and slots[0]["stage"] == 6 and slots[0]["data"] == 0xCAFE
    scrub_slots = [(s["stage"], s["alu"] * m.STATEFUL_WORDS + s["addr"]) for s in slots if s["op"] == m.MAINT_SCRUB]
    assert scrub_slots[: len(walk)] == [(stage, row) for _, stage, row in walk], "stateful walk"
    seen = [request[1:] for request in responder.requests[: len(requests)]]
    assert seen == requests, "owner searches of stateful words"
    owners = {(r[1], r[2]): r[3] for r in results}
    assert owners == {(3, m.STATEFUL_WORDS + 1): 5, (3, 2): 12}, owners
    await check_results(env, results)
    dut._log.info("stateful walk of %d words, owners %s", len(walk), owners)


@cocotb.test()
async def test_scrub_stash_and_ternary_owners(dut):
    """Errors in the action rows of stash and ternary entries of the last
    stage find their owners by the stash and ternary ranges of the segment
    entries."""
    env, responder = await start_env(dut, seed=36)
    stage = m.N_STAGES - 1
    class_select = 1 << m.SCRUB_ACTION
    stage_select = 1 << stage
    limit = m.ACTION_TERNARY_FIRST + 3
    stash_single = (m.SCRUB_ACTION, stage, m.ACTION_STASH_FIRST + 1)
    stash_double = (m.SCRUB_ACTION, stage, m.ACTION_STASH_FIRST + 5)
    ternary_double = (m.SCRUB_ACTION, stage, m.ACTION_TERNARY_FIRST + 2)
    errors = {stash_single: "single", stash_double: "double", ternary_double: "double"}
    responder.errors = dict(errors)

    # Stash entries 0 to 3 in module 2, 4 to 7 in module 4 bank 1, ternary entries 0 to 7 in module 11
    responder.segment(stage, 2, 0, stash_base=0, stash_count=4)
    responder.segment(stage, 4, 1, stash_base=4, stash_count=4)
    responder.segment(stage, 11, 0, ternary_base=0, ternary_count=8)
    await env.write(m.REG_SCRUB_SELECT, class_select | stage_select << 16)
    await env.write(m.REG_SCRUB_ROW_LIMIT, limit)
    await env.write(m.REG_SCRUB_INTERVAL, 16)

    # The walk passes the 8,192 exact action rows before the stash rows
    walk = m.scrub_walk(class_select, stage_select, limit)
    requests, results = expected_requests(walk, errors, {}, dict(responder.segments))
    owners = {(r[0], r[1], r[2]): r[3] for r in results}
    assert owners == {stash_single: 2, stash_double: 4, ternary_double: 11}, owners
    dut._log.info("walking %d action rows of stage %d, %d requests", len(walk), stage, len(requests))
    await env.write(m.REG_SCRUB_CONTROL, 1)
    await wait_passes(env, 1, 40 * len(requests) + 500)

    # Stop before the next pass reaches the stash rows
    await env.write(m.REG_SCRUB_CONTROL, 0)
    seen = [request[1:] for request in responder.requests[: len(requests)]]
    assert seen == requests, "requests with owner lookups"
    await check_results(env, results)
    dut._log.info("stash and ternary owners %s", sorted(owners.values()))


@cocotb.test()
async def test_scrub_pass_ends_on_last_stateful_stage(dut):
    """A pass whose last row is a stateful word of the last stage ends
    there, and the next pass starts again at its first word."""
    env, responder = await start_env(dut, seed=37)
    stage = m.N_STAGES - 1
    class_select = 1 << m.SCRUB_STATEFUL
    limit = 1
    await env.write(m.REG_SCRUB_SELECT, class_select | 1 << stage << 16)
    await env.write(m.REG_SCRUB_ROW_LIMIT, limit)
    await env.write(m.REG_SCRUB_INTERVAL, 16)
    await env.write(m.REG_SCRUB_CONTROL, 1)
    walk = [(walk_stage, row) for _, walk_stage, row in m.scrub_walk(class_select, 1 << stage, limit)]
    await wait_passes(env, 2, 400 * len(walk) + 2000)
    await env.write(m.REG_SCRUB_CONTROL, 0)

    # Check the slots of both passes
    slots = [(s["stage"], s["alu"] * m.STATEFUL_WORDS + s["addr"]) for _, _, s in env.maint_seen if s["op"] == m.MAINT_SCRUB]
    assert slots[: 2 * len(walk)] == walk * 2, f"scrub slots {slots[: 2 * len(walk)]}"
    assert not responder.requests, "a stateful pass sent a table request"
    dut._log.info("two passes of %d stateful words of stage %d", len(walk), stage)


@cocotb.test()
async def test_scrub_stop_and_restart(dut):
    """Clearing the enable stops the walk after the row in flight, and
    setting it again starts a new pass at the first row."""
    env, responder = await start_env(dut, seed=34)
    class_select = 1 << m.SCRUB_VLIW
    await env.write(m.REG_SCRUB_SELECT, class_select | 0x01 << 16)
    await env.write(m.REG_SCRUB_CONTROL, 1)
    await ClockCycles(dut.clk, 700)
    await env.write(m.REG_SCRUB_CONTROL, 0)
    await ClockCycles(dut.clk, 100)
    assert await env.read(m.REG_SCRUB_STATUS) & m.SCRUB_STATUS_ACTIVE == 0
    stopped = len(responder.requests)
    assert stopped > 5
    await ClockCycles(dut.clk, 300)
    assert len(responder.requests) == stopped, "requests after the enable was cleared"
    assert await env.read(m.REG_SCRUB_PASS_COUNT) == 0
    await env.write(m.REG_SCRUB_CONTROL, 1)
    await ClockCycles(dut.clk, 200)
    assert responder.requests[stopped][1:] == (m.SCRUB_VLIW, 0, 0), "restart not at the first row"
    assert await env.read(m.REG_SCRUB_STATUS) & m.SCRUB_STATUS_ACTIVE
    dut._log.info("stopped after %d rows and restarted at row 0", stopped)


# Egress classes


@cocotb.test()
async def test_scrub_egress_walk_and_owners(dut):
    """The egress classes follow the ingress ones in a pass, selected by
    SCRUB_EGRESS_SELECT, with owners found in the egress segment entries of
    the same egress stage and results in the egress counters."""
    class_select = 1 << m.SCRUB_DEPARSER
    egress_classes = 1 << m.SCRUB_PARSER | 1 << m.SCRUB_VLIW | 1 << m.SCRUB_BUCKET | 1 << m.SCRUB_ACTION
    egress_stages = 0b1010
    env, responder = await start_env(dut, seed=38, egress_select=egress_classes | egress_stages << 16)
    limit = 6
    key = m.EGRESS_STAGE_KEY
    errors = {
        (m.SCRUB_DEPARSER, 0, 3): "double",
        (m.SCRUB_PARSER, key, 3): "single",
        (m.SCRUB_VLIW, key + 1, 5): "double",
        (m.SCRUB_BUCKET, key + 3, 4): "double",
        (m.SCRUB_ACTION, key + 1, 5): "single",
        (m.SCRUB_SEGMENT, key + 3, 2): "double",
    }
    responder.errors = dict(errors)

    # Bucket 4 of egress stage 3 in module 7 bank 1, behind a broken entry of module 1
    responder.segment(key + 3, 1, 0, exact_base=4, exact_count=2)
    responder.segment(key + 3, 7, 1, exact_base=4, exact_count=2)
    # An ingress entry of stage 3 that would hold the bucket is not read
    responder.segment(3, 2, 0, exact_base=0, exact_count=8)
    # Action row 5 of egress stage 1 is bucket 1, held by module 20 bank 0
    responder.segment(key + 1, 20, 0, exact_base=1, exact_count=1)
    await env.write(m.REG_SCRUB_SELECT, class_select)
    await env.write(m.REG_SCRUB_ROW_LIMIT, limit)
    await env.write(m.REG_SCRUB_INTERVAL, 16)
    assert await env.read(m.REG_SCRUB_EGRESS_SELECT) == egress_classes | egress_stages << 16

    walk = m.scrub_walk(class_select, 0xFF, limit) + m.egress_scrub_walk(egress_classes, egress_stages, limit)
    requests, results = expected_requests(walk, errors, {}, dict(responder.segments))
    owners = {(r[0], r[1], r[2]): r[3] for r in results}
    assert owners[(m.SCRUB_BUCKET, key + 3, 4)] == 7 and owners[(m.SCRUB_ACTION, key + 1, 5)] == 20
    dut._log.info("walking %d rows, %d of them egress, with %d requests", len(walk),
                  sum(stage >= key for _, stage, _ in walk), len(requests))
    await env.write(m.REG_SCRUB_CONTROL, 1)

    # The status names the egress part of the walk while it runs
    for _ in range(400):
        status = await env.read(m.REG_SCRUB_STATUS)
        if status & m.SCRUB_STATUS_EGRESS:
            break
    assert status & m.SCRUB_STATUS_EGRESS, "SCRUB_STATUS never showed the egress walk"
    assert (status >> 16 & 0xF) in m.EGRESS_SCRUB_CLASSES
    await wait_passes(env, 1, 40 * len(requests) + 500)
    await env.write(m.REG_SCRUB_CONTROL, 0)
    seen = [request[1:] for request in responder.requests[: len(requests)]]
    assert seen == requests, "egress walk and owner searches"
    await check_results(env, results, egress=True)
    last = await env.read(m.REG_SCRUB_LAST)
    assert last >> 30 & 1, "SCRUB_LAST does not name an egress RAM"
    dut._log.info("egress owners %s", sorted(set(owners.values())))


@cocotb.test()
async def test_scrub_egress_stateful_words(dut):
    """Egress stateful words go out as slots on the egress maintenance port
    with the ALU in index bit 13, an egress stateful write takes the port
    from a waiting slot, and the results come back as egress stage reports."""
    class_select = 1 << m.SCRUB_STATEFUL
    env, responder = await start_env(dut, seed=39, egress_select=class_select | 1 << 2 << 16)
    key = m.EGRESS_STAGE_KEY + 2
    limit = 2
    stateful_errors = {(key, m.EGRESS_STATEFUL_WORDS + 1): "single", (key, 2): "double"}
    responder.stateful_errors = dict(stateful_errors)
    responder.segment(key, 5, 0, sf1_offset=0, sf1_range=16)
    responder.segment(key, 12, 1, sf0_offset=1, sf0_range=2)
    await env.write(m.REG_SCRUB_SELECT, 0)
    await env.write(m.REG_SCRUB_ROW_LIMIT, limit)
    await env.write(m.REG_SCRUB_INTERVAL, 16)

    # Hold the egress port, let the first slot wait, then send an egress stateful write
    env.egress_maint_ready_rate = 0.0
    await env.write(m.REG_SCRUB_CONTROL, 1)
    for _ in range(200):
        await FallingEdge(dut.clk)
        if int(dut.egress_maint_valid.value):
            break
    assert int(dut.egress_maint_op.value) == m.MAINT_SCRUB
    await env.send(write_record(m.RES_STATEFUL, 0x2123, [0xBEEF], stage=3, egress=1))
    for _ in range(50):
        await FallingEdge(dut.clk)
        assert int(dut.egress_maint_valid.value), "egress maintenance valid dropped while a slot waited"
        if int(dut.egress_maint_op.value) == m.MAINT_WRITE:
            break
    assert int(dut.egress_maint_op.value) == m.MAINT_WRITE, "egress stateful write did not take the port"
    env.egress_maint_ready_rate = 1.0

    walk = m.egress_scrub_walk(class_select, 1 << 2, limit)
    requests, results = expected_requests(walk, {}, stateful_errors, dict(responder.segments))
    await wait_passes(env, 1, 200 * len(walk) + 2000)
    slots = [slot for _, _, slot in env.egress_maint_seen]
    assert slots[0] == dict(op=m.MAINT_WRITE, stage=3, alu=1, addr=0x123, data=0xBEEF, inject_single=0,
                            inject_double=0)
    scrub_slots = [(s["stage"] + m.EGRESS_STAGE_KEY, s["alu"] * m.EGRESS_STATEFUL_WORDS + s["addr"])
                   for s in slots if s["op"] == m.MAINT_SCRUB]
    assert scrub_slots[: len(walk)] == [(stage, row) for _, stage, row in walk], "egress stateful walk"
    assert not env.maint_seen, "an egress scrub slot reached the ingress port"
    seen = [request[1:] for request in responder.requests[: len(requests)]]
    assert seen == requests, "owner searches of egress stateful words"
    owners = {(r[1], r[2]): r[3] for r in results}
    assert owners == {(key, m.EGRESS_STATEFUL_WORDS + 1): 5, (key, 2): 12}, owners
    await check_results(env, results, egress=True)
    dut._log.info("egress stateful walk of %d words, owners %s", len(walk), owners)


@cocotb.test()
async def test_scrub_egress_stateful_owners_at_build_size(dut):
    """Owners of egress stateful words from the stateful fields of the
    egress segment entry as the build lays it out, at full size in
    test_scrub and under MNS_LAYOUT_SMALL in test_scrub_small."""
    class_select = 1 << m.SCRUB_STATEFUL
    env, responder = await start_env(dut, seed=42, egress_select=class_select | 1 << 16)
    key = m.EGRESS_STAGE_KEY
    limit = 12
    array_1_word = m.EGRESS_STATEFUL_WORDS + 6
    responder.stateful_errors = {(key, 10): "double", (key, array_1_word): "double"}
    dut._log.info("egress segment entry of %d bits", segment_layout(key).width)

    # Word 10 of array 0 in module 0 bank 0, word 6 of array 1 in module 1 bank 1
    responder.segment(key, 0, 0, sf0_offset=3, sf0_range=180, sf0_container=63)
    responder.segment(key, 1, 1, sf1_offset=5, sf1_range=7, sf1_container=63)
    await env.write(m.REG_SCRUB_SELECT, 0)
    await env.write(m.REG_SCRUB_ROW_LIMIT, limit)
    await env.write(m.REG_SCRUB_INTERVAL, 16)
    await env.write(m.REG_SCRUB_CONTROL, 1)

    # Read the first finding before the walk reaches array 1
    first = 0
    for _ in range(300):
        await ClockCycles(dut.clk, 16)
        first = await env.read(m.REG_SCRUB_LAST)
        if first >> 31:
            break
    expected = m.scrub_last_word(m.SCRUB_STATEFUL, 0, 10, 0, True, egress=True)
    assert first == expected, f"SCRUB_LAST {first:#010x}, expected {expected:#010x}"
    dut._log.info("first finding %#010x", first)

    # Stop before the next pass reaches word 10 again
    await wait_passes(env, 1, 200 * 2 * (limit + 1) + 2000)
    await env.write(m.REG_SCRUB_CONTROL, 0)
    lookups = [request[1:] for request in responder.requests]
    assert lookups == [(m.SCRUB_SEGMENT, key, row) for row in (0, 0, 1, 2, 3)], f"owner lookups {lookups}"
    last = await env.read(m.REG_SCRUB_LAST)
    expected = m.scrub_last_word(m.SCRUB_STATEFUL, 0, array_1_word, 1, True, egress=True)
    assert last == expected, f"SCRUB_LAST {last:#010x}, expected {expected:#010x}"
    flagged = (await env.read(m.REG_ECC_DOUBLE_LO), await env.read(m.REG_ECC_DOUBLE_HI))
    assert flagged == (0x3, 0), f"ECC_DOUBLE {flagged}"
    count = await env.read(m.REG_SCRUB_EGRESS_UNCORRECTABLE + 4 * m.SCRUB_STATEFUL)
    assert count == 2, f"SCRUB_EGRESS_UNCORRECTABLE(9) {count}"
    dut._log.info("owners 0 and 1 flagged, last finding %#010x", last)


@cocotb.test()
async def test_scrub_egress_stash_and_ternary_owners(dut):
    """Errors in the egress action rows of stash and ternary entries find
    their owners by the stash and ternary ranges of the egress segment
    entries of their egress stage."""
    stage = m.N_EGRESS_STAGES - 1
    key = m.EGRESS_STAGE_KEY + stage
    class_select = 1 << m.SCRUB_ACTION
    env, responder = await start_env(dut, seed=40, egress_select=class_select | 1 << stage << 16)
    limit = m.EGRESS_ACTION_TERNARY_FIRST + 3
    exact = (m.SCRUB_ACTION, key, 4 * 9 + 1)
    stash_single = (m.SCRUB_ACTION, key, m.EGRESS_ACTION_STASH_FIRST + 1)
    stash_double = (m.SCRUB_ACTION, key, m.EGRESS_ACTION_STASH_FIRST + 5)
    ternary_double = (m.SCRUB_ACTION, key, m.EGRESS_ACTION_TERNARY_FIRST + 2)
    errors = {exact: "double", stash_single: "single", stash_double: "double", ternary_double: "double"}
    responder.errors = dict(errors)

    # Bucket 9 in module 3, stash entries 0 to 3 in module 2, 4 to 7 in module 4 bank 1, ternary entries 0 to 7 in module 11
    responder.segment(key, 3, 0, exact_base=8, exact_count=2)
    responder.segment(key, 2, 0, stash_base=0, stash_count=4)
    responder.segment(key, 4, 1, stash_base=4, stash_count=4)
    responder.segment(key, 11, 0, ternary_base=0, ternary_count=8)
    await env.write(m.REG_SCRUB_SELECT, 0)
    await env.write(m.REG_SCRUB_ROW_LIMIT, limit)
    await env.write(m.REG_SCRUB_INTERVAL, 16)

    walk = m.egress_scrub_walk(class_select, 1 << stage, limit)
    requests, results = expected_requests(walk, errors, {}, dict(responder.segments))
    owners = {(r[0], r[1], r[2]): r[3] for r in results}
    assert owners == {exact: 3, stash_single: 2, stash_double: 4, ternary_double: 11}, owners
    dut._log.info("walking %d egress action rows of egress stage %d, %d requests", len(walk), stage, len(requests))
    await env.write(m.REG_SCRUB_CONTROL, 1)
    await wait_passes(env, 1, 40 * len(requests) + 500)

    # Stop before the next pass reaches the first error row
    await env.write(m.REG_SCRUB_CONTROL, 0)
    seen = [request[1:] for request in responder.requests[: len(requests)]]
    assert seen == requests, "requests with owner lookups"
    await check_results(env, results, egress=True)
    dut._log.info("egress exact, stash and ternary owners %s", sorted(owners.values()))


@cocotb.test()
async def test_scrub_egress_after_last_ingress_row(dut):
    """A pass whose ingress walk ends on a stateful word of the last stage
    goes on with the egress classes, and the next pass starts again at the
    first ingress word."""
    stage = m.N_STAGES - 1
    class_select = 1 << m.SCRUB_STATEFUL
    env, responder = await start_env(dut, seed=41, egress_select=1 << m.SCRUB_PARSER)
    limit = 1
    await env.write(m.REG_SCRUB_SELECT, class_select | 1 << stage << 16)
    await env.write(m.REG_SCRUB_ROW_LIMIT, limit)
    await env.write(m.REG_SCRUB_INTERVAL, 16)
    await env.write(m.REG_SCRUB_CONTROL, 1)
    words = [(walk_stage, row) for _, walk_stage, row in m.scrub_walk(class_select, 1 << stage, limit)]
    egress_rows = m.egress_scrub_walk(1 << m.SCRUB_PARSER, 0, limit)
    await wait_passes(env, 2, 400 * len(words) + 100 * len(egress_rows) + 2000)
    await env.write(m.REG_SCRUB_CONTROL, 0)

    # Each pass reads the ingress words, then the egress parser rows
    slots = [(s["stage"], s["alu"] * m.STATEFUL_WORDS + s["addr"]) for _, _, s in env.maint_seen if s["op"] == m.MAINT_SCRUB]
    assert slots[: 2 * len(words)] == words * 2, f"scrub slots {slots[: 2 * len(words)]}"
    requests = [request[1:] for request in responder.requests]
    assert requests[: 2 * len(egress_rows)] == egress_rows * 2, f"requests {requests[: 2 * len(egress_rows)]}"
    handshakes = [cycle for _, cycle, s in env.maint_seen if s["op"] == m.MAINT_SCRUB]
    first_egress, last_egress = responder.requests[0][0], responder.requests[len(egress_rows) - 1][0]
    assert handshakes[len(words) - 1] < first_egress, "egress rows read before the last ingress word"
    assert last_egress < handshakes[len(words)], "second pass started before the egress rows"
    dut._log.info("two passes of %d ingress words and %d egress rows", len(words), len(egress_rows))
