"""Scrub bus of the parser program."""

from dv.common.harness import run_unit


def test_parser_scrub():
    run_unit(
        toplevel="tb_parser",
        sources=["rtl/common/common.f", "rtl/parser/parser.f", "dv/parser/tb_parser.sv"],
        test_module="dv.parser.parser_scrub_tb",
        build_dir="parser_scrub",
    )


def test_parser_scrub_egress():
    run_unit(
        toplevel="tb_parser",
        sources=["rtl/common/common.f", "rtl/parser/parser.f", "dv/parser/tb_parser.sv"],
        test_module="dv.parser.parser_scrub_tb",
        build_dir="parser_scrub_egress",
        parameters={"EGRESS": 1},
        testcase="scrub_egress_select",
    )
