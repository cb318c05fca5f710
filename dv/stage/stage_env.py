"""Stimulus, table builder and checker for the match-action stage testbench."""

import random

from cocotb.triggers import FallingEdge

from dv.stage import stage_model as sm

MAINT_WRITE = 1


def random_hv(rng):
    return {
        "h": [rng.getrandbits(16) for _ in range(sm.N_H)],
        "w": [rng.getrandbits(32) for _ in range(sm.N_W)],
        "d": [rng.getrandbits(64) for _ in range(sm.N_D)],
        "m": [rng.getrandbits(32) for _ in range(sm.N_M)],
    }


def zero_hv():
    return {"h": [0] * sm.N_H, "w": [0] * sm.N_W, "d": [0] * sm.N_D, "m": [0] * sm.N_M}


def copy_hv(hv):
    return {name: list(values) for name, values in (hv or zero_hv()).items()}


def packet_side(module_id, bank, rng=None, **extra):
    side = {
        "valid": 1,
        "module_id": module_id,
        "bank": bank,
        "slot": rng.getrandbits(7) if rng else 0,
        "desc": rng.getrandbits(sm.DESC.width) if rng else 0,
        "drop": 0,
        "reason": 0,
        "extracted": rng.getrandbits(sm.N_CONTAINERS) if rng else 0,
        "written": 0,
        "maint": 0,
        "egress_desc": 0,
        "bypass": 0,
    }
    side.update(extra)
    return side


def random_key_extract(rng, predicate=True):
    return {
        "h0_sel": rng.randrange(16),
        "h1_sel": rng.randrange(16),
        "w0_sel": rng.randrange(26),
        "w1_sel": rng.randrange(26),
        "d0_sel": rng.randrange(8),
        "d1_sel": rng.randrange(8),
        "pred_op": rng.randrange(8) if predicate else sm.PRED_FALSE,
        "pred_a": rng.randrange(50),
        "pred_b": rng.randrange(50),
        "pred_b_const": rng.getrandbits(1),
        "pred_const": rng.getrandbits(64) if rng.random() < 0.5 else rng.getrandbits(12),
    }


def random_operand(rng):
    kind = rng.randrange(4)
    if kind == 0:
        return 0x40 | rng.getrandbits(6)
    if kind == 1:
        return 0x20 | rng.randrange(9)
    return rng.randrange(26)


def random_vliw(rng, density=0.3, stateful=(0, 0)):
    alus = []
    for _ in range(sm.N_ALUS):
        if rng.random() < density:
            op = rng.randrange(1, 12)
        else:
            op = sm.ALU_NOP
        alus.append(sm.ALU_INSTR.pack(op=op, a=random_operand(rng), b=random_operand(rng)))
    return sm.VLIW.pack(
        alu=alus,
        stateful=[sm.STATEFUL_INSTR.pack(op=op) for op in stateful],
    )


class Stimulus:
    """Inputs per cycle: ahead, vector, sideband and configuration record."""

    def __init__(self):
        self.ahead = {}
        self.packets = {}
        self.cfg = {}

    def packet(self, cycle, hv, side, ahead_bypass=None):
        """A vector and its ahead_t, whose bypass bit is the sideband's unless given."""
        if cycle in self.packets:
            raise ValueError(f"two vectors in cycle {cycle}")
        self.packets[cycle] = (copy_hv(hv), dict(side))
        if ahead_bypass is None:
            ahead_bypass = side.get("bypass", 0)
        if side["valid"] or side["maint"]:
            self.ahead[cycle - sm.T_AHEAD_STAGE] = sm.AHEAD.pack(
                valid=1, module_id=side["module_id"], bank=side["bank"], bypass=ahead_bypass
            )

    def spurious_ahead(self, cycle, module_id, bank):
        """An ahead_t that no vector follows."""
        self.ahead.setdefault(cycle, sm.AHEAD.pack(valid=1, module_id=module_id, bank=bank))

    def config(self, cycle, res, module_id, bank, index, data, inject=None, stage=None, egress=None):
        if cycle in self.cfg:
            raise ValueError(f"two records in cycle {cycle}")
        self.cfg[cycle] = dict(
            res=res, module_id=module_id, bank=bank, index=index, data=data, inject=inject, stage=stage,
            egress=egress,
        )

    def last_cycle(self):
        cycles = list(self.packets) + list(self.cfg) + list(self.ahead)
        return max(cycles) if cycles else 0


