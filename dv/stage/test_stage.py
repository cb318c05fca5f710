"""Match-action stage unit tests."""

from dv.common.harness import run_unit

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
