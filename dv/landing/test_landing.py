"""Landing buffer unit tests on the NIC and switch shapes."""

import json
import os

import pytest

from dv.common.harness import run_unit

FORMAL_CHECKS = [
    "dv/formal/mns_fifo_check.sv",
    "dv/formal/mns_fifo_bind.sv",
]

BUILDS = {
    "nic": {"N_OUTPUTS": 1, "OUT_BYTES": 128},
    "switch": {"N_OUTPUTS": 4, "OUT_BYTES": 32},
}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_landing(build, monkeypatch):
    """Every cocotb test of landing_tb in one simulation per build."""
    parameters = BUILDS[build]
    monkeypatch.setenv("MNS_PARAMETERS", json.dumps(parameters))
    run_unit(
        toplevel="mns_landing",
        sources=["rtl/common/common.f", "rtl/landing/landing.f", *FORMAL_CHECKS],
        test_module="dv.landing.landing_tb",
        build_dir=f"landing/{build}",
        parameters=parameters,
        testcase=os.environ.get("LANDING_TESTCASE"),
    )
