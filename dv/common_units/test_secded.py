"""mns_secded_enc and mns_secded_dec at the widths the units use and at the limits."""

import pytest

from dv.common.harness import run_unit

# 1 and 2048 are the limits, 32 is a stateful word, 132 an action row,
# 928 and 1040 wide table rows
WIDTHS = [1, 8, 32, 64, 132, 928, 1040, 2048]


@pytest.mark.parametrize("data_w", WIDTHS)
def test_secded(data_w):
    run_unit(
        toplevel="tb_secded",
        sources=["rtl/common/common.f", "dv/common_units/tb_secded.sv"],
        test_module="dv.common_units.secded_tb",
        build_dir=f"common_units/secded_{data_w}",
        parameters={"DATA_W": data_w},
    )
