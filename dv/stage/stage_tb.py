"""Match-action stage tests, checked against the stage model."""

import cocotb
from cocotb.triggers import FallingEdge

from dv.common.tb import parameter, reset, start_clock
from dv.stage import stage_model as sm
from dv.stage.stage_env import (
    Bench,
    Stimulus,
    TableBuilder,
    copy_hv,
    new_rng,
    packet_side,
    random_hv,
    random_key_extract,
    random_vliw,
)

STAGE_ID = parameter("STAGE_ID", 0)
EGRESS = bool(parameter("EGRESS", 0))
SIZES = sm.Sizes(
    buckets=parameter("EXACT_BUCKETS", sm.BUCKETS),
    stash=parameter("STASH_ENTRIES", sm.STASH_DEPTH),
    ternary=parameter("TERNARY_ENTRIES", sm.TERNARY_DEPTH),
    stateful_words=parameter("STATEFUL_DEPTH", sm.STATEFUL_WORDS),
)
TRAFFIC_START = 3000

# H0 := action data bits 15:0, W0 := W0 + 1
MARKER_VLIW = sm.VLIW.pack(
    alu=[sm.ALU_INSTR.pack(op=sm.ALU_SET, a=0x20)]
    + [0] * 15
    + [sm.ALU_INSTR.pack(op=sm.ALU_ADD, a=0, b=0x41)]
    + [0] * (sm.N_ALUS - 17)
)


def segment(**fields):
    values = {name: 0 for name, _, _, _ in SIZES.segment.fields}
    values.update(fields)
    return values


async def start(dut):
    """Clock, reset and init sweep; returns a bench, a model and an empty stimulus."""
    start_clock(dut.i_clk)
    bench = Bench(dut, STAGE_ID, EGRESS)
    bench.idle_inputs()
    await reset(dut.i_clk, dut.i_rst_n)
    sweep = await bench.wait_init()
    dut._log.info("init sweep done after %d cycles, %s stage, table sizes %s", sweep, "egress" if EGRESS else "ingress",
                  SIZES)
    model = sm.StageModel(STAGE_ID, SIZES, EGRESS)
    return bench, model, Stimulus()


def hits(results):
    counts = {}
    for result in results.values():
        if result.side["valid"]:
            counts[result.hit] = counts.get(result.hit, 0) + 1
    return counts


def dropped(results, reason=None):
    return [
        cycle
        for cycle, result in results.items()
        if result.side["valid"] and result.side["drop"] and (reason is None or result.side["reason"] == reason)
    ]


