"""Ingress front end unit tests."""

from dv.common.harness import run_unit


def test_ingress():
    """Every cocotb test of ingress_tb in one simulation of tb_ingress."""
    run_unit(
        toplevel="tb_ingress",
        sources=["rtl/common/common.f", "rtl/ingress/ingress.f", "dv/ingress/tb_ingress.sv"],
        test_module="dv.ingress.ingress_tb",
        build_dir="ingress",
    )
