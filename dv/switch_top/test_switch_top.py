"""Switch top-level tests, one simulation per test on one shared build

Every module dv/switch_top/*_tb.py is a testbench of the switch top. Its
cocotb tests are collected from its source, and its KNOWN_FAILURES dict
names the tests that fail on a listed design fault, each with its reason.
"""

from pathlib import Path

import pytest

from dv.common.top_runner import BANK_CHECKS, build_top, run_case, cocotb_params

TOPLEVEL = "tb_switch_top"
SOURCES = ["rtl/switch.f", "dv/switch_top/tb_switch_top.sv", *BANK_CHECKS]
PUBLIC_SIGNALS = Path(__file__).with_name("tb_switch_top.vlt")
BUILD_DIR = "top_switch"


def build():
    return build_top(TOPLEVEL, SOURCES, PUBLIC_SIGNALS, BUILD_DIR)


@pytest.mark.parametrize("test_module,testcase", cocotb_params(Path(__file__).parent))
def test_switch_top(test_module, testcase):
    run_case(build(), TOPLEVEL, test_module, testcase)
