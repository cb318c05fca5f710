"""Match-action stage unit tests."""

from dv.common.harness import run_unit
from dv.stage.stage_model import EGRESS_SIZES

STAGE_ID = 3
EGRESS_STAGE_ID = 2

# Tests of the egress build, those whose tables fit the egress sizes
EGRESS_TESTS = [
    "random_traffic",
    "partitions",
    "ecc_errors",
    "reset_in_traffic",
    "one_cycle_reset_in_traffic",
    "stateful",
    "segment_fields",
    "pipeline_select",
    "bypass",
    "read_only_m",
]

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
        testcase=["random_traffic", "partitions", "segment_fields"],
    )


def test_stage_egress():
    """The egress stage: egress mode at the egress sizes."""
    run_unit(
        toplevel="mns_stage",
        sources=["rtl/common/common.f", "rtl/stage/stage.f", *FORMAL_CHECKS],
        test_module="dv.stage.stage_tb",
        build_dir="stage_egress",
        parameters={"STAGE_ID": EGRESS_STAGE_ID, "EGRESS": 1, **EGRESS_SIZES.parameters()},
        testcase=EGRESS_TESTS,
    )