class TableBuilder:
    """Builds a configuration for several modules and writes it through the bus."""

    def __init__(self, model, stim, rng, stage_id):
        self.model = model
        self.stim = stim
        self.rng = rng
        self.stage_id = stage_id
        self.bucket_rows = ({}, {})
        self.extract = {}
        self.mask = {}
        self.segment = {}
        self.cycle = 0

    def write(self, res, module_id, bank, index, data, inject=None, stage=None, egress=None):
        """Queue one record on the next free cycle and enter it in the model if
        it is for this stage and pipeline. Stage and egress default to the
        stage's own."""
        while self.cycle in self.stim.cfg:
            self.cycle += 1
        self.stim.config(self.cycle, res, module_id, bank, index, data, inject, stage, egress)
        own_stage = stage is None or stage == self.stage_id
        own_pipeline = egress is None or bool(egress) == self.model.egress
        if own_stage and own_pipeline:
            self.model.cfg_write(self.cycle, res, module_id, bank, index, data, inject)
        self.cycle += 1
        return self.cycle - 1

    def module(self, module_id, bank, segment, extract=None, key_mask=None):
        extract = extract or random_key_extract(self.rng)
        key_mask = sm.mask(sm.KEY_W) if key_mask is None else key_mask
        self.extract[(module_id, bank)] = extract
        self.mask[(module_id, bank)] = key_mask
        self.segment[(module_id, bank)] = dict(segment)
        self.write(sm.RES_KEY_EXTRACT, module_id, bank, 0, sm.KEY_EXTRACT.pack(**extract))
        self.write(sm.RES_KEY_MASK, module_id, bank, 0, key_mask)
        self.write(sm.RES_SEGMENT, module_id, bank, 0, self.model.segment_layout.pack(**segment))

    def vliw(self, module_id, bank, index, row):
        self.write(sm.RES_VLIW, module_id, bank, index, row)

    def key_of(self, hv, module_id, bank):
        return sm.build_key(hv, self.extract[(module_id, bank)], self.mask[(module_id, bank)], module_id)

    def action(self, row, index, data, inject=None):
        self.write(sm.RES_ACTION, 0, 0, row, sm.ACTION.pack(index=index, data=data), inject)

    def exact(self, key, module_id, bank, action_index, action_data, way=None):
        """Place a key in a free slot of one of its buckets; returns the action row or None."""
        segment = self.segment[(module_id, bank)]
        for candidate in ([way] if way is not None else [0, 1]):
            bucket = sm.bucket_index(candidate, key, segment, self.model.sizes)
            row = self.bucket_rows[candidate].setdefault(bucket, [0] * sm.SLOTS)
            for slot in range(sm.SLOTS):
                if row[slot] == 0:
                    action_row = candidate * self.model.sizes.way_rows + bucket * sm.SLOTS + slot
                    self.action(action_row, action_index, action_data)
                    row[slot] = sm.SLOT.pack(
                        valid=1, key=key & sm.mask(sm.KEY_W), module_id=key >> sm.KEY_W
                    )
                    self.write_bucket(candidate, bucket)
                    return action_row
        return None

    def bucket_data(self, way, bucket):
        row = self.bucket_rows[way].get(bucket, [0] * sm.SLOTS)
        return sum(slot << (index * sm.SLOT_W) for index, slot in enumerate(row))

    def write_bucket(self, way, bucket, inject=None):
        return self.write(
            sm.RES_EXACT_BUCKET, 0, 0, way * self.model.sizes.buckets + bucket, self.bucket_data(way, bucket), inject
        )

    def stash(self, index, key, action_index, action_data):
        self.action(self.model.sizes.action_stash_first + index, action_index, action_data)
        self.write(
            sm.RES_STASH,
            0,
            0,
            index,
            sm.SLOT.pack(valid=1, key=key & sm.mask(sm.KEY_W), module_id=key >> sm.KEY_W),
        )

    def ternary(self, index, key, key_mask, action_index, action_data, module_id=None):
        module_id = key >> sm.KEY_W if module_id is None else module_id
        self.action(self.model.sizes.action_ternary_first + index, action_index, action_data)
        self.write(
            sm.RES_TERNARY,
            0,
            0,
            index,
            sm.TERNARY.pack(
                valid=1, key=key & sm.mask(sm.KEY_W) & key_mask, module_id=module_id, mask=key_mask
            ),
        )


def pack_cfg(record, stage_id, egress=False):
    inject = record["inject"]
    return sm.CFG.pack(
        valid=1,
        egress=int(egress if record.get("egress") is None else record["egress"]),
        res=record["res"],
        stage=stage_id if record["stage"] is None else record["stage"],
        module_id=record["module_id"],
        bank=record["bank"],
        index=record["index"],
        inject_single=int(inject == "single"),
        inject_double=int(inject == "double"),
        data=record["data"],
    )


