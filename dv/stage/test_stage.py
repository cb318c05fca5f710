"""Match-action stage unit tests."""

from dv.common.harness import run_unit
from dv.stage.stage_model import EGRESS_SIZES

STAGE_ID = 3

# Checker of the formal proof, run here in its concurrent form
FORMAL_CHECKS = [
    "dv/formal/mns_stage_stateful_check.sv",
    "dv/formal/mns_stage_stateful_bind.sv",
]


def test_stage():
    """Build once and run every cocotb test of stage_tb in one simulation."""
    run_unit(
        toplevel="mns_stage",
        sources=["rtl/common/common.f", "rtl/stage/stage.f", *FORMAL_CHECKS],
        test_module="dv.stage.stage_tb",
        build_dir="stage",
        parameters={"STAGE_ID": STAGE_ID},
    )


def test_stage_egress_sizes():
    """Random traffic and partitions with the egress table sizes."""
    run_unit(
        toplevel="mns_stage",
        sources=["rtl/common/common.f", "rtl/stage/stage.f", *FORMAL_CHECKS],
        test_module="dv.stage.stage_tb",
        build_dir="stage_egress_sizes",
        parameters={"STAGE_ID": STAGE_ID, **EGRESS_SIZES.parameters()},
        testcase=["random_traffic", "partitions"],
    )
