"""Packet buffer tests against the cycle model and a byte scoreboard."""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from dv.buffer.buffer_model import BufferModel, Inputs, ModelMismatch, Outputs
from dv.buffer.buffer_types import (
    ADMIT_FULL,
    ADMIT_OK,
    ADMIT_QUOTA,
    BANK_ROWS,
    CELL_BYTES,
    CFG,
    DESC,
    ENQ,
    LONG_RESERVE_CELLS,
    N_CELLS,
    N_MODULES,
    N_READ_PORTS,
    READ_PORT_JOIN,
    READ_PORT_LAUNCH,
    PUSH_MAX_BYTES,
    RES_BUFFER_QUOTA,
    RES_VLAN_MAP,
    SIDE,
    WINDOW_BYTES,
    WORD_BYTES,
    cell_bank,
    quota_row,
)

CELL_ID_W = 13
MODULE_W = 6
CELL_COUNT_W = 14
from dv.common.tb import parameter, reset, start_clock

IDLE_INPUTS = {
    "i_admit_valid": 0,
    "i_payload_valid": 0,
    "i_end_valid": 0,
    "i_header_valid": 0,
    "i_read_valid": 0,
    "i_cfg": 0,
}


def little(data: bytes) -> int:
    return int.from_bytes(data, "little")


def cell_image(data: bytes, index: int) -> int:
    return little(data[index * CELL_BYTES : (index + 1) * CELL_BYTES])


def pack_ports(values, width):
    word = 0
    for port, value in enumerate(values):
        word |= value << (port * width)
    return word


def unpack_fields(word, count, width):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


