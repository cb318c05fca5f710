"""Match-action stage unit tests."""

import pytest

from dv.common.harness import run_unit

STAGE_ID = 3


@pytest.fixture(scope="module")
def build():
    """Build once and run every cocotb test in one simulation."""
    run_unit(
        toplevel="mns_stage",
        sources=["rtl/common/common.f", "rtl/stage/stage.f"],
        test_module="dv.stage.stage_tb",
        build_dir="stage",
        parameters={"STAGE_ID": STAGE_ID},
    )


def test_stage(build):
    pass
