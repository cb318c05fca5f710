"""mns_ecc_ram as flops and as PDK macro tiles."""

import pytest

from dv.common.harness import run_unit

# (depth, data width, macros, sweep of every tile at once): an overlay as
# flops, an action-sized row on tiles, and the tile sweep on both
ECC_RAM_CASES = [
    (16, 8, False, False),
    (66, 125, True, False),
    (300, 132, True, False),
    (300, 132, False, True),
    (300, 132, True, True),
]


def case_id(case):
    depth, width, macros, sweep_tiles = case
    return f"{depth}x{width}" + ("_macros" if macros else "") + ("_tile_sweep" if sweep_tiles else "")


@pytest.mark.parametrize("case", ECC_RAM_CASES, ids=case_id)
def test_ecc_ram(case):
    depth, width, macros, sweep_tiles = case
    run_unit(
        toplevel="mns_ecc_ram",
        sources="rtl/common/common.f",
        test_module="dv.common_units.ecc_ram_tb",
        build_dir=f"common_units/ecc_ram_{case_id(case)}",
        parameters={"DEPTH": depth, "DATA_W": width, "SWEEP_TILES": int(sweep_tiles)},
        defines={"MNS_MACROS": 1} if macros else None,
    )


def test_ecc_ram_forced_macro():
    """A parser transition table (66 x 46) under the flop limit, forced onto one register file tile."""
    run_unit(
        toplevel="mns_ecc_ram",
        sources="rtl/common/common.f",
        test_module="dv.common_units.ecc_ram_tb",
        build_dir="common_units/ecc_ram_66x46_forced_macro",
        parameters={"DEPTH": 66, "DATA_W": 46, "FORCE_MACRO": 1},
        defines={"MNS_MACROS": 1},
    )
