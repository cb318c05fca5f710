"""Scrub bus of the ingress VLAN map."""

from dv.common.harness import run_unit


def test_ingress_scrub():
    run_unit(
        toplevel="tb_ingress",
        sources=["rtl/common/common.f", "rtl/ingress/ingress.f", "dv/ingress/tb_ingress.sv"],
        test_module="dv.ingress.ingress_scrub_tb",
        build_dir="ingress_scrub",
    )
