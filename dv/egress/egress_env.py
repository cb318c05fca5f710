"""Testbench for mns_egress: buffer read port, landing unit, drivers and the launch checker."""

import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, Timer

from dv.common.tb import parameter, start_clock, value
from dv.egress.egress_model import (
    CELL_BYTES,
    CYCLE_MASK,
    ISSUE_FIFO_DEPTH,
    N_QUEUES,
    OPERATOR_MODULE,
    WINDOW_BYTES,
    EgressModel,
    Packet,
    payload_cell_count,
)

N_CELLS = 8192
READ_LATENCY = 2
LANDING_LATENCY = 61
RES_MODULE_ENABLE = 0x04
RES_DWRR_QUANTUM = 0x08
DROP_NONE = 0
DROP_MODULE_RELOAD = 3
N_CONTAINERS = 40
USAGE_MAX = (1 << 14) - 1

# Packed layouts from mns_pkg, most significant field first
ENQ_FIELDS = [
    ("bank", 1),
    ("bridged", 32),
    ("module_id", 6),
    ("port", 2),
    ("header_cell1", 13),
    ("header_cell0", 13),
    ("header_len", 9),
    ("payload_head", 13),
    ("payload_cells", 6),
    ("length", 14),
]
CFG_FIELDS = [
    ("egress", 1),
    ("valid", 1),
    ("res", 8),
    ("stage", 3),
    ("module_id", 6),
    ("bank", 1),
    ("index", 16),
    ("inject_single", 1),
    ("inject_double", 1),
    ("data", 1024),
]
AHEAD_FIELDS = [("bypass", 1), ("valid", 1), ("module_id", 6), ("bank", 1)]
MAINT_FIELDS = [
    ("op", 2),
    ("stage", 3),
    ("alu", 1),
    ("addr", 15),
    ("data", 32),
    ("inject_single", 1),
    ("inject_double", 1),
]
LAND_FIELDS = [("valid", 1), ("out_port", 2), ("module_id", 6), ("correction", 10), ("credit", 1)]
SIDE_FIELDS = [
    ("bypass", 1),
    ("out_port", 2),
    ("landing_slot", 7),
    ("enq_header_len", 9),
    ("header_cell1", 13),
    ("credit_spent", 1),
    ("valid", 1),
    ("module_id", 6),
    ("bank", 1),
    ("slot", 7),
    ("payload_head", 13),
    ("payload_cells", 6),
    ("header_cells", 2),
    ("length", 14),
    ("in_port", 2),
    ("drop", 1),
    ("reason", 5),
    ("extracted", N_CONTAINERS),
    ("written", N_CONTAINERS),
    ("maint", 55),
]
META_FIELDS = [("bridged", 32), ("delay", 32), ("usage", 14)]


def pack(fields, **values) -> int:
    word = 0
    for name, width in fields:
        field_value = values.get(name, 0)
        assert 0 <= field_value < (1 << width), f"{name}={field_value} does not fit {width} bits"
        word = (word << width) | field_value
    return word


def unpack(fields, word: int) -> dict:
    out = {}
    for name, width in reversed(fields):
        out[name] = word & ((1 << width) - 1)
        word >>= width
    return out


@dataclass
class Launch:
    """A header cell 0 read taken in cycle K - 1, with its ahead in K and its window in K + 2."""

    packet: Packet
    issue: object
    cycle: int
    drop: bool
    passed: bool
    hc_slot: int


