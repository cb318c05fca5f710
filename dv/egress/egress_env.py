"""Testbench for mns_egress: buffer model, drivers and the output checker."""

import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge

from dv.common.tb import parameter, start_clock, value
from dv.egress.egress_model import CELL_BYTES, EgressModel, Packet, payload_cell_count

N_CELLS = 8192
CELL_ID_MASK = N_CELLS - 1
READ_LATENCY = 2
RES_DWRR_QUANTUM = 0x08

# Packed layouts from mns_pkg, most significant field first
ENQ_FIELDS = [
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
EVENT_FIELDS = [("valid", 1), ("module_id", 6), ("bytes", 14)]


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


class EgressEnv:
    """Drives enqueues, credits and buffer reads, and checks every output byte."""

    def __init__(self, dut, seed: int):
        self.dut = dut
        self.rng = random.Random(seed)
        self.n_outputs = parameter("N_OUTPUTS", 1)
        self.out_bytes = parameter("OUT_BYTES", 128)
        self.use_credits = self.n_outputs == 1
        self.log = dut._log
        assert len(dut.o_tx_tvalid) == self.n_outputs, "N_OUTPUTS does not match the build"
        assert len(dut.o_tx_tkeep) == self.n_outputs * self.out_bytes, "OUT_BYTES does not match the build"
        self.log.info("egress with %d outputs of %d bytes", self.n_outputs, self.out_bytes)

        # Knobs
        self.read_ready_rate = 1.0
        self.tready_rate = [1.0] * self.n_outputs
        self.enq_rate = 1.0
        self.init_done = True
        self.probe = None

        self.cycle = 0
        self.in_reset = True
        self.reset_cycles = 1 << 30
        self.after_reset = None
        self.reset_done = None
        self.serial = 0
        self.enq_queue = deque()
        self.credit_queue = deque()
        self.credits_accepted = []
        self.quanta = {}
        self.cfg_writes = deque()
        self.reset_state()
        start_clock(dut.i_clk)
        dut.i_rst_n.value = 0
        self.drive_idle()
        cocotb.start_soon(self.clocked())

    # State
    def reset_state(self):
        """Forget everything in flight, as a reset of the whole block does."""
        self.model = EgressModel(self.n_outputs, self.use_credits)
        for (output, module), quantum in self.quanta.items():
            self.model.set_quantum(output, module, quantum)
        self.free_cells = deque(self.rng.sample(range(N_CELLS), N_CELLS))
        self.cell_data = {}
        self.cell_next = {}
        self.cell_owner = {}
        self.released = set()
        self.returns = deque()
        self.expected = [[deque() for _ in range(33)] for _ in range(self.n_outputs)]
        self.beats = [[] for _ in range(self.n_outputs)]
        self.beat_dest = [None] * self.n_outputs
        self.delivered = [[] for _ in range(self.n_outputs)]
        self.delivered_cycles = [[] for _ in range(self.n_outputs)]
        self.latencies = [[] for _ in range(self.n_outputs)]
        self.events = []
        self.reads = 0
        self.read_log = []
        self.read_stalls = 0
        self.enqueued = 0
        self.enq_queue.clear()
        self.credit_queue.clear()

    def drive_idle(self):
        dut = self.dut
        dut.i_init_done.value = 0
        dut.i_cfg.value = 0
        dut.i_enq_valid.value = 0
        dut.i_enq.value = 0
        dut.i_read_ready.value = 0
        dut.i_read_data_valid.value = 0
        dut.i_read_data.value = 0
        dut.i_read_next.value = 0
        dut.i_tx_tready.value = 0
        dut.i_credit_valid.value = 0
        dut.i_credit_queue.value = 0
        dut.i_credit_count.value = 0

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
        self.quanta = {}
        self.cfg_writes.clear()
        self.credits_accepted = []
        self.reset_state()
        self.drive_idle()
        if self.after_reset is not None:
            self.after_reset()
        self.dut.i_rst_n.value = 1
        self.in_reset = False
        self.reset_done.set()

    # Stimulus
    def allocate(self) -> int:
        return self.free_cells.popleft()

    def fill_cell(self, cell: int, content: bytes, owner: int, next_cell: int | None = None):
        garbage = self.rng.randbytes(CELL_BYTES - len(content))
        self.cell_data[cell] = int.from_bytes(content + garbage, "little")
        self.cell_next[cell] = next_cell if next_cell is not None else self.rng.randrange(N_CELLS)
        self.cell_owner[cell] = owner
        self.released.discard(cell)

    def make_packet(self, module: int, header_len: int, payload_len: int, output: int = 0) -> Packet:
        """Write a packet's header and payload into fresh cells."""
        assert 1 <= header_len <= 320 and payload_len >= 0
        header = self.rng.randbytes(header_len)
        payload = self.rng.randbytes(payload_len)
        packet = Packet(module=module, output=output, header=header, payload=payload, serial=self.serial)
        self.serial += 1
        for index in range(2 if header_len > CELL_BYTES else 1):
            cell = self.allocate()
            self.fill_cell(cell, header[index * CELL_BYTES : (index + 1) * CELL_BYTES], module)
            packet.header_cells.append(cell)
        count = payload_cell_count(payload_len)
        packet.payload_cells = [self.allocate() for _ in range(count)]
        for index, cell in enumerate(packet.payload_cells):
            next_cell = packet.payload_cells[index + 1] if index + 1 < count else None
            self.fill_cell(cell, payload[index * CELL_BYTES : (index + 1) * CELL_BYTES], module, next_cell)
        return packet

    def enq_word(self, packet: Packet) -> int:
        header_cell1 = packet.header_cells[1] if len(packet.header_cells) > 1 else self.rng.randrange(N_CELLS)
        payload_head = packet.payload_cells[0] if packet.payload_cells else self.rng.randrange(N_CELLS)
        return pack(
            ENQ_FIELDS,
            module_id=packet.module,
            port=packet.output,
            header_cell1=header_cell1,
            header_cell0=packet.header_cells[0],
            header_len=len(packet.header),
            payload_head=payload_head,
            payload_cells=len(packet.payload_cells),
            length=packet.length,
        )

    def send(self, packet: Packet):
        """Queue a packet for enqueue. The model sees it at the enqueue."""
        self.enq_queue.append(packet)

    def random_packet(self, module: int, output: int = 0, long_rate: float = 0.2, max_payload: int = 8956) -> Packet:
        roll = self.rng.random()
        if roll < long_rate:
            header_len = self.rng.randint(1, 320)
            payload_len = self.rng.randint(1, max_payload)
        else:
            header_len = self.rng.randint(1, 320)
            payload_len = 0
        return self.make_packet(module, header_len, payload_len, output)

    def return_credit(self, module: int, count: int):
        self.credit_queue.append((module, count))

    def set_quantum(self, output: int, module: int, quantum: int):
        """Write a quantum over the configuration bus (one cycle)."""
        self.quanta[(output, module)] = quantum
        self.model.set_quantum(output, module, quantum)
        self.cfg_writes.append(
            pack(CFG_FIELDS, valid=1, res=RES_DWRR_QUANTUM, module_id=module, index=output, data=quantum)
        )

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
            self.step()

    def step(self):
        dut = self.dut
        dut.i_init_done.value = int(self.init_done)

        # Configuration writes
        if self.cfg_writes:
            dut.i_cfg.value = self.cfg_writes.popleft()
        else:
            dut.i_cfg.value = 0

        # Buffer read port
        ready = self.rng.random() < self.read_ready_rate
        dut.i_read_ready.value = int(ready)
        if value(dut.o_read_valid):
            if ready:
                self.take_read()
            else:
                self.read_stalls += 1

        # Data of reads taken two cycles ago
        if self.returns and self.returns[0][0] == self.cycle:
            _, data, next_cell = self.returns.popleft()
            dut.i_read_data_valid.value = 1
            dut.i_read_data.value = data
            dut.i_read_next.value = next_cell
        else:
            dut.i_read_data_valid.value = 0
            dut.i_read_next.value = self.rng.randrange(N_CELLS)

        # Enqueue
        if self.enq_queue and self.rng.random() < self.enq_rate:
            packet = self.enq_queue.popleft()
            dut.i_enq_valid.value = 1
            dut.i_enq.value = self.enq_word(packet)
            packet.enq_cycle = self.cycle
            self.model.enqueue(packet)
            self.expected[packet.output][packet.module].append(packet)
            self.enqueued += 1
        else:
            dut.i_enq_valid.value = 0

        # Credit port
        if self.use_credits and self.credit_queue:
            module, count = self.credit_queue[0]
            dut.i_credit_valid.value = 1
            dut.i_credit_queue.value = module
            dut.i_credit_count.value = count
            if value(dut.o_credit_ready):
                self.credit_queue.popleft()
                self.model.add_credit(module, count)
                self.credits_accepted.append((self.cycle, module, count))
        else:
            dut.i_credit_valid.value = 0

        # Transmit streams
        self.sample_outputs()

        if self.probe is not None:
            self.probe()

        # Transmitted-packet events
        event = unpack(EVENT_FIELDS, value(dut.o_tx_event))
        if event["valid"]:
            self.events.append((event["module_id"], event["bytes"]))

    def take_read(self):
        dut = self.dut
        cell = value(dut.o_read_cell)
        module = value(dut.o_read_module)
        assert cell in self.cell_owner, f"read of cell {cell} that holds no queued packet"
        assert cell not in self.released, f"cell {cell} read after its release"
        assert module == self.cell_owner[cell], f"cell {cell} charged to module {module}, owner {self.cell_owner[cell]}"
        assert value(dut.o_read_release) == 1, "every read releases its cell"
        self.returns.append((self.cycle + READ_LATENCY, self.cell_data[cell], self.cell_next[cell]))
        self.released.add(cell)
        del self.cell_owner[cell]
        self.free_cells.append(cell)
        self.reads += 1
        self.read_log.append((self.cycle, cell))

    def sample_outputs(self):
        dut = self.dut
        tready = 0
        for output in range(self.n_outputs):
            if self.rng.random() < self.tready_rate[output]:
                tready |= 1 << output
        dut.i_tx_tready.value = tready
        tvalid = value(dut.o_tx_tvalid)
        if not tvalid & tready:
            return
        tdata = value(dut.o_tx_tdata)
        tkeep = value(dut.o_tx_tkeep)
        tlast = value(dut.o_tx_tlast)
        tdest = value(dut.o_tx_tdest)
        width = self.out_bytes
        for output in range(self.n_outputs):
            if not (tvalid >> output) & (tready >> output) & 1:
                continue
            data = (tdata >> (output * width * 8)) & ((1 << (width * 8)) - 1)
            keep = (tkeep >> (output * width)) & ((1 << width) - 1)
            last = (tlast >> output) & 1
            dest = (tdest >> (output * 6)) & 0x3F
            self.take_beat(output, data, keep, last, dest)

    def take_beat(self, output, data, keep, last, dest):
        width = self.out_bytes
        count = bin(keep).count("1")
        assert keep == (1 << count) - 1 and count > 0, f"output {output}: tkeep {keep:#x} is not contiguous"
        assert last or count == width, f"output {output}: partial beat of {count} bytes before tlast"
        assert data >> (count * 8) == 0, f"output {output}: bytes beyond tkeep are not zero"
        if self.beat_dest[output] is None:
            self.beat_dest[output] = dest
        assert dest == self.beat_dest[output], f"output {output}: tdest changed inside a packet"
        self.beats[output].append(data.to_bytes(width, "little")[:count])
        if last:
            self.finish_packet(output, b"".join(self.beats[output]), dest)
            self.beats[output] = []
            self.beat_dest[output] = None

    def finish_packet(self, output, wire, dest):
        queue = self.expected[output][dest]
        assert queue, f"output {output}: packet for module {dest} that was never enqueued"
        packet = queue.popleft()
        if wire != packet.wire:
            differences = (index for index, (got, want) in enumerate(zip(wire, packet.wire)) if got != want)
            first = next(differences, min(len(wire), len(packet.wire)))
            raise AssertionError(
                f"output {output} module {dest} packet {packet.serial}: {len(wire)} bytes, expected {packet.length}"
                f" (header {len(packet.header)}, payload {len(packet.payload)}), first difference at byte {first}"
            )
        for cell in packet.cells():
            assert cell in self.released, f"packet {packet.serial} sent but cell {cell} was never released"
        self.delivered[output].append(packet)
        self.delivered_cycles[output].append(self.cycle)
        self.latencies[output].append(self.cycle - packet.enq_cycle)

    # Waiting
    def outstanding(self) -> int:
        return sum(len(queue) for per_output in self.expected for queue in per_output)

    async def wait_idle(self, timeout: int = 50000, quiet: int = 40):
        """Wait until everything enqueued has been delivered and the ports stay quiet."""
        start = self.cycle
        calm = 0
        while calm < quiet:
            await FallingEdge(self.dut.i_clk)
            busy = (
                self.enq_queue
                or self.credit_queue
                or self.outstanding()
                or self.returns
                or value(self.dut.o_read_valid)
                or value(self.dut.o_tx_tvalid)
            )
            calm = 0 if busy else calm + 1
            if self.cycle - start > timeout:
                raise AssertionError(
                    f"no progress after {timeout} cycles: {self.outstanding()} packets outstanding,"
                    f" {len(self.enq_queue)} not enqueued"
                )

    async def wait_cycles(self, cycles: int):
        await ClockCycles(self.dut.i_clk, cycles)

    def audit(self):
        """Every delivered packet released its cells exactly once, and no cell is left held."""
        assert not self.cell_owner or self.outstanding(), f"{len(self.cell_owner)} cells still held with nothing queued"
        held = len(self.cell_owner)
        assert held + len(self.free_cells) == N_CELLS, "cell audit: held plus free is not 8,192"
        sent = sum(len(packets) for packets in self.delivered)
        assert len(self.events) == sent, f"{len(self.events)} transmit events for {sent} packets"
        self.log.info(
            "audit: %d packets, %d cell reads, %d read stalls, %d cells held", sent, self.reads, self.read_stalls, held
        )

    def check_events(self):
        """Transmit events match the delivered packets, module by module."""
        expected = sorted((p.module, p.length) for packets in self.delivered for p in packets)
        assert sorted(self.events) == expected, "transmit events do not match the packets sent"
