"""Drivers, monitors and a buffer stub around tb_ingress."""

from collections import Counter, deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from dv.common.tb import start_clock
from dv.ingress import ingress_types as t
from dv.ingress.ingress_model import Beat, CfgWrite, IngressModel

INIT_TIMEOUT = 6000


def frame_beats(data, start=True, error=False, port=0):
    """Split a frame into stream beats, start on the first, error on the last."""
    chunks = [data[offset : offset + t.WORD_BYTES] for offset in range(0, len(data), t.WORD_BYTES)] or [b""]
    beats = []
    for index, chunk in enumerate(chunks):
        last = index == len(chunks) - 1
        beats.append(Beat(cycle=-1, data=chunk, last=last, start=start and index == 0, error=error and last, port=port))
    return beats


class BufferStub:
    """Answers admission by a fixed policy and collects payload per port.

    A port's long reservations close in order: an end request closes the
    oldest open one and the payload words received since the previous end.
    """

    def __init__(self, log):
        self.log = log
        self.policy = {}
        self.open = {}
        self.payload = {}
        self.last_payload_cycle = {}
        self.next_head = 1
        self.ends = []
        self.errors = []

    def decide(self, module, cells):
        return self.policy.get(module, t.ADMIT_OK)

    def on_admit(self, cycle, module, cells, port):
        result = self.decide(module, cells)
        if cells == t.LONG_RESERVE_CELLS and result == t.ADMIT_OK:
            self.open.setdefault(port, []).append((cycle, module))
        return result

    def on_payload(self, cycle, port, data, last):
        if not self.open.get(port):
            self.errors.append(f"cycle {cycle}: payload word on port {port} without a granted reservation")
            return
        if len(data) != t.WORD_BYTES and not last:
            self.errors.append(f"cycle {cycle}: short payload word on port {port} without the last flag")
        self.payload.setdefault(port, bytearray()).extend(data)
        self.last_payload_cycle[port] = cycle

    def on_end(self, cycle, port, module, keep):
        if not self.open.get(port):
            self.errors.append(f"cycle {cycle}: end request on port {port} without a reservation")
        else:
            _, reserved_module = self.open[port].pop(0)
            if reserved_module != module:
                self.errors.append(f"cycle {cycle}: end request for module {module}, reservation of {reserved_module}")
        if self.last_payload_cycle.get(port, -1) >= cycle:
            self.errors.append(f"cycle {cycle}: end request in the cycle of a payload word")
        data = bytes(self.payload.pop(port, b""))
        cells = -(-len(data) // t.CELL_BYTES)
        head = self.next_head
        self.next_head = (self.next_head * 5 + 3) % (1 << 13)
        self.ends.append({"cycle": cycle, "port": port, "module": module, "keep": keep, "payload": data, "head": head, "cells": cells})
        return head, cells

    def reset(self):
        self.open = {}
        self.payload = {}
        self.last_payload_cycle = {}


class IngressEnv:
    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.cycle = 0
        self.queue = deque()
        self.cfg_queue = deque()
        self.maint_queue = deque()
        self.drop_mode = 0
        self.active_bank = 0
        self.reset_cycles = 0
        self.buffer = BufferStub(self.log)
        self.cfg_log = []
        self.new_epoch()
        self.pending_admit = None
        self.pending_end = None
        self.running = False

    def new_epoch(self, after_reset=True):
        """Start a new comparison window. Table writes carry over unless a
        reset cleared them. Policer tokens spent before the window are not
        replayed, so a policed module needs a fresh row write first."""
        self.beats = []
        if after_reset:
            self.cfg_log = []
        self.drop_log = {}
        self.bank_log = {}
        self.launches = []
        self.aheads = []
        self.bypass_aheads = []
        self.admits = []
        self.payloads = []
        self.ends = []
        self.rx_events = Counter()
        self.drop_events = Counter()
        self.ecc_events = []
        self.maint_sent = []
        self.maint_seen = []
        self.first_ready = None
        self.buffer.ends = []
        self.buffer.errors = []
        self.idle_since = self.cycle

    async def start(self):
        dut = self.dut
        start_clock(dut.i_clk)
        dut.i_rst_n.value = 0
        dut.i_rx_tvalid.value = 0
        dut.i_rx_tdata.value = 0
        dut.i_rx_tkeep.value = 0
        dut.i_rx_tlast.value = 0
        dut.i_rx_tuser.value = 0
        dut.i_cfg.value = 0
        dut.i_scrub.value = 0
        dut.i_active_bank.value = 0
        dut.i_drop_mode.value = 0
        dut.i_maint_valid.value = 0
        dut.i_maint.value = 0
        dut.i_admit_result.value = 0
        dut.i_end_payload_head.value = 0
        dut.i_end_payload_cells.value = 0
        self.running = True
        cocotb.start_soon(self.run())
        await self.reset()

    async def reset(self, cycles=4, during_init=None):
        """Reset, drop everything queued, and wait for the init sweep.

        during_init() may queue stimulus right after reset is released, so
        the first beat waits for tready.
        """
        self.reset_cycles = cycles
        self.buffer.reset()
        self.queue.clear()
        self.cfg_queue.clear()
        self.maint_queue.clear()
        await self.wait_cycles(cycles + 1)
        self.new_epoch()
        if during_init is not None:
            during_init()
        waited = 0
        while not int(self.dut.o_init_done.value):
            await self.wait_cycles(1)
            waited += 1
            assert waited < INIT_TIMEOUT, "init sweep did not finish"
        self.log.info("cycle %d: init sweep done after %d cycles", self.cycle, waited)

    async def wait_cycles(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
            await ReadOnly()

    # Stimulus
    def send(self, data, start=True, error=False, gap=0, port=0):
        for _ in range(gap):
            self.queue.append(None)
        for beat in frame_beats(data, start=start, error=error, port=port):
            self.queue.append(beat)

    def send_beats(self, beats):
        for beat in beats:
            self.queue.append(beat)

    def idle(self, cycles):
        for _ in range(cycles):
            self.queue.append(None)

    def write(self, res, data, module=0, index=0, inject_single=False, inject_double=False, egress=False):
        self.cfg_queue.append(CfgWrite(-1, res, module, index, data, inject_single, inject_double, egress))

    def maint(self, op, addr, data):
        self.maint_queue.append(t.MAINT.pack(op=op, stage=addr % 8, alu=addr & 1, addr=addr, data=data))

    async def drain(self, extra=40):
        while self.queue or self.cfg_queue or self.maint_queue:
            await self.wait_cycles(1)
        await self.wait_cycles(extra)

    # Clocked loop, inputs for cycle n driven at its falling edge
    async def run(self):
        dut = self.dut
        while self.running:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            cycle = self.cycle
            in_reset = self.reset_cycles > 0
            dut.i_rst_n.value = 0 if in_reset else 1
            if in_reset:
                self.reset_cycles -= 1

            # Module state inputs
            dut.i_drop_mode.value = self.drop_mode
            dut.i_active_bank.value = self.active_bank
            self.drop_log[cycle] = self.drop_mode
            self.bank_log[cycle] = self.active_bank

            # Buffer answers to the previous cycle
            # An end closes the previous frame before a new grant on the port
            if in_reset:
                self.pending_end = None
                self.pending_admit = None
            head, cells = 0, 0
            if self.pending_end is not None:
                head, cells = self.buffer.on_end(*self.pending_end)
            answer = 0
            if self.pending_admit is not None:
                answer = self.buffer.on_admit(*self.pending_admit)
            dut.i_admit_result.value = answer
            dut.i_end_payload_head.value = head
            dut.i_end_payload_cells.value = cells
    
            # Configuration, one record per cycle
            if self.cfg_queue and not in_reset:
                write = self.cfg_queue.popleft()
                write.cycle = cycle
                self.cfg_log.append(write)
                dut.i_cfg.value = t.CFG.pack(
                    egress=int(write.egress),
                    valid=1,
                    res=write.res,
                    module_id=write.module,
                    index=write.index,
                    inject_single=int(write.inject_single),
                    inject_double=int(write.inject_double),
                    data=write.data,
                )
            else:
                dut.i_cfg.value = 0

            # Maintenance request
            if self.maint_queue and not in_reset:
                dut.i_maint_valid.value = 1
                dut.i_maint.value = self.maint_queue[0]
            else:
                dut.i_maint_valid.value = 0

            # Receive stream
            beat = self.queue[0] if self.queue and not in_reset else None
            if beat is not None:
                dut.i_rx_tvalid.value = 1
                dut.i_rx_tdata.value = int.from_bytes(beat.data.ljust(t.WORD_BYTES, b"\0"), "little")
                dut.i_rx_tkeep.value = (1 << len(beat.data)) - 1
                dut.i_rx_tlast.value = int(beat.last)
                dut.i_rx_tuser.value = (int(beat.start) << 1) | int(beat.error)
            else:
                dut.i_rx_tvalid.value = 0
                if self.queue and not in_reset and self.queue[0] is None:
                    self.queue.popleft()

            await ReadOnly()
            self.sample(cycle, beat)

    def sample(self, cycle, beat):
        dut = self.dut
        ready = int(dut.o_rx_tready.value)
        if ready and self.first_ready is None:
            self.first_ready = cycle
        if beat is not None and ready:
            if self.queue and self.queue[0] is beat:
                self.queue.popleft()
            self.beats.append(Beat(cycle, beat.data, beat.last, beat.start, beat.error, beat.port))

        if self.maint_queue and int(dut.i_maint_valid.value) and int(dut.o_maint_ready.value):
            self.maint_sent.append((cycle, self.maint_queue.popleft()))

        ahead = t.AHEAD.unpack(int(dut.o_ahead.value))
        if ahead["bypass"]:
            self.bypass_aheads.append(cycle)
        if ahead["valid"]:
            self.aheads.append((cycle, ahead["module_id"], ahead["bank"]))

        side = t.SIDE.unpack(int(dut.o_side.value))
        if side["valid"]:
            window = int(dut.o_window.value).to_bytes(t.WINDOW_BYTES, "little")
            window_len = int(dut.o_window_len.value)
            self.launches.append({"cycle": cycle, "side": side, "window": window, "window_len": window_len})
        if side["maint"]["op"] != t.MAINT_NONE:
            self.maint_seen.append((cycle, t.MAINT.pack(**side["maint"]), side["valid"]))

        self.pending_admit = None
        if int(dut.o_admit_valid.value):
            request = (cycle, int(dut.o_admit_module.value), int(dut.o_admit_cells.value), int(dut.o_admit_port.value))
            self.admits.append(request)
            self.pending_admit = request

        if int(dut.o_payload_valid.value):
            count = int(dut.o_payload_bytes.value)
            data = int(dut.o_payload_data.value).to_bytes(t.WORD_BYTES, "little")[:count]
            last = bool(int(dut.o_payload_last.value))
            self.payloads.append((cycle, data, last))
            self.buffer.on_payload(cycle, int(dut.o_payload_port.value), data, last)

        self.pending_end = None
        if int(dut.o_end_valid.value):
            request = (cycle, int(dut.o_end_port.value), int(dut.o_end_module.value), bool(int(dut.o_end_keep.value)))
            self.ends.append(request)
            self.pending_end = request

        rx_event = t.COUNT_EV.unpack(int(dut.o_rx_event.value))
        if rx_event["valid"]:
            self.rx_events[(rx_event["module_id"], rx_event["bytes"])] += 1
        drop_event = t.DROP_EV.unpack(int(dut.o_drop_event.value))
        if drop_event["valid"]:
            self.drop_events[(drop_event["module_id"], drop_event["reason"])] += 1
        ecc = t.ECC_EV.unpack(int(dut.o_ecc.value))
        if ecc["single_bit"] or ecc["double_bit"]:
            self.ecc_events.append((cycle, bool(ecc["single_bit"]), bool(ecc["double_bit"]), ecc["row"], ecc["ram"]))

    # Prediction and comparison
    def predict(self):
        model = IngressModel(self.buffer.decide)
        drop_log, bank_log = dict(self.drop_log), dict(self.bank_log)
        return model.run(
            self.beats,
            self.cfg_log,
            lambda cycle: drop_log.get(cycle, self.drop_mode),
            lambda cycle: bank_log.get(cycle, self.active_bank),
        )

    def check(self, prediction=None):
        """Compare every output of this epoch with the model, return the prediction."""
        prediction = prediction or self.predict()
        errors = list(self.buffer.errors)

        # Launches, exact cycle and content
        expected = {launch["cycle"]: launch for launch in prediction.launches}
        seen = {launch["cycle"]: launch for launch in self.launches}
        for cycle in sorted(set(expected) | set(seen)):
            want, got = expected.get(cycle), seen.get(cycle)
            if want is None:
                errors.append(f"cycle {cycle}: unexpected launch of module {got['side']['module_id']}")
                continue
            if got is None:
                errors.append(f"cycle {cycle}: missing launch of module {want['module']} length {want['length']}")
                continue
            side, desc = got["side"], got["side"]["desc"]
            fields = {
                "module": side["module_id"],
                "bank": side["bank"],
                "length": desc["length"],
                "port": desc["in_port"],
                "header_cells": desc["header_cells"],
                "payload_cells": desc["payload_cells"],
            }
            for name, value in fields.items():
                if value != want[name]:
                    errors.append(f"cycle {cycle}: launch {name} {value}, model {want[name]}")
            if side["drop"] or side["reason"] or side["extracted"] or side["written"]:
                errors.append(f"cycle {cycle}: launch sideband carries drop, reason or container bits")
            if side["bypass"] or t.EGRESS_DESC.pack(**side["egress_desc"]):
                errors.append(f"cycle {cycle}: launch sideband carries bypass or egress fields")
            if got["window_len"] != want["window_len"]:
                errors.append(f"cycle {cycle}: window length {got['window_len']}, model {want['window_len']}")
            if got["window"] != want["window"]:
                first = next(i for i in range(t.WINDOW_BYTES) if got["window"][i] != want["window"][i])
                errors.append(f"cycle {cycle}: window differs from byte {first} (length {want['length']})")
            if want["long"]:
                stub = [end for end in self.buffer.ends if end["cycle"] == cycle - 1]
                if not stub or t.CELL.pack(**desc["payload_head"]) != stub[0]["head"]:
                    errors.append(f"cycle {cycle}: payload head does not match the buffer's answer")
                elif stub[0]["cells"] != want["payload_cells"]:
                    errors.append(f"cycle {cycle}: buffer saw {stub[0]['cells']} payload cells, model {want['payload_cells']}")

        # Module ahead of every frame end, bank sampled there
        aheads = {(cycle, module): bank for cycle, module, bank in self.aheads}
        for cycle in self.bypass_aheads:
            errors.append(f"cycle {cycle}: ahead_t.bypass set at ingress")
        for cycle, module, bank in prediction.aheads:
            if aheads.get((cycle, module)) != bank:
                errors.append(f"cycle {cycle}: no ahead for module {module} bank {bank}")

        for name, want, got in (
            ("admission", prediction.admits, self.admits),
            ("payload", [(c, d, l) for c, d, l in prediction.payloads], self.payloads),
            ("end", [(c, m, k) for c, m, k, _ in prediction.ends], [(c, m, k) for c, _, m, k in self.ends]),
        ):
            if sorted(want) != sorted(got):
                missing = [item for item in want if item not in got][:3]
                extra = [item for item in got if item not in want][:3]
                errors.append(f"{name} requests differ: missing {short(missing)}, unexpected {short(extra)}")

        # Payload content of launched long frames
        for cycle, module, keep, frame in prediction.ends:
            stub = [end for end in self.buffer.ends if end["cycle"] == cycle]
            if keep and stub and stub[0]["payload"] != frame.payload:
                errors.append(f"cycle {cycle}: payload of module {module} differs from the frame")

        if prediction.rx_events != self.rx_events:
            errors.append(f"rx events differ: model-only {short(prediction.rx_events - self.rx_events)}, rtl-only {short(self.rx_events - prediction.rx_events)}")
        if prediction.drop_events != self.drop_events:
            errors.append(f"drop events differ: model-only {short(prediction.drop_events - self.drop_events)}, rtl-only {short(self.drop_events - prediction.drop_events)}")
        ecc_seen = [(cycle, single, double, row) for cycle, single, double, row, ram in self.ecc_events]
        if sorted(prediction.ecc_events) != sorted(ecc_seen):
            errors.append(f"ECC events differ: model {prediction.ecc_events}, rtl {ecc_seen}")
        if any(ram != t.RAM_ID_VLAN_MAP for *_, ram in self.ecc_events):
            errors.append("ECC event names another RAM")

        for error in errors[:20]:
            self.log.error(error)
        if errors:
            self.log.info("first admissions: rtl %s, model %s", self.admits[:8], prediction.admits[:8])
            self.log.info("first end requests: rtl %s", self.ends[:8])
            self.log.info("first beats: %s", [(b.cycle, len(b.data), b.last, b.start) for b in self.beats[:16]])
        assert not errors, f"{len(errors)} mismatches against the model"
        reasons = Counter(t.REASON_NAMES[reason] for _, reason in prediction.verdicts)
        self.log.info(
            "checked %d frames: %d launched, %d aheads, %d admissions, %d payload words, %d end requests, verdicts %s",
            len(prediction.verdicts),
            len(self.launches),
            len(prediction.aheads),
            len(self.admits),
            len(self.payloads),
            len(self.ends),
            dict(reasons),
        )
        return prediction


def short(items):
    text = repr(items)
    return text if len(text) < 300 else text[:300] + "..."
