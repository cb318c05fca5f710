"""Cycle driver and scoreboard for the parser testbench (tb_parser)."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from dv.common.tb import parameter
from dv.parser import mns_types as t
from dv.parser.parser_model import ProgramStore, expected_outputs, window_length

CLOCK_NS = 2.5
INIT_TIMEOUT = 400


def packet_item(module, bank, frame, port=0, garbage=None, name="", rng=None, window_len=None, **egress):
    """A launched packet. garbage fills the window beyond the frame end, or
    beyond window_len when given, which the launch would zero, to show the
    parser never reads it. egress may give out_port, meta, bypass,
    entry_drop and entry_reason, which the egress environment fills in
    when missing."""
    length = len(frame)
    visible = length if window_len is None else window_len
    window = bytearray(frame[: min(visible, t.WINDOW_BYTES)])
    if garbage is not None:
        window += bytes(garbage.randrange(256) for _ in range(t.WINDOW_BYTES - len(window)))
    window = bytes(window.ljust(t.WINDOW_BYTES, b"\0"))
    rng = rng or random.Random(length)
    desc = {
        "payload_head": {"bank": rng.randrange(4), "row": rng.randrange(2048)},
        "payload_cells": 0 if length <= 256 else rng.randrange(1, 36),
        "header_cells": rng.randrange(1, 3),
        "length": length,
        "in_port": port,
    }
    item = {
        "kind": "packet",
        "module": module,
        "bank": bank,
        "length": length,
        "port": port,
        "window": window,
        "desc": desc,
        "slot_in": rng.randrange(t.HC_DEPTH),
        "name": name,
        **egress,
    }
    if window_len is not None:
        item["window_len"] = window_len
    return item


def maint_item(rng, module=32):
    maint = {
        "op": rng.choice([t.MAINT_WRITE, t.MAINT_SCRUB]),
        "stage": rng.randrange(8),
        "alu": rng.randrange(2),
        "addr": rng.randrange(1 << 15),
        "data": rng.randrange(1 << 32),
    }
    return {"kind": "maint", "module": module, "bank": 0, "side": t.SIDE.pack(maint=maint, slot=rng.randrange(128))}


def ahead_only_item(module, bank):
    return {"kind": "ahead_only", "module": module, "bank": bank}


class ParserEnv:
    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.egress = bool(parameter("EGRESS", 0))
        self.rng = random.Random(8 + self.egress)
        self.store = ProgramStore(self.egress)
        self.future = deque()
        self.cfg_queue = deque()
        self.cycle = 0
        self.inflight = {}
        self.ahead_sent = {}
        self.ecc_expect = {}
        self.reads = {}
        self.read_next = None
        self.slot_ref = None
        self.bad_rows = {}
        self.reset_cycles = 0
        self.quiet = (-1, -1)
        self.skip_check = -1
        self.results = []
        self.ecc_seen = []
        self.checked = {"packets": 0, "drops": 0, "maint": 0, "idle": 0, "quiet": 0, "reads": 0, "ecc": 0}
        for signal in ("i_ahead", "i_window", "i_window_len", "i_side", "i_meta", "i_cfg", "i_scrub", "i_rd_en", "i_rd_slot"):
            getattr(dut, signal).value = 0
        dut.i_rst_n.value = 0

    async def start(self):
        self.clock = cocotb.start_soon(Clock(self.dut.i_clk, CLOCK_NS, unit="ns").start())
        await self.reset(4)

    # Reset and init sweep

    async def reset(self, cycles=3):
        self.log.info("reset for %d cycles at cycle %d", cycles, self.cycle)
        self.reset_cycles = cycles
        self.future.clear()
        self.cfg_queue.clear()
        while self.reset_cycles:
            await self.tick()

        # Let the last reset edge pass, so that o_init_done has fallen
        await self.tick()
        await self.wait_init()

    async def wait_init(self):
        start = self.cycle
        while not int(self.dut.o_init_done.value):
            if self.cycle - start > INIT_TIMEOUT:
                raise AssertionError("o_init_done did not rise after reset")
            await self.tick()
        self.log.info("init sweep done after %d cycles", self.cycle - start)

    # Configuration

    def write_row(self, resource, module, bank, index, row, inject_single=0, inject_double=0, egress=None):
        """Queue one record. egress is its egress bit, the unit's own mode unless given."""
        egress = self.egress if egress is None else bool(egress)
        self.cfg_queue.append(
            (
                t.CFG.pack(
                    egress=int(egress),
                    valid=1,
                    res=resource,
                    module_id=module,
                    bank=bank,
                    index=index,
                    inject_single=inject_single,
                    inject_double=inject_double,
                    data=row,
                ),
                (resource, module, bank, index, row, inject_single and not inject_double, inject_double, egress),
            )
        )

    def load(self, program, module, bank, egress=None):
        for resource, index, row in program.records():
            self.write_row(resource, module, bank, index, row, egress=egress)

    async def flush_cfg(self):
        while self.cfg_queue:
            await self.tick()
        for _ in range(3):
            await self.tick()

    # Traffic

    def send(self, item):
        # Leave room for the module ID to go out T_AHEAD cycles before the window
        while len(self.future) < t.T_AHEAD:
            self.future.append(None)
        self.future.append(item)

    def idle(self, cycles=1):
        for _ in range(cycles):
            self.future.append(None)

    async def drain(self):
        while self.future or self.cfg_queue:
            await self.tick()
        for _ in range(t.PARSER_LATENCY + 4):
            await self.tick()
        late = [c for c in self.inflight if c < self.cycle - t.PARSER_LATENCY]
        assert not late, f"no output seen for input cycles {late}"

    # One clock cycle: drive, then sample and check

    async def tick(self):
        dut = self.dut
        await RisingEdge(dut.i_clk)
        cycle = self.cycle

        if self.reset_cycles:
            self.reset_cycles -= 1
            dut.i_rst_n.value = 0
            self.inflight.clear()
            self.ahead_sent.clear()
            self.ecc_expect.clear()
            self.reads.clear()
            self.read_next = None
            self.slot_ref = None
            self.store.clear()
            self.bad_rows.clear()
            if self.skip_check < 0 or self.quiet[1] < cycle:
                self.skip_check = cycle
            self.quiet = (self.skip_check + 1, cycle + t.PARSER_LATENCY + 2)
        else:
            dut.i_rst_n.value = 1

        # Configuration bus
        if self.cfg_queue and not self.reset_cycles:
            word, (resource, module, bank, index, row, single, double, egress) = self.cfg_queue.popleft()
            dut.i_cfg.value = word
            taken = self.store.write(resource, module, bank, index, row, egress=egress)
            for kind, flag in (("double", double), ("single", single)) if taken else ():
                rows = self.bad_rows.setdefault((kind, module, bank), set())
                if flag:
                    rows.add((resource, index))
                else:
                    rows.discard((resource, index))
        else:
            dut.i_cfg.value = 0

        # Module ID ahead of the window
        ahead_item = self.future[t.T_AHEAD] if len(self.future) > t.T_AHEAD else None
        if ahead_item is not None and not self.reset_cycles:
            bypass = int(bool(ahead_item.get("bypass") or ahead_item.get("entry_drop")))
            ahead = t.AHEAD.pack(bypass=bypass, valid=1, module_id=ahead_item["module"], bank=ahead_item["bank"])
        else:
            ahead = 0
        dut.i_ahead.value = ahead
        self.ahead_sent[cycle] = ahead

        # Window and sideband
        item = self.future.popleft() if self.future and not self.reset_cycles else None
        self.drive_item(cycle, item)

        # Header cache read of the packet seen last cycle
        if self.read_next is not None:
            dut.i_rd_en.value = 1
            dut.i_rd_slot.value = self.read_next[0]
            self.reads[cycle + 1] = self.read_next
            self.read_next = None
        else:
            dut.i_rd_en.value = 0

        await ReadOnly()
        self.check_outputs(cycle)
        self.cycle += 1

    def egress_fields(self, item):
        """Fill in the launch's fields of an egress packet. The descriptor's
        input port is changed, so that M0 must take the output port."""
        rng = self.rng
        item.setdefault("out_port", item["port"])
        item.setdefault(
            "meta",
            {"bridged": rng.getrandbits(32), "delay": rng.getrandbits(32), "usage": rng.getrandbits(t.USAGE_BITS)},
        )
        item.setdefault(
            "egress_desc",
            {
                "out_port": item["out_port"],
                "slot": rng.randrange(128),
                "header_len": rng.randrange(1, 321),
                "header_cell1": {"bank": rng.randrange(4), "row": rng.randrange(2048)},
                "credit_spent": rng.randrange(2),
            },
        )
        item.setdefault("entry_reason", t.DROP_MODULE_RELOAD)
        item["desc"]["in_port"] = (item["port"] + 1) % 4

    def drive_item(self, cycle, item):
        dut = self.dut
        if item is None or item["kind"] == "ahead_only":
            dut.i_side.value = 0
            dut.i_window.value = 0
            dut.i_window_len.value = 0
            dut.i_meta.value = 0
            self.inflight[cycle] = {"kind": "idle", "side": 0}
            return
        if item["kind"] == "maint":
            dut.i_side.value = item["side"]
            dut.i_window.value = 0
            dut.i_window_len.value = 0
            dut.i_meta.value = 0
            self.inflight[cycle] = {"kind": "maint", "side": item["side"]}
            return
        if self.egress and "egress_desc" not in item:
            self.egress_fields(item)
        entry_drop = bool(item.get("entry_drop"))
        bypass = bool(item.get("bypass"))
        side = t.SIDE.pack(
            bypass=int(bypass),
            egress_desc=item.get("egress_desc", 0),
            valid=1,
            module_id=item["module"],
            bank=item["bank"],
            slot=item["slot_in"],
            desc=item["desc"],
            drop=int(entry_drop),
            reason=item.get("entry_reason", 0) if entry_drop else 0,
        )
        dut.i_side.value = side
        dut.i_window.value = int.from_bytes(item["window"], "little")
        dut.i_window_len.value = window_length(item)
        # Ingress gets metadata too, which it must ignore
        meta = item.get("meta") or {
            "bridged": self.rng.getrandbits(32),
            "delay": self.rng.getrandbits(32),
            "usage": self.rng.getrandbits(t.USAGE_BITS),
        }
        dut.i_meta.value = t.META.pack(meta)
        walked = not (entry_drop or bypass)
        doubles = self.bad_rows.get(("double", item["module"], item["bank"])) if walked else None
        singles = self.bad_rows.get(("single", item["module"], item["bank"])) if walked else None
        packet = dict(item, ecc_double=bool(doubles))
        hv, side_fields, record, result = expected_outputs(self.store, packet, self.egress)
        self.inflight[cycle] = {
            "kind": "packet",
            "item": item,
            "hv": t.HV.pack(hv),
            "hv_fields": hv,
            "side": side_fields,
            "record": record,
            "result": result,
        }
        if doubles or singles:
            resource, index = min(doubles or singles)
            self.ecc_expect[cycle + 2] = {
                "single_bit": 0 if doubles else 1,
                "double_bit": 1 if doubles else 0,
                "module_id": item["module"],
                "module_valid": 1,
                "ram": resource | (t.RAM_EGRESS if self.egress else 0),
                "row": (index << 7) | (item["module"] << 1) | item["bank"],
            }

    def check_outputs(self, cycle):
        dut = self.dut
        side_word = dut.o_side.value.to_unsigned()
        hv_word = dut.o_hv.value.to_unsigned()
        ahead_word = dut.o_ahead.value.to_unsigned()
        ecc_word = dut.o_ecc.value.to_unsigned()

        if cycle == self.skip_check:
            return
        if self.quiet[0] <= cycle <= self.quiet[1]:
            assert t.SIDE.unpack(side_word)["valid"] == 0, f"cycle {cycle}: o_side valid during reset"
            assert t.AHEAD.unpack(ahead_word)["valid"] == 0, f"cycle {cycle}: o_ahead valid during reset"
            assert ecc_word == 0, f"cycle {cycle}: o_ecc during reset"
            assert hv_word == 0, f"cycle {cycle}: idle slot after reset carries a non-zero vector"
            self.checked["quiet"] += 1
            self.inflight.pop(cycle - t.PARSER_LATENCY, None)
            return

        # Module ID ahead, one cycle sooner than the vector because it
        # reaches stage 0 T_AHEAD_STAGE cycles before it
        sent = self.ahead_sent.pop(cycle - (t.PARSER_LATENCY + t.T_AHEAD - t.T_AHEAD_STAGE), 0)
        assert ahead_word == sent, f"cycle {cycle}: o_ahead {ahead_word:#x} expected {sent:#x}"

        # ECC events
        expected_ecc = self.ecc_expect.pop(cycle, None)
        if expected_ecc is None:
            assert ecc_word == 0, f"cycle {cycle}: unexpected o_ecc {t.ECC_EV.unpack(ecc_word)}"
        else:
            got = t.ECC_EV.unpack(ecc_word)
            assert got == expected_ecc, f"cycle {cycle}: o_ecc {got} expected {expected_ecc}"
            self.ecc_seen.append(got)
            self.checked["ecc"] += 1

        # Header cache read data
        read = self.reads.pop(cycle, None)
        if read is not None:
            slot, window, window_len, record = read
            got_window = dut.o_rd_window.value.to_unsigned()
            got_window_len = dut.o_rd_window_len.value.to_unsigned()
            got_record = t.RECORD.unpack(dut.o_rd_record.value.to_unsigned())
            assert got_window == int.from_bytes(window, "little"), f"cycle {cycle}: cache window of slot {slot}"
            assert got_window_len == window_len, f"cycle {cycle}: cache window length {got_window_len}, sent {window_len}"
            assert got_record == record, f"cycle {cycle}: cache record of slot {slot}: {got_record} expected {record}"
            self.checked["reads"] += 1

        expected = self.inflight.pop(cycle - t.PARSER_LATENCY, None)
        if expected is None:
            return
        if expected["kind"] != "packet":
            assert side_word == expected["side"], (
                f"cycle {cycle}: {expected['kind']} slot sideband {t.SIDE.unpack(side_word)} "
                f"expected {t.SIDE.unpack(expected['side'])}"
            )
            assert hv_word == 0, f"cycle {cycle}: {expected['kind']} slot carries a non-zero vector"
            self.checked["maint" if expected["kind"] == "maint" else "idle"] += 1
            return

        item = expected["item"]
        side = t.SIDE.unpack(side_word)
        label = f"cycle {cycle} packet {item['name']} module {item['module']} bank {item['bank']}"
        assert side["valid"] == 1, f"{label}: o_side not valid"
        for name in ("module_id", "bank"):
            assert side[name] == item["module" if name == "module_id" else "bank"], f"{label}: {name}"
        assert side["desc"] == item["desc"], f"{label}: descriptor {side['desc']} expected {item['desc']}"
        assert side["maint"]["op"] == t.MAINT_NONE, f"{label}: maint op set"
        assert side["bypass"] == int(bool(item.get("bypass"))), f"{label}: bypass {side['bypass']}"
        want_desc = item.get("egress_desc") or t.EGRESS_DESC.unpack(0)
        assert side["egress_desc"] == want_desc, f"{label}: egress_desc {side['egress_desc']} expected {want_desc}"
        for name, value in expected["side"].items():
            assert side[name] == value, (
                f"{label}: side.{name} = {side[name]:#x} expected {value:#x} "
                f"({expected['result'].why if expected['result'] else 'ecc'})"
            )
        if hv_word != expected["hv"]:
            got = t.HV.unpack(hv_word)
            diffs = [
                f"{t.container_name(c)} {t.hv_container(got, c):#x} != {t.hv_container(expected['hv_fields'], c):#x}"
                for c in range(t.N_CONTAINERS)
                if t.hv_container(got, c) != t.hv_container(expected["hv_fields"], c)
            ]
            if got["m"] != expected["hv_fields"]["m"]:
                diffs.append(f"M {got['m']} != {expected['hv_fields']['m']}")
            raise AssertionError(f"{label}: vector differs: {'; '.join(diffs)}")

        # Slot follows the input cycle
        input_cycle = cycle - t.PARSER_LATENCY
        if self.slot_ref is None:
            self.slot_ref = (input_cycle, side["slot"])
        want = (self.slot_ref[1] + input_cycle - self.slot_ref[0]) % t.HC_DEPTH
        assert side["slot"] == want, f"{label}: slot {side['slot']} expected {want}"
        self.read_next = (side["slot"], item["window"], window_length(item), expected["record"])

        self.results.append((item, t.HV.unpack(hv_word), side))
        self.checked["drops" if side["drop"] else "packets"] += 1

    def summary(self):
        self.log.info("checked %s", ", ".join(f"{k} {v}" for k, v in self.checked.items()))
