"""Drivers, monitors and checks for the configuration controller testbench (tb_cfg)."""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge
from cocotbext.axi import (
    AxiLiteBus,
    AxiLiteMaster,
    AxiResp,
    AxiStreamBus,
    AxiStreamFrame,
    AxiStreamSource,
)

from dv.cfg import cfg_model as m

CLOCK_PS = 2500
N_ECC_SOURCES = 4
N_INIT_SOURCES = 3


def record_words(header: m.Header, words=()) -> list[tuple[int, int, int]]:
    """(word, start, last) for one well-framed record."""
    items = [(header.pack(), 1, 0)]
    items += [(word, 0, 0) for word in words]
    word, start, _ = items[-1]
    items[-1] = (word, start, 1)
    return items


def write_record(res, index, words=(), module=0, bank=0, stage=0, egress=0):
    header = m.Header(m.OP_WRITE, res, stage, module, bank, index, len(words), egress=egress)
    return record_words(header, list(words))


def control_record(opcode, module=0):
    return record_words(m.Header(opcode=opcode, module=module))


def to_frame(items) -> AxiStreamFrame:
    """One stream frame. tlast comes from the last item only, so items may
    carry any start flags and the frame may hold several records."""
    data = bytearray()
    tuser = []
    for word, start, _ in items:
        data += word.to_bytes(8, "little")
        tuser += [start] * 8
    return AxiStreamFrame(bytes(data), tuser=tuser)


