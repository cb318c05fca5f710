"""Receive ports of the sequences shared by both builds"""

from pathlib import Path

from dv.common.harness import build_root
from dv.model.mns_model import BlockModel
from dv.model.mns_model import constants as c

# 200 Gb/s at 2.5 ns is 500 bits per cycle on the wire, shared by the ports of a set
WIRE_BITS_PER_CYCLE = 500
IDLE_FRAME_BYTES = 60


class PortSet:
    """The NIC build's one receive port, which takes frames without a port number.

    A sequence written against a port set runs on either build. It deals its
    frames over the ports in turn, each port at its share of 200 Gb/s, and
    asks the set for what differs between the builds: host credits, the
    classification of untagged frames and the cycles the model takes for a
    frame.
    """

    numbers = (None,)
    image_dir = build_root() / "top_nic" / "images"
    # Idle cycles in a row at the ingress when the set sends 60-byte frames back to back
    idle_run = 1

    def __init__(self):
        self.turn = 0

    @property
    def share(self) -> int:
        return len(self.numbers)

    def next_port(self):
        port = self.numbers[self.turn % self.share]
        self.turn += 1
        return port

    def send_nowait(self, env, data: bytes, note: str = "", port=None):
        port = self.next_port() if port is None else port
        if port is None:
            env.send_nowait(data, note=note)
        else:
            env.send_nowait(data, note=note, port=port)

    async def send(self, env, data: bytes, note: str = "", port=None):
        port = self.next_port() if port is None else port
        if port is None:
            await env.send(data, note=note)
        else:
            await env.send(data, note=note, port=port)

    def wire_cycles(self, stream_bytes: int) -> float:
        """Cycles between two frames of one port of the set."""
        return (stream_bytes + c.FCS_BYTES + c.WIRE_OVERHEAD_BYTES) * 8 * self.share / WIRE_BITS_PER_CYCLE

    def first_cycle(self, env) -> int:
        return env.cycle + 10

    async def load_image(self, env, path: Path):
        await env.load_image(path)

    async def post_credits(self, env, modules=range(c.N_MODULES)):
        await env.post_all_credits(modules=modules)

    def port_of(self, frame):
        return None

    def beats(self, frame) -> list:
        """Cycles the model takes for the beats of a received frame."""
        return frame.beats

    def reference_model(self, image: Path) -> BlockModel:
        model = BlockModel(instant_egress=True)
        model.load_image(image)
        return model

    def reference_receive(self, model: BlockModel, frame):
        return model.receive(frame.data, frame.mac_error, beats=self.beats(frame), cut=frame.cut)

    def offer(self, env, choose, count: int | None = None):
        return SetOffered(env, choose, self, count)

    async def offer_list(self, env, frames):
        """A fixed list of (frame, note) at 200 Gb/s."""
        await self.offer(env, lambda index: frames[index], len(frames)).run()


class SetOffered:
    """Frames drawn by a chooser and dealt over a port set, the set at 200 Gb/s.

    choose(index) gives (frame, note) in the order the frames are sent, or
    (None, None) for an idle gap of a 60-byte frame. Each port of the set
    starts one cycle after the one before it.
    """

    def __init__(self, env, choose, ports: PortSet, count: int | None = None):
        self.env = env
        self.choose = choose
        self.ports = ports
        self.count = count
        self.stopped = False

    async def run(self):
        first = self.ports.first_cycle(self.env)
        cursors = [float(first + position) for position in range(self.ports.share)]
        index = 0
        while not self.stopped and (self.count is None or index < self.count):
            position = min(range(self.ports.share), key=lambda lane: (cursors[lane], lane))
            frame, note = self.choose(index)
            await self.env.wait_until(int(cursors[position]) - 1)
            if frame is None:
                cursors[position] += self.ports.wire_cycles(IDLE_FRAME_BYTES)
            else:
                self.ports.send_nowait(self.env, frame, note, self.ports.numbers[position])
                cursors[position] += self.ports.wire_cycles(len(frame))
            index += 1
        await self.env.wait_rx_idle()
