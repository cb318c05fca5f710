"""Egress unit tests on the NIC and switch shapes."""

import json
import os

import pytest

from dv.common.harness import run_unit

# Checkers of the formal proofs, run here in their concurrent form
FORMAL_CHECKS = [
    "dv/formal/mns_fifo_check.sv",
    "dv/formal/mns_fifo_bind.sv",
    "dv/formal/mns_egress_queues_check.sv",
    "dv/formal/mns_egress_queues_bind.sv",
    "dv/formal/mns_egress_dwrr_check.sv",
    "dv/formal/mns_egress_dwrr_bind.sv",
    "dv/formal/mns_egress_launch_check.sv",
    "dv/formal/mns_egress_launch_bind.sv",
]

BUILDS = {
    "nic": {"N_OUTPUTS": 1},
    "switch": {"N_OUTPUTS": 4},
}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_egress(build, monkeypatch):
    """Every cocotb test of egress_tb in one simulation per build."""
    parameters = BUILDS[build]
    monkeypatch.setenv("MNS_PARAMETERS", json.dumps(parameters))
    run_unit(
        toplevel="mns_egress",
        sources=["rtl/common/common.f", "rtl/egress/egress.f", *FORMAL_CHECKS],
        test_module="dv.egress.egress_tb",
        build_dir=f"egress/{build}",
        parameters=parameters,
        testcase=os.environ.get("EGRESS_TESTCASE"),
    )
