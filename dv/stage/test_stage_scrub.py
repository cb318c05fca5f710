"""Scrub bus of the match-action stage."""

from dv.common.harness import run_unit
from dv.stage.stage_model import EGRESS_SIZES

STAGE_ID = 5


def test_stage_scrub():
    run_unit(
        toplevel="mns_stage",
        sources=["rtl/common/common.f", "rtl/stage/stage.f"],
        test_module="dv.stage.stage_scrub_tb",
        build_dir="stage_scrub",
        parameters={"STAGE_ID": STAGE_ID},
    )


def test_stage_scrub_egress():
    run_unit(
        toplevel="mns_stage",
        sources=["rtl/common/common.f", "rtl/stage/stage.f"],
        test_module="dv.stage.stage_scrub_tb",
        build_dir="stage_scrub_egress",
        parameters={"STAGE_ID": 1, "EGRESS": 1, **EGRESS_SIZES.parameters()},
    )
