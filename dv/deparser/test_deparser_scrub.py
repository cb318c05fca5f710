"""Scrub bus of the deparser program."""

from dv.common.harness import run_unit


def test_deparser_scrub():
    run_unit(
        toplevel="mns_deparser",
        sources=["rtl/common/common.f", "rtl/deparser/deparser.f"],
        test_module="dv.deparser.deparser_scrub_tb",
        build_dir="deparser_scrub",
        parameters={"N_OUTPUTS": 1},
    )


def test_deparser_scrub_egress():
    run_unit(
        toplevel="mns_deparser",
        sources=["rtl/common/common.f", "rtl/deparser/deparser.f"],
        test_module="dv.deparser.deparser_scrub_tb",
        build_dir="deparser_scrub_egress",
        parameters={"N_OUTPUTS": 1, "EGRESS": 1},
        testcase="scrub_egress_select",
    )
