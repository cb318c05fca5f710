"""Switch top-level testbench environment"""

from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource

from dv.model.image import ImageBuilder
from dv.model.mns_model import BlockModel
from dv.model.mns_model import constants as c
from dv.top.fast_axis import BeatAxiStreamSink, BeatAxiStreamSource, reader
from dv.top.top_env import CREDIT_MAX, NicEnv, SentFrame

N_PORTS = 4
BEAT_BYTES = 32
BEATS_PER_WORD = c.WORD_BYTES // BEAT_BYTES
# doc/switch.rst "Slots": a word completed in cycle c waits at least until c + 2
WORD_READY_DELAY = 2
# The ingress sees a word one cycle after the NIC port would have accepted its beat
WORD_TO_NIC_BEAT = 1
# 200 Gb/s at 2.5 ns is 500 bits per cycle on the wire, shared by the four ports
WIRE_BITS_PER_CYCLE = 500


def model_beats(frame) -> list:
    """Cycles the model takes for the words of a received frame."""
    return [word - WORD_TO_NIC_BEAT for word in frame.words]


def beat_tuser(length: int, start: bool = True, mac_error: bool = False) -> list:
    """tuser per byte of 32-byte beats: start on the first beat, MAC error on the last."""
    beats = max(1, -(-length // BEAT_BYTES))
    tuser = []
    for beat in range(beats):
        value = (2 if start and beat == 0 else 0) | (1 if mac_error and beat == beats - 1 else 0)
        tuser += [value] * min(BEAT_BYTES, length - beat * BEAT_BYTES)
    return tuser


@dataclass
class PortTx:
    first: int
    last: int
    module: int
    beats: int
    port: int


class PortState:
    """Receive side of one port: frames sent, the open frame and the word schedule."""

    def __init__(self):
        self.sent = deque()
        self.open_frame = None
        self.cut_frame = None
        self.word_beats = 0
        self.last_word = None
        self.words = []
        self.ready_low = 0
        self.waiting = 0
        self.start_wait_max = 0
        self.frame_waits = 0

    def clear(self):
        self.sent.clear()
        self.open_frame = None
        self.cut_frame = None
        self.waiting = 0
        self.word_beats = 0
        self.last_word = None
        self.words = []


class SwitchEnv(NicEnv):
    """Four receive and four transmit ports around the shared model, scoreboard and checks."""

    IDLE_INPUTS = (
        *(f"rx{port}_tvalid" for port in range(N_PORTS)),
        "mgmt_tvalid",
        "axil_arvalid",
        "axil_awvalid",
        "axil_wvalid",
    )

    def __init__(self, dut, connect_axil: bool = True):
        self.ports = [PortState() for _ in range(N_PORTS)]
        self.handoff = []
        self.long_frames = []
        self.slot_origin = None
        self.tx_open = [None] * N_PORTS
        self.tx_queues = [deque() for _ in range(N_PORTS)]
        self.tx_port_count = [0] * N_PORTS
        self.tx_port_bytes = [0] * N_PORTS
        self.tx_seen = []
        self.side_modules = set()
        self.side_frames = []
        self.side_packets = []
        super().__init__(dut, connect_axil)

    def new_model(self) -> BlockModel:
        return BlockModel(outputs=N_PORTS)

    def attach(self):
        dut = self.dut
        source_reset = dut.rst_n if self.source_reset else None
        sink_reset = dut.rst_n if self.sink_reset else None
        self.rx_ports = [
            BeatAxiStreamSource(AxiStreamBus.from_prefix(dut, f"rx{port}"), dut.clk, source_reset, reset_active_level=False)
            for port in range(N_PORTS)
        ]
        self.mgmt = AxiStreamSource(AxiStreamBus.from_prefix(dut, "mgmt"), dut.clk, source_reset, reset_active_level=False)
        self.tx_ports = [
            self.tx_sink_class(AxiStreamBus.from_prefix(dut, f"tx{port}"), dut.clk, sink_reset, reset_active_level=False)
            for port in range(N_PORTS)
        ]
        for stream in (*self.rx_ports, self.mgmt, *self.tx_ports):
            stream.log.setLevel("WARNING")
        self.rx = self.rx_ports[0]
        self.tx = self.tx_ports[0]
        self.axil = None
        if self.connect_axil_later:
            self.connect_axil()
        cocotb.start_soon(self.monitor())
        for port in range(N_PORTS):
            cocotb.start_soon(self.port_scoreboard(port))

    def input_sources(self) -> list:
        return [*self.rx_ports, self.mgmt]

    def receive_sources(self) -> list:
        return list(self.rx_ports)

    def receive_outstanding(self) -> int:
        waiting = sum(len(state.sent) + (state.open_frame is not None) + (state.cut_frame is not None) for state in self.ports)
        return waiting + len(self.handoff)

    def unmatched_tx(self) -> int:
        return sum(len(queue) for queue in self.tx_queues)

    def clear_traffic(self):
        for state in self.ports:
            state.clear()
        self.handoff.clear()
        self.long_frames.clear()
        self.tx_open = [None] * N_PORTS
        for queue in self.tx_queues:
            queue.clear()

    def clear_first_transfers(self):
        names = [f"rx{port}" for port in range(N_PORTS)] + ["mgmt"]
        self.first_ready = {name: None for name in names}
        self.first_accept = {name: None for name in names}
        self.accepted_in_reset = {name: 0 for name in names}

    @property
    def rx_ready_low(self) -> int:
        return sum(state.ready_low for state in self.ports)

    @rx_ready_low.setter
    def rx_ready_low(self, value: int):
        for state in getattr(self, "ports", []):
            state.ready_low = value
            state.waiting = 0
            state.start_wait_max = 0
            state.frame_waits = 0

    def check_ready(self, limit: int = 3):
        """tready low only in front of a start beat, and for at most limit cycles, doc/switch.rst "Line rate"."""
        for port, state in enumerate(self.ports):
            self.log.info(
                "port %d: tready low for %d cycles with tvalid high, longest wait before a start beat %d",
                port,
                state.ready_low,
                state.start_wait_max,
            )
            if state.start_wait_max > limit:
                self.error(f"port {port} held a start beat for {state.start_wait_max} cycles")
            if state.frame_waits:
                self.error(f"port {port} held tready low for {state.frame_waits} cycles inside frames")

    # Slots of the port stage, doc/switch.rst "Slots"
    def slot_of(self, cycle: int) -> int:
        return (cycle - self.slot_origin) % N_PORTS

    def next_slot(self, port: int, cycle: int) -> int:
        """First cycle at or after cycle that belongs to the port."""
        return cycle + (port - self.slot_of(cycle)) % N_PORTS

    # Clocked monitor, a transfer seen at the falling edge happens at the next rising edge
    async def monitor(self):
        dut = self.dut
        reset_n = reader(dut.rst_n)
        streams = {
            f"rx{port}": (reader(getattr(dut, f"rx{port}_tvalid")), reader(getattr(dut, f"rx{port}_tready")))
            for port in range(N_PORTS)
        }
        streams["mgmt"] = (reader(dut.mgmt_tvalid), reader(dut.mgmt_tready))
        mgmt_user, mgmt_data = reader(dut.mgmt_tuser), reader(dut.mgmt_tdata)
        rx_user = [reader(getattr(dut, f"rx{port}_tuser")) for port in range(N_PORTS)]
        rx_last = [reader(getattr(dut, f"rx{port}_tlast")) for port in range(N_PORTS)]
        rx_keep = [reader(getattr(dut, f"rx{port}_tkeep")) for port in range(N_PORTS)]
        tx = [
            tuple(reader(getattr(dut, f"tx{port}_{name}")) for name in ("tvalid", "tready", "tlast", "tdest", "tkeep", "tuser"))
            for port in range(N_PORTS)
        ]
        launch_valid = self.launch_readers()
        falling_edge = FallingEdge(dut.clk)
        while True:
            await falling_edge
            self.cycle += 1

            # A reset written at a falling edge is read back one edge later, so cycle 0 is the one before
            if not reset_n():
                self.slot_origin = None
                for name, (valid, ready) in streams.items():
                    if valid() and ready():
                        self.accepted_in_reset[name] += 1
                continue
            if self.slot_origin is None:
                self.slot_origin = self.cycle - 1

            # Egress launches, handed to the model in the block's order
            if launch_valid():
                self.on_launch()

            # Input streams, read only where a transfer is offered
            for name, (valid, ready) in streams.items():
                if not valid():
                    continue
                ready_now = bool(ready())
                if ready_now and self.first_ready[name] is None:
                    self.first_ready[name] = self.cycle
                if ready_now and self.first_accept[name] is None:
                    self.first_accept[name] = self.cycle
                if name == "mgmt":
                    if ready_now and mgmt_user():
                        self.mgmt_headers.append((self.cycle, mgmt_data()))
                    continue
                port = int(name[2:])
                state = self.ports[port]
                if not ready_now:
                    state.ready_low += 1
                    state.waiting += 1
                    continue
                tuser = rx_user[port]()
                if tuser & 2:
                    state.start_wait_max = max(state.start_wait_max, state.waiting)
                elif state.open_frame is not None:
                    state.frame_waits += state.waiting
                state.waiting = 0
                self.on_port_beat(port, tuser, bool(rx_last[port]()), rx_keep[port]())
            if self.handoff or self.long_frames:
                self.hand_over()

            # Transmit beats, the start bit on the first beat of each packet only
            for port, (valid, ready, last, dest, keep, user) in enumerate(tx):
                if not (valid() and ready()):
                    continue
                start = bool(user())
                if start != (self.tx_open[port] is None):
                    self.start_bit_error(start, 0 if self.tx_open[port] is None else self.tx_open[port].beats, port)
                if self.tx_open[port] is None:
                    self.tx_open[port] = PortTx(self.cycle, self.cycle, dest(), 0, port)
                packet = self.tx_open[port]
                packet.beats += 1
                if last():
                    self.tx_port_bytes[port] += BEAT_BYTES * (packet.beats - 1) + bin(keep()).count("1")
                    packet.last = self.cycle
                    self.tx_queues[port].append(packet)
                    self.tx_port_count[port] += 1
                    self.tx_count += 1
                    self.tx_open[port] = None

    def on_port_beat(self, port: int, tuser: int, last: bool, keep: int):
        state = self.ports[port]

        # A start beat is taken only in the cycle before the port's slot, doc/switch.rst "Phase rule"
        if tuser & 2 and self.slot_of(self.cycle + 1) != port:
            self.error(f"port {port} took a first beat in cycle {self.cycle}, slot {self.slot_of(self.cycle)}")

        if tuser & 2:
            if state.open_frame is not None and state.open_frame.cut:
                self.cut_open_frame(state)
            elif state.open_frame is not None:
                self.error(f"port {port}: frame '{state.open_frame.note}' was cut by a new start beat")
                state.open_frame = None

            # A start beat completes the word being filled, doc/switch.rst "Packing"
            state.word_beats = 0
            if not state.sent:
                self.error(f"port {port}: a frame arrived that the test did not send")
            else:
                state.open_frame = state.sent.popleft()
                state.open_frame.beats = []
                state.words = []
                state.open_frame.words = state.words
                state.open_frame.port = port
                state.open_frame.started = None
                if len(state.open_frame.data) > c.WINDOW_BYTES and state.open_frame.note != "side":
                    self.long_frames.append(state.open_frame)

        # Words complete at four beats, a short beat or the last beat
        state.word_beats += 1
        if state.word_beats == BEATS_PER_WORD or last or keep != (1 << BEAT_BYTES) - 1:
            earliest = self.next_slot(port, self.cycle + WORD_READY_DELAY)
            if state.last_word is not None:
                earliest = max(earliest, state.last_word + N_PORTS)
            state.last_word = earliest
            state.word_beats = 0
            if state.open_frame is not None:
                state.words.append(earliest)
                if state.cut_frame is not None:
                    self.end_cut_frame(state, port, earliest)
        if state.open_frame is not None:
            state.open_frame.beats.append(self.cycle)
            if last:
                frame, state.open_frame = state.open_frame, None
                frame.words = state.words
                frame.port = port
                self.handoff.append(frame)

    @staticmethod
    def cut_open_frame(state: PortState):
        """Hold a frame cut by a start beat until the first word of the cutting frame is scheduled."""
        frame, state.open_frame = state.open_frame, None
        frame.words = list(state.words)
        frame.partial_word = state.word_beats != 0
        state.cut_frame = frame

    def end_cut_frame(self, state: PortState, port: int, start_word: int):
        """The ingress ends a cut frame at the start word, so that word takes the place of its last word."""
        frame, state.cut_frame = state.cut_frame, None
        words = frame.words if frame.partial_word else frame.words[:-1]
        frame.words = [*words, start_word]
        frame.port = port
        self.handoff.append(frame)

    def hand_over(self):
        """Give the model each word that asks for cells or writes one, in the order the words reach the ingress.

        A long frame asks at its second word and a short one at its last, so
        a long frame of one port can ask before a short frame of another
        port ends, doc/interface.rst "Buffer admission".
        """
        due = []
        for frame in self.long_frames:
            known = sum(1 for word in frame.words if word <= self.cycle)
            if frame.started is None and known >= 2:
                due.append((frame.words[1], frame, "ask"))
            elif frame.started is not None and known > frame.words_given:
                due.append((frame.words[known - 1], frame, "write"))
        due += [(frame.words[-1], frame, "end") for frame in self.handoff if frame.words[-1] <= self.cycle]
        for _, frame, step in sorted(due, key=lambda item: item[0]):
            if step == "end":
                self.handoff.remove(frame)
                if frame in self.long_frames:
                    self.long_frames.remove(frame)
                self.finish_port_frame(frame)
            elif step == "ask":
                self.start_long_frame(frame)
            else:
                self.advance_long_frame(frame)

    def known_beats(self, frame) -> list:
        return [word - WORD_TO_NIC_BEAT for word in frame.words if word <= self.cycle]

    def start_long_frame(self, frame):
        beats = self.known_beats(frame)
        frame.words_given = len(beats)
        try:
            frame.started = self.model.start_long(frame.data, frame.mac_error, beats, cut=frame.cut, port=frame.port)
        except Exception as failure:
            self.error(f"the model cannot ask for frame '{frame.note}' of {len(frame.data)} bytes: {failure!r}")
            self.long_frames.remove(frame)

    def advance_long_frame(self, frame):
        beats = self.known_beats(frame)
        frame.words_given = len(beats)
        self.model.advance_long(frame.started, beats)

    def finish_port_frame(self, frame):
        # Keep side frames from the model, which cannot place records sent between them
        if frame.note == "side":
            self.side_frames.append(frame)
            return
        beats = model_beats(frame)
        started = getattr(frame, "started", None)
        try:
            frame.outcome = self.model.receive(
                frame.data, frame.mac_error, beats=beats, cut=frame.cut, port=frame.port, started=started
            )
            self.frames[frame.outcome.sequence] = frame
            if self.log_frames:
                outcome = frame.outcome
                self.log.info(
                    "frame %d '%s' of %d bytes on port %d in cycles %d to %d: module %d, %s",
                    outcome.sequence,
                    frame.note,
                    len(frame.data),
                    frame.port,
                    frame.beats[0],
                    frame.beats[-1],
                    outcome.module,
                    c.DROP_NAMES.get(outcome.reason, f"output {outcome.port}"),
                )
        except Exception as failure:
            self.error(f"the model cannot predict frame '{frame.note}' of {len(frame.data)} bytes: {failure!r}")
        self.rx_done.append(frame)

    # Transmitted packets against the model, in each module's order on each output
    async def port_scoreboard(self, port: int):
        sink = self.tx_ports[port]
        while True:
            received = await sink.recv()
            while not self.tx_queues[port]:
                await FallingEdge(self.dut.clk)
            timing = self.tx_queues[port].popleft()
            data = bytes(received.tdata)
            destinations = {received.tdest} if isinstance(received.tdest, int) else set(received.tdest)
            tdest = min(destinations)
            if len(destinations) > 1 or tdest != timing.module:
                self.error(f"output {port}: tdest {sorted(destinations)} in one packet, {timing.module} first")
            self.tx_seen.append((tdest, port, data))
            if tdest in self.side_modules:
                self.side_packets.append((data, timing))
                continue
            if self.check_tx:
                self.board.check(tdest, data, timing, port)

    # Frames
    def frame_for_port(self, port: int, data: bytes, mac_error: bool, note: str):
        self.ports[port].sent.append(SentFrame(bytes(data), mac_error, False, note))
        return AxiStreamFrame(bytes(data), tuser=beat_tuser(len(data), True, mac_error))

    def send_nowait(self, data: bytes, mac_error: bool = False, note: str = "", port: int = 0):
        self.rx_ports[port].send_nowait(self.frame_for_port(port, data, mac_error, note))

    async def send(self, data: bytes, mac_error: bool = False, note: str = "", port: int = 0):
        await self.rx_ports[port].send(self.frame_for_port(port, data, mac_error, note))

    async def send_cut(self, partial: bytes, following: bytes, note: str = "", port: int = 0):
        """Whole beats of a frame, then a new frame whose start beat cuts it."""
        if len(partial) % BEAT_BYTES:
            raise ValueError("a cut frame is made of whole beats")
        self.ports[port].sent.append(SentFrame(bytes(partial), False, True, note))
        self.ports[port].sent.append(SentFrame(bytes(following), False, False, "after a cut"))
        tuser = beat_tuser(len(partial), True, False) + beat_tuser(len(following), True, False)
        await self.rx_ports[port].send(AxiStreamFrame(bytes(partial) + bytes(following), tuser=tuser))

    async def send_stray(self, data: bytes, port: int = 0):
        """Beats without a start bit, as the rest of a frame cut by a reset."""
        await self.rx_ports[port].send(AxiStreamFrame(bytes(data), tuser=beat_tuser(len(data), False, False)))

    def outputs(self, first: int = 0, last: int | None = None) -> dict:
        """Packets per (module, output), in order, between two marks of tx_seen."""
        packets = {}
        for module, port, data in self.tx_seen[first:last]:
            packets.setdefault((module, port), []).append(data)
        return packets

    def port_backlog(self, port: int) -> int:
        return len(self.ports[port].sent)

    async def wait_port_backlog(self, port: int, limit: int):
        while self.port_backlog(port) > limit:
            await ClockCycles(self.dut.clk, 1)


class PortOffered:
    """Frames from a chooser on every port at 50 Gb/s each, until the chooser gives none or the run is stopped.

    choose(port, index) returns (frame, note) or None. Port p starts p
    cycles after port 0, so that their start beats meet their phases in
    turn.
    """

    def __init__(self, env: SwitchEnv, choose):
        self.env = env
        self.choose = choose
        self.stopped = False

    async def run(self, start: int | None = None):
        first = self.env.cycle + 10 if start is None else start

        # Start in slot 0, so that the same lanes reach the ingress in the same order in every run
        first += -self.env.slot_of(first) % N_PORTS
        cursors = [float(first + port) for port in range(N_PORTS)]
        sent = [0] * N_PORTS
        live = set(range(N_PORTS))
        while live and not self.stopped:
            port = min(live, key=lambda candidate: (cursors[candidate], candidate))
            choice = self.choose(port, sent[port])
            if choice is None:
                live.discard(port)
                continue
            frame, note = choice
            await self.env.wait_until(int(cursors[port]) - 1)
            self.env.send_nowait(frame, note=note, port=port)
            cursors[port] += wire_cycles(len(frame), N_PORTS)
            sent[port] += 1
        await self.env.wait_rx_idle()


def deal(frames) -> list:
    """A list of (frame, note) dealt to the four ports in turn."""
    return [list(frames[port::N_PORTS]) for port in range(N_PORTS)]


async def offer_on_ports(env: SwitchEnv, lanes, start: int | None = None):
    """One list of (frame, note) per port, each port at 50 Gb/s."""
    await PortOffered(env, lambda port, index: lanes[port][index] if index < len(lanes[port]) else None).run(start)


def operator_on_every_port(builder: ImageBuilder | None = None) -> ImageBuilder:
    """Module 32 as the default of every port, where the tenant image names port 0 only."""
    builder = builder or ImageBuilder()
    for port in range(N_PORTS):
        builder.port_default(port, c.OPERATOR_MODULE)
    return builder


def wire_cycles(stream_bytes: int, share: int = 1) -> float:
    """Cycles per frame at 200 Gb/s (500 bits per cycle on the wire) times share."""
    return (stream_bytes + c.FCS_BYTES + c.WIRE_OVERHEAD_BYTES) * 8 * share / WIRE_BITS_PER_CYCLE


class HeldQueuesEnv(SwitchEnv):
    """Queues with a quantum of zero are never served, doc/egress.rst "Scheduling".

    The model sees such a queue as one without credit, so no cell of it can
    be freed and admission stays exact up to the limits. The credits are
    given when the quanta are restored.
    """

    def new_model(self) -> BlockModel:
        model = super().new_model()
        model.credits_unlimited = False
        return model

    async def restore_quanta(self, quanta: dict):
        """Write the quantum of each (module, output) and let the model free their cells from then on."""
        builder = ImageBuilder()
        for (module, output), quantum in quanta.items():
            builder.dwrr_quantum(module, quantum, output)
        await self.configure_serving(builder, {module for module, _ in quanta})

    async def configure_serving(self, builder: ImageBuilder, modules):
        """Send quantum records, and give the model each module's credit from the cycle in which the first was accepted.

        The credit goes to the model as soon as that record is seen, because
        the block may launch the modules' packets before the sync completes,
        and the model checks M4 at each launch with the frees it knows.
        """
        first = len(self.mgmt_headers)
        sending = cocotb.start_soon(self.configure(builder))
        while len(self.mgmt_headers) <= first and not sending.done():
            await FallingEdge(self.dut.clk)
        if len(self.mgmt_headers) > first:
            accepted = self.mgmt_headers[first][0]
            for module in sorted(set(modules)):
                self.model.credit(module, CREDIT_MAX, accepted)
        await sending