class EgressEnv:
    """Drives enqueues, credits, buffer reads and landings, and checks every launch."""

    def __init__(self, dut, seed: int):
        self.dut = dut
        self.rng = random.Random(seed)
        self.n_outputs = parameter("N_OUTPUTS", 1)
        self.use_credits = self.n_outputs == 1
        self.output_slots = 128 // self.n_outputs
        self.log = dut._log
        assert len(dut.i_slot_free) == self.n_outputs, "N_OUTPUTS does not match the build"
        self.log.info("egress with %d outputs of %d landing slots", self.n_outputs, self.output_slots)

        # Knobs
        self.read_ready_rate = 1.0
        self.enq_rate = 1.0
        self.init_done = True
        self.join_delay = 8
        self.join_jitter = 0
        self.hold_slots = [False] * self.n_outputs
        self.egress_drop_rate = 0.0
        self.correction = None
        self.usage_random = True
        self.probe = None

        self.cycle = 0
        self.reset_cycle = 0
        self.in_reset = True
        self.reset_cycles = 1 << 30
        self.after_reset = None
        self.reset_done = None
        self.serial = 0
        self.enq_queue = deque()
        self.credit_queue = deque()
        self.maint_queue = deque()
        self.cfg_writes = deque()
        self.drop_mode = [False] * N_QUEUES
        self.reset_state()
        start_clock(dut.i_clk)
        dut.i_rst_n.value = 0
        self.drive_idle()
        cocotb.start_soon(self.clocked())

    # State
    def reset_state(self):
        """Forget everything in flight, as a reset of the whole block does."""
        self.model = EgressModel(self.n_outputs, self.use_credits)
        self.free_cells = deque(self.rng.sample(range(N_CELLS), N_CELLS))
        self.cell_data = {}
        self.cell_owner = {}
        self.cell_packet = {}
        self.returns = deque()
        self.enable = {}
        self.enable_writes = deque()
        self.launches = []
        self.ahead_checks = {}
        self.launch_checks = {}
        self.maint_checks = {}
        self.maint_aheads = {}
        self.landings = {}
        self.frees = {}
        self.held = [deque() for _ in range(self.n_outputs)]
        self.last_free = [0] * self.n_outputs
        self.outstanding_slots = [0] * self.n_outputs
        self.hc_slot = 0
        self.usage = [0] * N_QUEUES
        self.maint_offer = None
        self.maint_taken = []
        self.maint_blocks = set()
        self.read_taken = False
        self.read_valid = False
        self.reads = 0
        self.read_stalls = 0
        self.enqueued = 0
        self.decisions = [[] for _ in range(self.n_outputs)]
        self.credits_accepted = []
        self.land_log = []
        self.free_log = []
        self.enq_queue.clear()
        self.credit_queue.clear()
        self.maint_queue.clear()
        self.cfg_writes.clear()
        self.drop_mode = [False] * N_QUEUES
        self.cycle_this = {}

    def drive_idle(self):
        dut = self.dut
        dut.i_init_done.value = 0
        dut.i_cfg.value = 0
        dut.i_enq_valid.value = 0
        dut.i_enq.value = 0
        dut.i_read_ready.value = 0
        dut.i_read_data_valid.value = 0
        dut.i_read_data.value = 0
        dut.i_credit_valid.value = 0
        dut.i_credit_queue.value = 0
        dut.i_credit_count.value = 0
        dut.i_drop_mode.value = 0
        dut.i_module_usage.value = 0
        dut.i_egress_maint_valid.value = 0
        dut.i_egress_maint.value = 0
        dut.i_land.value = 0
        dut.i_slot_free.value = 0

    async def reset(self, cycles: int = 5, after=None):
        """Hold reset for some cycles and drop every expectation.

        after() runs at the release, so that it can drive the first cycle
        after reset.
        """
        self.in_reset = True
        self.dut.i_rst_n.value = 0
        self.drive_idle()
        self.reset_cycles = cycles
        self.after_reset = after
        self.reset_done = Event()
        await self.reset_done.wait()

    def release_reset(self):
        assert value(self.dut.o_credit_ready) == 0, "credit port ready in reset"
        assert value(self.dut.o_egress_maint_ready) == 0, "maintenance port ready in reset"
        self.reset_state()
        self.reset_cycle = self.cycle
        self.drive_idle()
        if self.after_reset is not None:
            self.after_reset()
        self.dut.i_rst_n.value = 1
        self.in_reset = False
        self.reset_done.set()

    # Stimulus
    def allocate(self) -> int:
        return self.free_cells.popleft()

    def fill_cell(self, cell: int, content: bytes, owner: int):
        garbage = self.rng.randbytes(CELL_BYTES - len(content))
        self.cell_data[cell] = int.from_bytes(content + garbage, "little")
        self.cell_owner[cell] = owner

    def make_packet(self, module: int, header_len: int, payload_len: int, output: int = 0, bank=None) -> Packet:
        """Write a packet's header into fresh cells and take cells for its payload."""
        assert 1 <= header_len <= 320 and payload_len >= 0
        header = self.rng.randbytes(header_len)
        payload = self.rng.randbytes(payload_len)
        packet = Packet(
            module=module,
            output=output,
            header=header,
            payload=payload,
            bank=self.rng.randrange(2) if bank is None else bank,
            bridged=self.rng.getrandbits(32),
            serial=self.serial,
        )
        self.serial += 1
        for index in range(2 if header_len > CELL_BYTES else 1):
            cell = self.allocate()
            self.fill_cell(cell, header[index * CELL_BYTES : (index + 1) * CELL_BYTES], module)
            packet.header_cells.append(cell)
        packet.payload_cells = [self.allocate() for _ in range(payload_cell_count(payload_len))]
        packet.header_cell1 = packet.header_cells[1] if header_len > CELL_BYTES else self.rng.randrange(N_CELLS)
        packet.payload_head = packet.payload_cells[0] if packet.payload_cells else self.rng.randrange(N_CELLS)
        self.cell_packet[packet.header_cells[0]] = packet
        return packet

    def enq_word(self, packet: Packet) -> int:
        return pack(
            ENQ_FIELDS,
            bank=packet.bank,
            bridged=packet.bridged,
            module_id=packet.module,
            port=packet.output,
            header_cell1=packet.header_cell1,
            header_cell0=packet.header_cells[0],
            header_len=len(packet.header),
            payload_head=packet.payload_head,
            payload_cells=len(packet.payload_cells),
            length=packet.length,
        )

    def send(self, packet: Packet):
        """Queue a packet for enqueue. The model sees it at the enqueue."""
        self.enq_queue.append(packet)

    def random_packet(self, module: int, output: int = 0, long_rate: float = 0.2, max_payload: int = 8956) -> Packet:
        header_len = self.rng.randint(1, 320)
        payload_len = self.rng.randint(1, max_payload) if self.rng.random() < long_rate else 0
        return self.make_packet(module, header_len, payload_len, output)

    def return_credit(self, module: int, count: int):
        self.credit_queue.append((module, count))

    def set_quantum(self, output: int, module: int, quantum: int, egress: int = 0):
        """Write a quantum over the configuration bus (one cycle)."""
        word = pack(CFG_FIELDS, egress=egress, valid=1, res=RES_DWRR_QUANTUM, module_id=module, index=output, data=quantum)
        self.cfg_writes.append(("quantum", (output, module, quantum, egress), word))

    def set_enable(self, module: int, bank: int, enable: int, egress: int = 1, index: int = 0):
        """Write an egress enable row, or with egress clear an ingress module enable."""
        word = pack(
            CFG_FIELDS, egress=egress, valid=1, res=RES_MODULE_ENABLE, module_id=module, bank=bank, index=index, data=enable
        )
        self.cfg_writes.append(("enable", (module, bank, enable, egress, index), word))

    def offer_maint(self, op: int = 1):
        word = pack(
            MAINT_FIELDS,
            op=op,
            stage=self.rng.randrange(4),
            alu=self.rng.randrange(2),
            addr=self.rng.randrange(8192),
            data=self.rng.getrandbits(32),
        )
        self.maint_queue.append(word)

    def correction_for(self, packet: Packet) -> int:
        """Landed minus enqueued length of a packet that is not dropped."""
        window = packet.window_length
        low, high = max(-255, 1 - window), min(64, 320 - window)
        wanted = 0 if self.correction is None else self.correction(packet)
        return max(low, min(high, wanted))

    # Clocking
    async def clocked(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            if self.in_reset:
                self.reset_cycles -= 1
                if self.reset_cycles > 0:
                    continue
                self.release_reset()
            self.drive()
            # Sample after the inputs of this cycle have settled, since the
            # read port and the decisions follow them combinationally
            await Timer(500, "ps")
            if not self.in_reset:
                self.sample()

    def drive(self):
        dut = self.dut
        cycle = self.cycle
        dut.i_init_done.value = int(self.init_done)
        self.cycle_this = {"returns": [], "give_backs": [], "corrections": [], "frees": []}

        # Configuration writes
        if self.cfg_writes:
            kind, fields, word = self.cfg_writes.popleft()
            dut.i_cfg.value = word
            if kind == "quantum":
                output, module, quantum, egress = fields
                if not egress and output < self.n_outputs and module < N_QUEUES:
                    self.model.set_quantum(output, module, quantum, cycle)
            else:
                module, bank, enable, egress, index = fields
                if egress and index == 0 and module < N_QUEUES:
                    self.enable_writes.append((cycle + 2, module, bank, enable & 1))
        else:
            dut.i_cfg.value = 0

        # Buffer read port 0
        ready = self.rng.random() < self.read_ready_rate
        dut.i_read_ready.value = int(ready)
        self.read_valid = bool(value(dut.o_read_valid))
        self.read_taken = self.read_valid and ready
        if self.read_taken:
            self.take_read()
        elif self.read_valid:
            self.read_stalls += 1

        # Header cell 0 two cycles after its read
        if self.returns and self.returns[0][0] == cycle:
            _, data = self.returns.popleft()
            dut.i_read_data_valid.value = 1
            dut.i_read_data.value = data
        else:
            dut.i_read_data_valid.value = 0
            dut.i_read_data.value = self.rng.getrandbits(CELL_BYTES * 8)

        # Enqueue
        if self.enq_queue and self.rng.random() < self.enq_rate:
            packet = self.enq_queue.popleft()
            dut.i_enq_valid.value = 1
            dut.i_enq.value = self.enq_word(packet)
            self.model.enqueue(packet, cycle)
            self.enqueued += 1
        else:
            dut.i_enq_valid.value = 0
            dut.i_enq.value = self.rng.getrandbits(109) if self.rng.random() < 0.5 else 0

        # Credit port
        if self.use_credits and self.credit_queue:
            module, count = self.credit_queue[0]
            dut.i_credit_valid.value = 1
            dut.i_credit_queue.value = module
            dut.i_credit_count.value = count
            if value(dut.o_credit_ready):
                self.credit_queue.popleft()
                self.cycle_this["returns"].append((module, count))
                self.credits_accepted.append((cycle, module, count))
        else:
            dut.i_credit_valid.value = 0

        # Drop mode and module usage
        dut.i_drop_mode.value = sum(1 << module for module in range(N_QUEUES) if self.drop_mode[module])
        if self.usage_random:
            self.usage = [self.rng.randrange(USAGE_MAX + 1) for _ in range(N_QUEUES)]
        dut.i_module_usage.value = sum(usage << (14 * module) for module, usage in enumerate(self.usage))

        # Maintenance slot offer
        if self.maint_offer is None and self.maint_queue:
            self.maint_offer = (cycle, self.maint_queue.popleft())
        if self.maint_offer is not None and not self.init_done:
            # The two-cycle limit counts from init done
            self.maint_offer = (cycle, self.maint_offer[1])
        if self.maint_offer is not None:
            start, word = self.maint_offer
            dut.i_egress_maint_valid.value = 1
            dut.i_egress_maint.value = word
            if value(dut.o_egress_maint_ready):
                assert cycle - start <= 2, f"maintenance slot offered in {start} taken in {cycle}"
                self.maint_taken.append(cycle)
                self.maint_blocks.add(cycle + 1)
                self.maint_aheads[cycle + 2] = word
                self.maint_offer = None
        else:
            dut.i_egress_maint_valid.value = 0
            dut.i_egress_maint.value = self.rng.getrandbits(55)

        # Landing unit: landings and freed slots of this cycle
        land = self.landings.pop(cycle, None)
        if land is not None:
            output, module, correction, credit = land
            dut.i_land.value = pack(
                LAND_FIELDS,
                valid=1,
                out_port=output,
                module_id=module,
                correction=correction & 0x3FF,
                credit=int(credit),
            )
            if correction:
                self.cycle_this["corrections"].append((output, module, correction))
            if credit:
                self.cycle_this["give_backs"].append(module)
            self.land_log.append((cycle, output, module, correction, credit))
        else:
            dut.i_land.value = pack(LAND_FIELDS, valid=0, module_id=self.rng.randrange(N_QUEUES), credit=1)
        frees = self.frees.pop(cycle, [])
        dut.i_slot_free.value = sum(1 << output for output in frees)
        self.cycle_this["frees"] = frees
        for output in frees:
            self.outstanding_slots[output] -= 1
            self.free_log.append((cycle, output))

        if self.probe is not None:
            self.probe()

    def take_read(self):
        dut = self.dut
        cell = value(dut.o_read_cell)
        module = value(dut.o_read_module)
        assert cell in self.cell_owner, f"read of cell {cell} that holds no queued packet"
        assert cell in self.cell_packet, f"read of cell {cell} that is no header cell 0"
        assert module == self.cell_owner[cell], f"cell {cell} charged to module {module}, owner {self.cell_owner[cell]}"
        assert value(dut.o_read_release) == 1, "every read releases its cell"
        self.returns.append((self.cycle + READ_LATENCY, self.cell_data[cell]))
        del self.cell_owner[cell]
        self.free_cells.append(cell)
        self.reads += 1

    # Checks of one cycle
    def sample(self):
        dut = self.dut
        cycle = self.cycle

        # Enable rows in use from this cycle
        while self.enable_writes and self.enable_writes[0][0] <= cycle:
            _, module, bank, enable = self.enable_writes.popleft()
            self.enable[(module, bank)] = enable

        # Decisions of this cycle, replayed in the model
        self.model.start_cycle(cycle)
        for output in range(self.n_outputs):
            decide = value(dut.g_output[output].u_dwrr.i_issue_ready)
            pending = len(self.model.issued[output])
            if self.model.free_slots[output] > 0 and pending < ISSUE_FIFO_DEPTH:
                assert decide, f"output {output} did not decide in cycle {cycle} with a free slot and FIFO room"
            if decide:
                issue = self.model.decide(output, cycle, self.usage)
                if issue is not None:
                    self.decisions[output].append(issue)
                    self.outstanding_slots[output] += 1
                    assert self.outstanding_slots[output] <= self.output_slots

        # No read in the cycle after a maintenance slot is taken
        if cycle in self.maint_blocks:
            self.maint_blocks.discard(cycle)
            assert not self.read_valid, f"header cell 0 read presented in cycle {cycle} after a maintenance slot"

        # Launch or maintenance slot at the ahead port, one cycle after the read is taken
        ahead = unpack(AHEAD_FIELDS, value(dut.o_ahead))
        taken = self.ahead_checks.pop(cycle, None)
        if taken is not None:
            self.launch(ahead, *taken)
        elif cycle in self.maint_aheads:
            word = self.maint_aheads.pop(cycle)
            assert ahead["valid"] and ahead["module_id"] == OPERATOR_MODULE and not ahead["bypass"], (
                f"maintenance ahead in cycle {cycle}: {ahead}"
            )
            self.maint_checks[cycle + 2] = (word, self.hc_slot)
            self.hc_slot = (self.hc_slot + 1) % 128
        else:
            assert not ahead["valid"], f"ahead valid in cycle {cycle} without a launch: {ahead}"
        if self.read_taken:
            self.take_launch()

        # Sideband, metadata and window two cycles later
        self.check_side()

        self.model.end_cycle(
            credit_returns=self.cycle_this["returns"],
            give_backs=self.cycle_this["give_backs"],
            corrections=self.cycle_this["corrections"],
            slot_frees=self.cycle_this["frees"],
            drop_mode=self.drop_mode,
        )

    def take_launch(self):
        """Match a taken read with the model's next issue of its output; drop mode counts from this cycle."""
        cycle = self.cycle
        cell = value(self.dut.o_read_cell)
        packet = self.cell_packet.pop(cell)
        issued = self.model.issued[packet.output]
        assert issued, f"cycle {cycle}: launch of packet {packet.serial} that its output did not issue"
        issue = issued.popleft()
        assert issue.packet is packet, (
            f"cycle {cycle}: output {packet.output} launched packet {packet.serial} of module {packet.module},"
            f" the model issued packet {issue.packet.serial} of module {issue.packet.module} next"
        )
        self.ahead_checks[cycle + 1] = (packet, issue, self.drop_mode[packet.module])

    def launch(self, ahead: dict, packet: Packet, issue, drop: bool):
        """Check the ahead record of a launch in its cycle K, then expect its window and landing."""
        cycle = self.cycle
        assert cycle >= issue.cycle + 2, f"packet {packet.serial} issued in {issue.cycle} launched in {cycle}"
        passed = not self.enable.get((packet.module, packet.bank), 0)
        expected = {"bypass": int(drop or passed), "valid": 1, "module_id": packet.module, "bank": packet.bank}
        assert ahead == expected, f"cycle {cycle}: ahead {ahead}, expected {expected}"
        record = Launch(packet=packet, issue=issue, cycle=cycle, drop=drop, passed=passed, hc_slot=self.hc_slot)
        self.hc_slot = (self.hc_slot + 1) % 128
        self.launches.append(record)
        self.launch_checks[cycle + 2] = record

        # Landing, with its correction and credit give-back
        dropped = drop or self.rng.random() < self.egress_drop_rate
        correction = 0 if dropped else self.correction_for(packet)
        credit = dropped and issue.credit_spent
        landing = cycle + LANDING_LATENCY
        assert landing not in self.landings, "two landings in one cycle"
        self.landings[landing] = (packet.output, packet.module, correction, credit)
        self.schedule_free(packet, landing)

    def schedule_free(self, packet: Packet, landing: int):
        if self.hold_slots[packet.output]:
            self.held[packet.output].append((packet, landing))
            return
        jitter = self.rng.randint(0, self.join_jitter) if self.join_jitter else 0
        cycle = max(landing + 1 + self.join_delay + jitter, self.last_free[packet.output] + 1, self.cycle + 1)
        self.last_free[packet.output] = cycle
        self.frees.setdefault(cycle, []).append(packet.output)
        for cell in packet.cells()[1:]:
            self.cell_owner.pop(cell, None)
            self.free_cells.append(cell)

    def release_slots(self, output: int):
        """Let a held output's join run again."""
        self.hold_slots[output] = False
        while self.held[output]:
            packet, landing = self.held[output].popleft()
            self.schedule_free(packet, landing)

    def check_side(self):
        dut = self.dut
        cycle = self.cycle
        side = unpack(SIDE_FIELDS, value(dut.o_side))
        meta = unpack(META_FIELDS, value(dut.o_meta))
        record = self.launch_checks.pop(cycle, None)
        maint = self.maint_checks.pop(cycle, None)
        if record is None:
            assert not side["valid"], f"sideband valid in cycle {cycle} without a launch"
            assert value(dut.o_window_len) == 0, f"window length in cycle {cycle} without a launch"
            if maint is None:
                assert side["maint"] == 0, f"maintenance in the sideband in cycle {cycle} without a slot"
            else:
                word, slot = maint
                assert side["maint"] == word, f"cycle {cycle}: maintenance slot {side['maint']:#x}, offered {word:#x}"
                assert side["slot"] == slot, f"cycle {cycle}: maintenance slot in header cache slot {side['slot']}"
                assert meta == unpack(META_FIELDS, 0), f"cycle {cycle}: metadata with a maintenance slot"
            return
        assert maint is None, "a launch and a maintenance slot in one sideband"
        packet, issue = record.packet, record.issue
        window_length = packet.window_length
        expected = {
            "bypass": int(record.passed and not record.drop),
            "out_port": packet.output,
            "landing_slot": issue.slot,
            "enq_header_len": len(packet.header),
            "header_cell1": packet.header_cell1,
            "credit_spent": int(issue.credit_spent),
            "valid": 1,
            "module_id": packet.module,
            "bank": packet.bank,
            "slot": record.hc_slot,
            "payload_head": packet.payload_head,
            "payload_cells": len(packet.payload_cells),
            "header_cells": 2 if len(packet.header) > CELL_BYTES else 1,
            "length": packet.length,
            "in_port": 0,
            "drop": int(record.drop),
            "reason": DROP_MODULE_RELOAD if record.drop else DROP_NONE,
            "extracted": 0,
            "written": 0,
            "maint": 0,
        }
        differences = {name: (side[name], want) for name, want in expected.items() if side[name] != want}
        assert not differences, f"cycle {cycle} packet {packet.serial}: sideband (got, expected) {differences}"
        delay = (issue.cycle - packet.enq_cycle) & CYCLE_MASK
        expected_meta = {"bridged": packet.bridged, "delay": delay, "usage": issue.usage}
        assert meta == expected_meta, f"cycle {cycle} packet {packet.serial}: metadata {meta}, expected {expected_meta}"
        assert value(dut.o_window_len) == window_length, f"packet {packet.serial}: window length"
        window = value(dut.o_window).to_bytes(WINDOW_BYTES, "little")
        want = packet.header[:window_length].ljust(WINDOW_BYTES, b"\0")
        if window != want:
            first = next(index for index in range(WINDOW_BYTES) if window[index] != want[index])
            raise AssertionError(f"packet {packet.serial}: window differs at byte {first} of {window_length}")

    # Waiting
    def busy(self) -> bool:
        return bool(
            self.enq_queue
            or self.credit_queue
            or self.maint_queue
            or self.maint_offer is not None
            or self.maint_aheads
            or self.maint_checks
            or self.model.backlog()
            or any(self.model.issued)
            or self.returns
            or self.ahead_checks
            or self.launch_checks
            or self.landings
            or self.frees
            or self.cfg_writes
        )

    async def wait_idle(self, timeout: int = 50000, quiet: int = 10):
        """Wait until every enqueued packet has launched and landed and its slot is free."""
        start = self.cycle
        calm = 0
        while calm < quiet:
            await FallingEdge(self.dut.i_clk)
            calm = 0 if self.busy() else calm + 1
            if self.cycle - start > timeout:
                raise AssertionError(
                    f"no progress after {timeout} cycles: {self.model.backlog()} packets queued,"
                    f" {sum(len(issued) for issued in self.model.issued)} issued and not launched,"
                    f" {len(self.enq_queue)} not enqueued, free landing slots {self.model.free_slots},"
                    f" {len(self.held[0])} slots of output 0 held"
                )

    async def wait_cycles(self, cycles: int):
        await ClockCycles(self.dut.i_clk, cycles)

    async def wait_enqueued(self):
        while self.enq_queue or self.credit_queue or self.cfg_writes:
            await self.wait_cycles(1)
        await self.wait_cycles(3)

    def audit(self):
        """Every launched packet read its header cell 0 once, and every slot came back."""
        assert not self.cell_packet, f"{len(self.cell_packet)} packets never launched"
        header_cells = [cell for cell in self.cell_owner]
        assert not header_cells, f"{len(header_cells)} header cells still held"
        assert len(self.free_cells) == N_CELLS, f"cell audit: {len(self.free_cells)} of 8,192 cells free"
        assert self.outstanding_slots == [0] * self.n_outputs, f"landing slots held: {self.outstanding_slots}"
        assert self.model.free_slots == [self.output_slots] * self.n_outputs
        self.log.info(
            "audit: %d launches, %d reads, %d read stalls, %d maintenance slots",
            len(self.launches),
            self.reads,
            self.read_stalls,
            len(self.maint_taken),
        )
