"""Switch top-level tests at the reduced sizes

The top is built with MNS_LAYOUT_SMALL defined into its own folder, and the
model in the simulation takes the same sizes from MNS_LAYOUT_SMALL=1. The
build has no coverage counters (dv/coverage_exclusions.txt gives the reason).
"""

import pytest

from dv.common.top_runner import LAYOUT_SMALL_DEFINE, LAYOUT_SMALL_ENVIRONMENT, build_top, run_case
from dv.switch_top.test_switch_top import PUBLIC_SIGNALS, SOURCES, TOPLEVEL

BUILD_DIR = "top_switch_small"

# Cocotb tests run at the reduced sizes, and those that fail there on a listed fault
TESTS = [
    ("dv.switch_top.switch_tb", "random_traffic"),
    ("dv.switch_top.scrub_tb", "egress_stateful_word_owner"),
    ("dv.switch_top.reset_tb", "short_resets_under_traffic"),
    ("dv.switch_top.reset_tb", "reset_cuts_transmit_packet"),
    ("dv.switch_top.reset_tb", "one_cycle_reset_with_irq_raised"),
    ("dv.switch_top.reset_tb", "one_cycle_reset_during_writes"),
]
KNOWN_FAILURES = {}


def build():
    return build_top(TOPLEVEL, SOURCES, PUBLIC_SIGNALS, BUILD_DIR, defines=[LAYOUT_SMALL_DEFINE], counters=False)


def params():
    marks = {name: [pytest.mark.xfail(reason=reason, strict=False)] for name, reason in KNOWN_FAILURES.items()}
    return [
        pytest.param(module, name, id=f"{module.rsplit('.', 1)[1]}.{name}", marks=marks.get(name, [])) for module, name in TESTS
    ]


@pytest.mark.parametrize("test_module,testcase", params())
def test_switch_top_small(test_module, testcase):
    run_case(build(), TOPLEVEL, test_module, testcase, environment=LAYOUT_SMALL_ENVIRONMENT, counters=False)
