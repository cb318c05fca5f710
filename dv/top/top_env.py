"""NIC top-level testbench environment"""

from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.handle import HierarchyObject, Immediate
from cocotb.triggers import ClockCycles, FallingEdge, Lock
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp, AxiStreamBus, AxiStreamFrame, AxiStreamSource

from dv.model.mns_model import BlockModel, read_image
from dv.model.mns_model.block import Launch
from dv.model.mns_model import constants as c
from dv.top.fast_axis import BeatAxiStreamSink, BeatAxiStreamSource, reader

CLOCK_PS = 2500
INIT_TIMEOUT_CYCLES = 80000
DRAIN_TIMEOUT_CYCLES = 40000
UNDECIDED_POLL_CYCLES = 200
# Last transmit beats after the final cell has been freed
EMPTY_BUFFER_TAIL_CYCLES = 64
CREDIT_MAX = 0xFFFF
COUNTER_SETTLE_CYCLES = 16
MAX_REPORTED_ERRORS = 20
# enq_t of mns_pkg: the module ID sits above 70 bits, below the bridged word and the bank
ENQ_MODULE_LSB = 70
ENQ_MODULE_MASK = 0x3F
# The egress launch probe shows a packet as it enters the egress parser, two
# cycles after its launch K
LAUNCH_PROBE_DELAY = 2
# Cycles after a drop mode record is sent, beyond one per word queued ahead of it, within
# which the block may still show the old drop mode at a launch: a drop mode off may be held
# for BANK_HOLD_LIMIT cycles
DROP_MODE_RECORD_SLACK = 300
RECORD_OPCODE_LSB = 60
RECORD_MODULE_LSB = 39