@dataclass
class Packet:
    pid: int
    module: int
    port: int
    frame: bytes
    push: int
    out_port: int
    bank: int = 0
    bridged: int = 0
    keep: bool = True
    release: bool = False
    result: int | None = None
    header: bytes = b""
    payload_head: int = 0
    payload_cells: int = 0
    chain_banks: list = field(default_factory=list)
    chain_cells: list = field(default_factory=list)
    header_cells: list = field(default_factory=list)
    plans: list = field(default_factory=lambda: [deque(), deque()])
    no_release_reads: int = 0
    cut_words: int | None = None

    @property
    def length(self):
        return len(self.frame)

    @property
    def long(self):
        return self.length > WINDOW_BYTES

    @property
    def payload(self):
        return self.frame[WINDOW_BYTES:]

    @property
    def admit_cells(self):
        if self.long:
            return LONG_RESERVE_CELLS
        return -(-(self.length + PUSH_MAX_BYTES) // CELL_BYTES)

    @property
    def reserved_header_cells(self):
        return 2 if self.long else self.admit_cells

    def words(self):
        payload = self.payload
        return [payload[offset : offset + WORD_BYTES] for offset in range(0, len(payload), WORD_BYTES)]

    def expected_payload_cells(self):
        if self.cut_words is not None:
            return self.cut_words // 2
        return -(-len(self.payload) // CELL_BYTES)


@dataclass
class Knobs:
    word_gap: float = 0.0
    end_delay: tuple = (1, 4)
    header_delay: tuple = (2, 12)
    drop_at_end: float = 0.0
    release_after_launch: float = 0.0
    egress_stall: float = 0.0
    read_without_release: float = 0.0
    read_retarget: float = 0.0
    read_ports: tuple = (READ_PORT_LAUNCH, READ_PORT_JOIN)


class BufferBench:
    def __init__(self, dut, seed, knobs=None):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.n_ports = parameter("N_PORTS", 1)
        self.knobs = knobs or Knobs()
        self.driven = {}
        self.started = False

    # Reset and init sweep
    async def start(self):
        if self.started:
            await FallingEdge(self.dut.i_clk)
        else:
            start_clock(self.dut.i_clk)
            self.started = True
        for name, value in IDLE_INPUTS.items():
            self.drive(name, value, force=True)
        self.drive("i_rst_n", 0, force=True)
        await reset(self.dut.i_clk, self.dut.i_rst_n)
        self.driven["i_rst_n"] = 1
        sweep_cycles = 0
        while True:
            await RisingEdge(self.dut.i_clk)
            await ReadOnly()
            if int(self.dut.o_init_done.value):
                break
            sweep_cycles += 1
            assert sweep_cycles < 4 * BANK_ROWS, "o_init_done never rose"
        assert sweep_cycles >= BANK_ROWS, f"o_init_done after {sweep_cycles} cycles, before the sweep ends"
        self.log.info("init done %d cycles after reset", sweep_cycles)
        self.reset_state()

    def reset_state(self):
        self.model = BufferModel(self.n_ports)
        self.cycle = 0
        self.next_pid = 0
        self.port_queues = [deque() for _ in range(self.n_ports)]
        self.streaming = [None] * self.n_ports
        self.admitting = None
        self.admitting_last = None
        self.word_queues = [deque() for _ in range(self.n_ports)]
        self.end_queues = [deque() for _ in range(self.n_ports)]
        self.end_waiting = None
        self.end_waiting_now = None
        self.header_queue = []
        self.header_sent = deque([None, None])
        self.egress = []
        self.read_current = [None] * N_READ_PORTS
        self.reads_in_flight = deque([None, None])
        self.grants = []
        self.enq_seen = []
        self.egress_enabled = True
        self.held_ids = {}
        self.pending_cfg = deque()
        self.done = []
        self.dropped = {ADMIT_QUOTA: 0, ADMIT_FULL: 0}
        self.bytes_checked = 0
        self.cells_read = 0
        self.three_write_cycles = 0

    def drive(self, name, value, force=False):
        if force or self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    # Packet construction
    def packet(self, length, module=None, port=None, push=None, keep=None, release=None, header_len=None):
        rng = self.rng
        module = rng.randrange(N_MODULES) if module is None else module
        port = rng.randrange(self.n_ports) if port is None else port
        if push is None:
            push = rng.choice([0, 0, 0, rng.randrange(PUSH_MAX_BYTES + 1), PUSH_MAX_BYTES])
        frame = rng.randbytes(length)
        packet = Packet(self.next_pid, module, port, frame, push, rng.randrange(4))
        packet.bank = rng.randrange(2)
        packet.bridged = rng.choice([0, 0xFFFFFFFF, rng.getrandbits(32)])
        self.next_pid += 1
        packet.keep = rng.random() >= self.knobs.drop_at_end if keep is None else keep
        if release is None:
            release = rng.random() < self.knobs.release_after_launch
        packet.release = release
        window = min(length, WINDOW_BYTES)
        if header_len is None:
            pop = rng.choice([0, 0, rng.randrange(min(window, 48))])
            header_len = max(1, window - pop + push)
        packet.header = rng.randbytes(header_len)
        assert header_len <= CELL_BYTES * packet.reserved_header_cells
        return packet

    def add(self, packet):
        self.port_queues[packet.port].append(packet)
        return packet

    # Ingress agent: admission, payload words and end requests
    def ingress_inputs(self, inputs):
        rng = self.rng
        if self.admitting is None:
            ready = [port for port in range(self.n_ports) if self.port_queues[port] and self.streaming[port] is None]
            if ready:
                port = rng.choice(ready)
                packet = self.port_queues[port].popleft()
                inputs.admit = (packet.module, packet.admit_cells, packet.port)
                self.admitting = packet
                if packet.long:
                    self.streaming[port] = packet
        busy_ports = [port for port in range(self.n_ports) if self.word_queues[port]]
        if busy_ports and rng.random() >= self.knobs.word_gap:
            port = rng.choice(busy_ports)
            packet, data, last, closes = self.word_queues[port].popleft()
            inputs.word = (port, last)
            self.drive("i_payload_port", port)
            self.drive("i_payload_data", little(data))
            self.drive("i_payload_bytes", len(data))
            self.drive("i_payload_last", int(last))
            if closes:
                self.schedule_end(packet)
        ends = [port for port in range(self.n_ports) if self.end_queues[port] and self.end_queues[port][0][0] <= self.cycle]
        if ends:
            port = rng.choice(ends)
            _, packet = self.end_queues[port].popleft()
            if packet.cut_words is not None:
                self.streaming[port] = None
            inputs.end = (port, packet.module, int(packet.keep))
            self.drive("i_end_port", port)
            self.drive("i_end_module", packet.module)
            self.drive("i_end_keep", int(packet.keep))
            self.end_waiting = packet

    def admitted(self, packet, answer):
        packet.result = answer
        if answer != ADMIT_OK:
            self.dropped[answer] += 1
            if packet.long:
                self.streaming[packet.port] = None
            self.done.append(packet)
            return
        if packet.long:
            words = packet.words()
            if packet.cut_words is not None:
                words = words[: packet.cut_words]
                if not words:
                    self.schedule_end(packet)
            for index, data in enumerate(words):
                closes = index == len(words) - 1
                self.word_queues[packet.port].append((packet, data, closes and packet.cut_words is None, closes))
        else:
            self.schedule_header(packet)

    def schedule_end(self, packet):
        # A cut packet holds its port until its end request, as ingress does
        delay = self.rng.randint(*self.knobs.end_delay)
        self.end_queues[packet.port].append((self.cycle + delay, packet))
        if packet.cut_words is None:
            self.streaming[packet.port] = None

    def schedule_header(self, packet):
        delay = self.rng.randint(*self.knobs.header_delay)
        self.header_queue.append((self.cycle + delay, packet.pid, packet))
        self.header_queue.sort(key=lambda entry: (entry[0], entry[1]))

    # Deparser agent
    def header_inputs(self, inputs):
        if not self.header_queue or self.header_queue[0][0] > self.cycle:
            return None
        _, _, packet = self.header_queue.pop(0)
        desc = DESC.pack(
            payload_head=packet.payload_head,
            payload_cells=packet.payload_cells,
            header_cells=packet.reserved_header_cells,
            length=packet.length,
            in_port=packet.port,
        )
        side = SIDE.pack(valid=1, module_id=packet.module, bank=packet.bank, desc=desc)
        self.drive("i_header_release", int(packet.release))
        self.drive("i_header_data", little(packet.header))
        self.drive("i_header_len", len(packet.header))
        self.drive("i_header_bridged", packet.bridged)
        self.drive("i_header_side", side)
        self.drive("i_header_port", packet.out_port)
        inputs.header = {
            "release": packet.release,
            "len": len(packet.header),
            "module": packet.module,
            "port": packet.out_port,
            "bank": packet.bank,
            "bridged": packet.bridged,
            "header_cells": packet.reserved_header_cells,
            "payload_head": packet.payload_head,
            "payload_cells": packet.payload_cells,
            "length": packet.length,
            "chain_banks": packet.chain_banks,
        }
        return packet

    # Egress agents: the launch reads header cell 0 on port 0, the join reads
    # header cell 1 and the payload chain on port 1 once the launch read is taken
    def read_candidates(self, port):
        candidates = []
        for packet in self.egress[:8]:
            if port == READ_PORT_JOIN and packet.plans[READ_PORT_LAUNCH]:
                continue
            plan = packet.plans[port]
            if plan and plan[0][2] is not None and not plan[0][3]:
                candidates.append(packet)
        return candidates

    def egress_inputs(self, inputs):
        rng = self.rng
        for port in range(N_READ_PORTS):
            if self.read_current[port] is None or rng.random() < self.knobs.read_retarget:
                self.read_current[port] = None
                if port not in self.knobs.read_ports:
                    continue
                if not self.egress_enabled or rng.random() < self.knobs.egress_stall:
                    continue
                candidates = self.read_candidates(port)
                if not candidates:
                    continue
                packet = rng.choice(candidates)
                kind, index, cell, _ = packet.plans[port][0]
                release = 1
                if port == READ_PORT_JOIN and rng.random() < self.knobs.read_without_release and packet.no_release_reads < 2:
                    release = 0
                self.read_current[port] = (packet, kind, index, cell, release)
            packet, kind, index, cell, release = self.read_current[port]
            inputs.reads[port] = (cell, release, packet.module)
        present = [read if read is not None else (0, 0, 0) for read in inputs.reads]
        self.drive("i_read_valid", pack_ports([int(read is not None) for read in inputs.reads], 1))
        self.drive("i_read_cell", pack_ports([read[0] for read in present], CELL_ID_W))
        self.drive("i_read_release", pack_ports([read[1] for read in present], 1))
        self.drive("i_read_module", pack_ports([read[2] for read in present], MODULE_W))

    def read_taken(self, port):
        packet, kind, index, cell, release = self.read_current[port]
        self.read_current[port] = None
        packet.plans[port][0] = (kind, index, cell, True)
        if release:
            self.held_ids.pop(cell, None)
        else:
            packet.no_release_reads += 1
        self.grants.append(port)
        self.reads_in_flight[0] = (port, packet, kind, index, cell, release)

    def read_returned(self, returning, data, next_cell):
        port, packet, kind, index, cell, release = returning
        plan = packet.plans[port]
        if kind == "header":
            expected = cell_image(packet.header, index)
        else:
            expected = cell_image(packet.payload, index)
        if data != expected:
            raise ModelMismatch(
                f"cycle {self.cycle}: packet {packet.pid} {kind} cell {index} ({cell:#06x}) read back wrong data on port {port}"
            )
        self.bytes_checked += CELL_BYTES
        self.cells_read += 1
        if kind == "payload" and index + 1 < packet.payload_cells and release:
            self.learn(next_cell, packet, f"payload cell {index + 1}", packet.chain_banks[index + 1])
            packet.chain_cells.append(next_cell)
            plan.popleft()
            plan.appendleft(("payload", index + 1, next_cell, False))
            return
        if not release:
            plan[0] = (kind, index, cell, False)
            return
        plan.popleft()
        if not any(packet.plans):
            self.egress.remove(packet)
            self.done.append(packet)

    def learn(self, cell, packet, what, bank):
        if cell_bank(cell) != bank:
            raise ModelMismatch(f"cycle {self.cycle}: packet {packet.pid} {what} in bank {cell_bank(cell)}, model expects {bank}")
        owner = self.held_ids.get(cell)
        if owner is not None:
            raise ModelMismatch(f"cycle {self.cycle}: cell {cell:#06x} given to packet {packet.pid} is held by packet {owner}")
        self.held_ids[cell] = packet.pid

    def forget_chain(self, packet):
        for cell in packet.chain_cells:
            self.held_ids.pop(cell, None)

    # One clock cycle
    async def step(self):
        await FallingEdge(self.dut.i_clk)
        inputs = Inputs()
        self.drive("i_admit_valid", 0)
        self.drive("i_payload_valid", 0)
        self.drive("i_end_valid", 0)
        self.drive("i_header_valid", 0)
        self.drive("i_cfg", 0)

        self.ingress_inputs(inputs)
        if inputs.admit is not None:
            module, cells, port = inputs.admit
            self.drive("i_admit_valid", 1)
            self.drive("i_admit_module", module)
            self.drive("i_admit_cells", cells)
            self.drive("i_admit_port", port)
        if inputs.word is not None:
            self.drive("i_payload_valid", 1)
        if inputs.end is not None:
            self.drive("i_end_valid", 1)
        header_packet = self.header_inputs(inputs)
        if header_packet is not None:
            self.drive("i_header_valid", 1)
        self.egress_inputs(inputs)
        if self.pending_cfg:
            res, module, index, data, egress = self.pending_cfg.popleft()
            inputs.cfg = (res, module, index, data, egress)
            self.drive("i_cfg", CFG.pack(egress=egress, valid=1, res=res, module_id=module, index=index, data=data))

        await ReadOnly()
        dut = self.dut
        outputs = Outputs(
            admit_result=int(dut.o_admit_result.value),
            read_ready=unpack_fields(int(dut.o_read_ready.value), N_READ_PORTS, 1),
            enq_valid=int(dut.o_enq_valid.value),
            read_data_valid=unpack_fields(int(dut.o_read_data_valid.value), N_READ_PORTS, 1),
            free_cells=int(dut.o_free_cells.value),
            reserved_cells=int(dut.o_reserved_cells.value),
            held_cells=int(dut.o_held_cells.value),
            module_usage=unpack_fields(int(dut.o_module_usage.value), N_MODULES, CELL_COUNT_W),
        )
        if self.end_waiting_now is not None:
            outputs.end_head = int(dut.o_end_payload_head.value)
            outputs.end_cells = int(dut.o_end_payload_cells.value)
        if outputs.enq_valid:
            outputs.enq = ENQ.unpack(int(dut.o_enq.value))
        returning = self.reads_in_flight[-1]
        read_data = int(dut.o_read_data.value) if returning is not None and any(outputs.read_data_valid) else None
        read_next = int(dut.o_read_next.value) if read_data is not None else None

        result = self.model.step(inputs, outputs)

        # Update the agents from this cycle's answers
        if result.writes == 3:
            self.three_write_cycles += 1
        if result.admit_result is not None:
            self.admitted(self.admitting_last, result.admit_result)
        if self.end_waiting_now is not None:
            packet = self.end_waiting_now
            if outputs.end_cells != packet.expected_payload_cells():
                raise ModelMismatch(
                    f"cycle {self.cycle}: packet {packet.pid} ended with {outputs.end_cells} payload cells, "
                    f"{packet.expected_payload_cells()} expected"
                )
            packet.payload_head = outputs.end_head
            packet.payload_cells = outputs.end_cells
            packet.chain_banks = result.end_chain
            if result.end_chain:
                self.learn(outputs.end_head, packet, "payload head", result.end_chain[0])
                packet.chain_cells = [outputs.end_head]
            if packet.keep:
                self.schedule_header(packet)
            else:
                self.forget_chain(packet)
                self.done.append(packet)
        enq_packet = self.header_sent[-1]
        if outputs.enq_valid:
            enq = outputs.enq
            packet = enq_packet
            cells = [enq["header_cell0"]] + ([enq["header_cell1"]] if len(packet.header) > CELL_BYTES else [])
            for index, cell in enumerate(cells):
                self.learn(cell, packet, f"header cell {index}", result.header_banks[index])
            packet.header_cells = cells
            join = [("header", index, cell, False) for index, cell in enumerate(cells)][1:]
            if packet.payload_cells:
                join.append(("payload", 0, packet.payload_head, False))
            packet.plans = [deque([("header", 0, cells[0], False)]), deque(join)]
            self.egress.append(packet)
            self.enq_seen.append((enq["bank"], enq["bridged"]))
        if returning is not None:
            self.read_returned(returning, read_data, read_next)
        if result.read_port is not None:
            self.reads_in_flight.rotate(1)
            self.read_taken(result.read_port)
        else:
            self.reads_in_flight.rotate(1)
            self.reads_in_flight[0] = None

        # Headers released after launch free their chain
        if header_packet is not None and header_packet.release:
            self.forget_chain(header_packet)
            self.done.append(header_packet)
            header_packet = None
        self.header_sent.rotate(1)
        self.header_sent[0] = header_packet
        self.admitting_last = self.admitting
        self.admitting = None
        self.end_waiting_now = self.end_waiting
        self.end_waiting = None
        self.cycle += 1

    async def run(self, cycles=None, until=None, limit=200000):
        start = self.cycle
        while True:
            if cycles is not None and self.cycle - start >= cycles:
                return
            if until is not None and until():
                return
            if self.cycle - start > limit:
                raise AssertionError(f"no progress after {limit} cycles")
            await self.step()

    def busy(self):
        return (
            any(self.port_queues)
            or any(self.word_queues)
            or any(self.end_queues)
            or any(packet is not None for packet in self.streaming)
            or self.admitting is not None
            or self.admitting_last is not None
            or self.end_waiting_now is not None
            or self.header_queue
            or any(packet is not None for packet in self.header_sent)
            or self.egress
            or any(read is not None for read in self.reads_in_flight)
            or self.pending_cfg
        )

    async def drain(self):
        self.egress_enabled = True
        await self.run(until=lambda: not self.busy() and self.model.idle(), limit=100000)
        await self.run(cycles=4)

    async def audit(self):
        """Drain, then every cell is free again."""
        await self.drain()
        free = int(self.dut.o_free_cells.value)
        reserved = int(self.dut.o_reserved_cells.value)
        held = int(self.dut.o_held_cells.value)
        self.log.info("audit: free %d, reserved %d, held %d", free, reserved, held)
        assert (free, reserved, held) == (N_CELLS, 0, 0), f"cells lost: free {free} reserved {reserved} held {held}"
        assert self.held_ids == {}, f"{len(self.held_ids)} cells still owned by packets"
        self.report()

    def report(self):
        model = self.model
        self.log.info(
            "%d cycles, %d packets done, %d cells read, %d bytes checked, answers ok/quota/full %s, "
            "writes per cycle %s, %d blocked reads (%d by a full release queue)",
            self.cycle,
            len(self.done),
            self.cells_read,
            self.bytes_checked,
            model.answers,
            model.writes_per_cycle,
            model.blocked_reads,
            model.queue_full_reads,
        )

    def configure_quota(self, module, cells, alpha_shift, egress=0):
        self.pending_cfg.append((RES_BUFFER_QUOTA, module, 0, quota_row(cells, alpha_shift), egress))



def random_length(rng, long_share=0.5):
    if rng.random() < long_share:
        return rng.choice([257, 300, 384, 385, 512, 513, 1000, 1500, rng.randrange(257, 2200), rng.randrange(257, 9213)])
    return rng.choice([60, 64, 128, 129, 192, 193, 200, 255, 256, rng.randrange(60, 257)])


async def begin(dut, seed, knobs=None):
    bench = BufferBench(dut, seed, knobs)
    await bench.start()
    return bench


@cocotb.test()
async def init_and_first_access(dut):
    """The sweep, the counts after reset and an access in the first cycle after init."""
    bench = await begin(dut, 1)
    assert int(dut.o_free_cells.value) == N_CELLS
    assert int(dut.o_reserved_cells.value) == 0
    assert int(dut.o_held_cells.value) == 0
    first = bench.add(bench.packet(64, module=3, port=0, push=0))
    await bench.run(cycles=1)
    dut._log.info("admission in the first cycle after init")
    await bench.run(cycles=1)
    assert first.result == ADMIT_OK
    await bench.audit()
    assert bench.cells_read == 1


@cocotb.test()
async def two_cell_header_then_short(dut):
    """A 256-byte frame pushing 64 bytes, then a 64-byte frame in the next cycle."""
    bench = await begin(dut, 2, Knobs(header_delay=(3, 3)))
    bench.egress_enabled = False
    frame_a = bench.add(bench.packet(256, module=1, port=0, push=PUSH_MAX_BYTES, header_len=320))
    frame_b = bench.add(bench.packet(64, module=2, port=0, push=0, header_len=64))
    assert frame_a.admit_cells == 2 and frame_b.admit_cells == 1
    await bench.run(until=lambda: len(bench.egress) == 2, limit=50)
    assert len(frame_a.header_cells) == 2 and len(frame_b.header_cells) == 1
    banks = [cell_bank(cell) for cell in frame_a.header_cells + frame_b.header_cells]
    dut._log.info("header cells in banks %s", banks)
    assert banks[0] != banks[1], "the two cells of one header share a bank"

    # Back-to-back one- and two-cell headers, with payload cells in the same cycles
    dut._log.info("back-to-back headers with payload writes")
    bench.knobs = Knobs(header_delay=(1, 1), end_delay=(1, 1))
    for index in range(60):
        length = 320 if index % 3 == 0 else bench.rng.choice([193, 240, 256, 64])
        bench.add(bench.packet(length, push=PUSH_MAX_BYTES, port=index % bench.n_ports))
        bench.add(bench.packet(2000, port=index % bench.n_ports))
    bench.egress_enabled = True
    await bench.audit()
    dut._log.info("%d cycles with three writes", bench.three_write_cycles)
    assert bench.three_write_cycles > 0, "no cycle wrote two header cells and a payload cell"


@cocotb.test()
async def random_traffic(dut):
    """Mixed traffic with drops, releases after launch and egress stalls, every byte checked."""
    knobs = Knobs(
        word_gap=0.1,
        drop_at_end=0.1,
        release_after_launch=0.1,
        egress_stall=0.2,
        read_without_release=0.05,
        read_retarget=0.05,
    )
    bench = await begin(dut, 3, knobs)
    for _ in range(400):
        bench.add(bench.packet(random_length(bench.rng)))
    await bench.audit()
    assert bench.model.blocked_reads > 0
    assert len(bench.done) == 400


@cocotb.test()
async def admission_at_the_limit(dut):
    """Dynamic threshold, static quota and buffer full, each answer from the model."""
    bench = await begin(dut, 4, Knobs(header_delay=(1, 3)))
    bench.egress_enabled = False

    def ingress_idle():
        return not any(bench.port_queues) and not bench.header_queue and bench.admitting_last is None

    dut._log.info("module 0 fills to its dynamic threshold with alpha 1")
    bench.configure_quota(0, N_CELLS, 4)
    bench.configure_quota(1, 100, 7)
    await bench.run(cycles=4)
    for _ in range(2100):
        bench.add(bench.packet(200, module=0, push=PUSH_MAX_BYTES, header_len=264))
    await bench.run(until=ingress_idle, limit=20000)
    await bench.run(cycles=8)
    threshold_drops = bench.dropped[ADMIT_QUOTA]
    dut._log.info("module 0 holds %d cells, %d quota answers", bench.model.usage[0], threshold_drops)
    assert threshold_drops > 0, "the dynamic threshold never refused module 0"

    dut._log.info("module 1 meets its static quota of 100 cells")
    for _ in range(60):
        bench.add(bench.packet(200, module=1, push=PUSH_MAX_BYTES, header_len=264))
    await bench.run(until=ingress_idle, limit=5000)
    await bench.run(cycles=8)
    assert bench.model.usage[1] == 100, bench.model.usage[1]
    assert bench.dropped[ADMIT_QUOTA] == threshold_drops + 10

    dut._log.info("skew the banks by reading out module 0's packets clear of bank 0")
    kept = [packet for packet in bench.egress if any(cell_bank(cell) == 0 for cell in packet.header_cells)]
    kept += [packet for packet in bench.egress if packet.module == 1 and packet not in kept]
    bench.egress = [packet for packet in bench.egress if packet not in kept]
    bench.egress_enabled = True
    await bench.run(until=lambda: not bench.egress and bench.model.idle(), limit=20000)
    bench.egress_enabled = False
    bench.egress = kept
    free = bench.model.free
    dut._log.info("free cells per bank %s", free)
    assert min(free) * 4 < sum(free) - 1000, "banks are not skewed"

    dut._log.info("reserve two cells at a time up to four times the smallest bank")
    bench.knobs = Knobs(header_delay=(2200, 2200), release_after_launch=1.0)
    pool = 4 * min(bench.model.free) - bench.model.reserved
    for index in range(pool // 2 + 4):
        bench.add(bench.packet(200, module=2 + index % 30, push=PUSH_MAX_BYTES, header_len=264))
    await bench.run(until=ingress_idle, limit=20000)
    await bench.run(until=lambda: bench.model.idle(), limit=100)
    dut._log.info("%d grants landed exactly on the pool", bench.model.full_boundary_hits)
    assert bench.model.full_boundary_hits > 0, "no grant took the last cell of the pool"
    assert bench.dropped[ADMIT_FULL] == 4

    dut._log.info("modules 2 to 31 fill the buffer up to their thresholds")
    bench.knobs = Knobs(header_delay=(1, 3))
    for index in range(3600):
        bench.add(bench.packet(200, module=2 + index % 30, push=PUSH_MAX_BYTES, header_len=264))
    await bench.run(until=ingress_idle, limit=20000)
    await bench.run(cycles=8)
    dut._log.info("free cells per bank %s, reserved %d", bench.model.free, bench.model.reserved)

    dut._log.info("module 32 asks for a long packet")
    full_before = bench.dropped[ADMIT_FULL]
    bench.add(bench.packet(3000, module=32))
    await bench.run(until=ingress_idle, limit=100)
    await bench.run(cycles=4)
    assert bench.dropped[ADMIT_FULL] == full_before + 1, "the buffer did not answer full"

    dut._log.info("trickle traffic while the banks are almost empty")
    # Each read port stalls on its own, so 0.85 per port keeps about the read rate of one port at 0.7
    bench.knobs = Knobs(header_delay=(1, 2), egress_stall=0.85)
    bench.egress_enabled = True
    for index in range(1200):
        length = bench.rng.choice([64, 64, 128, 200, 600])
        bench.add(bench.packet(length, module=32 if index % 2 else 2 + index % 30, push=0))
    await bench.run(until=lambda: not any(bench.port_queues), limit=40000)
    dut._log.info("answers ok/quota/full %s, lowest bank count %d", bench.model.answers, bench.model.lowest_bank)
    assert bench.model.lowest_bank <= 1, "no bank came close to empty"
    await bench.audit()


class LimitControl:
    """Stall egress until admission headroom runs out, then drain for a while."""

    def __init__(self, bench, drain_cycles=300):
        self.bench = bench
        self.drain_cycles = drain_cycles
        self.drain_until = None
        self.lowest = N_CELLS
        self.limits_reached = 0

    def headroom(self):
        model = self.bench.model
        return 4 * min(model.free) - model.reserved

    def __call__(self):
        bench = self.bench
        headroom = self.headroom()
        self.lowest = min(self.lowest, headroom)
        if self.drain_until is None and headroom < LONG_RESERVE_CELLS:
            self.limits_reached += 1
            self.drain_until = bench.cycle + self.drain_cycles
            bench.egress_enabled = True
        elif self.drain_until is not None and bench.cycle >= self.drain_until:
            self.drain_until = None
            bench.egress_enabled = False
        return not any(bench.port_queues)


@cocotb.test()
async def skewed_banks_at_the_limit(dut):
    """Random traffic at the limit with most held cells in two banks, every byte checked."""
    bench = await begin(dut, 5, Knobs(header_delay=(1, 2)))
    bench.egress_enabled = False
    dut._log.info("fill banks evenly with two-cell headers")
    for index in range(3400):
        bench.add(bench.packet(200, module=index % N_MODULES, push=PUSH_MAX_BYTES, header_len=264))
    await bench.run(until=lambda: not any(bench.port_queues) and not bench.header_queue, limit=20000)
    await bench.run(cycles=6)
    hold = [packet for packet in bench.egress if any(cell_bank(cell) < 2 for cell in packet.header_cells)]
    bench.egress = [packet for packet in bench.egress if packet not in hold]
    bench.egress_enabled = True
    await bench.run(until=lambda: not bench.egress, limit=20000)
    free = list(bench.model.free)
    dut._log.info("free cells per bank %s", free)
    assert free[0] + 500 < free[2], "banks are not skewed"

    dut._log.info("random traffic at the limit")
    bench.knobs = Knobs(
        word_gap=0.05,
        header_delay=(10, 40),
        drop_at_end=0.1,
        release_after_launch=0.1,
        egress_stall=0.2,
        read_retarget=0.05,
    )
    bench.egress_enabled = False
    for _ in range(2500):
        bench.add(bench.packet(random_length(bench.rng, 0.7)))
    control = LimitControl(bench)
    await bench.run(until=control, limit=200000)
    dut._log.info(
        "limit reached %d times, lowest headroom %d cells, answers %s",
        control.limits_reached,
        control.lowest,
        bench.model.answers,
    )
    assert control.limits_reached >= 2, "traffic never reached the buffer limit"
    assert bench.model.answers[ADMIT_FULL] + bench.model.answers[ADMIT_QUOTA] > 0
    bench.egress.extend(hold)
    await bench.audit()


@cocotb.test()
async def encapsulation_at_the_limit(dut):
    """Frames of 193 to 256 bytes pushing 64 bytes need two header cells at the limit."""
    bench = await begin(dut, 6, Knobs(header_delay=(1, 4)))
    for module in range(N_MODULES):
        bench.configure_quota(module, 240, 7)
    await bench.run(cycles=40)
    bench.egress_enabled = False

    def encapsulated(index):
        length = bench.rng.randrange(193, 257)
        return bench.packet(length, module=index % N_MODULES, push=PUSH_MAX_BYTES, header_len=length + PUSH_MAX_BYTES)

    dut._log.info("every module fills to its quota of 240 cells")
    for index in range(4200):
        bench.add(encapsulated(index))
    await bench.run(until=lambda: not any(bench.port_queues) and not bench.header_queue, limit=20000)
    await bench.run(cycles=8)
    usage = bench.model.usage
    dut._log.info("module usage from %d to %d cells, answers %s", min(usage), max(usage), bench.model.answers)
    assert min(usage) >= 239, "a module stayed below its quota"
    assert bench.model.answers[ADMIT_QUOTA] > 0, "no module reached its quota"

    dut._log.info("traffic at the limit with slow egress")
    bench.knobs = Knobs(header_delay=(1, 4), egress_stall=0.5)
    bench.egress_enabled = True
    for index in range(1500):
        bench.add(encapsulated(index))
    await bench.run(until=lambda: not any(bench.port_queues), limit=100000)
    dut._log.info("answers %s", bench.model.answers)
    await bench.audit()


@cocotb.test()
async def drops_after_launch(dut):
    """Long packets dropped at their end and released by the deparser, freed one cell per cycle."""
    knobs = Knobs(drop_at_end=0.4, release_after_launch=0.4, end_delay=(1, 2), header_delay=(1, 3))
    bench = await begin(dut, 7, knobs)
    for _ in range(150):
        bench.add(bench.packet(bench.rng.randrange(257, 9213)))
    await bench.audit()

    dut._log.info("egress reads a backlog at full rate while the walker frees dropped chains")
    bench.knobs = Knobs(release_after_launch=0.5, end_delay=(1, 2), header_delay=(1, 3))
    bench.egress_enabled = False
    for _ in range(60):
        bench.add(bench.packet(bench.rng.randrange(4000, 9213)))
    await bench.run(cycles=1500)
    bench.egress_enabled = True
    await bench.audit()
    assert bench.model.queue_full_reads > 0, "the walker never held back a read with release"


@cocotb.test()
async def cut_payload_chains(dut):
    """Payloads that stop without a last word, as cut and oversize frames send them, then more traffic on the port."""
    knobs = Knobs(word_gap=0.1, end_delay=(1, 3), header_delay=(1, 6), drop_at_end=0.1, egress_stall=0.2)
    bench = await begin(dut, 10, knobs)
    dut._log.info("cut after 0 to 5 payload words and at the oversize limit, each followed on its port")
    for port in range(bench.n_ports):
        for cut_words in (0, 1, 2, 3, 4, 5, 69):
            cut = bench.packet(9300 if cut_words == 69 else 1500, port=port, keep=False)
            cut.cut_words = cut_words
            bench.add(cut)
            bench.add(bench.packet(bench.rng.choice([300, 700, 2000]), port=port, keep=True))
    await bench.audit()

    dut._log.info("random traffic with cut payloads on every port")
    for _ in range(300):
        if bench.rng.random() < 0.3:
            packet = bench.packet(bench.rng.randrange(257, 9213), keep=False)
            packet.cut_words = bench.rng.randrange(len(packet.words()))
        else:
            packet = bench.packet(random_length(bench.rng))
        bench.add(packet)
    await bench.audit()
    cut = [packet for packet in bench.done if packet.cut_words is not None]
    dut._log.info("%d cut payloads freed", len(cut))
    assert len(cut) > 60


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """Reset with packets in flight, then a clean start."""
    bench = await begin(dut, 8, Knobs(egress_stall=0.6, drop_at_end=0.1, release_after_launch=0.1))
    bench.egress_enabled = False
    for _ in range(200):
        bench.add(bench.packet(random_length(bench.rng)))
    await bench.run(until=lambda: bench.model.held > 300, limit=20000)
    bench.egress_enabled = True
    await bench.run(cycles=20)
    held = int(dut.o_held_cells.value)
    dut._log.info("reset with %d cells held", held)
    assert held > 0
    await bench.start()
    assert int(dut.o_free_cells.value) == N_CELLS
    assert int(dut.o_held_cells.value) == 0
    bench.add(bench.packet(1500, module=4, port=0))
    await bench.run(cycles=1)
    await bench.run(cycles=1)
    assert bench.done == [] and bench.admitting_last is None
    for _ in range(100):
        bench.add(bench.packet(random_length(bench.rng)))
    await bench.audit()


@cocotb.test()
async def other_resources_ignored(dut):
    """Configuration writes to other resources or indices leave the quota alone."""
    bench = await begin(dut, 9)
    bench.pending_cfg.append((RES_VLAN_MAP, 5, 0, quota_row(0, 0), 0))
    bench.pending_cfg.append((RES_BUFFER_QUOTA, 5, 1, quota_row(0, 0), 0))
    bench.pending_cfg.append((RES_BUFFER_QUOTA, 40, 0, quota_row(0, 0), 0))
    bench.configure_quota(5, 0, 7, egress=1)
    await bench.run(cycles=6)
    packet = bench.add(bench.packet(64, module=5, push=0))
    await bench.run(cycles=3)
    assert packet.result == ADMIT_OK
    bench.configure_quota(5, 0, 7)
    await bench.run(cycles=4)
    refused = bench.add(bench.packet(64, module=5, push=0))
    await bench.run(cycles=3)
    assert refused.result == ADMIT_QUOTA
    await bench.audit()


@cocotb.test()
async def two_read_ports(dut):
    """Launch and join reads together: alternation, refusal on a writer's bank, data valid and release per port."""
    bench = await begin(dut, 11, Knobs(header_delay=(1, 3), end_delay=(1, 2)))
    bench.egress_enabled = False
    dut._log.info("store 40 long packets, then read them with no writer running")
    for _ in range(40):
        bench.add(bench.packet(1500, push=0))
    await bench.run(until=lambda: len(bench.egress) == 40 and bench.model.idle(), limit=20000)
    bench.egress_enabled = True
    await bench.run(until=lambda: not bench.egress, limit=20000)
    grants = bench.model.both_able_grants
    pairs = [(first, second) for first, second in zip(grants, grants[1:]) if second[0] == first[0] + 1]
    dut._log.info("%d cycles with both ports able, %d of them back to back", len(grants), len(pairs))
    assert len(pairs) > 20, "the two ports rarely asked together"
    for first, second in pairs:
        assert first[1] != second[1], f"cycles {first[0]} and {second[0]} both took port {first[1]}"
    await bench.audit()

    dut._log.info("random traffic with writers on every cycle, reads without release on the join port")
    bench.knobs = Knobs(
        header_delay=(1, 2),
        end_delay=(1, 2),
        drop_at_end=0.05,
        release_after_launch=0.05,
        egress_stall=0.1,
        read_without_release=0.1,
        read_retarget=0.05,
    )
    for _ in range(400):
        bench.add(bench.packet(random_length(bench.rng, 0.6)))
    await bench.audit()
    model = bench.model
    dut._log.info(
        "reads taken %s with release %s, refused on a writer's bank %s, lost to the other port %s, "
        "other port taken on a refusal %d",
        model.reads_taken,
        model.releases_taken,
        model.writer_refusals,
        model.arbitration_losses,
        model.other_port_taken_on_refusal,
    )
    for port in range(N_READ_PORTS):
        assert model.writer_refusals[port] > 0, f"no read on port {port} met a writer's bank"
        assert model.arbitration_losses[port] > 0, f"port {port} never waited for the other port"
        assert model.releases_taken[port] > 0, f"no read with release on port {port}"
    assert model.releases_taken[READ_PORT_JOIN] < model.reads_taken[READ_PORT_JOIN], "no join read without release"
    assert model.other_port_taken_on_refusal > 0, "no refused read let the other port through"


@cocotb.test()
async def module_usage_every_cycle(dut):
    """Each module's usage output against the model in every cycle, through grants, trims, releases and frees."""
    knobs = Knobs(word_gap=0.1, drop_at_end=0.2, release_after_launch=0.2, egress_stall=0.3)
    bench = await begin(dut, 12, knobs)
    peak = [0] * N_MODULES
    for index in range(400):
        bench.add(bench.packet(random_length(bench.rng), module=index % N_MODULES))
    while bench.busy() or not bench.model.idle():
        await bench.step()
        peak = [max(high, usage) for high, usage in zip(peak, bench.model.usage)]
    await bench.audit()
    dut._log.info("usage compared in %d of %d cycles, peaks from %d to %d", bench.model.usage_checks, bench.cycle, min(peak), max(peak))
    assert bench.model.usage_checks == bench.cycle, "a cycle went without a usage check"
    assert min(peak) > 0, "a module never held a cell"
    usage = unpack_fields(int(dut.o_module_usage.value), N_MODULES, CELL_COUNT_W)
    assert usage == [0] * N_MODULES, f"usage left after draining: {usage}"


@cocotb.test()
async def bridged_word_and_bank(dut):
    """The bridged word and the bank of each header reach the descriptor, also for back-to-back headers."""
    bench = await begin(dut, 13, Knobs(header_delay=(1, 1), end_delay=(1, 1), release_after_launch=0.1))
    words = [0, 1, 0x80000000, 0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A]
    for index in range(120):
        packet = bench.packet(bench.rng.choice([60, 128, 256, 300, 1500]))
        packet.bank = index % 2
        packet.bridged = words[index % len(words)] if index < 4 * len(words) else bench.rng.getrandbits(32)
        bench.add(packet)
    await bench.audit()
    banks = {bank for bank, _ in bench.enq_seen}
    bridged = {word for _, word in bench.enq_seen}
    dut._log.info("%d descriptors, banks %s, %d distinct bridged words", len(bench.enq_seen), sorted(banks), len(bridged))
    assert banks == {0, 1}, "a bank value never reached the descriptor"
    assert set(words) <= bridged, "a directed bridged word never reached the descriptor"