class Bench:
    """Drives one stimulus into the stage and checks every output cycle."""

    def __init__(self, dut, stage_id, egress=False):
        self.dut = dut
        self.stage_id = stage_id
        self.egress = egress
        self.log = dut._log
        self.cycle = 0

    def idle_inputs(self):
        self.dut.i_ahead.value = 0
        self.dut.i_hv.value = 0
        self.dut.i_side.value = 0
        self.dut.i_cfg.value = 0
        self.dut.i_scrub.value = 0

    async def wait_init(self, limit=40000):
        """Wait for o_init_done; returns the cycles waited."""
        for cycle in range(limit):
            await FallingEdge(self.dut.i_clk)
            if int(self.dut.o_init_done.value):
                return cycle + 1
        raise AssertionError("init sweep did not finish")

    async def run(self, stim, model, label, check=True, stop_at=None):
        """Play the stimulus from the current cycle; returns per-packet results."""
        expected = {}
        results = {}
        for cycle in sorted(stim.packets):
            hv, side = stim.packets[cycle]
            result = model.process(cycle, hv, side)
            results[cycle] = result
            expected[cycle + sm.STAGE_LATENCY] = (result, model.ecc_event(result))
        last = stim.last_cycle() + sm.STAGE_LATENCY + 1
        if stop_at is not None:
            last = stop_at
        self.log.info("%s: %d vectors, %d records, cycles %d..%d", label, len(stim.packets), len(stim.cfg), 0, last)
        ahead_out = {}
        checked = 0
        for cycle in range(last):
            await FallingEdge(self.dut.i_clk)
            self.dut.i_ahead.value = stim.ahead.get(cycle, 0)
            if cycle in stim.packets:
                hv, side = stim.packets[cycle]
                self.dut.i_hv.value = sm.HV.pack(**hv)
                self.dut.i_side.value = sm.SIDE.pack(**side)
            else:
                self.dut.i_hv.value = 0
                self.dut.i_side.value = 0
            if cycle in stim.cfg:
                self.dut.i_cfg.value = pack_cfg(stim.cfg[cycle], self.stage_id, self.egress)
            else:
                self.dut.i_cfg.value = 0
            ahead_out[cycle + sm.STAGE_LATENCY] = stim.ahead.get(cycle, 0)
            if check and cycle >= sm.STAGE_LATENCY:
                self.check(cycle, expected.get(cycle), ahead_out.get(cycle, 0))
                checked += 1
            if cycle and cycle % 2000 == 0:
                self.log.info("%s: cycle %d", label, cycle)
        self.idle_inputs()
        self.log.info("%s: checked %d output cycles", label, checked)
        return results

    def check(self, cycle, expected, ahead):
        dut = self.dut
        got_ahead = int(dut.o_ahead.value)
        assert got_ahead == ahead, f"cycle {cycle}: o_ahead {got_ahead:#x}, expected {ahead:#x}"
        side = sm.SIDE.unpack(int(dut.o_side.value))
        ecc = int(dut.o_ecc.value)
        if expected is None:
            assert side["valid"] == 0, f"cycle {cycle}: unexpected vector {side}"
            assert sm.MAINT.unpack(side["maint"])["op"] == 0, f"cycle {cycle}: unexpected maintenance slot"
            assert ecc == 0, f"cycle {cycle}: unexpected ECC event {sm.ECC_EV.unpack(ecc)}"
            return
        result, ecc_expected = expected
        if side != result.side:
            diff = {k: (side[k], result.side[k]) for k in side if side[k] != result.side[k]}
            raise AssertionError(f"cycle {cycle}: sideband differs (got, expected) {diff}")
        if result.side["valid"] or result.side["maint"]:
            hv = sm.HV.unpack(int(dut.o_hv.value))
            if hv != result.hv:
                diff = [
                    f"{name}{i}: {hv[name][i]:#x} != {result.hv[name][i]:#x}"
                    for name in hv
                    for i in range(len(hv[name]))
                    if hv[name][i] != result.hv[name][i]
                ]
                raise AssertionError(f"cycle {cycle}: vector differs: {', '.join(diff[:8])}")
        assert ecc == ecc_expected, (
            f"cycle {cycle}: ECC event {sm.ECC_EV.unpack(ecc)}, expected {sm.ECC_EV.unpack(ecc_expected)}"
        )


def new_rng(seed):
    return random.Random(seed)
