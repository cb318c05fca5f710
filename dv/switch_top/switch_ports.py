"""Switch port set of the shared top-level sequences"""

from pathlib import Path

from dv.model.mns_model import BlockModel
from dv.switch_top.switch_env import N_PORTS, model_beats, operator_on_every_port
from dv.switch_top.switch_tb import IMAGE_DIR
from dv.top.port_set import PortSet


class SwitchPorts(PortSet):
    """Ports of the switch build, each at 50 Gb/s when all four are in the set."""

    image_dir = IMAGE_DIR
    # Ports that start a cycle apart at the same rate miss their slots in the same round, doc/switch.rst "Slots"
    idle_run = N_PORTS

    def __init__(self, ports=range(N_PORTS)):
        super().__init__()
        self.numbers = tuple(ports)

    def first_cycle(self, env) -> int:
        # Start in slot 0, so that the same frames reach the ingress in the same order in every run
        first = env.cycle + 10
        return first + -env.slot_of(first) % N_PORTS

    async def load_image(self, env, path: Path):
        await env.load_image(path)
        await env.configure(operator_on_every_port())

    async def post_credits(self, env, modules=()):
        # The switch build has no credit port and every queue counts as having credit
        return

    def port_of(self, frame):
        return frame.port

    def beats(self, frame) -> list:
        return model_beats(frame)

    def reference_model(self, image: Path) -> BlockModel:
        model = BlockModel(instant_egress=True, outputs=N_PORTS)
        model.load_image(image)
        model.load_words(operator_on_every_port().words())
        return model

    def reference_receive(self, model: BlockModel, frame):
        return model.receive(frame.data, frame.mac_error, beats=self.beats(frame), cut=frame.cut, port=frame.port)
