"""Switch port stage unit tests."""

import os

from dv.common.harness import run_unit


def test_switch_port():
    """Every cocotb test of switch_port_tb in one simulation of mns_switch_port."""
    run_unit(
        toplevel="mns_switch_port",
        sources=["rtl/common/mns_pkg.sv", "rtl/ingress/mns_switch_pkg.sv", "rtl/ingress/mns_switch_port.sv"],
        test_module="dv.switch_port.switch_port_tb",
        build_dir="switch_port/port",
        testcase=os.environ.get("SWITCH_PORT_TESTCASE"),
    )


def test_switch_port_into_ingress():
    """The port stage feeding mns_ingress with four ports."""
    run_unit(
        toplevel="tb_switch_ingress",
        sources=[
            "rtl/common/common.f",
            "rtl/ingress/ingress.f",
            "rtl/ingress/mns_switch_pkg.sv",
            "rtl/ingress/mns_switch_port.sv",
            "dv/switch_port/tb_switch_ingress.sv",
        ],
        test_module="dv.switch_port.switch_ingress_tb",
        build_dir="switch_port/ingress",
        testcase=os.environ.get("SWITCH_PORT_TESTCASE"),
    )
