"""Deparser unit tests, NIC and switch builds."""

from dv.common.harness import run_unit

SOURCES = [
    "rtl/common/common.f",
    "rtl/deparser/deparser.f",
    # Checker of the push bound proof, run here in its concurrent form
    "dv/formal/mns_deparser_push_check.sv",
    "dv/formal/mns_deparser_push_bind.sv",
]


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


def test_deparser_window_and_selection():
    """Window length, record selection and the bridged word on the ingress build."""
    run_unit(
        toplevel="mns_deparser",
        sources=SOURCES,
        test_module="dv.deparser.deparser_egress_tb",
        build_dir="deparser/nic_select",
        parameters={"N_OUTPUTS": 1},
        testcase=["test_window_length", "test_record_selection", "test_bridged_word"],
    )


def test_deparser_egress():
    """Every deparser test, and the egress ones, on the egress build."""
    run_unit(
        toplevel="mns_deparser",
        sources=SOURCES,
        test_module=["dv.deparser.deparser_tb", "dv.deparser.deparser_egress_tb"],
        build_dir="deparser/egress",
        parameters={"N_OUTPUTS": 1, "EGRESS": 1},
    )
