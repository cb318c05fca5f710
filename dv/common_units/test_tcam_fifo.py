"""TCAM and FIFO."""

import pytest

from dv.common.harness import run_unit

# The ternary table size, and a narrow one where random keys hit often
TCAM_SIZES = [(256, 231), (32, 12)]

FIFO_SIZES = [(4, 32), (5, 7)]

# Order checker of the formal proof, run here in its concurrent form
FIFO_CHECK = ["dv/formal/mns_fifo_check.sv", "dv/formal/mns_fifo_bind.sv"]


@pytest.mark.parametrize("depth,width", TCAM_SIZES, ids=lambda size: str(size))
def test_tcam(depth, width):
    run_unit(
        toplevel="mns_tcam",
        sources="rtl/common/common.f",
        test_module="dv.common_units.tcam_tb",
        build_dir=f"common_units/tcam_{depth}x{width}",
        parameters={"DEPTH": depth, "WIDTH": width},
    )


@pytest.mark.parametrize("depth,width", FIFO_SIZES, ids=lambda size: str(size))
def test_fifo(depth, width):
    run_unit(
        toplevel="mns_fifo",
        sources=["rtl/common/common.f", *FIFO_CHECK],
        test_module="dv.common_units.fifo_tb",
        build_dir=f"common_units/fifo_{depth}x{width}",
        parameters={"DEPTH": depth, "WIDTH": width},
    )


@pytest.mark.parametrize("testcase", ["push_when_full_is_flagged", "pop_when_empty_is_flagged"])
def test_fifo_assertions(testcase):
    run_unit(
        toplevel="mns_fifo",
        sources="rtl/common/common.f",
        test_module="dv.common_units.fifo_assert_tb",
        build_dir=f"common_units/fifo_assert_{testcase}",
        parameters={"DEPTH": 4, "WIDTH": 8},
        testcase=testcase,
    )
