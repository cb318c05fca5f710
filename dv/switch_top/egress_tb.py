"""Switch top-level tests of the egress pipeline"""

import random

import cocotb

from dv.model.image import ImageBuilder
from dv.model.mns_model import constants as c
from dv.model.mns_model.egress_pass import PASSED, PROCESSED
from dv.model.programs import build_image
from dv.switch_top.switch_env import N_PORTS, SwitchEnv, deal, offer_on_ports
from dv.switch_top.switch_tb import PortForward, classify_all
from dv.top.egress_tb import (
    ACL_MODULE,
    ALLOWED_ADDRESSES,
    DENIED_ADDRESS,
    DISABLED_MODULE,
    INGRESS_ONLY_MODULE,
    MARK_MODULE,
    MODULES,
    SIZES,
    egress_acl,
    egress_frame,
    egress_mark,
)

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {}

FRAMES = 320


def output_of(module: int) -> int:
    return module % N_PORTS


def egress_image() -> ImageBuilder:
    """Each module forwards to its own output, with the egress programs of the NIC test."""
    builder = ImageBuilder()
    classify_all(builder, MODULES)
    build_image([PortForward(module, module % c.N_STAGES, output_of(module)) for module in MODULES], builder)
    egress = builder.egress_view()
    egress_acl(egress, ACL_MODULE, 0)
    egress_mark(egress, MARK_MODULE, 1)
    egress_mark(egress, DISABLED_MODULE, 2)
    builder.egress_enable(ACL_MODULE, 0)
    builder.egress_enable(MARK_MODULE, 0)
    builder.egress_enable(DISABLED_MODULE, 0, enable=False)
    return builder


@cocotb.test()
async def egress_acl_and_marking(dut):
    """Egress programs on four ports and outputs, every byte and counter checked."""
    env = await SwitchEnv.create(dut)
    await env.start()
    await env.configure(egress_image())
    assert not env.model.mgmt_errors, f"the model refused records of the image: {env.model.mgmt_errors}"
    generator = random.Random(22)

    # Random sizes on all four ports, with a denied destination on a share of the ACL module's frames
    frames = []
    denied = 0
    for _ in range(FRAMES):
        module = generator.choice(MODULES)
        destination = generator.choice(ALLOWED_ADDRESSES)
        if module == ACL_MODULE and generator.random() < 0.4:
            destination = DENIED_ADDRESS
            denied += 1
        frames.append((egress_frame(module, generator.choice(SIZES), generator, destination), f"module {module}"))
    await offer_on_ports(env, deal(frames))
    await env.finish()
    env.report_outcomes()

    # Every launch was seen on the output of its module, with the treatment of its program
    treatments = {module: {} for module in MODULES}
    for launch in env.launches:
        if launch.output != output_of(launch.module):
            env.error(f"module {launch.module} launched on output {launch.output}")
    for frame in env.rx_done:
        outcome = frame.outcome
        if outcome is None or outcome.egress is None:
            continue
        counts = treatments[outcome.module]
        counts[outcome.egress.treatment] = counts.get(outcome.egress.treatment, 0) + 1
    launched = sum(sum(counts.values()) for counts in treatments.values())
    dut._log.info("%d launches observed, treatments per module %s", len(env.launches), treatments)
    env.assert_clean()
    assert launched == len(env.launches) == FRAMES, f"{len(env.launches)} launches seen, {launched} given to the model"
    assert env.model.counters[ACL_MODULE][c.EGRESS_DROP_COUNTER[c.DROP_PROGRAM]] == denied
    assert denied, "no frame of the ACL module was denied"
    assert set(treatments[ACL_MODULE]) == {PROCESSED}
    assert set(treatments[MARK_MODULE]) == {PROCESSED}
    assert set(treatments[DISABLED_MODULE]) == {PASSED}
    assert set(treatments[INGRESS_ONLY_MODULE]) == {PASSED}