class CfgEnv:
    def __init__(self, dut, seed=1, connect_axil=True):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.cycle = 0
        self.in_reset = True

        # Models
        self.decoder = m.DecoderModel()
        self.seq = m.SequencerModel()
        self.counters = m.CounterModel()
        self.record_count = 0
        self.expected_errors: list[tuple[int, int]] = []
        self.effects: list[tuple[int, str]] = []

        # Observations
        self.cfg_seen: list[tuple[int, dict]] = []
        self.maint_seen: list[tuple[int, int, dict]] = []
        self.egress_maint_seen: list[tuple[int, int, dict]] = []
        self.refused: list[int] = []
        self.flips_seen: list[tuple[int, int, int]] = []
        self.drops_seen: list[tuple[int, int, int]] = []
        self.irq_changes: list[tuple[int, int]] = []
        self.ar_accepts: list[tuple[int, int]] = []
        self.words_accepted = 0
        self.tready_before_init = 0
        self.init_cycle = None
        self.units_ready_cycle = None

        # Stimulus controls
        self.event_rate = 0.0
        self.bad_event_rate = 0.0
        self.ecc_drop_module = None
        self.maint_ready_rate = 1.0
        self.maint_ready = 1
        self.egress_maint_ready_rate = 1.0
        self.egress_maint_ready = 1
        self.bank_schedule: dict[int, list[tuple[int, int, int]]] = {}
        self.bank_seen: list[tuple[int, int, int, int]] = []
        self.expect_refused: list[int] = []
        self.ecc_queue: list[list[dict | None]] = []
        self.ecc_before_write = None
        self.ecc_with_write_cycle = None

        self.axil = None
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        self.mgmt = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.clk)
        self.mgmt.log.setLevel(logging.WARNING)
        if connect_axil:
            self.connect_axil()
        self._drive_idle()
        cocotb.start_soon(self._cycle_loop())

    def connect_axil(self):
        self.axil = AxiLiteMaster(
            AxiLiteBus.from_prefix(self.dut, "s_axil"), self.dut.clk, self.dut.rst_n, reset_active_level=False
        )
        self.axil.write_if.log.setLevel(logging.WARNING)
        self.axil.read_if.log.setLevel(logging.WARNING)

    def _drive_idle(self):
        dut = self.dut
        for name in ("rx", "tx", "drop_ingress", "drop_pipe", "drop_egress"):
            getattr(dut, f"{name}_valid").value = 0
            getattr(dut, f"{name}_module").value = 0
        dut.rx_bytes.value = 0
        dut.tx_bytes.value = 0
        dut.drop_ingress_reason.value = 0
        dut.drop_pipe_reason.value = 0
        dut.drop_egress_reason.value = 0
        dut.bank_valid.value = 0
        dut.bank_module.value = 0
        dut.bank_bank.value = 0
        dut.egress_maint_ready.value = 1
        for name in ("single", "double", "module_valid", "module", "ram", "row"):
            getattr(dut, f"ecc_{name}").value = 0
        dut.maint_ready.value = 1
        for name in ("scrub_rsp_valid", "scrub_rsp_single", "scrub_rsp_double", "scrub_rsp_data"):
            getattr(dut, name).value = 0
        dut.buffer_free_cells.value = 0
        dut.buffer_reserved_cells.value = 0
        dut.buffer_held_cells.value = 0
        dut.unit_init_done.value = 0

    # Reset and init

    def reset_models(self):
        """Forget everything seen before a reset of the controller."""
        self.decoder = m.DecoderModel()
        self.seq = m.SequencerModel()
        self.counters = m.CounterModel()
        self.record_count = 0
        self.expected_errors = []
        self.effects = []
        self.cfg_seen = []
        self.maint_seen = []
        self.egress_maint_seen = []
        self.refused = []
        self.expect_refused = []
        self.bank_seen = []
        self.bank_schedule = {}
        self.flips_seen = []
        self.drops_seen = []

    async def reset(self, cycles=4, units_ready_after=0):
        """Hold reset, release it after a falling edge and raise the units'
        init flags units_ready_after cycles later."""
        dut = self.dut
        dut.rst_n.value = 0
        self.in_reset = True
        dut.unit_init_done.value = 0
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        self.decoder.reset()
        dut.rst_n.value = 1
        self.in_reset = False
        if units_ready_after == 0:
            dut.unit_init_done.value = (1 << N_INIT_SOURCES) - 1
        else:
            cocotb.start_soon(self._raise_units(units_ready_after))

    async def _raise_units(self, delay):
        """Raise the unit flags one by one, the last after delay cycles."""
        for unit in range(N_INIT_SOURCES):
            for _ in range(delay // N_INIT_SOURCES):
                await FallingEdge(self.dut.clk)
            self.dut.unit_init_done.value = (1 << (unit + 1)) - 1
        self.units_ready_cycle = self.cycle

    async def wait_init(self, limit=2000):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if int(self.dut.init_done.value):
                self.init_cycle = self.cycle
                self.log.info("init done in cycle %d", self.cycle)
                return
        raise AssertionError("init_done never rose")

    async def start(self, seed=None):
        if seed is not None:
            self.rng.seed(seed)
        await self.reset()
        await self.wait_init()

    # Per-cycle monitor and driver

    async def _cycle_loop(self):
        dut = self.dut
        last_bank = None
        last_drop = None
        last_irq = None
        maint_open = False
        egress_open = False
        egress_first = 0
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset:
                last_bank = last_drop = last_irq = None
                maint_open = False
                egress_open = False
                continue
            cycle = self.cycle

            # Inputs for this cycle first, so the handshake sees the ready just driven
            self._drive_events(cycle)

            # Configuration bus
            if int(dut.cfg_valid.value):
                self.cfg_seen.append(
                    (
                        cycle,
                        dict(
                            egress=int(dut.cfg_egress.value),
                            res=int(dut.cfg_res.value),
                            stage=int(dut.cfg_stage.value),
                            module=int(dut.cfg_module.value),
                            bank=int(dut.cfg_bank.value),
                            index=int(dut.cfg_index.value),
                            inject_single=int(dut.cfg_inject_single.value),
                            inject_double=int(dut.cfg_inject_double.value),
                            data=int(dut.cfg_data.value),
                        ),
                    )
                )

            # Maintenance slot, first valid cycle and handshake
            if int(dut.maint_valid.value):
                if not maint_open:
                    maint_open = True
                    first_valid = cycle
                if self.maint_ready:
                    maint_open = False
                    self.maint_seen.append(
                        (
                            first_valid,
                            cycle,
                            dict(
                                op=int(dut.maint_op.value),
                                stage=int(dut.maint_stage.value),
                                alu=int(dut.maint_alu.value),
                                addr=int(dut.maint_addr.value),
                                data=int(dut.maint_data.value),
                                inject_single=int(dut.maint_inject_single.value),
                                inject_double=int(dut.maint_inject_double.value),
                            ),
                        )
                    )

            # Egress maintenance slot
            if int(dut.egress_maint_valid.value):
                if not egress_open:
                    egress_open = True
                    egress_first = cycle
                if self.egress_maint_ready:
                    egress_open = False
                    self.egress_maint_seen.append(
                        (
                            egress_first,
                            cycle,
                            dict(
                                op=int(dut.egress_maint_op.value),
                                stage=int(dut.egress_maint_stage.value),
                                alu=int(dut.egress_maint_alu.value),
                                addr=int(dut.egress_maint_addr.value),
                                data=int(dut.egress_maint_data.value),
                                inject_single=int(dut.egress_maint_inject_single.value),
                                inject_double=int(dut.egress_maint_inject_double.value),
                            ),
                        )
                    )

            # Bank, drop mode and interrupt changes
            bank = int(dut.active_bank.value)
            drop = int(dut.drop_mode.value)
            irq = int(dut.irq.value)
            if last_bank is not None and bank != last_bank:
                for module in range(m.N_MODULES):
                    if (bank ^ last_bank) >> module & 1:
                        self.flips_seen.append((cycle, module, bank >> module & 1))
            if last_drop is not None and drop != last_drop:
                for module in range(m.N_MODULES):
                    if (drop ^ last_drop) >> module & 1:
                        self.drops_seen.append((cycle, module, drop >> module & 1))
            if irq != last_irq:
                self.irq_changes.append((cycle, irq))
            last_bank, last_drop, last_irq = bank, drop, irq

            # Management words as accepted
            if int(dut.s_axis_tready.value):
                if not int(dut.init_done.value):
                    self.tready_before_init += 1
                if int(dut.s_axis_tvalid.value):
                    self._accept_word(
                        int(dut.s_axis_tdata.value), int(dut.s_axis_tuser.value), int(dut.s_axis_tlast.value)
                    )

            # Register read addresses as accepted
            if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                self.ar_accepts.append((cycle, int(dut.s_axil_araddr.value)))

    def _accept_word(self, word, start, last):
        self.words_accepted += 1
        for item in self.decoder.feed(word, bool(start), bool(last)):
            if item[0] == "record":
                self.seq_apply(item[1])
            else:
                self.expected_errors.append((item[1], item[2]))

    def seq_apply(self, record):
        seq = self.record_count
        self.record_count += 1
        header = record.header
        if self.expect_refused and self.expect_refused[0] == record.header_word:
            # The test holds this record past the limit, so it is logged and has no effect
            self.expect_refused.pop(0)
            self.refused.append(seq)
            self.expected_errors.append((m.ERR_BANK_BUSY, record.header_word))
            self.effects.append((seq, "refused", header))
            return
        seq_model = self.seq

        def sizes():
            return (len(seq_model.cfg_writes), len(seq_model.maint_writes), len(seq_model.egress_maint_writes),
                    len(seq_model.bank_flips), len(seq_model.drop_changes))

        before = sizes()
        self.seq.apply(record)
        after = sizes()
        kinds = ("cfg", "maint", "emaint", "flip", "drop")
        kind = next((k for k, b, a in zip(kinds, before, after) if a != b), None)
        if kind is None and header.opcode == m.OP_DROP_ON:
            kind = "drain"
        elif kind is None and header.opcode == m.OP_SYNC:
            kind = "sync"
        self.effects.append((seq, kind or "none", header))

    def _drive_events(self, cycle):
        dut = self.dut
        rng = self.rng
        rate = self.event_rate
        bad = self.bad_event_rate

        def module_id():
            return rng.randrange(34, 64) if rng.random() < bad else rng.randrange(m.N_MODULES)

        if rate and rng.random() < rate:
            module, length = module_id(), rng.randrange(1, 1 << 14)
            dut.rx_valid.value, dut.rx_module.value, dut.rx_bytes.value = 1, module, length
            self.counters.rx(cycle, module, length)
        else:
            dut.rx_valid.value = 0
        if rate and rng.random() < rate:
            module, length = module_id(), rng.randrange(1, 1 << 14)
            dut.tx_valid.value, dut.tx_module.value, dut.tx_bytes.value = 1, module, length
            self.counters.tx(cycle, module, length)
        else:
            dut.tx_valid.value = 0
        ecc_burst = self.ecc_drop_module is not None
        if rate and not ecc_burst and rng.random() < rate:
            module = module_id()
            reason = rng.randrange(0, 32) if rng.random() < bad else rng.choice(m.INGRESS_PORT_REASONS)
            dut.drop_ingress_valid.value, dut.drop_ingress_module.value = 1, module
            dut.drop_ingress_reason.value = reason
            self.counters.drop(cycle, module, reason, m.INGRESS_PORT_REASONS)
        else:
            dut.drop_ingress_valid.value = 0
        if rate and not ecc_burst and rng.random() < rate:
            module = module_id()
            reason = rng.randrange(0, 32) if rng.random() < bad else rng.choice(m.PIPE_REASONS)
            dut.drop_pipe_valid.value, dut.drop_pipe_module.value = 1, module
            dut.drop_pipe_reason.value = reason
            self.counters.drop(cycle, module, reason, m.PIPE_REASONS)
        else:
            dut.drop_pipe_valid.value = 0

        # ECC drops of one module on the ingress and the pipeline port at once
        if ecc_burst:
            module = self.ecc_drop_module
            for port in ("ingress", "pipe"):
                getattr(dut, f"drop_{port}_valid").value = 1
                getattr(dut, f"drop_{port}_module").value = module
                getattr(dut, f"drop_{port}_reason").value = m.ECC_REASON
            self.counters.add(cycle, module, m.drop_index(m.ECC_REASON), 2)

        if rate and rng.random() < rate:
            module = module_id()
            reason = rng.randrange(0, 32) if rng.random() < bad else rng.choice(m.EGRESS_REASONS)
            dut.drop_egress_valid.value, dut.drop_egress_module.value = 1, module
            dut.drop_egress_reason.value = reason
            self.counters.egress_drop(cycle, module, reason)
        else:
            dut.drop_egress_valid.value = 0

        self.maint_ready = int(rng.random() < self.maint_ready_rate)
        dut.maint_ready.value = self.maint_ready
        self.egress_maint_ready = int(rng.random() < self.egress_maint_ready_rate)
        dut.egress_maint_ready.value = self.egress_maint_ready

        # Bank events (port, module, bank), port 0 enter, 1 ingress leave, 2 egress leave
        valid = modules = banks = 0
        for port, module, bank in self.bank_schedule.pop(cycle, []):
            assert not valid >> port & 1, f"two events on bank port {port} in cycle {cycle}"
            valid |= 1 << port
            modules |= module << (6 * port)
            banks |= bank << port
            self.bank_seen.append((cycle, port, module, bank))
        dut.bank_valid.value = valid
        dut.bank_module.value = modules
        dut.bank_bank.value = banks

        reports = self.ecc_queue.pop(0) if self.ecc_queue else [None] * N_ECC_SOURCES
        if self.ecc_before_write is not None and self._write_next_cycle():
            reports = self.ecc_before_write
            self.ecc_before_write = None
            self.ecc_with_write_cycle = cycle
        single = double = module_valid = modules = rams = rows = 0
        for source, report in enumerate(reports):
            if report is None:
                continue
            single |= report.get("single", 0) << source
            double |= report.get("double", 0) << source
            module_valid |= report.get("module_valid", 0) << source
            modules |= report.get("module", 0) << (6 * source)
            rams |= report.get("ram", 0) << (8 * source)
            rows |= report.get("row", 0) << (16 * source)
        dut.ecc_single.value = single
        dut.ecc_double.value = double
        dut.ecc_module_valid.value = module_valid
        dut.ecc_module.value = modules
        dut.ecc_ram.value = rams
        dut.ecc_row.value = rows

    def _write_next_cycle(self) -> bool:
        """True when a register write takes effect in the next cycle, so that
        an ECC report driven now meets it."""
        dut = self.dut
        regs = dut.u_cfg.u_regs
        address = int(regs.aw_full_r.value) or (int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value))
        data = int(regs.w_full_r.value) or (int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value))
        return bool(address and data and not int(dut.s_axil_bvalid.value))

    def bank_event(self, cycle, port, module, bank):
        """Drive one bank count event in a later cycle."""
        assert cycle > self.cycle, f"bank event for cycle {cycle} scheduled in cycle {self.cycle}"
        self.bank_schedule.setdefault(cycle, []).append((port, module, bank))

    # Management stream

    async def send(self, items):
        """Send words as frames that end at each word marked last. The last
        word of items always ends a frame."""
        frame = []
        for item in items:
            frame.append(item)
            if item[2]:
                await self.mgmt.send(to_frame(frame))
                frame = []
        if frame:
            await self.mgmt.send(to_frame(frame))

    async def send_records(self, records):
        for items in records:
            await self.send(items)

    async def drain_stream(self, limit=20000):
        """Wait until the source is idle and the controller reports not busy."""
        for _ in range(limit // 10):
            await ClockCycles(self.dut.clk, 10)
            if self.mgmt.idle():
                break
        else:
            raise AssertionError("management source never went idle")
        await self.wait_not_busy(limit)

    async def wait_not_busy(self, limit=20000):
        for _ in range(limit // 20):
            status = await self.read(m.REG_STATUS)
            if not status & m.STATUS_BUSY:
                return
            await ClockCycles(self.dut.clk, 10)
        raise AssertionError("controller stayed busy")

    # Registers

    async def read(self, address, expect_resp=AxiResp.OKAY) -> int:
        response = await self.axil.read(address, 4)
        assert response.resp == expect_resp, f"read {address:#06x}: resp {response.resp}, expected {expect_resp}"
        return int.from_bytes(response.data, "little")

    async def write(self, address, value, expect_resp=AxiResp.OKAY):
        response = await self.axil.write(address, value.to_bytes(4, "little"))
        assert response.resp == expect_resp, f"write {address:#06x}: resp {response.resp}, expected {expect_resp}"

    async def read64(self, address) -> tuple[int, int]:
        """Both halves of a counter, low first, and the cycle the low address was accepted."""
        response = await self.axil.read(address, 8)
        assert response.resp == AxiResp.OKAY, f"counter read {address:#06x}: resp {response.resp}"
        accepted = [cycle for cycle, addr in self.ar_accepts if addr == address]
        return int.from_bytes(response.data, "little"), accepted[-1]

    async def check_counter(self, module, index, quiet=False):
        value, accepted = await self.read64(m.counter_address(module, index))
        expected = self.counters.value(module, index, accepted - m.COUNTER_READ_LAG)
        assert value == expected, (
            f"counter module {module} index {index}: read {value:#x}, expected {expected:#x} "
            f"(address accepted in cycle {accepted})"
        )
        return value

    # Checks against the model

    def check_outputs(self):
        """Every output matches the model in order and in value."""
        exp = self.seq
        assert len(self.cfg_seen) == len(exp.cfg_writes), (
            f"{len(self.cfg_seen)} bus writes seen, {len(exp.cfg_writes)} expected"
        )
        for number, ((cycle, seen), expected) in enumerate(zip(self.cfg_seen, exp.cfg_writes)):
            assert seen == expected, f"bus write {number} in cycle {cycle}: {seen} != {expected}"
        assert len(self.maint_seen) == len(exp.maint_writes), (
            f"{len(self.maint_seen)} maintenance slots seen, {len(exp.maint_writes)} expected"
        )
        for number, ((_, cycle, seen), expected) in enumerate(zip(self.maint_seen, exp.maint_writes)):
            assert seen == expected, f"maintenance slot {number} in cycle {cycle}: {seen} != {expected}"
        egress_slots = [seen for _, _, seen in self.egress_maint_seen if seen["op"] == m.MAINT_WRITE]
        assert egress_slots == exp.egress_maint_writes, (
            f"egress maintenance writes {egress_slots} != {exp.egress_maint_writes}"
        )
        flips = [(module, bank) for _, module, bank in self.flips_seen]
        assert flips == exp.bank_flips, f"bank flips {flips} != {exp.bank_flips}"
        drops = [(module, value) for _, module, value in self.drops_seen]
        assert drops == exp.drop_changes, f"drop-mode changes {drops} != {exp.drop_changes}"
        self.log.info(
            "outputs match the model: %d bus writes, %d + %d maintenance slots, %d flips, %d drop changes",
            len(self.cfg_seen),
            len(self.maint_seen),
            len(egress_slots),
            len(flips),
            len(drops),
        )

    def check_timing(self):
        """Order and sequencing rules of doc/cfg.rst, Timing."""
        queues = {
            "cfg": [cycle for cycle, _ in self.cfg_seen],
            "maint": [first for first, _, _ in self.maint_seen],
            "emaint": [first for first, _, s in self.egress_maint_seen if s["op"] == m.MAINT_WRITE],
            "flip": [cycle for cycle, _, _ in self.flips_seen],
            "drop": [cycle for cycle, _, _ in self.drops_seen],
        }
        handshakes = {
            "maint": [cycle for _, cycle, _ in self.maint_seen],
            "emaint": [cycle for _, cycle, s in self.egress_maint_seen if s["op"] == m.MAINT_WRITE],
        }
        positions = {kind: 0 for kind in queues}
        issue = {}
        handshake = {}
        for seq, kind, _ in self.effects:
            if kind in queues:
                issue[seq] = queues[kind][positions[kind]]
                if kind in handshakes:
                    handshake[seq] = handshakes[kind][positions[kind]]
                positions[kind] += 1

        # Records issue in order, at most one per cycle
        ordered = [issue[seq] for seq, _, _ in self.effects if seq in issue]
        for earlier, later in zip(ordered, ordered[1:]):
            assert later > earlier, f"records issued out of order: cycles {ordered}"

        last_cfg = None
        last_maint = None
        last_flip: dict[int, tuple[int, int]] = {}
        drain_from = None
        checked = 0
        for seq, kind, header in self.effects:
            if drain_from is not None and seq in issue:
                assert issue[seq] >= drain_from + m.PIPE_DRAIN + 1, (
                    f"record {seq} issued in cycle {issue[seq]}, drain started in cycle {drain_from}"
                )
                checked += 1
                drain_from = None
            if kind == "cfg":
                flip = last_flip.get(header.module)
                if flip is not None and header.bank != flip[1]:
                    assert issue[seq] >= flip[0] + m.PIPE_DRAIN + 1, (
                        f"write to the old bank of module {header.module} in cycle {issue[seq]}, "
                        f"flip in cycle {flip[0]}"
                    )
                    checked += 1
                last_cfg = issue[seq]
            elif kind in ("maint", "emaint"):
                last_maint = handshake[seq] if last_maint is None else max(last_maint, handshake[seq])
            elif kind == "flip":
                flip_cycle = issue[seq]
                if last_cfg is not None:
                    assert flip_cycle >= last_cfg + m.WRITE_TO_FLIP, (
                        f"flip in cycle {flip_cycle}, last bus write in cycle {last_cfg}"
                    )
                    checked += 1
                if last_maint is not None:
                    assert flip_cycle >= last_maint + m.PIPE_DRAIN + 2, (
                        f"flip in cycle {flip_cycle}, last maintenance handshake in cycle {last_maint}"
                    )
                    checked += 1
                last_flip[header.module] = (flip_cycle, self.seq_bank_after(seq, header.module))
            elif kind == "drop" and header.opcode == m.OP_DROP_ON:
                drain_from = issue[seq]
        self.log.info("sequencing rules hold (%d timed checks)", checked)
        return checked

    def seq_bank_after(self, seq, module):
        """Active bank of a module after the commit record seq."""
        bank = 0
        for other, kind, header in self.effects:
            if kind == "flip" and header.module == module:
                bank ^= 1
            if other == seq:
                return bank
        raise KeyError(seq)

    async def check_errors(self):
        count = await self.read(m.REG_MGMT_ERROR_COUNT)
        assert count == len(self.expected_errors), (
            f"MGMT_ERROR_COUNT {count}, model expects {len(self.expected_errors)}: {self.expected_errors}"
        )
        if self.expected_errors:
            cause, word = self.expected_errors[-1]
            assert await self.read(m.REG_MGMT_ERROR_CAUSE) == cause
            low = await self.read(m.REG_MGMT_ERROR_HEADER_LO)
            high = await self.read(m.REG_MGMT_ERROR_HEADER_HI)
            assert (high << 32 | low) == word, f"logged header {high << 32 | low:#018x}, expected {word:#018x}"

    # Counter backdoor

    def preset_counter(self, module, index, value):
        """Load a counter through the RAM arrays of both copies, so the high
        half and the wrap can be reached in a short test. The model starts
        from the same value."""
        counters = self.dut.u_cfg.u_counters
        if index in (m.CTR_RX_PACKETS, m.CTR_RX_BYTES, m.CTR_TX_PACKETS, m.CTR_TX_BYTES):
            bank = counters.u_rx if index < m.CTR_TX_PACKETS else counters.u_tx
            row, lane, lanes = module, index % 2, 2
        elif index == m.drop_index(m.ECC_REASON):
            # ECC drops of both ports are counted in flops
            counters.ecc_count_r[module].value = value
            self.counters.preset[(module, index)] = value
            return
        elif index - 3 in m.INGRESS_REASONS:
            bank, row, lane, lanes = counters.u_drop_ingress, module * 11 + index - 4, 0, 1
        elif index >= 21:
            bank, row, lane, lanes = counters.u_drop_egress, module * 6 + index - 21, 0, 1
        else:
            bank, row, lane, lanes = counters.u_drop_pipe, module * 6 + index - 15, 0, 1
        width = 64 * lanes
        for ram in (bank.u_update_ram, bank.u_read_ram):
            old = self._ram_row(ram, row, width)
            shift = 64 * lane
            new = old & ~(m.MASK64 << shift) | value << shift
            self._ram_row(ram, row, width, new)
        self.counters.preset[(module, index)] = value

    @staticmethod
    def _ram_row(ram, row, width, value=None):
        """Read or write one row of a RAM wrapper, as a flop array or as
        macro tiles when MNS_MACROS is defined."""
        try:
            cell = ram.g_array.mem_r[row]
        except AttributeError:
            cell = None
        if cell is not None:
            if value is not None:
                cell.value = value
            return int(cell.value)
        tiles = ram.g_macro.g_row

        def macro(tile_row, column):
            block = tiles[tile_row].g_col[column]
            return next(child for child in block if child._name.startswith("g_rf")).u_macro

        tile_depth = 1 << len(macro(0, 0).raddr_in)
        tile_width = len(macro(0, 0).rdata_out)
        columns = -(-width // tile_width)
        tile_row, address = divmod(row, tile_depth)
        result = 0
        for column in range(columns):
            cell = macro(tile_row, column).mem_r[address]
            if value is not None:
                cell.value = value >> (column * tile_width) & ((1 << tile_width) - 1)
            result |= int(cell.value) << (column * tile_width)
        return result & ((1 << width) - 1)