@cocotb.test()
async def random_traffic(dut):
    """Random keys, entries and actions for four modules, one vector every cycle."""
    bench, model, stim = await start(dut)
    rng = new_rng(101)
    tables = TableBuilder(model, stim, rng, STAGE_ID)
    # Partitions as fractions of the tables, so the layout fits every size
    buckets, stash, ternary = SIZES.buckets, SIZES.stash, SIZES.ternary
    layout = {
        (1, 0): segment(exact_base=0, exact_count=buckets // 4, stash_base=0, stash_count=stash // 4,
                        ternary_base=0, ternary_count=ternary // 8, default_action=1),
        (5, 1): segment(exact_base=buckets // 4, exact_count=buckets // 8, stash_base=stash // 4,
                        stash_count=stash // 4, ternary_base=ternary // 8, ternary_count=ternary // 8,
                        default_action=2),
        (12, 0): segment(exact_base=buckets // 2, exact_count=buckets // 4, stash_base=stash // 2,
                         stash_count=stash // 4, ternary_base=ternary // 4, ternary_count=ternary // 4,
                         default_action=0),
        (32, 1): segment(exact_base=3 * buckets // 4, exact_count=buckets // 16, stash_base=3 * stash // 4,
                         stash_count=stash // 4, ternary_base=ternary // 2, ternary_count=ternary // 16,
                         default_action=15),
    }
    stored = {key: [] for key in layout}
    for (module_id, bank), seg in layout.items():
        tables.module(module_id, bank, seg, key_mask=rng.choice([sm.mask(sm.KEY_W), rng.getrandbits(sm.KEY_W)]))
        for index in range(sm.N_ACTIONS):
            tables.vliw(module_id, bank, index, random_vliw(rng))
        for _ in range(40):
            hv = random_hv(rng)
            key = tables.key_of(hv, module_id, bank)
            if tables.exact(key, module_id, bank, rng.randrange(16), rng.getrandbits(128)) is not None:
                stored[(module_id, bank)].append(hv)
        for index in range(seg["stash_base"], seg["stash_base"] + 3):
            hv = random_hv(rng)
            tables.stash(index, tables.key_of(hv, module_id, bank), rng.randrange(16), rng.getrandbits(128))
            stored[(module_id, bank)].append(hv)
        for index in range(seg["ternary_base"], seg["ternary_base"] + min(12, seg["ternary_count"])):
            hv = random_hv(rng)
            key_mask = rng.getrandbits(sm.KEY_W) & rng.getrandbits(sm.KEY_W)
            tables.ternary(index, tables.key_of(hv, module_id, bank), key_mask, rng.randrange(16),
                           rng.getrandbits(128))
            stored[(module_id, bank)].append(hv)
    # Records for other stages must leave this one alone
    for (module_id, bank) in layout:
        other = (STAGE_ID + 1 + rng.randrange(7)) % 8
        tables.write(sm.RES_SEGMENT, module_id, bank, 0, rng.getrandbits(SIZES.segment.width), stage=other)
        tables.write(sm.RES_KEY_MASK, module_id, bank, 0, 0, stage=other)
        tables.write(sm.RES_TERNARY, 0, 0, layout[(module_id, bank)]["ternary_base"], 0, stage=other)
    assert tables.cycle < TRAFFIC_START
    dut._log.info("configuration: %d records", len(stim.cfg))

    cycle = TRAFFIC_START
    for _ in range(2500):
        choice = rng.random()
        module_id, bank = rng.choice(list(layout))
        if choice < 0.6:
            hv = copy_hv(rng.choice(stored[(module_id, bank)]))
        else:
            hv = random_hv(rng)
        if choice < 0.03:
            side = packet_side(module_id, bank, rng, drop=1, reason=12)
        elif choice < 0.05:
            side = packet_side(module_id, bank, rng, valid=0, maint=sm.MAINT.pack(op=1, stage=STAGE_ID, addr=77, data=5))
        else:
            side = packet_side(module_id, bank, rng, written=rng.getrandbits(sm.N_CONTAINERS))
        stim.packet(cycle, hv, side)
        if rng.random() < 0.05:
            cycle += 1
            stim.spurious_ahead(cycle - sm.T_AHEAD_STAGE, rng.choice([3, 9]), rng.getrandbits(1))
        cycle += 1
    results = await bench.run(stim, model, "random traffic")
    counts = hits(results)
    dut._log.info("hit kinds: %s", counts)
    for kind in ("exact", "stash", "ternary", "miss"):
        assert counts.get(kind, 0) > 20, f"too few {kind} lookups: {counts}"
    assert not dropped(results, sm.DROP_PARTITION), "no packet may leave its partition here"


@cocotb.test()
async def precedence(dut):
    """Exact over stash over ternary, lowest ternary index, then the default action."""
    bench, model, stim = await start(dut)
    rng = new_rng(202)
    tables = TableBuilder(model, stim, rng, STAGE_ID)
    module_id, bank = 9, 0
    seg = segment(exact_base=40, exact_count=8, stash_base=2, stash_count=6, ternary_base=100,
                  ternary_count=20, default_action=3)
    tables.module(module_id, bank, seg, extract=random_key_extract(rng))
    for index in range(sm.N_ACTIONS):
        tables.vliw(module_id, bank, index, MARKER_VLIW)
    hv = random_hv(rng)
    key = tables.key_of(hv, module_id, bank)
    tables.ternary(110, key, rng.getrandbits(sm.KEY_W), 0, 0x1110)
    tables.ternary(104, key, sm.mask(sm.KEY_W), 0, 0x1104)
    tables.stash(5, key, 0, 0x5005)
    way1_row = tables.exact(key, module_id, bank, 0, 0xE1E1, way=1)
    exact_row = tables.exact(key, module_id, bank, 0, 0xE0E0, way=0)
    # Another module's entries at lower indices must not hit
    tables.ternary(10, key & sm.mask(sm.KEY_W) | (4 << sm.KEY_W), sm.mask(sm.KEY_W), 0, 0xBAD1)
    tables.stash(0, key & sm.mask(sm.KEY_W) | (4 << sm.KEY_W), 0, 0xBAD2)

    expected = []
    cycle = TRAFFIC_START

    def burst(marker, kind):
        nonlocal cycle
        for _ in range(4):
            stim.packet(cycle, hv, packet_side(module_id, bank, rng))
            expected.append((cycle, marker, kind))
            cycle += 1
        cycle += 20
        tables.cycle = max(tables.cycle, cycle)

    burst(0xE0E0, "exact")
    for row, marker in ((exact_row, 0xE1E1), (way1_row, 0x5005)):
        way, bucket, slot = row // 4096, (row // 4) % 1024, row % 4
        tables.bucket_rows[way][bucket][slot] = 0
        tables.write_bucket(way, bucket)
        cycle = tables.cycle + 5
        if marker == 0xE1E1:
            burst(marker, "exact")
    burst(0x5005, "stash")
    tables.write(sm.RES_STASH, 0, 0, 5, 0)
    cycle = tables.cycle + 5
    burst(0x1104, "ternary")
    tables.write(sm.RES_TERNARY, 0, 0, 104, 0)
    cycle = tables.cycle + 5
    burst(0x1110, "ternary")
    tables.write(sm.RES_TERNARY, 0, 0, 110, 0)
    cycle = tables.cycle + 5
    burst(0, "miss")

    results = await bench.run(stim, model, "precedence")
    for packet_cycle, marker, kind in expected:
        result = results[packet_cycle]
        assert result.hit == kind, f"cycle {packet_cycle}: model hit {result.hit}, expected {kind}"
        assert result.hv["h"][0] == marker, f"cycle {packet_cycle}: H0 {result.hv['h'][0]:#x}"
        assert result.side["written"] & 1


# Slot order of a bucket pair, way 0 before way 1
SLOT_ORDER = [(way, slot) for way in range(2) for slot in range(sm.SLOTS)]

# Packet module, its bank, and the modules whose IDs differ from it in one bit each.
# Together they set and clear every module ID bit against the packet's.
ID_GROUPS = [
    (0, 0, (1, 2, 4, 8, 16, 32)),
    (31, 1, (30, 29, 27, 23, 15)),
    (32, 1, (0,)),
]


@cocotb.test()
async def module_id_compare(dut):
    """Other modules' entries with the packet's key bits inside its own bucket, stash range and ternary range."""
    bench, model, stim = await start(dut)
    rng = new_rng(909)
    tables = TableBuilder(model, stim, rng, STAGE_ID)
    extract = random_key_extract(rng)

    # Every module of a bank gets the same one-bucket exact partition, stash range and ternary range
    banks = {
        0: segment(exact_base=100, exact_count=1, stash_base=0, stash_count=8, ternary_base=16,
                   ternary_count=32, default_action=3),
        1: segment(exact_base=200, exact_count=1, stash_base=8, stash_count=8, ternary_base=64,
                   ternary_count=32, default_action=3),
    }
    groups = [(module_id, bank, others, random_hv(rng)) for module_id, bank, others in ID_GROUPS]
    members = sorted({(module_id, bank) for module_id, bank, _, _ in groups}
                     | {(other, bank) for _, bank, others, _ in groups for other in others})
    for module_id, bank in members:
        tables.module(module_id, bank, banks[bank], extract=extract)
        tables.vliw(module_id, bank, 0, MARKER_VLIW)
        tables.vliw(module_id, bank, 3, MARKER_VLIW)

    names = {0: "default action"}

    def marker(name):
        value = 0x1000 + len(names)
        names[value] = name
        return value

    # Next free slot, stash entry and ternary entry of each bank
    free = {bank: {"slot": 0, "stash": seg["stash_base"], "ternary": seg["ternary_base"]}
            for bank, seg in banks.items()}

    def take(bank, kind):
        index = free[bank][kind]
        free[bank][kind] += 1
        return index

    def place_slot(bank, key, data):
        way, slot = SLOT_ORDER[take(bank, "slot")]
        bucket = banks[bank]["exact_base"]
        tables.action(way * 4096 + bucket * 4 + slot, 0, data)
        row = tables.bucket_rows[way].setdefault(bucket, [0] * sm.SLOTS)
        row[slot] = sm.SLOT.pack(valid=1, key=key & sm.mask(sm.KEY_W), module_id=key >> sm.KEY_W)
        tables.write_bucket(way, bucket)
        return way, bucket, slot

    # Other modules' entries first, at the lowest indices of each range.
    # The first ternary entry of each masks every key bit off.
    foreign = {}
    for module_id, bank, others, hv in groups:
        for other in others:
            key = tables.key_of(hv, other, bank)
            assert key & sm.mask(sm.KEY_W) == tables.key_of(hv, module_id, bank) & sm.mask(sm.KEY_W)
            entry = foreign[(other, bank)] = {}
            entry["exact"] = marker(f"module {other} exact slot")
            place_slot(bank, key, entry["exact"])
            entry["stash"] = marker(f"module {other} stash entry")
            tables.stash(take(bank, "stash"), key, 0, entry["stash"])
            entry["ternary"] = marker(f"module {other} ternary entry with mask 0")
            tables.ternary(take(bank, "ternary"), key, 0, 0, entry["ternary"], module_id=other)
            tables.ternary(take(bank, "ternary"), key, sm.mask(sm.KEY_W), 0,
                           marker(f"module {other} ternary entry with every key bit compared"))

    # The packet modules' own entries are loaded phase by phase, above the others
    own = {}
    for module_id, bank, _, hv in groups:
        own[module_id] = {
            "key": tables.key_of(hv, module_id, bank),
            "exact": marker(f"module {module_id} exact slot"),
            "stash": marker(f"module {module_id} stash entry"),
            "ternary": marker(f"module {module_id} ternary entry"),
            "stash_index": None,
        }
    dut._log.info("module ID compare: %d modules and banks, 4 entries of each of %d other modules", len(members),
                  len(foreign))

    expected = {}
    cycle = TRAFFIC_START

    def burst(phase, own_kind, foreign_kind):
        """Two packets of each packet module and one of each other module, with the group's key bits."""
        nonlocal cycle
        cycle = max(cycle, tables.cycle + 5)
        for module_id, bank, others, hv in groups:
            hit = own_kind or "miss"
            mark = own[module_id][own_kind] if own_kind else 0
            for _ in range(2):
                stim.packet(cycle, hv, packet_side(module_id, bank, rng))
                expected[cycle] = (phase, module_id, hit, mark)
                cycle += 1
            for other in others:
                stim.packet(cycle, hv, packet_side(other, bank, rng))
                expected[cycle] = (phase, other, foreign_kind, foreign[(other, bank)][foreign_kind])
                cycle += 1
        cycle += 20
        tables.cycle = max(tables.cycle, cycle)

    burst("other modules' entries only", None, "exact")
    for module_id, bank, _, _ in groups:
        tables.ternary(take(bank, "ternary"), own[module_id]["key"], sm.mask(sm.KEY_W), 0,
                       own[module_id]["ternary"])
    burst("own ternary entry added", "ternary", "exact")
    for module_id, bank, _, _ in groups:
        own[module_id]["stash_index"] = take(bank, "stash")
        tables.stash(own[module_id]["stash_index"], own[module_id]["key"], 0, own[module_id]["stash"])
    burst("own stash entry added", "stash", "exact")
    for module_id, bank, _, _ in groups:
        place_slot(bank, own[module_id]["key"], own[module_id]["exact"])
    burst("own exact slot added", "exact", "exact")
    for way in range(2):
        for bank, seg in banks.items():
            tables.bucket_rows[way][seg["exact_base"]] = [0] * sm.SLOTS
            tables.write_bucket(way, seg["exact_base"])
    burst("buckets cleared", "stash", "stash")
    for index in range(sm.STASH_DEPTH):
        tables.write(sm.RES_STASH, 0, 0, index, 0)
    burst("stash cleared", "ternary", "ternary")

    results = await bench.run(stim, model, "module ID compare")
    for packet_cycle, (phase, module_id, kind, mark) in expected.items():
        result = results[packet_cycle]
        seen = names.get(result.hv["h"][0], f"{result.hv['h'][0]:#x}")
        assert not result.side["drop"], f"{phase}, cycle {packet_cycle}: module {module_id} dropped"
        assert result.hit == kind and result.hv["h"][0] == mark, (
            f"{phase}, cycle {packet_cycle}: module {module_id} took {result.hit} ({seen}), "
            f"expected {kind} ({names[mark]})"
        )
        assert result.side["written"] & 1
    packets = sum(1 for _, module_id, _, _ in expected.values() if module_id in own)
    dut._log.info("module ID compare: %d packets of modules 0, 31 and 32 and %d of the others, in 6 phases",
                  packets, len(expected) - packets)


@cocotb.test()
async def partitions(dut):
    """Buckets past the table, stateful indices at the limit, unused stateful ALUs."""
    bench, model, stim = await start(dut)
    rng = new_rng(303)
    tables = TableBuilder(model, stim, rng, STAGE_ID)
    buckets, words = SIZES.buckets, SIZES.stateful_words
    # Module 2: exact partition runs past the last bucket, and every packet kept adds to one word
    tables.module(2, 0, segment(exact_base=buckets - 24, exact_count=64, default_action=0, sf0_offset=2000,
                                sf0_range=16, sf0_container=48))
    # Module 3: stateful ALU 0 over W3 with 100 words ending 32 past the array; ALU 1 has no words
    tables.module(
        3,
        1,
        segment(default_action=0, sf0_offset=words - 68, sf0_range=100, sf0_container=16 + 3,
                sf1_offset=0, sf1_range=0, sf1_container=40 + 2),
    )
    # Module 4: stateful ALU 0 with the whole array
    tables.module(4, 0, segment(default_action=1, sf0_offset=0, sf0_range=words, sf0_container=16))
    marker = sm.VLIW.unpack(MARKER_VLIW)
    marker["stateful"] = [stateful_instr(sm.SF_ADD, 0x41, dst=5, return_new=1), stateful_instr(sm.SF_NONE)]
    tables.vliw(2, 0, 0, sm.VLIW.pack(**marker))
    # Module 5: stateful ALU 0 with 50 words at 1,000, well inside the array
    tables.module(5, 0, segment(default_action=0, sf0_offset=1000, sf0_range=50, sf0_container=16))
    tables.vliw(5, 0, 0, random_vliw(rng, stateful=(1, 0)))
    for action_index, ops in enumerate([(0, 0), (1, 0), (0, 6), (5, 5)]):
        tables.vliw(3, 1, action_index, random_vliw(rng, stateful=ops))
    tables.vliw(4, 0, 1, random_vliw(rng, stateful=(2, 0)))
    # Module 6: a smaller table with its base on the last bucket, so about half its packets hash past it
    narrow = buckets < sm.BUCKETS
    if narrow:
        tables.module(6, 0, segment(exact_base=buckets - 1, exact_count=2, default_action=0))

    cycle = TRAFFIC_START
    expected = {}
    for _ in range(200):
        hv = random_hv(rng)
        stim.packet(cycle, hv, packet_side(2, 0, rng))
        over = any(
            sm.bucket_index(w, tables.key_of(hv, 2, 0), tables.segment[(2, 0)], SIZES) >= buckets for w in (0, 1)
        )
        expected[cycle] = sm.DROP_PARTITION if over else 0
        cycle += 1
    for default_action, ops in enumerate([(0, 0), (1, 0), (0, 6), (5, 5)]):
        tables.write(sm.RES_SEGMENT, 3, 1, 0, SIZES.segment.pack(**dict(
            tables.segment[(3, 1)], default_action=default_action)))
        tables.cycle = max(tables.cycle, cycle)
        cycle = tables.cycle + 5
        for index in (0, 66, 67, 68, 99, 100, 1 << 40):
            hv = random_hv(rng)
            hv["w"][3] = index & 0xFFFFFFFF
            if index >= 1 << 32:
                hv["w"][3] = 0xFFFFFFFF
            stim.packet(cycle, hv, packet_side(3, 1, rng))
            violation0 = hv["w"][3] >= 100 or words - 68 + hv["w"][3] >= words
            if ops[0] and violation0 or ops[1]:
                expected[cycle] = sm.DROP_STATEFUL_RANGE
            else:
                expected[cycle] = 0
            cycle += 1
        tables.cycle = max(tables.cycle, cycle)
    cycle += 5
    for value in (0, words - 1, words, 0xFFFFFFFF):
        hv = random_hv(rng)
        hv["w"][0] = value
        stim.packet(cycle, hv, packet_side(4, 0, rng))
        expected[cycle] = sm.DROP_STATEFUL_RANGE if value >= words else 0
        cycle += 1
    for value in (0, 49, 50, 51):
        hv = random_hv(rng)
        hv["w"][0] = value
        stim.packet(cycle, hv, packet_side(5, 0, rng))
        expected[cycle] = sm.DROP_STATEFUL_RANGE if value >= 50 else 0
        cycle += 1
    if narrow:
        for _ in range(20):
            hv = random_hv(rng)
            stim.packet(cycle, hv, packet_side(6, 0, rng))
            over = any(
                sm.bucket_index(w, tables.key_of(hv, 6, 0), tables.segment[(6, 0)], SIZES) >= buckets for w in (0, 1)
            )
            expected[cycle] = sm.DROP_PARTITION if over else 0
            cycle += 1

    results = await bench.run(stim, model, "partitions")
    for packet_cycle, reason in expected.items():
        side = results[packet_cycle].side
        assert side["reason"] == reason and side["drop"] == int(reason != 0), (
            f"cycle {packet_cycle}: drop {side['drop']} reason {side['reason']}, expected {reason}"
        )
        if reason:
            assert results[packet_cycle].hv == stim.packets[packet_cycle][0], "a dropped vector must pass unchanged"
    count = len([c for c in dropped(results, sm.DROP_PARTITION) if results[c].side["module_id"] == 2])
    dut._log.info("partition drops: %d of 200", count)
    assert 0 < count < 200
    assert len(dropped(results, sm.DROP_STATEFUL_RANGE)) >= 12
    kept = [
        results[c].hv["w"][5] for c, reason in expected.items() if reason == 0 and results[c].side["module_id"] == 2
    ]
    assert kept == list(range(1, len(kept) + 1)), "a packet dropped for its partition must not update a word"


async def shadow_swap_phase(bench, model, stim, tables, rng, module_id, active, shadow_ranges, generation):
    """Load the shadow bank under traffic on the active bank, then flip."""
    shadow = 1 - active
    seg_active = tables.segment[(module_id, active)]
    stash_base, ternary_base = shadow_ranges
    seg_shadow = dict(seg_active, stash_base=stash_base, ternary_base=ternary_base)
    keys = tables.keys
    markers = {}
    cycle = tables.cycle
    # Shadow entries go in while the active bank serves traffic
    traffic_cycle = cycle + 2
    tables.module(module_id, shadow, seg_shadow, extract=tables.extract[(module_id, active)],
                  key_mask=tables.mask[(module_id, active)])
    for index in range(sm.N_ACTIONS):
        tables.vliw(module_id, shadow, index, MARKER_VLIW)
    for position, hv in enumerate(keys):
        key = tables.key_of(hv, module_id, shadow)
        marker = (generation << 8) | position
        if position < 4:
            tables.stash(stash_base + position, key, 0, marker)
        else:
            tables.ternary(ternary_base + position - 4, key, sm.mask(sm.KEY_W), 0, marker)
        markers[position] = marker
    flip = tables.cycle + 4
    while traffic_cycle < flip + 300:
        bank = active if traffic_cycle < flip else shadow
        position = rng.randrange(len(keys))
        stim.packet(traffic_cycle, keys[position], packet_side(module_id, bank, rng))
        bench.expect[traffic_cycle] = (bank, position)
        traffic_cycle += 1
    tables.cycle = traffic_cycle + 4
    return markers


@cocotb.test()
async def shadow_swap(dut):
    """Shadow-range swap of stash and ternary entries under traffic, both range orders."""
    bench, model, stim = await start(dut)
    rng = new_rng(404)
    tables = TableBuilder(model, stim, rng, STAGE_ID)
    module_id = 7
    keys = [random_hv(rng) for _ in range(12)]
    tables.keys = keys
    # Bank 0 starts on the upper ranges with generation 1 entries
    seg0 = segment(stash_base=8, stash_count=4, ternary_base=40, ternary_count=8, default_action=0)
    tables.module(module_id, 0, seg0, extract=random_key_extract(rng, predicate=False))
    for index in range(sm.N_ACTIONS):
        tables.vliw(module_id, 0, index, MARKER_VLIW)
    markers = {0: {}, 1: {}}
    for position, hv in enumerate(keys):
        key = tables.key_of(hv, module_id, 0)
        marker = (1 << 8) | position
        if position < 4:
            tables.stash(8 + position, key, 0, marker)
        else:
            tables.ternary(40 + position - 4, key, sm.mask(sm.KEY_W), 0, marker)
        markers[0][position] = marker
    tables.cycle = max(tables.cycle, TRAFFIC_START)
    bench.expect = {}
    # Lower shadow ranges first, then upper ones again
    markers[1] = await shadow_swap_phase(bench, model, stim, tables, rng, module_id, 0, (0, 16), 2)
    expect_first = dict(bench.expect)
    bench.expect = {}
    markers[0] = await shadow_swap_phase(bench, model, stim, tables, rng, module_id, 1, (8, 40), 3)
    expect_second = dict(bench.expect)

    results = await bench.run(stim, model, "shadow swap")
    for phase, (expect, bank_markers) in enumerate(
        [(expect_first, {0: {p: (1 << 8) | p for p in range(12)}, 1: markers[1]}),
         (expect_second, {1: markers[1], 0: markers[0]})]
    ):
        for packet_cycle, (bank, position) in expect.items():
            result = results[packet_cycle]
            assert not result.side["drop"], f"phase {phase} cycle {packet_cycle}: dropped"
            assert result.hv["h"][0] == bank_markers[bank][position], (
                f"phase {phase} cycle {packet_cycle}: bank {bank} key {position} "
                f"H0 {result.hv['h'][0]:#x}, expected {bank_markers[bank][position]:#x}"
            )
    dut._log.info("shadow swap: %d + %d packets", len(expect_first), len(expect_second))


@cocotb.test()
async def ecc_errors(dut):
    """Single and double errors on bucket, action, VLIW and overlay rows."""
    bench, model, stim = await start(dut)
    rng = new_rng(505)
    tables = TableBuilder(model, stim, rng, STAGE_ID)
    seg = segment(exact_base=0, exact_count=SIZES.buckets, stash_base=0, stash_count=SIZES.stash, ternary_base=0,
                  ternary_count=SIZES.ternary, default_action=0)
    for module_id in (6, 8, 10, 11, 13):
        tables.module(module_id, 0, dict(seg, default_action=module_id & 15),
                      extract=random_key_extract(rng))
        for index in range(sm.N_ACTIONS):
            tables.vliw(module_id, 0, index, MARKER_VLIW)
    entries = []
    for _ in range(8):
        hv = random_hv(rng)
        key = tables.key_of(hv, 6, 0)
        row = tables.exact(key, 6, 0, rng.randrange(4), rng.getrandbits(128))
        entries.append((hv, row))
    (hv_a, row_a), (hv_b, row_b), (hv_c, row_c), (hv_d, row_d) = entries[:4]
    # Bucket rows: single on A's, double on B's
    way_rows, buckets = SIZES.way_rows, SIZES.buckets
    tables.write_bucket(row_a // way_rows, (row_a // sm.SLOTS) % buckets, inject="single")
    tables.write_bucket(row_b // way_rows, (row_b // sm.SLOTS) % buckets, inject="double")
    # Action rows: single on C's, double on D's
    for row, inject in ((row_c, "single"), (row_d, "double")):
        data = tables.model.action.read(row, 10**9).value
        tables.write(sm.RES_ACTION, 0, 0, row, data, inject)
    # VLIW rows of module 8: single on action 0; module 10: double on its default action
    tables.write(sm.RES_VLIW, 8, 0, 8, MARKER_VLIW, "single")
    tables.write(sm.RES_VLIW, 10, 0, 10, MARKER_VLIW, "double")
    # Overlays: single on module 11's key mask, double on module 13's segment
    tables.write(sm.RES_KEY_MASK, 11, 0, 0, sm.mask(sm.KEY_W), "single")
    tables.write(sm.RES_SEGMENT, 13, 0, 0, SIZES.segment.pack(**dict(seg, default_action=13)), "double")

    cycle = max(tables.cycle, TRAFFIC_START)
    for _ in range(300):
        pick = rng.randrange(10)
        if pick < 6:
            hv, module_id = entries[rng.randrange(len(entries))][0], 6
        else:
            hv, module_id = random_hv(rng), (8, 10, 11, 13)[pick - 6]
        stim.packet(cycle, hv, packet_side(module_id, 0, rng))
        cycle += rng.choice([1, 1, 1, 2])
    results = await bench.run(stim, model, "ECC errors")
    events = {}
    for result in results.values():
        ecc = result.ecc
        if ecc.single_bit or ecc.double_bit:
            events[(ecc.ram, "double" if ecc.double_bit else "single")] = True
    dut._log.info("ECC cases seen: %s", sorted(events))
    for case in [(3 + row_a // way_rows, "single"), (3 + row_b // way_rows, "double"), (sm.RAM_ACTION, "single"),
                 (sm.RAM_ACTION, "double"), (sm.RAM_VLIW, "single"), (sm.RAM_VLIW, "double"),
                 (sm.RAM_KEY_MASK, "single"), (sm.RAM_SEGMENT, "double")]:
        assert case in events, f"ECC case {case} not exercised"
    assert len(dropped(results, sm.DROP_ECC)) > 20


@cocotb.test()
async def cfg_race(dut):
    """Configuration writes of rows that lookups read in the same cycle."""
    bench, model, stim = await start(dut)
    rng = new_rng(606)
    tables = TableBuilder(model, stim, rng, STAGE_ID)
    module_id, bank = 20, 1
    tables.module(module_id, bank, segment(exact_base=64, exact_count=64, stash_base=0, stash_count=16,
                                           ternary_base=0, ternary_count=256, default_action=0))
    tables.vliw(module_id, bank, 0, MARKER_VLIW)
    tables.vliw(module_id, bank, 1, MARKER_VLIW)
    hv = random_hv(rng)
    key = tables.key_of(hv, module_id, bank)
    row = tables.exact(key, module_id, bank, 1, 0xAAAA)
    way, bucket, slot = row // 4096, (row // 4) % 1024, row % 4
    checks = []
    base = max(tables.cycle, TRAFFIC_START)
    # Bucket row cleared in cycle t: packets from t + 1 on miss
    t_bucket = base + 10
    for cycle in range(t_bucket - 4, t_bucket + 4):
        stim.packet(cycle, hv, packet_side(module_id, bank, rng))
        checks.append((cycle, 0xAAAA if cycle < t_bucket + 1 else 0))
    tables.bucket_rows[way][bucket][slot] = 0
    tables.cycle = t_bucket
    tables.write_bucket(way, bucket)
    # Entry back, then its action row rewritten in cycle t: packets from t - 2 on see new data
    tables.cycle = t_bucket + 20
    tables.bucket_rows[way][bucket][slot] = sm.SLOT.pack(valid=1, key=key & sm.mask(sm.KEY_W), module_id=module_id)
    tables.write_bucket(way, bucket)
    t_action = t_bucket + 40
    for cycle in range(t_action - 6, t_action + 3):
        stim.packet(cycle, hv, packet_side(module_id, bank, rng))
        checks.append((cycle, 0xAAAA if cycle < t_action - 2 else 0xBBBB))
    tables.cycle = t_action
    tables.action(row, 1, 0xBBBB)
    # Stash entry written in cycle t: packets from t + 1 on hit it
    key2_hv = random_hv(rng)
    key2 = tables.key_of(key2_hv, module_id, bank)
    tables.cycle = t_action + 10
    tables.action(sm.ACTION_STASH_FIRST + 3, 0, 0xCCCC)
    t_stash = t_action + 30
    for cycle in range(t_stash - 4, t_stash + 4):
        stim.packet(cycle, key2_hv, packet_side(module_id, bank, rng))
        checks.append((cycle, 0xCCCC if cycle >= t_stash + 1 else 0))
    tables.cycle = t_stash
    tables.write(sm.RES_STASH, 0, 0, 3,
                 sm.SLOT.pack(valid=1, key=key2 & sm.mask(sm.KEY_W), module_id=module_id))
    results = await bench.run(stim, model, "configuration race")
    for cycle, marker in checks:
        assert results[cycle].hv["h"][0] == marker, (
            f"cycle {cycle}: H0 {results[cycle].hv['h'][0]:#x}, expected {marker:#x}"
        )


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with vectors in flight, then the sweep, then traffic from the first free cycle."""
    bench, model, stim = await start(dut)
    rng = new_rng(707)
    tables = TableBuilder(model, stim, rng, STAGE_ID)
    module_id, bank = 14, 0
    tables.module(module_id, bank, segment(exact_base=0, exact_count=16, default_action=2))
    tables.vliw(module_id, bank, 2, MARKER_VLIW)
    tables.vliw(module_id, bank, 5, MARKER_VLIW)
    hv = random_hv(rng)
    tables.exact(tables.key_of(hv, module_id, bank), module_id, bank, 5, 0x5151)
    for cycle in range(TRAFFIC_START, TRAFFIC_START + 200):
        stim.packet(cycle, hv, packet_side(module_id, bank, rng))
    # Stop driving (and checking) with vectors in the pipeline
    await bench.run(stim, model, "before reset", stop_at=TRAFFIC_START + 100)
    dut.i_rst_n.value = 0
    for cycle in range(3):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    for cycle in range(sm.STAGE_LATENCY + 5):
        await FallingEdge(dut.i_clk)
        side = sm.SIDE.unpack(int(dut.o_side.value))
        assert side["valid"] == 0 and sm.MAINT.unpack(side["maint"])["op"] == 0, f"vector after reset: {side}"
        assert int(dut.o_ahead.value) == 0 and int(dut.o_ecc.value) == 0
        assert int(dut.o_init_done.value) == 0, "sweep must restart after reset"
    await bench.wait_init()
    dut._log.info("sweep done after reset, tables cleared")
    # Configuration and traffic from the first cycle after the sweep
    model = sm.StageModel(STAGE_ID, SIZES, EGRESS)
    stim = Stimulus()
    tables = TableBuilder(model, stim, rng, STAGE_ID)
    tables.module(module_id, bank, segment(exact_base=0, exact_count=16, default_action=2))
    tables.vliw(module_id, bank, 2, MARKER_VLIW)
    for cycle in range(sm.T_AHEAD_STAGE, 40):
        stim.packet(cycle, hv, packet_side(module_id, bank, rng))
    results = await bench.run(stim, model, "after reset")
    late = [results[cycle].hv["h"][0] for cycle in range(30, 40)]
    assert all(value == 0 for value in late), "old entries must be gone after the sweep"
    assert all(results[cycle].side["written"] & 1 for cycle in range(30, 40))


def stateful_instr(op, operand=0, dst=None, return_new=0):
    return sm.STATEFUL_INSTR.pack(
        op=op, operand=operand, dst_en=int(dst is not None), dst=dst or 0, return_new=return_new
    )


def maint_side(op, alu, addr, data=0, inject=None, stage=None):
    return packet_side(
        0,
        0,
        valid=0,
        maint=sm.MAINT.pack(
            op=op,
            stage=STAGE_ID if stage is None else stage,
            alu=alu,
            addr=addr,
            data=data,
            inject_single=int(inject == "single"),
            inject_double=int(inject == "double"),
        ),
    )


@cocotb.test()
async def one_cycle_reset_in_traffic(dut):
    """A reset of one cycle with maintenance slots for the next stage in every
    pipeline cycle: no vector or maintenance slot leaves after it, and traffic
    passes again after the sweep."""
    bench, model, stim = await start(dut)
    rng = new_rng(709)
    tables = TableBuilder(model, stim, rng, STAGE_ID)
    module_id, bank = 14, 0
    tables.module(module_id, bank, segment(exact_base=0, exact_count=16, default_action=2))
    tables.vliw(module_id, bank, 2, MARKER_VLIW)
    hv = random_hv(rng)
    stop = TRAFFIC_START + 100
    maint_start = stop - 2 * sm.STAGE_LATENCY
    for cycle in range(TRAFFIC_START, maint_start):
        stim.packet(cycle, hv, packet_side(module_id, bank, rng))
    for cycle in range(maint_start, stop):
        write = maint_side(sm.MAINT_WRITE, cycle % 2, 100 + cycle % 8, rng.getrandbits(32), stage=(STAGE_ID + 1) % 8)
        stim.packet(cycle, {}, write)
    await bench.run(stim, model, "before reset", stop_at=stop)
    side = sm.SIDE.unpack(int(dut.o_side.value))
    assert sm.MAINT.unpack(side["maint"])["op"] == sm.MAINT_WRITE, "no maintenance slot in flight at the reset"

    # Reset for exactly one clock edge
    dut.i_rst_n.value = 0
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    for cycle in range(sm.STAGE_LATENCY + 5):
        side = sm.SIDE.unpack(int(dut.o_side.value))
        op = sm.MAINT.unpack(side["maint"])["op"]
        assert side["valid"] == 0 and op == 0, f"cycle {cycle} after reset: slot with valid {side['valid']} op {op}"
        assert int(dut.o_ahead.value) == 0 and int(dut.o_ecc.value) == 0
        assert int(dut.o_init_done.value) == 0, "sweep must restart after reset"
        await FallingEdge(dut.i_clk)
    dut._log.info("no slot left the stage in %d cycles after a one-cycle reset", sm.STAGE_LATENCY + 5)
    await bench.wait_init()

    # Configuration and traffic after the sweep
    model = sm.StageModel(STAGE_ID, SIZES, EGRESS)
    stim = Stimulus()
    tables = TableBuilder(model, stim, rng, STAGE_ID)
    tables.module(module_id, bank, segment(exact_base=0, exact_count=16, default_action=2))
    tables.vliw(module_id, bank, 2, MARKER_VLIW)
    for cycle in range(sm.T_AHEAD_STAGE, 40):
        stim.packet(cycle, hv, packet_side(module_id, bank, rng))
    results = await bench.run(stim, model, "after reset")
    assert all(results[cycle].side["written"] & 1 for cycle in range(30, 40))


@cocotb.test()
async def stateful(dut):
    """Stateful ALUs: same-word updates every cycle, maintenance writes and scrubs, ECC."""
    bench, model, stim = await start(dut)
    rng = new_rng(808)
    tables = TableBuilder(model, stim, rng, STAGE_ID)
    module_id, bank = 21, 0
    extract = dict(random_key_extract(rng), h0_sel=0, pred_op=sm.PRED_GT, pred_a=16 + 3, pred_b_const=1,
                   pred_const=0x80000000)
    tables.module(
        module_id,
        bank,
        segment(ternary_base=0, ternary_count=16, sf0_offset=1000, sf0_range=64, sf0_container=16 + 1,
                sf1_offset=SIZES.stateful_words - 8, sf1_range=8, sf1_container=2),
        extract=extract,
        key_mask=0xF,
    )
    # Every operation returns the old word and the new one on one ALU or the other.
    # The second read code (7) goes on ALU 1 of the read program.
    programs = [
        (stateful_instr(sm.SF_ADD, 0x41, dst=5, return_new=1), stateful_instr(sm.SF_NONE)),
        (stateful_instr(sm.SF_SAT_ADD, 0x20, dst=19), stateful_instr(sm.SF_MAX, 0, dst=4, return_new=1)),
        (stateful_instr(sm.SF_MIN, 0), stateful_instr(sm.SF_COND_WRITE, 2, dst=6, return_new=1)),
        (stateful_instr(sm.SF_READ, 0, dst=7), stateful_instr(sm.SF_READ + 1, 0, dst=8, return_new=1)),
        (stateful_instr(sm.SF_ADD, 0x21, dst=5), stateful_instr(sm.SF_NONE)),
        (stateful_instr(sm.SF_SAT_ADD, 0x20, dst=9, return_new=1), stateful_instr(sm.SF_MIN, 0x03, dst=10)),
        (stateful_instr(sm.SF_MIN, 0x03, dst=11, return_new=1), stateful_instr(sm.SF_MAX, 0x03, dst=12)),
        (stateful_instr(sm.SF_COND_WRITE, 0x03, dst=13), stateful_instr(sm.SF_ADD, 0x42, dst=18)),
    ]
    for index, (sf0, sf1) in enumerate(programs):
        alus = sm.VLIW.unpack(random_vliw(rng, density=0.2))["alu"]
        if index == 4:
            alus[16 + 5] = sm.ALU_INSTR.pack(op=sm.ALU_SET, a=0x40 | 9)
        tables.vliw(module_id, bank, index, sm.VLIW.pack(alu=alus, stateful=[sf0, sf1]))
    for entry in range(len(programs)):
        data = rng.getrandbits(128)
        if entry in (1, 5):
            data |= 0xFFFFFF00
        tables.ternary(entry, (module_id << sm.KEY_W) | entry, 0xF, entry, data)

    entries = {}

    def packet(cycle, entry, w1, h2, **fields):
        hv = random_hv(rng)
        hv["h"][0] = (rng.getrandbits(12) << 4) | entry
        hv["w"][1] = w1
        hv["h"][2] = h2
        for name, value in fields.items():
            hv[name[0]][int(name[1:])] = value
        stim.packet(cycle, hv, packet_side(module_id, bank, rng))
        entries[cycle] = entry

    cycle = TRAFFIC_START
    # Counter on one word, updated every cycle
    counter_cycles = []
    for _ in range(20):
        packet(cycle, 0, 3, 0)
        counter_cycles.append(cycle)
        cycle += 1
    cycle += 12
    # Random same-word traffic with maintenance slots mixed in
    for _ in range(1500):
        pick = rng.random()
        if pick < 0.05:
            stim.packet(cycle, {}, maint_side(sm.MAINT_WRITE, rng.getrandbits(1), 1000 + rng.randrange(4),
                                              rng.getrandbits(32)))
        elif pick < 0.08:
            stim.packet(cycle, {}, maint_side(sm.MAINT_SCRUB, rng.getrandbits(1), 1000 + rng.randrange(4)))
        elif pick < 0.09:
            stim.packet(cycle, {}, maint_side(sm.MAINT_WRITE, 0, 1000, 7, stage=(STAGE_ID + 1) % 8))
        else:
            packet(cycle, rng.randrange(len(programs)), rng.choice([0, 1, 2, 3, 63, 64]), rng.choice([0, 1, 7, 8]),
                   w0=rng.choice([0, 5, 0xFFFFFFFF, rng.getrandbits(32)]),
                   w3=rng.getrandbits(32))
        cycle += 1
    cycle += 12
    # ECC: single read, double read, double superseded, scrub of a single, scrub of a double
    for addr, inject in ((10, "single"), (11, "double"), (13, "single")):
        stim.packet(cycle, {}, maint_side(sm.MAINT_WRITE, 0, 1000 + addr, 0x1234, inject))
        cycle += 1
    stim.packet(cycle, {}, maint_side(sm.MAINT_WRITE, 0, 1012, 0x99, "double"))
    packet(cycle + 1, 0, 12, 0)
    stim.packet(cycle + 2, {}, maint_side(sm.MAINT_WRITE, 1, SIZES.stateful_words - 7, 0x55, "double"))
    cycle += 15
    ecc_cycles = {}
    for name, entry, w1 in (("single", 3, 10), ("double", 0, 11), ("superseded", 3, 12)):
        packet(cycle, entry, w1, 0)
        ecc_cycles[name] = cycle
        cycle += 1
    stim.packet(cycle, {}, maint_side(sm.MAINT_SCRUB, 0, 1013))
    ecc_cycles["scrub single"] = cycle
    stim.packet(cycle + 1, {}, maint_side(sm.MAINT_SCRUB, 1, SIZES.stateful_words - 7))
    ecc_cycles["scrub double"] = cycle + 1
    cycle += 15
    packet(cycle, 3, 13, 0)
    ecc_cycles["after scrub"] = cycle
    packet(cycle + 1, 3, 10, 0)
    ecc_cycles["single again"] = cycle + 1
    cycle += 15

    # Scrub correction right behind a packet that adds to another word of the ALU
    stim.packet(cycle, {}, maint_side(sm.MAINT_WRITE, 0, 1014, 0x4321, "single"))
    cycle += 12
    packet(cycle, 0, 20, 0)
    stim.packet(cycle + 1, {}, maint_side(sm.MAINT_SCRUB, 0, 1014))
    cycle += 15
    packet(cycle, 3, 14, 0)
    ecc_cycles["scrubbed after add"] = cycle
    cycle += 15

    # Same word in consecutive cycles with a write and a scrub between the updates
    burst = []
    for slot in range(8):
        if slot == 1:
            stim.packet(cycle, {}, maint_side(sm.MAINT_WRITE, 0, 1030, 0x100))
        elif slot == 3:
            stim.packet(cycle, {}, maint_side(sm.MAINT_SCRUB, 0, 1030))
        else:
            packet(cycle, 0, 30, 0)
            burst.append(cycle)
        cycle += 1

    results = await bench.run(stim, model, "stateful")
    counts = [results[c].hv["w"][5] for c in counter_cycles]
    assert counts == list(range(counts[0], counts[0] + 20)), f"counter not sequential: {counts}"
    assert not results[ecc_cycles["single"]].side["drop"] and results[ecc_cycles["single"]].ecc.single_bit
    assert results[ecc_cycles["single"]].hv["w"][7] == 0x1234
    assert results[ecc_cycles["double"]].side["reason"] == sm.DROP_ECC
    superseded = results[ecc_cycles["superseded"]]
    assert not superseded.side["drop"] and not superseded.ecc.double_bit
    assert results[ecc_cycles["scrub single"]].ecc.single_bit
    assert results[ecc_cycles["scrub double"]].ecc.double_bit
    assert not results[ecc_cycles["after scrub"]].ecc.single_bit
    assert results[ecc_cycles["single again"]].ecc.single_bit, "a read must not write its word back"
    assert results[ecc_cycles["scrubbed after add"]].hv["w"][7] == 0x4321
    assert [results[c].hv["w"][5] for c in burst[1:]] == [0x101, 0x102, 0x103, 0x104, 0x105]
    used = {}
    for cycle_in, entry in entries.items():
        if not results[cycle_in].side["drop"]:
            used[entry] = used.get(entry, 0) + 1
    dut._log.info("stateful: packets per program %s", dict(sorted(used.items())))
    assert all(used.get(entry, 0) >= 20 for entry in range(len(programs)))
    drops = dropped(results, sm.DROP_STATEFUL_RANGE)
    dut._log.info("stateful: %d range drops, counter %d..%d", len(drops), counts[0], counts[-1])
    assert drops


# Segment entry width at the sizes of each build, from the row tables
SEGMENT_ROW_BITS = {sm.INGRESS_SIZES: 125, sm.EGRESS_SIZES: 109}


@cocotb.test()
async def segment_fields(dut):
    """Every segment field near the top of its range, with entries just inside and just outside each range."""
    bench, model, stim = await start(dut)
    rng = new_rng(1001)
    tables = TableBuilder(model, stim, rng, STAGE_ID)
    buckets, stash, ternary, words = SIZES.buckets, SIZES.stash, SIZES.ternary, SIZES.stateful_words
    width = SIZES.segment.width
    dut._log.info("segment entry of %d bits", width)
    if SIZES in SEGMENT_ROW_BITS:
        assert width == SEGMENT_ROW_BITS[SIZES], f"segment entry of {width} bits"
    module_id, bank, other = 7, 1, 8
    # Keep W2 and M5, which index the stateful arrays, out of the key
    extract = dict(random_key_extract(rng), w0_sel=0, w1_sel=1, pred_op=sm.PRED_FALSE)
    seg = segment(exact_base=buckets - 4, exact_count=4, stash_base=stash - 2, stash_count=2,
                  ternary_base=ternary - 3, ternary_count=3, default_action=15, sf0_offset=words - 3, sf0_range=3,
                  sf0_container=16 + 2, sf1_offset=words - 1, sf1_range=1, sf1_container=40 + 5)
    tables.module(module_id, bank, seg, extract=extract)
    tables.module(other, bank, segment(stash_base=0, stash_count=stash, ternary_base=0, ternary_count=ternary),
                  extract=extract)
    # Action 15 counts on both stateful ALUs and returns the new words to W5 and W6
    counter = sm.VLIW.unpack(MARKER_VLIW)
    counter["stateful"] = [stateful_instr(sm.SF_ADD, 0x41, dst=5, return_new=1),
                           stateful_instr(sm.SF_ADD, 0x41, dst=6, return_new=1)]
    for index in range(sm.N_ACTIONS):
        tables.vliw(module_id, bank, index, sm.VLIW.pack(**counter) if index == 15 else MARKER_VLIW)
        tables.vliw(other, bank, index, MARKER_VLIW)
    stored = []
    while len(stored) < 12:
        hv = random_hv(rng)
        if tables.exact(tables.key_of(hv, module_id, bank), module_id, bank, 1, 0xE000 + len(stored)) is not None:
            stored.append(hv)
    # Stash and ternary entries of the module's key at the edges of its ranges, inside and outside
    for index in (stash - 3, stash - 2, stash - 1):
        hv = random_hv(rng)
        tables.stash(index, tables.key_of(hv, module_id, bank), 2, 0x5000 + index)
        stored.append(hv)
    for index in (ternary - 4, ternary - 3, ternary - 1):
        hv = random_hv(rng)
        tables.ternary(index, tables.key_of(hv, module_id, bank), sm.mask(sm.KEY_W), 3, 0x7000 + index)
        stored.append(hv)
    assert tables.cycle < TRAFFIC_START

    cycle = TRAFFIC_START
    for _ in range(400):
        hv = copy_hv(rng.choice(stored)) if rng.random() < 0.7 else random_hv(rng)
        hv["w"][2] = rng.choice([0, 1, 2, 3, 0xFFFFFFFF])
        hv["m"][5] = rng.choice([0, 0, 1])
        stim.packet(cycle, hv, packet_side(rng.choice([module_id, module_id, other]), bank, rng))
        cycle += rng.choice([1, 1, 2])
    results = await bench.run(stim, model, "segment fields")
    counts = hits({c: r for c, r in results.items() if r.side["module_id"] == module_id})
    dut._log.info("segment fields: hit kinds %s", counts)
    for kind in ("exact", "stash", "ternary", "miss"):
        assert counts.get(kind, 0) >= 10, f"too few {kind} lookups: {counts}"
    markers = {r.hv["h"][0] for r in results.values() if r.side["module_id"] == module_id and not r.side["drop"]}
    assert 0x5000 + stash - 3 not in markers and 0x7000 + ternary - 4 not in markers, "entry outside its range hit"
    assert {0x5000 + stash - 2, 0x5000 + stash - 1, 0x7000 + ternary - 3, 0x7000 + ternary - 1} <= markers
    assert len(dropped(results, sm.DROP_STATEFUL_RANGE)) >= 20
    kept = [r for r in results.values() if r.side["module_id"] == module_id and r.hit == "miss" and not r.side["drop"]]
    assert kept, "no packet used both stateful ALUs"


@cocotb.test()
async def pipeline_select(dut):
    """Records with the other pipeline's egress bit, or for another stage, leave every table alone."""
    bench, model, stim = await start(dut)
    rng = new_rng(1002)
    tables = TableBuilder(model, stim, rng, STAGE_ID)
    module_id, bank = 3, 0
    foreign = not EGRESS
    seg = segment(exact_base=0, exact_count=8, stash_base=0, stash_count=4, ternary_base=0, ternary_count=4,
                  default_action=1)
    tables.module(module_id, bank, seg)
    for index in range(sm.N_ACTIONS):
        tables.vliw(module_id, bank, index, MARKER_VLIW)
    stored = []
    for number in range(6):
        hv = random_hv(rng)
        if tables.exact(tables.key_of(hv, module_id, bank), module_id, bank, 2, 0xA000 + number) is not None:
            stored.append(hv)
    hv = random_hv(rng)
    tables.stash(1, tables.key_of(hv, module_id, bank), 2, 0xA100)
    stored.append(hv)
    hv = random_hv(rng)
    tables.ternary(2, tables.key_of(hv, module_id, bank), sm.mask(sm.KEY_W), 2, 0xA200)
    stored.append(hv)

    # The same rows written for the other pipeline of this stage and for another stage of this pipeline
    bad_vliw = sm.VLIW.pack(alu=[sm.ALU_INSTR.pack(op=sm.ALU_SET, a=0x40 | 0x3F)] * sm.N_ALUS)
    wrong = [
        (sm.RES_KEY_MASK, module_id, bank, 0, 0),
        (sm.RES_KEY_EXTRACT, module_id, bank, 0, sm.KEY_EXTRACT.pack(**random_key_extract(rng))),
        (sm.RES_SEGMENT, module_id, bank, 0, SIZES.segment.pack(**dict(seg, default_action=9, exact_count=0))),
        (sm.RES_VLIW, module_id, bank, 2, bad_vliw),
        (sm.RES_VLIW, module_id, bank, 1, bad_vliw),
        (sm.RES_STASH, 0, 0, 1, 0),
        (sm.RES_TERNARY, 0, 0, 2, 0),
        (sm.RES_ACTION, 0, 0, SIZES.action_stash_first + 1, sm.ACTION.pack(index=9, data=0xBAD)),
    ]
    for bucket in range(8):
        wrong.append((sm.RES_EXACT_BUCKET, 0, 0, bucket, 0))
        wrong.append((sm.RES_EXACT_BUCKET, 0, 0, SIZES.buckets + bucket, 0))
    for res, module, bank_bit, index, data in wrong:
        tables.write(res, module, bank_bit, index, data, egress=foreign)
        tables.write(res, module, bank_bit, index, data, stage=(STAGE_ID + 2) % 8)
    dut._log.info("%d records for the other pipeline and %d for another stage", len(wrong), len(wrong))
    assert tables.cycle < TRAFFIC_START

    cycle = TRAFFIC_START
    for _ in range(300):
        hv = copy_hv(rng.choice(stored)) if rng.random() < 0.8 else random_hv(rng)
        stim.packet(cycle, hv, packet_side(module_id, bank, rng))
        cycle += 1
    results = await bench.run(stim, model, "pipeline select")
    counts = hits(results)
    dut._log.info("pipeline select: hit kinds %s", counts)
    for kind in ("exact", "stash", "ternary", "miss"):
        assert counts.get(kind, 0) > 5, f"too few {kind} lookups: {counts}"
    assert all(r.hv["h"][0] != 0x3F and r.hv["h"][0] != 0xBAD for r in results.values())


@cocotb.test()
async def bypass(dut):
    """At egress a bypassed packet reads no table, raises no ECC event and is never dropped. An ingress stage
    ignores the bypass bit."""
    bench, model, stim = await start(dut)
    rng = new_rng(1003)
    tables = TableBuilder(model, stim, rng, STAGE_ID)
    # Module 9: a double-bit error in its segment row. Module 10: an ALU 0 with no words.
    # Module 11: a bucket range past the table. Module 12: a counter on one stateful word.
    tables.module(9, 0, segment(default_action=1))
    tables.write(sm.RES_SEGMENT, 9, 0, 0, SIZES.segment.pack(**segment(default_action=1)), "double")
    tables.module(10, 1, segment(default_action=2))
    tables.module(11, 0, segment(exact_base=SIZES.buckets - 1, exact_count=2, default_action=3))
    tables.module(12, 1, segment(default_action=4, sf0_offset=40, sf0_range=1, sf0_container=48))
    counter = sm.VLIW.unpack(MARKER_VLIW)
    counter["stateful"] = [stateful_instr(sm.SF_ADD, 0x41, dst=5, return_new=1), stateful_instr(sm.SF_NONE)]
    tables.vliw(10, 1, 2, sm.VLIW.pack(**counter))
    tables.vliw(11, 0, 3, MARKER_VLIW)
    tables.vliw(12, 1, 4, sm.VLIW.pack(**counter))
    modules = ((9, 0), (10, 1), (11, 0), (12, 1))
    assert tables.cycle < TRAFFIC_START

    cycle = TRAFFIC_START
    kinds = {}
    for _ in range(600):
        module_id, bank = rng.choice(modules)
        pick = rng.random()
        extra = dict(egress_desc=rng.getrandbits(sm.EGRESS_DESC.width))
        ahead_bypass = None
        if pick < 0.4:
            kinds[cycle] = "bypass"
            extra["bypass"] = 1
        elif pick < 0.5:
            # A packet dropped at the egress launch has bypass in ahead_t and drop in the sideband
            kinds[cycle] = "dropped"
            extra.update(bypass=rng.getrandbits(1), drop=1, reason=3)
            ahead_bypass = 1
        else:
            kinds[cycle] = "normal"
        stim.packet(cycle, random_hv(rng), packet_side(module_id, bank, rng, **extra), ahead_bypass)
        cycle += rng.choice([1, 1, 1, 2])
    results = await bench.run(stim, model, "bypass")

    ram_segment = (0xC0 if EGRESS else 0x40) + 8 * STAGE_ID + sm.RAM_SEGMENT
    assert model.ram_number(sm.RAM_SEGMENT) == ram_segment
    events = [sm.ECC_EV.unpack(model.ecc_event(r)) for r in results.values() if r.ecc.double_bit]
    assert events and all(event["ram"] == ram_segment for event in events), "segment errors not seen"
    normal = [c for c, kind in kinds.items() if kind == "normal"]
    assert len([c for c in normal if results[c].side["drop"]]) > 50
    for packet_cycle, kind in kinds.items():
        result = results[packet_cycle]
        _, side_in = stim.packets[packet_cycle]
        if kind == "normal" or not EGRESS:
            continue
        assert result.hv == stim.packets[packet_cycle][0] and result.side == side_in, (
            f"cycle {packet_cycle}: bypassed packet changed"
        )
        assert not result.ecc.single_bit and not result.ecc.double_bit
    bypassed = [c for c, kind in kinds.items() if kind == "bypass"]
    bypass_drops = [c for c in bypassed if results[c].side["drop"]]
    dut._log.info("bypass: %d bypassed, %d of them dropped, %d normal packets dropped", len(bypassed),
                  len(bypass_drops), len([c for c in normal if results[c].side["drop"]]))
    if EGRESS:
        assert not bypass_drops
    else:
        assert bypass_drops, "an ingress stage must ignore bypass"
    # Only packets that are not bypassed count, except at ingress, which ignores bypass
    counted = [c for c, kind in kinds.items() if kind == "normal" or (kind == "bypass" and not EGRESS)]
    counts = [results[c].hv["w"][5] for c in counted if results[c].side["module_id"] == 12]
    assert len(counts) > 50 and counts == list(range(1, len(counts) + 1)), "stateful counter"


@cocotb.test()
async def read_only_m(dut):
    """At egress no ALU and no stateful return writes M3 or M4. The other M words are written as at ingress."""
    bench, model, stim = await start(dut)
    rng = new_rng(1004)
    tables = TableBuilder(model, stim, rng, STAGE_ID)
    module_id, bank = 13, 1
    extract = dict(random_key_extract(rng), h0_sel=0, pred_op=sm.PRED_FALSE)
    tables.module(module_id, bank, segment(ternary_base=0, ternary_count=4, default_action=0, sf0_offset=100,
                                           sf0_range=1, sf0_container=48, sf1_offset=200, sf1_range=1,
                                           sf1_container=48),
                  extract=extract, key_mask=0xF)
    # Action 1: every M ALU sets an immediate. Action 2: reads returned to M3 and M4.
    # Action 3: reads returned to M1 and M5, with the M3 and M4 ALUs adding action data.
    m_first = sm.N_H + sm.N_W + sm.N_D
    alus = [0] * sm.N_ALUS
    for word in range(1, sm.N_M):
        alus[m_first + word - 1] = sm.ALU_INSTR.pack(op=sm.ALU_SET, a=0x40 | (10 + word))
    tables.vliw(module_id, bank, 1, sm.VLIW.pack(alu=alus))
    tables.vliw(module_id, bank, 2, sm.VLIW.pack(
        alu=[0] * sm.N_ALUS,
        stateful=[stateful_instr(sm.SF_ADD, 0x41, dst=19, return_new=1),
                  stateful_instr(sm.SF_ADD, 0x42, dst=20, return_new=1)]))
    adders = [0] * sm.N_ALUS
    for word in (3, 4):
        adders[m_first + word - 1] = sm.ALU_INSTR.pack(op=sm.ALU_ADD, a=word + 16, b=0x20)
    tables.vliw(module_id, bank, 3, sm.VLIW.pack(
        alu=adders,
        stateful=[stateful_instr(sm.SF_ADD, 0x41, dst=17, return_new=1),
                  stateful_instr(sm.SF_ADD, 0x41, dst=21)]))
    for entry in (1, 2, 3):
        tables.ternary(entry, (module_id << sm.KEY_W) | entry, 0xF, entry, 0x1234_5678_0000_0000 + entry)

    cycle = TRAFFIC_START
    entries = {}
    for _ in range(200):
        hv = random_hv(rng)
        entry = rng.choice([0, 1, 2, 3])
        hv["h"][0] = (rng.getrandbits(12) << 4) | entry
        stim.packet(cycle, hv, packet_side(module_id, bank, rng))
        entries[cycle] = entry
        cycle += rng.choice([1, 1, 2])
    results = await bench.run(stim, model, "read-only M words")
    changed = {word: 0 for word in range(1, sm.N_M)}
    for packet_cycle, result in results.items():
        before = stim.packets[packet_cycle][0]["m"]
        for word in range(1, sm.N_M):
            changed[word] += result.hv["m"][word] != before[word]
        if EGRESS:
            assert result.hv["m"][3] == before[3] and result.hv["m"][4] == before[4], (
                f"cycle {packet_cycle}: M3 or M4 written at egress"
            )
    dut._log.info("read-only M words: packets that changed each M word %s", changed)
    assert changed[1] > 20 and changed[5] > 20 and changed[7] > 20
    if not EGRESS:
        assert changed[3] > 20 and changed[4] > 20
    assert len(set(entries.values())) == 4
