"""Reset probe of both tops at the full and the reduced sizes

pytest collects only test_*.py below dv, so the probe stays out of make test
and runs when make reset-probe names this file.
"""

from pathlib import Path

import pytest

from dv.common.top_runner import LAYOUT_SMALL_ENVIRONMENT, cocotb_params, run_case
from dv.switch_top import test_switch_top, test_switch_top_small
from dv.top import test_top, test_top_small

HERE = Path(__file__).parent
NIC_PROBES = cocotb_params(HERE / "top", "reset_probe.py")
SWITCH_PROBES = cocotb_params(HERE / "switch_top", "reset_probe.py")


@pytest.mark.parametrize("test_module,testcase", NIC_PROBES)
def test_nic(test_module, testcase):
    run_case(test_top.build(), test_top.TOPLEVEL, test_module, testcase)


@pytest.mark.parametrize("test_module,testcase", SWITCH_PROBES)
def test_switch(test_module, testcase):
    run_case(test_switch_top.build(), test_switch_top.TOPLEVEL, test_module, testcase)


@pytest.mark.parametrize("test_module,testcase", NIC_PROBES)
def test_nic_small(test_module, testcase):
    target = test_top_small.build()
    run_case(target, test_top.TOPLEVEL, test_module, testcase, environment=LAYOUT_SMALL_ENVIRONMENT, counters=False)


@pytest.mark.parametrize("test_module,testcase", SWITCH_PROBES)
def test_switch_small(test_module, testcase):
    target = test_switch_top_small.build()
    run_case(target, test_switch_top.TOPLEVEL, test_module, testcase, environment=LAYOUT_SMALL_ENVIRONMENT, counters=False)