def frame_tuser(length: int, start: bool = True, mac_error: bool = False) -> list:
    """tuser per byte: start on the first beat, MAC error on the last."""
    beats = max(1, -(-length // c.WORD_BYTES))
    tuser = []
    for beat in range(beats):
        value = (2 if start and beat == 0 else 0) | (1 if mac_error and beat == beats - 1 else 0)
        tuser += [value] * min(c.WORD_BYTES, length - beat * c.WORD_BYTES)
    return tuser


def record_frame(words) -> AxiStreamFrame:
    """Stream words (word, start, last) of one record as one frame."""
    data = bytearray()
    tuser = []
    for word, start, _ in words:
        data += word.to_bytes(8, "little")
        tuser += [int(start)] * 8
    return AxiStreamFrame(bytes(data), tuser=tuser)


def split_records(words):
    """Group stream words into frames at their tlast marks."""
    frames, current = [], []
    for word in words:
        current.append(word)
        if word[2]:
            frames.append(current)
            current = []
    if current:
        frames.append(current)
    return frames


@dataclass
class SentFrame:
    data: bytes
    mac_error: bool = False
    cut: bool = False
    note: str = ""
    beats: list = field(default_factory=list)
    outcome: object = None
    # Admission request of a long frame, given to the model before the frame ends
    started: object = None


@dataclass
class TxPacket:
    first: int
    last: int
    module: int
    beats: int


class Scoreboard:
    """Transmitted packets against the model, in the order of each module.

    Every packet must equal the next one the model expects for its tdest.
    A mismatch is reported as a duplicate when the packet equals one that
    already left, and as a reordering or a loss when it equals a later
    expected one. Where the buffer's answer is open, the packet may equal
    any undecided packet ahead of the next decided one. The one it equals
    was admitted, and the undecided packets ahead of it were dropped.
    """

    def __init__(self, model, error):
        self.model = model
        self.error = error
        self.checked = []
        self.delivered = [dict() for _ in range(c.N_MODULES)]
        # A test may choose between two predictions of a packet, as around a commit
        self.resolve = None

    def check(self, tdest: int, data: bytes, timing=None, port: int | None = None):
        """Compare one packet and return its outcome, or None if the model expects nothing of the module.

        On the switch build port names the output, and the order is kept per module and output.
        """
        if tdest >= c.N_MODULES:
            self.error(f"a packet of {len(data)} bytes left with tdest {tdest}: {data[:32].hex()}")
            return None
        earlier = self.delivered[tdest].get(data)
        pending = [other for other in self.model.expected[tdest] if port is None or other.port == port]
        if not pending:
            if earlier is not None:
                self.error(f"module {tdest} sent frame {earlier} twice")
            else:
                self.error(f"module {tdest} sent {len(data)} bytes that the model does not expect")
            return None
        outcome = self.model.transmitted(tdest, None if timing is None else timing.last, port, data)
        self.checked.append((outcome, timing))
        expected = outcome.sent if self.resolve is None else self.resolve(tdest, outcome, data)
        if data != expected:
            later = next((other.sequence for other in pending[1:] if other.sent == data), None)
            if earlier is not None:
                self.error(f"module {tdest} sent frame {earlier} twice, in place of frame {outcome.sequence}")
            elif later is not None:
                self.error(f"module {tdest} sent frame {later} ahead of frame {outcome.sequence}, out of order or lost")
            else:
                self.error(NicEnv.describe_mismatch(tdest, outcome, data))
        self.delivered[tdest].setdefault(data, outcome.sequence)
        return outcome

    def forget(self):
        """Packets delivered before a reset are no longer duplicates."""
        self.delivered = [dict() for _ in range(c.N_MODULES)]

    def missing(self) -> dict:
        """Packets still expected per module, undecided ones left out."""
        counts = {module: sum(1 for outcome in queue if not outcome.undecided) for module, queue in enumerate(self.model.expected)}
        return {module: count for module, count in counts.items() if count}


class NicEnv:
    """Drivers, monitors, the reference model and the end-of-test checks."""

    rx_source_class = BeatAxiStreamSource
    tx_sink_class = BeatAxiStreamSink
    # Stream models that follow the block's reset, or hold their state through it as a host that is not reset
    source_reset = True
    sink_reset = True
    IDLE_INPUTS = ("rx_tvalid", "mgmt_tvalid", "credit_tvalid", "axil_arvalid", "axil_awvalid", "axil_wvalid")

    def __init__(self, dut, connect_axil: bool = True):
        self.dut = dut
        self.log = dut._log
        self.cycle = 0
        self.errors = []
        self.model = self.new_model()
        self.sent = deque()
        self.open_frame = None
        self.rx_done = []
        self.tx_packets = deque()
        self.tx_count = 0
        self.board = Scoreboard(self.model, self.error)
        self.tx_checked = self.board.checked
        self.rx_ready_low = 0
        self.check_tx = True
        self.register_lock = Lock()
        self.frames = {}
        self.log_frames = False
        self.tx_first = None
        self.tx_beats = 0
        self.tx_module = 0
        self.tx_beat_hook = None
        self.mgmt_headers = []
        self.launches = []
        self.usage_misses = []
        # M4 readings checked, and those checked against the buffer model's counts and not only the quota
        self.usage_checked = 0
        self.usage_tallied = 0
        # Last cycle in which the block may still apply a drop mode record sent to the model, per module
        self.drop_mode_pending = {}
        self.follow_launches = True
        self.clear_first_transfers()

        # Hold reset and every valid low from time zero
        dut.rst_n.value = Immediate(0)
        for name in self.IDLE_INPUTS:
            getattr(dut, name).value = Immediate(0)
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        self.connect_axil_later = connect_axil

    @classmethod
    async def create(cls, dut, connect_axil: bool = True):
        """The environment, with its drivers attached once reset has reached the outputs.

        cocotbext-axi notices a reset only at an edge of the reset signal, and the
        outputs of the block are random until the first clock edge in reset, so
        a sink attached at time zero takes them for a transfer.
        """
        env = cls(dut, connect_axil)
        await ClockCycles(dut.clk, 2)
        env.attach()
        return env

    def attach(self):
        dut = self.dut
        source_reset = dut.rst_n if self.source_reset else None
        sink_reset = dut.rst_n if self.sink_reset else None
        self.rx = self.rx_source_class(AxiStreamBus.from_prefix(dut, "rx"), dut.clk, source_reset, reset_active_level=False)
        self.mgmt = AxiStreamSource(AxiStreamBus.from_prefix(dut, "mgmt"), dut.clk, source_reset, reset_active_level=False)
        self.credit_source = AxiStreamSource(
            AxiStreamBus.from_prefix(dut, "credit"), dut.clk, source_reset, reset_active_level=False
        )
        self.tx = self.tx_sink_class(AxiStreamBus.from_prefix(dut, "tx"), dut.clk, sink_reset, reset_active_level=False)
        for source in (self.rx, self.mgmt, self.credit_source):
            source.log.setLevel("WARNING")
        self.tx.log.setLevel("WARNING")
        self.axil = None
        if self.connect_axil_later:
            self.connect_axil()
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.scoreboard())

    def connect_axil(self):
        dut = self.dut
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "axil"), dut.clk, dut.rst_n, reset_active_level=False)
        self.axil.write_if.log.setLevel("WARNING")
        self.axil.read_if.log.setLevel("WARNING")

    def new_model(self) -> BlockModel:
        return BlockModel()

    def input_sources(self) -> list:
        return [self.rx, self.mgmt, self.credit_source]

    def receive_sources(self) -> list:
        return [self.rx]

    def receive_outstanding(self) -> int:
        """Frames sent and not yet handed to the model."""
        return len(self.sent) + (self.open_frame is not None)

    def unmatched_tx(self) -> int:
        return len(self.tx_packets)

    def clear_traffic(self):
        self.sent.clear()
        self.open_frame = None
        self.tx_packets.clear()
        self.tx_first, self.tx_beats = None, 0

    def clear_first_transfers(self):
        """First cycle with tready high and first transfer of each stream since reset."""
        self.first_ready = {"rx": None, "mgmt": None, "credit": None}
        self.first_accept = {"rx": None, "mgmt": None, "credit": None}
        self.accepted_in_reset = {"rx": 0, "mgmt": 0, "credit": 0}

    def error(self, message: str):
        self.errors.append(f"cycle {self.cycle}: {message}")
        if len(self.errors) <= MAX_REPORTED_ERRORS:
            self.log.error("cycle %d: %s", self.cycle, message)

    # Clocked monitor, a transfer seen at the falling edge happens at the next rising edge
    async def monitor(self):
        dut = self.dut
        reset_n = reader(dut.rst_n)
        inputs = {
            name: (reader(getattr(dut, f"{name}_tvalid")), reader(getattr(dut, f"{name}_tready")))
            for name in ("rx", "mgmt", "credit")
        }
        rx_valid, rx_ready = inputs["rx"]
        mgmt_valid, mgmt_ready = inputs["mgmt"]
        credit_valid, credit_ready = inputs["credit"]
        rx_user, rx_last = reader(dut.rx_tuser), reader(dut.rx_tlast)
        tx_valid, tx_ready, tx_dest, tx_keep, tx_last, tx_user = (
            reader(getattr(dut, f"tx_{name}")) for name in ("tvalid", "tready", "tdest", "tkeep", "tlast", "tuser")
        )
        mgmt_user, mgmt_data, credit_data = reader(dut.mgmt_tuser), reader(dut.mgmt_tdata), reader(dut.credit_tdata)
        launch_valid = self.launch_readers()
        falling_edge = FallingEdge(dut.clk)
        while True:
            await falling_edge
            self.cycle += 1
            if not reset_n():
                for name, (valid, ready) in inputs.items():
                    if valid() and ready():
                        self.accepted_in_reset[name] += 1
                continue

            # Egress launches, handed to the model in the block's order
            if launch_valid():
                self.on_launch()

            # Receive beats, with rx_tready counted in every cycle
            rx_ready_now = rx_ready()
            if not rx_ready_now:
                self.rx_ready_low += 1
            if self.input_handshake("rx", rx_valid(), rx_ready_now):
                self.on_rx_beat(rx_user(), bool(rx_last()))

            # Read the other readies only while they can change the record
            mgmt_valid_now = mgmt_valid()
            mgmt_ready_now = mgmt_ready() if mgmt_valid_now or self.first_ready["mgmt"] is None else 0
            mgmt_beat = self.input_handshake("mgmt", mgmt_valid_now, mgmt_ready_now)
            credit_valid_now = credit_valid()
            credit_ready_now = credit_ready() if credit_valid_now or self.first_ready["credit"] is None else 0
            credit_beat = self.input_handshake("credit", credit_valid_now, credit_ready_now)

            # Transmit beats, the start bit on the first beat of each packet only
            if tx_valid() and tx_ready():
                tdest = tx_dest()
                last = bool(tx_last())
                start = bool(tx_user())
                if start != (self.tx_first is None):
                    self.start_bit_error(start, self.tx_beats)
                if self.tx_first is None:
                    self.tx_first = self.cycle
                    self.tx_module = tdest
                self.tx_beats += 1
                if self.tx_beat_hook is not None:
                    self.tx_beat_hook(self.cycle, tdest, tx_keep(), last)
                if last:
                    self.tx_packets.append(TxPacket(self.tx_first, self.cycle, self.tx_module, self.tx_beats))
                    self.tx_count += 1
                    self.tx_first, self.tx_beats = None, 0

            # Header words of management records
            if mgmt_beat and mgmt_user():
                self.mgmt_headers.append((self.cycle, mgmt_data()))

            # Credit returns
            if credit_beat:
                value = credit_data()
                queue, count = value & 0x3F, value >> 16
                self.model.credit(queue, count, self.cycle)

            # Give a long frame's admission request in its own cycle, after that cycle's credits
            frame = self.open_frame
            if frame is not None and frame.started is None and len(frame.data) > c.WINDOW_BYTES and frame.note != "side":
                if len(frame.beats) >= 2 and self.cycle >= frame.beats[1] + c.LONG_REQUEST_DELAY:
                    self.start_long_frame(frame)

    def start_bit_error(self, start: bool, beats: int, port: int | None = None):
        where = "" if port is None else f" of output {port}"
        if start:
            self.error(f"beat {beats + 1} of a packet{where} has the start bit")
        else:
            self.error(f"the first beat of a packet{where} has no start bit")

    def note_drop_mode_records(self, words):
        """Remember until when the block may not yet show each drop mode record that the model has taken."""
        for position, (word, start, _) in enumerate(words):
            if start and word >> RECORD_OPCODE_LSB in (c.OP_DROP_ON, c.OP_DROP_OFF):
                module = word >> RECORD_MODULE_LSB & 0x3F
                until = self.cycle + position + c.BANK_HOLD_LIMIT_RESET + DROP_MODE_RECORD_SLACK
                self.drop_mode_pending[module] = max(self.drop_mode_pending.get(module, 0), until)

    # Egress launches, doc/egress_pipeline.rst "Verification"
    def launch_readers(self):
        """Readers of the launch probe of the wrapper. Returns the one of its valid bit."""
        dut = self.dut
        names = ("module", "output", "credit", "delay", "usage", "drop")
        self.launch_fields = [reader(getattr(dut, f"egress_{name}")) for name in names]
        self.launch_window = reader(dut.egress_window)
        return reader(dut.egress_launch)

    def on_launch(self):
        """Give the model one egress launch: its cycle K, output, module and metadata.

        The window is read only when the queue's next packet has an open
        admission, because only then does the model need it to tell the
        packets apart.
        """
        module, output, credit, delay, usage, drop = (read() for read in self.launch_fields)
        window = None
        if self.launch_undecided(module, output):
            window = self.launch_window().to_bytes(c.WINDOW_BYTES, "little")
        launch = Launch(module, self.cycle - LAUNCH_PROBE_DELAY, output, delay, usage, bool(credit), window)
        # Dropped at the launch as module reloading, kept for tests that count such drops themselves
        launch.reloading = bool(drop)
        self.launches.append(launch)

        # Packets that a test keeps from the model are launched without it
        if self.follow_launches and module not in getattr(self, "side_modules", ()):
            self.give_launch(launch)

    def give_launch(self, launch: Launch):
        """One launch to the model, with the block's drop mode while a drop mode record is on its way.

        A launch is seen two cycles after K and at least four after its
        issue. By then the model holds every admission request, credit and
        packet that left up to the issue, so the launch is given at once.
        The model takes a record when the test sends it, and the block when
        the record reaches the head of the management stream, so in between
        the block's drop mode at the launch and its credit bit are the ones
        to use.
        """
        self.check_usage(launch)
        config = self.model.config
        module = launch.module
        kept = None
        pending = module < c.N_MODULES and launch.cycle <= self.drop_mode_pending.get(module, -1)

        # Let the model predict the issue's credit, and check the bit seen at the launch against it
        if not pending:
            launch.credit_seen, launch.credit_spent = launch.credit_spent, None
        elif config.drop_mode[module] != launch.reloading:
            kept = config.drop_mode[module]
            config.drop_mode[module] = launch.reloading
            self.log.info("cycle %d: launch of module %d with the block's drop mode %d", launch.cycle, module, launch.reloading)
        # Skip the model's own M4 check where the testbench has made it
        if getattr(launch, "usage_checked", False):
            self.model.usage_allowed = lambda *_: True
        try:
            self.model.run_launches([launch])
        except AssertionError as failure:
            self.error(f"egress launch of module {module} on output {launch.output}: {failure}")
        finally:
            if kept is not None:
                config.drop_mode[module] = kept
            self.model.__dict__.pop("usage_allowed", None)

    def check_usage(self, launch: Launch):
        """Fail an M4 outside the model's bound, and let the egress pass go on with the block's reading.

        A launch whose packet has an open admission is left to the model,
        which checks M4 against the packet that the window picks.
        """
        if launch.module >= c.N_MODULES or launch.usage is None:
            return
        outcome = next(
            (
                outcome
                for outcome in self.model.expected[launch.module]
                if outcome.egress is None and (self.model.outputs == 1 or outcome.port == launch.output)
            ),
            None,
        )
        if outcome is None or outcome.undecided or outcome.buffer is None:
            return
        issue = outcome.buffer.enqueue + launch.delay
        self.usage_checked += 1
        if self.model.usage_tallied(launch.module, issue):
            self.usage_tallied += 1
        launch.usage_checked = True
        if self.model.usage_allowed(launch.module, issue, launch.usage):
            return
        low, high = self.model.usage_bounds(launch.module, issue)
        self.usage_misses.append((launch.cycle, launch.module, launch.usage, low, high))
        self.error(f"M4 of module {launch.module} launched in {launch.cycle} reads {launch.usage}, outside the model's {low} to {high}")

    def launch_undecided(self, module: int, output: int) -> bool:
        """The next packet of the queue that the model has not seen launched has an open admission."""
        if module >= c.N_MODULES:
            return False
        for outcome in self.model.expected[module]:
            if outcome.egress is None and (self.model.outputs == 1 or outcome.port == output):
                return outcome.undecided
        return False

    def input_handshake(self, name: str, valid: int, ready: int) -> bool:
        """Note the first ready cycle and the first transfer of an input stream, and return the transfer."""
        if ready and self.first_ready[name] is None:
            self.first_ready[name] = self.cycle
        transfer = bool(valid and ready)
        if transfer and self.first_accept[name] is None:
            self.first_accept[name] = self.cycle
        return transfer

    def on_rx_beat(self, tuser: int, last: bool):
        if tuser & 2:
            if self.open_frame is not None:
                if self.open_frame.cut:
                    self.finish_frame(self.cycle)
                else:
                    self.error(f"frame '{self.open_frame.note}' was cut by a new start beat")
            if not self.sent:
                self.error("a frame arrived that the test did not send")
                return
            self.open_frame = self.sent.popleft()
            self.open_frame.beats = []
        if self.open_frame is None:
            return
        self.open_frame.beats.append(self.cycle)
        if last:
            self.finish_frame(None)

    def start_long_frame(self, frame: SentFrame):
        """Hand the model a long frame's admission request, so that launches issued after it see its reservation."""
        try:
            frame.started = self.model.start_long(frame.data, frame.mac_error, list(frame.beats), cut=frame.cut)
        except Exception as failure:
            frame.started = False
            self.error(f"the model cannot ask for frame '{frame.note}' of {len(frame.data)} bytes: {failure!r}")

    def finish_frame(self, cut_at):
        """Hand a received frame to the model. A cut frame ends at the start beat that cuts it."""
        frame, self.open_frame = self.open_frame, None
        beats = frame.beats if cut_at is None else [*frame.beats[:-1], cut_at]
        if frame.started is False:
            self.rx_done.append(frame)
            return
        try:
            frame.outcome = self.model.receive(frame.data, frame.mac_error, beats=beats, cut=frame.cut, started=frame.started)
            self.frames[frame.outcome.sequence] = frame
            if self.log_frames:
                outcome = frame.outcome
                self.log.info(
                    "frame %d '%s' of %d bytes in cycles %d to %d: module %d, %s",
                    outcome.sequence,
                    frame.note,
                    len(frame.data),
                    frame.beats[0],
                    frame.beats[-1],
                    outcome.module,
                    c.DROP_NAMES.get(outcome.reason, "transmitted"),
                )
        except Exception as failure:
            self.error(f"the model cannot predict frame '{frame.note}' of {len(frame.data)} bytes: {failure!r}")
        self.rx_done.append(frame)

    # Transmitted packets against the model, packet by packet in each module's order
    async def scoreboard(self):
        while True:
            received = await self.tx.recv()
            while not self.tx_packets:
                await FallingEdge(self.dut.clk)
            timing = self.tx_packets.popleft()
            data = bytes(received.tdata)
            destinations = {received.tdest} if isinstance(received.tdest, int) else set(received.tdest)
            tdest = min(destinations)
            if len(destinations) > 1 or tdest != timing.module:
                self.error(f"tdest {sorted(destinations)} in one packet, {timing.module} on its first beat")
            if self.check_tx:
                self.board.check(tdest, data, timing)

    @staticmethod
    def describe_mismatch(module, outcome, data) -> str:
        expected = outcome.sent
        offset = next((i for i, (a, b) in enumerate(zip(expected, data)) if a != b), min(len(expected), len(data)))
        return (
            f"module {module} frame {outcome.sequence}: {len(data)} bytes sent, {len(expected)} expected, "
            f"first difference at byte {offset} (expected {expected[offset:offset + 8].hex()}, "
            f"seen {data[offset:offset + 8].hex()}), model trace {outcome.trace}"
        )

    # Reset and init
    async def reset(self, cycles: int = 8, flush: bool = False):
        """Hold reset for some cycles. flush drops every frame, record and credit not yet sent."""
        self.dut.rst_n.value = 0
        if flush:
            for source in self.input_sources():
                source.clear()
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.model.reset()
        self.launches.clear()
        self.board.forget()
        self.frames.clear()
        self.clear_traffic()
        self.clear_first_transfers()
        self.dut.rst_n.value = 1

    async def wait_init(self):
        for waited in range(0, INIT_TIMEOUT_CYCLES, 1000):
            if await self.read(c.REG_STATUS) & c.STATUS_INIT_DONE:
                self.log.info("cycle %d: init sweep done", self.cycle)
                return
            if waited % 8000 == 0:
                self.log.info("cycle %d: init sweep running", self.cycle)
            await ClockCycles(self.dut.clk, 1000)
        raise AssertionError(f"STATUS.INIT_DONE not set {INIT_TIMEOUT_CYCLES} cycles after reset")

    async def start(self, cycles: int = 8):
        await self.reset(cycles)
        await self.wait_init()
        self.rx_ready_low = 0

    async def wait_until(self, cycle: int):
        while self.cycle < cycle:
            await FallingEdge(self.dut.clk)

    async def count_tx(self, cycles: int) -> int:
        """Packets that leave within the next cycles."""
        before = self.tx_count
        await ClockCycles(self.dut.clk, cycles)
        return self.tx_count - before

    # Registers
    async def read(self, address: int) -> int:
        async with self.register_lock:
            response = await self.axil.read(address, 4)
        if response.resp != AxiResp.OKAY:
            self.error(f"read of {address:#06x} answered {response.resp}")
        return int.from_bytes(response.data, "little")

    async def write(self, address: int, value: int):
        async with self.register_lock:
            response = await self.axil.write(address, value.to_bytes(4, "little"))
        if response.resp != AxiResp.OKAY:
            self.error(f"write of {address:#06x} answered {response.resp}")

    async def read_counter(self, module: int, index: int) -> int:
        address = c.counter_address(module, index)
        async with self.register_lock:
            low = await self.axil.read(address, 4)
            high = await self.axil.read(address + 4, 4)
        return int.from_bytes(low.data, "little") | int.from_bytes(high.data, "little") << 32

    # Configuration through the management stream, applied to the model in the same order
    async def configure_words(self, words, wait: bool = True):
        self.model.load_words(words)
        self.note_drop_mode_records(words)
        for frame_words in split_records(words):
            await self.mgmt.send(record_frame(frame_words))
        if wait:
            await self.sync()

    async def configure(self, builder, wait: bool = True):
        await self.configure_words(builder.words(), wait)

    async def load_image(self, path, wait: bool = True):
        await self.configure_words(read_image(path), wait)

    async def sync(self, timeout: int = 20000):
        """Send a sync record and wait until SYNC_COUNT counts it."""
        target = self.model.config.sync_count + 1
        await self.configure_words([(c.OP_SYNC << 60, True, True)], wait=False)
        for _ in range(0, timeout, 50):
            if await self.read(c.REG_SYNC_COUNT) >= target:
                return
            await ClockCycles(self.dut.clk, 50)
        raise AssertionError(f"sync record {target} not completed in {timeout} cycles")

    # Credits
    @staticmethod
    def credit_frame(module: int, count: int) -> AxiStreamFrame:
        value = (count & 0xFFFF) << 16 | module & 0x3F
        return AxiStreamFrame(value.to_bytes(4, "little"))

    async def post_credits(self, module: int, count: int):
        await self.credit_source.send(self.credit_frame(module, count))

    async def post_all_credits(self, count: int = CREDIT_MAX, modules=range(c.N_MODULES)):
        for module in modules:
            await self.post_credits(module, count)
        await self.credit_source.wait()

    # Frames
    def send_nowait(self, data: bytes, mac_error: bool = False, note: str = ""):
        self.sent.append(SentFrame(bytes(data), mac_error, False, note))
        self.rx.send_nowait(AxiStreamFrame(bytes(data), tuser=frame_tuser(len(data), True, mac_error)))

    async def send(self, data: bytes, mac_error: bool = False, note: str = ""):
        self.sent.append(SentFrame(bytes(data), mac_error, False, note))
        await self.rx.send(AxiStreamFrame(bytes(data), tuser=frame_tuser(len(data), True, mac_error)))

    async def send_cut(self, partial: bytes, following: bytes, note: str = ""):
        """Whole beats of a frame, then a new frame whose start beat cuts it."""
        if len(partial) % c.WORD_BYTES:
            raise ValueError("a cut frame is made of whole beats")
        self.sent.append(SentFrame(bytes(partial), False, True, note))
        self.sent.append(SentFrame(bytes(following), False, False, "after a cut"))
        tuser = frame_tuser(len(partial), True, False) + frame_tuser(len(following), True, False)
        await self.rx.send(AxiStreamFrame(bytes(partial) + bytes(following), tuser=tuser))

    async def send_stray(self, data: bytes):
        """Beats without a start bit, as the rest of a frame cut by a reset."""
        await self.rx.send(AxiStreamFrame(bytes(data), tuser=frame_tuser(len(data), False, False)))

    async def wait_rx_idle(self):
        for source in self.receive_sources():
            await source.wait()
        await FallingEdge(self.dut.clk)

    # End-of-test checks
    async def drain(self, timeout: int = DRAIN_TIMEOUT_CYCLES):
        """Wait until every frame sent has been received and every expected packet has left."""
        for source in self.receive_sources():
            await source.wait()
        last_progress, progress = self.cycle, None
        while self.receive_outstanding() or self.model.pending():
            state = (self.receive_outstanding(), self.model.pending())
            if state != progress:
                progress, last_progress = state, self.cycle
            if self.cycle - last_progress > timeout:
                waiting = self.board.missing()
                raise AssertionError(f"no progress for {timeout} cycles, packets still expected per module: {waiting}")
            await ClockCycles(self.dut.clk, 20)
        await self.settle_undecided(timeout)
        await ClockCycles(self.dut.clk, COUNTER_SETTLE_CYCLES)
        if self.unmatched_tx():
            self.error(f"{self.unmatched_tx()} packets left that the model does not expect")

    async def settle_undecided(self, timeout: int = DRAIN_TIMEOUT_CYCLES):
        """Wait for the buffer to empty, then take every undecided packet still expected as dropped.

        Cells are freed only after their packet has left, so an empty buffer
        means that every admitted packet has left.
        """
        if not self.model.undecided_count():
            return
        self.log.info("cycle %d: %d packets with an open buffer answer, waiting for the buffer to empty", self.cycle, self.model.undecided_count())
        deadline = self.cycle + timeout
        while any(outcome.undecided for queue in self.model.expected for outcome in queue):
            held = await self.read(c.REG_BUFFER_HELD)
            reserved = await self.read(c.REG_BUFFER_RESERVED)
            if held == 0 and reserved == 0:
                await ClockCycles(self.dut.clk, EMPTY_BUFFER_TAIL_CYCLES)
                self.model.close_undecided()
                break
            if self.cycle > deadline:
                self.error(f"buffer still holds {held} cells and {reserved} reserved {timeout} cycles after the drain")
                return
            await ClockCycles(self.dut.clk, UNDECIDED_POLL_CYCLES)

    async def resolve_open_drops(self, modules=range(c.N_MODULES)):
        """Reasons of the drops whose buffer answer was open, from the drop counters."""
        for module in modules:
            if not self.model.unresolved[module]:
                continue
            reasons = set().union(*(outcome.choices for outcome in self.model.unresolved[module]))
            counters = {reason: await self.read_counter(module, 3 + reason) for reason in reasons}
            self.log.info("module %d: %d drops with an open reason, counters %s", module, len(self.model.unresolved[module]), counters)
            self.model.resolve_drops(module, counters)

    async def check_counters(self, modules=range(c.N_MODULES)):
        await self.resolve_open_drops(modules)
        checked = 0
        for module in modules:
            for index in range(c.N_ALL_COUNTERS):
                seen = await self.read_counter(module, index)
                expected = self.model.counters[module][index]
                if seen != expected:
                    self.error(f"counter {index} of module {module} reads {seen}, model {expected}")
                checked += 1
        self.log.info("%d counters checked against the model", checked)

    async def audit_cells(self):
        """Nothing held or reserved after the traffic has drained, and every cell free."""
        free = await self.read(c.REG_BUFFER_FREE)
        reserved = await self.read(c.REG_BUFFER_RESERVED)
        held = await self.read(c.REG_BUFFER_HELD)
        self.log.info("cell audit: free %d, reserved %d, held %d", free, reserved, held)
        if (free, reserved, held) != (c.N_CELLS, 0, 0):
            self.error(f"cell audit: free {free}, reserved {reserved}, held {held}, expected {c.N_CELLS}, 0, 0")

    async def finish(self, modules=range(c.N_MODULES)):
        await self.drain()
        await self.check_counters(modules)
        await self.audit_cells()
        self.assert_clean()

    def report_launches(self):
        self.log.info(
            "%d egress launches observed, %d M4 readings checked, %d of them against the buffer counts and the rest against the quota, %d outside the model's bound",
            len(self.launches),
            self.usage_checked,
            self.usage_tallied,
            len(self.usage_misses),
        )

    # Descriptor handed to egress, doc/buffer.rst "Ports" (o_enq_valid, o_enq)
    def find_scope(self, names, depth: int = 4):
        """First scope under the DUT that has every named signal, searched breadth first."""
        queue = deque([(self.dut, 0)])
        while queue:
            handle, level = queue.popleft()
            if all(self.has_signal(handle, name) for name in names):
                return handle
            if level == depth:
                continue
            try:
                children = [child for child in handle if isinstance(child, HierarchyObject)]
            except TypeError:
                continue
            queue.extend((child, level + 1) for child in children)
        return None

    @staticmethod
    def has_signal(handle, name: str) -> bool:
        try:
            getattr(handle, name)
            return True
        except AttributeError:
            return False

    async def watch_enqueue(self):
        """Record (cycle, module) of every descriptor the buffer hands to egress."""
        self.enqueues = []
        scope = self.find_scope(["o_enq_valid", "o_enq"])
        if scope is None:
            self.log.warning("no scope with o_enq_valid and o_enq: enqueue latency not probed")
            return None
        self.log.info("enqueue probe on %s", scope._path)
        cocotb.start_soon(self.enqueue_monitor(scope))
        return scope

    async def enqueue_monitor(self, scope):
        reset_n, enq_valid, enq = reader(self.dut.rst_n), reader(scope.o_enq_valid), reader(scope.o_enq)
        falling_edge = FallingEdge(self.dut.clk)
        while True:
            await falling_edge
            if reset_n() and enq_valid():
                self.enqueues.append((self.cycle, enq() >> ENQ_MODULE_LSB & ENQ_MODULE_MASK))

    def report_outcomes(self):
        """Frames per outcome, as a summary in the log."""
        summary = {}
        for frame in self.rx_done:
            if frame.outcome is None:
                continue
            name = c.DROP_NAMES.get(frame.outcome.reason, "transmitted")
            summary[name] = summary.get(name, 0) + 1
        self.log.info("outcomes of %d frames: %s", len(self.rx_done), summary)
        self.log.info("packets checked: %d", len(self.tx_checked))

    def assert_clean(self):
        self.report_launches()
        for name, count in self.accepted_in_reset.items():
            if count:
                self.error(f"{name} accepted {count} transfers while reset was asserted")
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: " + "; ".join(self.errors[:5]))
