"""Deparser unit tests, NIC and switch builds."""

from dv.common.harness import run_unit

SOURCES = ["rtl/common/common.f", "rtl/deparser/deparser.f"]


def test_deparser_nic():
    run_unit(
        toplevel="mns_deparser",
        sources=SOURCES,
        test_module="dv.deparser.deparser_tb",
        build_dir="deparser/nic",
        parameters={"N_OUTPUTS": 1},
    )


def test_deparser_switch():
    run_unit(
        toplevel="mns_deparser",
        sources=SOURCES,
        test_module="dv.deparser.deparser_tb",
        build_dir="deparser/switch",
        parameters={"N_OUTPUTS": 4},
        testcase=["test_egress_port", "test_drops", "test_back_to_back"],
    )
