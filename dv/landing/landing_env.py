"""Testbench for mns_landing: the deparser side, a buffer read model and the output checkers."""

import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly

from dv.common.tb import parameter, start_clock, value
from dv.landing.landing_model import (
    CELL_BYTES,
    HEADER_MAX_BYTES,
    LandedPacket,
    LandingModel,
    payload_cell_count,
)

N_CELLS = 8192
READ_LATENCY = 2
N_MODULES = 33

# Packed layouts from mns_pkg, most significant field first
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
    ("extracted", 40),
    ("written", 40),
    ("maint", 55),
]
LAND_FIELDS = [("valid", 1), ("out_port", 2), ("module_id", 6), ("correction", 10), ("credit", 1)]
BANK_FIELDS = [("valid", 1), ("module_id", 6), ("bank", 1)]
EVENT_FIELDS = [("valid", 1), ("module_id", 6), ("bytes", 14)]

# Fields of the sideband that the landing buffer ignores, filled at random
IGNORED_SIDE_FIELDS = ("bypass", "slot", "header_cells", "in_port", "reason", "extracted", "written", "maint")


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


def signed(field_value: int, width: int) -> int:
    return field_value - (1 << width) if field_value >> (width - 1) else field_value


class LandingEnv:
    """Lands packets, answers buffer reads and checks every port of the landing buffer."""

    def __init__(self, dut, seed: int):
        self.dut = dut
        self.rng = random.Random(seed)
        self.n_outputs = parameter("N_OUTPUTS", 1)
        self.out_bytes = parameter("OUT_BYTES", 128)
        self.log = dut._log
        assert len(dut.o_tx_tvalid) == self.n_outputs, "N_OUTPUTS does not match the build"
        assert len(dut.o_tx_tkeep) == self.n_outputs * self.out_bytes, "OUT_BYTES does not match the build"
        self.log.info("landing buffer with %d outputs of %d bytes", self.n_outputs, self.out_bytes)

        # Knobs
        self.read_ready_rate = 1.0
        self.tready_rate = [1.0] * self.n_outputs
        self.tready_pattern = None
        self.receiver_in_reset = False
        self.land_rate = 1.0
        self.probe = None

        self.cycle = 0
        self.in_reset = True
        self.reset_cycles = 1 << 30
        self.after_reset = None
        self.reset_done = None
        self.tready_driven = 0
        self.serial = 0
        self.reset_state()
        start_clock(dut.i_clk)
        dut.i_rst_n.value = 0
        self.drive_idle()
        cocotb.start_soon(self.clocked())

    # State
    def reset_state(self):
        """Forget everything in flight, as a reset of the whole block does."""
        self.model = LandingModel(self.n_outputs)
        self.free_cells = deque(self.rng.sample(range(N_CELLS), N_CELLS))
        self.cell_data = {}
        self.cell_next = {}
        self.cell_owner = {}
        self.released = set()
        self.returns = deque()
        self.waiting = [deque() for _ in range(self.n_outputs)]
        self.landing = deque()
        self.force_land = deque()
        self.expected_land = deque()
        self.expected_events = deque()
        self.beats = [[] for _ in range(self.n_outputs)]
        self.beat_dest = [None] * self.n_outputs
        self.free_due = [None] * self.n_outputs
        self.delivered = [[] for _ in range(self.n_outputs)]
        self.end_cycles = [[] for _ in range(self.n_outputs)]
        self.freed = [[] for _ in range(self.n_outputs)]
        self.dropped_freed = 0
        self.events = []
        self.event_delay = 0
        self.lands = 0
        self.reads = 0
        self.read_log = []
        self.read_stalls = 0

    def drive_idle(self):
        dut = self.dut
        dut.i_header_valid.value = 0
        dut.i_header_release.value = 0
        dut.i_header_data.value = 0
        dut.i_header_len.value = 0
        dut.i_header_side.value = 0
        dut.i_read_ready.value = 0
        dut.i_read_data_valid.value = 0
        dut.i_read_data.value = 0
        dut.i_read_next.value = 0
        if not self.receiver_in_reset:
            dut.i_tx_tready.value = 0

    async def reset(self, cycles: int = 5, after=None):
        """Hold reset for some cycles and drop every expectation.

        after() runs at the release, so that it can drive the first cycle
        after reset.
        """
        self.start_reset(cycles, after)
        await self.reset_done.wait()

    def start_reset(self, cycles: int, after=None):
        """Assert reset now. Called from a probe, it holds reset for exactly cycles rising edges."""
        self.in_reset = True
        self.dut.i_rst_n.value = 0
        self.drive_idle()
        self.reset_cycles = cycles
        self.after_reset = after
        self.reset_done = Event()

    def release_reset(self):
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

    def make_packet(
        self,
        module: int,
        output: int,
        enq_header_len: int,
        payload_len: int,
        header_len: int | None = None,
        dropped: bool = False,
        credit_spent: bool = False,
    ) -> LandedPacket:
        """A packet whose header cell 1 and payload are in the buffer, and its egress header.

        header_len None keeps the enqueued header, as a passed-through packet does.
        """
        assert 1 <= enq_header_len <= HEADER_MAX_BYTES and payload_len >= 0
        enq_header = self.rng.randbytes(enq_header_len)
        if dropped:
            header = b""
        elif header_len is None:
            header = enq_header[:CELL_BYTES]
        else:
            assert 1 <= header_len <= HEADER_MAX_BYTES
            header = self.rng.randbytes(header_len)
        packet = LandedPacket(
            module=module,
            output=output,
            bank=self.rng.randrange(2),
            enq_header=enq_header,
            header=header,
            payload=self.rng.randbytes(payload_len),
            dropped=dropped,
            credit_spent=credit_spent,
            serial=self.serial,
        )
        self.serial += 1
        if enq_header_len > CELL_BYTES:
            packet.header_cell1 = self.allocate()
            self.fill_cell(packet.header_cell1, enq_header[CELL_BYTES:], module)
        count = payload_cell_count(payload_len)
        packet.payload_cells = [self.allocate() for _ in range(count)]
        for index, cell in enumerate(packet.payload_cells):
            next_cell = packet.payload_cells[index + 1] if index + 1 < count else None
            content = packet.payload[index * CELL_BYTES : (index + 1) * CELL_BYTES]
            self.fill_cell(cell, content, module, next_cell)
        return packet

    def random_packet(self, module: int, output: int, drop_rate: float = 0.0, max_payload: int = 1500) -> LandedPacket:
        enq_header_len = self.rng.choice([self.rng.randint(1, 320), self.rng.randint(14, 128)])
        payload_len = self.rng.choice([0, self.rng.randint(0, max_payload)])
        dropped = self.rng.random() < drop_rate
        header_len = self.rng.choice([None, self.rng.randint(1, min(enq_header_len, CELL_BYTES) + 64)])
        return self.make_packet(
            module,
            output,
            enq_header_len,
            payload_len,
            header_len=header_len,
            dropped=dropped,
            credit_spent=self.rng.random() < 0.5,
        )

    def send(self, packet: LandedPacket):
        """Queue a packet for a slot of its output. It lands once it holds one."""
        self.waiting[packet.output].append(packet)

    def side_word(self, packet: LandedPacket) -> int:
        ignored = {name: self.rng.getrandbits(width) for name, width in SIDE_FIELDS if name in IGNORED_SIDE_FIELDS}
        return pack(
            SIDE_FIELDS,
            **ignored,
            out_port=packet.output,
            landing_slot=packet.slot,
            enq_header_len=len(packet.enq_header),
            header_cell1=packet.header_cell1 if packet.header_cell1 is not None else self.rng.randrange(N_CELLS),
            credit_spent=int(packet.credit_spent),
            valid=1,
            module_id=packet.module,
            bank=packet.bank,
            payload_head=packet.payload_cells[0] if packet.payload_cells else self.rng.randrange(N_CELLS),
            payload_cells=len(packet.payload_cells),
            length=packet.enq_length,
            drop=int(packet.dropped),
        )

    def land_now(self, packet: LandedPacket):
        """Drive one packet on the deparser side in this cycle."""
        push_limit = min(len(packet.enq_header), CELL_BYTES) + 64
        assert len(packet.header) <= push_limit, "egress header longer than a push allows"
        dut = self.dut
        dut.i_header_valid.value = 1
        dut.i_header_release.value = int(packet.dropped)
        dut.i_header_data.value = int.from_bytes(packet.header, "little")
        dut.i_header_len.value = len(packet.header)
        dut.i_header_side.value = self.side_word(packet)
        packet.land_cycle = self.cycle
        land, bank = self.model.land(packet)
        self.expected_land.append((self.cycle + 1, land, bank))
        self.lands += 1

    # Clocking
    async def clocked(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            if self.in_reset:
                self.reset_cycles -= 1
                if self.reset_cycles > 0:
                    if self.receiver_in_reset:
                        dut.i_tx_tready.value = self.next_tready()
                    continue
                self.release_reset()
            self.step()

    def step(self):
        dut = self.dut

        # Reserve slots in ring order, before this cycle's frees count
        outputs = list(range(self.n_outputs))
        self.rng.shuffle(outputs)
        for output in outputs:
            if self.waiting[output] and self.model.free_count[output] > 0:
                packet = self.waiting[output].popleft()
                packet.slot = self.model.reserve(output)
                self.landing.append(packet)

        # Land at most one packet per cycle, a forced one first
        if self.force_land:
            self.land_now(self.force_land.popleft())
        elif self.landing and self.rng.random() < self.land_rate:
            self.land_now(self.landing.popleft())
        else:
            dut.i_header_valid.value = 0
            dut.i_header_release.value = 0
            dut.i_header_len.value = 0
            dut.i_header_side.value = 0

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

        self.check_land()
        self.check_frees()
        self.sample_outputs()
        self.check_events()

        if self.probe is not None:
            self.probe()

    def take_read(self):
        dut = self.dut
        cell = value(dut.o_read_cell)
        module = value(dut.o_read_module)
        assert cell in self.cell_owner, f"read of cell {cell} that holds no landed packet"
        assert cell not in self.released, f"cell {cell} read after its release"
        assert module == self.cell_owner[cell], f"cell {cell} charged to module {module}, owner {self.cell_owner[cell]}"
        assert value(dut.o_read_release) == 1, "every read releases its cell"
        self.returns.append((self.cycle + READ_LATENCY, self.cell_data[cell], self.cell_next[cell]))
        self.released.add(cell)
        del self.cell_owner[cell]
        self.free_cells.append(cell)
        self.reads += 1
        self.read_log.append((self.cycle, cell))

    # Checkers
    def check_land(self):
        dut = self.dut
        land = unpack(LAND_FIELDS, value(dut.o_land))
        bank = unpack(BANK_FIELDS, value(dut.o_bank_leave))
        due = bool(self.expected_land) and self.expected_land[0][0] == self.cycle
        assert land["valid"] == due, f"cycle {self.cycle}: o_land valid {land['valid']}, expected {int(due)}"
        assert bank["valid"] == due, f"cycle {self.cycle}: o_bank_leave valid {bank['valid']}, expected {int(due)}"
        if not due:
            return
        _, (output, module, correction, credit), (bank_module, bank_bank) = self.expected_land.popleft()
        got = (land["out_port"], land["module_id"], signed(land["correction"], 10), land["credit"])
        want = (output, module, correction, credit)
        assert got == want, f"cycle {self.cycle}: o_land {got}, expected {want}"
        assert (bank["module_id"], bank["bank"]) == (bank_module, bank_bank), "o_bank_leave names another packet"

    def check_frees(self):
        frees = value(self.dut.o_slot_free)
        for output in range(self.n_outputs):
            due = self.free_due[output]
            freed = (frees >> output) & 1
            if due is not None:
                assert due == self.cycle and freed, f"output {output}: slot of a packet sent in {due - 1} not freed"
                self.free_due[output] = None
            if not freed:
                continue
            packet = self.model.free(output)
            packet.free_cycle = self.cycle
            self.freed[output].append(packet)
            if packet.dropped:
                for cell in packet.cells():
                    assert cell in self.released, f"dropped packet {packet.serial} freed before cell {cell} was read"
                self.dropped_freed += 1
            else:
                assert packet.end_cycle == self.cycle - 1, f"output {output}: packet {packet.serial} freed late"

    def next_tready(self) -> int:
        """tready of every output for the next rising edge, from the pattern or the rates."""
        if self.tready_pattern is not None:
            tready = self.tready_pattern(self.cycle)
        else:
            tready = 0
            for output in range(self.n_outputs):
                if self.rng.random() < self.tready_rate[output]:
                    tready |= 1 << output
        self.tready_driven = tready
        return tready

    def sample_outputs(self):
        dut = self.dut
        tready = self.next_tready()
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
        packet = self.model.next_sent(output)
        assert packet is not None, f"output {output}: a packet left before its slot landed"
        assert dest == packet.module, f"output {output}: tdest {dest}, expected module {packet.module}"
        if wire != packet.wire:
            differences = (index for index, (got, want) in enumerate(zip(wire, packet.wire)) if got != want)
            first = next(differences, min(len(wire), len(packet.wire)))
            raise AssertionError(
                f"output {output} slot {packet.slot} packet {packet.serial}: {len(wire)} bytes, expected"
                f" {packet.landed_length} (header {len(packet.header)}, enqueued header {len(packet.enq_header)},"
                f" payload {len(packet.payload)}), first difference at byte {first}"
            )
        for cell in packet.cells():
            assert cell in self.released, f"packet {packet.serial} sent but cell {cell} was never released"
        packet.end_cycle = self.cycle
        self.free_due[output] = self.cycle + 1
        self.expected_events.append((self.cycle + 1, packet.module, packet.landed_length))
        self.delivered[output].append(packet)
        self.end_cycles[output].append(self.cycle)

    def check_events(self):
        """NIC: the event follows the last beat by one cycle. Switch: events of one cycle's ends queue."""
        event = unpack(EVENT_FIELDS, value(self.dut.o_tx_event))
        if self.n_outputs == 1:
            due = bool(self.expected_events) and self.expected_events[0][0] == self.cycle
            assert event["valid"] == due, f"cycle {self.cycle}: o_tx_event valid {event['valid']}, expected {int(due)}"
            if due:
                _, module, length = self.expected_events.popleft()
                got = (event["module_id"], event["bytes"])
                assert got == (module, length), f"o_tx_event {got}, expected {(module, length)}"
        elif event["valid"]:
            ready = [
                index
                for index, (cycle, module, length) in enumerate(self.expected_events)
                if cycle <= self.cycle and (module, length) == (event["module_id"], event["bytes"])
            ]
            assert ready, f"cycle {self.cycle}: o_tx_event {event} matches no packet that left"
            self.event_delay = max(self.event_delay, self.cycle - self.expected_events[ready[0]][0])
            del self.expected_events[ready[0]]
        if event["valid"]:
            self.events.append((self.cycle, event["module_id"], event["bytes"]))

    # Waiting
    def outstanding(self) -> int:
        waiting = sum(len(queue) for queue in self.waiting)
        return waiting + len(self.landing) + len(self.force_land) + self.model.waiting()

    async def wait_idle(self, timeout: int = 50000, quiet: int = 40):
        """Wait until every packet has landed and left, and the ports stay quiet."""
        start = self.cycle
        calm = 0
        while calm < quiet:
            await FallingEdge(self.dut.i_clk)
            busy = (
                self.outstanding()
                or self.returns
                or self.expected_events
                or value(self.dut.o_read_valid)
                or value(self.dut.o_tx_tvalid)
            )
            calm = 0 if busy else calm + 1
            if self.cycle - start > timeout:
                raise AssertionError(
                    f"no progress after {timeout} cycles: {self.outstanding()} packets outstanding,"
                    f" {self.model.waiting()} slots landed and not freed"
                )

    async def wait_cycles(self, cycles: int):
        await ClockCycles(self.dut.i_clk, cycles)

    def audit(self):
        """Every landed packet read and released its cells exactly once, and no cell is left held."""
        assert not self.outstanding(), f"{self.outstanding()} packets still outstanding"
        assert not self.cell_owner, f"{len(self.cell_owner)} cells still held"
        assert len(self.free_cells) == N_CELLS, "cell audit: free cells are not 8,192"
        sent = sum(len(packets) for packets in self.delivered)
        assert not self.expected_events, f"{len(self.expected_events)} transmit events missing"
        assert len(self.events) == sent, f"{len(self.events)} transmit events for {sent} packets"
        self.log.info(
            "audit: %d landed, %d sent, %d dropped, %d cell reads, %d read stalls, events up to %d cycles late",
            self.lands,
            sent,
            self.dropped_freed,
            self.reads,
            self.read_stalls,
            self.event_delay,
        )


class StartReceiver:
    """A receiver of every output that is not reset with the block.

    It takes a beat on every rising edge with tvalid and tready high,
    whatever i_rst_n is. It ends a packet on tlast and, on a beat with the
    start bit while it holds a packet without tlast, discards the held
    packet as cut by a reset. It records every fault that it sees instead of
    stopping the test, so that one run reports all of them.
    """

    def __init__(self, env: LandingEnv):
        self.env = env
        self.dut = env.dut
        n_outputs = env.n_outputs
        self.held = [None] * n_outputs
        self.held_dest = [None] * n_outputs
        self.expect_start = [True] * n_outputs
        self.delivered = [[] for _ in range(n_outputs)]
        self.cut = [0] * n_outputs
        self.beats = [0] * n_outputs
        self.reset_cycles = 0
        self.tvalid_in_reset = []
        self.start_faults = []
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        width = self.env.out_bytes
        while True:
            # Sample what the next rising edge will see
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            cycle = self.env.cycle
            in_reset = not value(dut.i_rst_n)
            tvalid = value(dut.o_tx_tvalid)
            taken = tvalid & value(dut.i_tx_tready)
            if in_reset:
                self.reset_cycles += 1
            for output in range(self.env.n_outputs):
                if in_reset and (tvalid >> output) & 1:
                    self.tvalid_in_reset.append((cycle, output))
                if (taken >> output) & 1:
                    self.take(cycle, output, width)
                if in_reset:
                    self.expect_start[output] = True

    def take(self, cycle: int, output: int, width: int):
        dut = self.dut
        start = (value(dut.o_tx_tuser) >> output) & 1
        last = (value(dut.o_tx_tlast) >> output) & 1
        keep = (value(dut.o_tx_tkeep) >> (output * width)) & ((1 << width) - 1)
        data = (value(dut.o_tx_tdata) >> (output * width * 8)) & ((1 << (width * 8)) - 1)
        dest = (value(dut.o_tx_tdest) >> (output * 6)) & 0x3F
        self.beats[output] += 1
        if start != self.expect_start[output]:
            self.start_faults.append((cycle, output, start))
        if start and self.held[output] is not None:
            self.cut[output] += 1
            self.held[output] = None
        if self.held[output] is None:
            self.held[output] = bytearray()
            self.held_dest[output] = dest
        count = bin(keep).count("1")
        self.held[output] += data.to_bytes(width, "little")[:count]
        self.expect_start[output] = bool(last)
        if last:
            self.delivered[output].append((self.held_dest[output], bytes(self.held[output])))
            self.held[output] = None
