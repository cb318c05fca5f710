"""RAM wrappers: flops, behavioural arrays and PDK macro tiles."""

import pytest

from dv.common.harness import run_unit

# (depth, width, macros): small arrays stay flops, larger ones tile the macro
# that the wrapper picks for the size
RAM_1R1W_CASES = [
    (16, 8, False),
    (16, 8, True),
    (300, 70, False),
    (300, 70, True),
    (32, 200, True),
    (64, 128, True),
]

RAM_SP_CASES = [
    (16, 8, True),
    (300, 70, False),
    (300, 70, True),
    (256, 32, True),
    (2048, 39, True),
    (512, 256, True),
]


def case_id(case):
    depth, width, macros = case
    return f"{depth}x{width}" + ("_macros" if macros else "")


@pytest.mark.parametrize("case", RAM_1R1W_CASES, ids=case_id)
def test_ram_1r1w(case):
    depth, width, macros = case
    run_unit(
        toplevel="mns_ram_1r1w",
        sources="rtl/common/common.f",
        test_module="dv.common_units.ram_1r1w_tb",
        build_dir=f"common_units/ram_1r1w_{case_id(case)}",
        parameters={"DEPTH": depth, "WIDTH": width},
        defines={"MNS_MACROS": 1} if macros else None,
    )


@pytest.mark.parametrize("case", RAM_SP_CASES, ids=case_id)
def test_ram_sp(case):
    depth, width, macros = case
    run_unit(
        toplevel="mns_ram_sp",
        sources="rtl/common/common.f",
        test_module="dv.common_units.ram_sp_tb",
        build_dir=f"common_units/ram_sp_{case_id(case)}",
        parameters={"DEPTH": depth, "WIDTH": width},
        defines={"MNS_MACROS": 1} if macros else None,
    )


def test_ram_1r1w_forced_macro():
    """A 66 x 53 array under the flop limit, forced onto one register file tile."""
    run_unit(
        toplevel="mns_ram_1r1w",
        sources="rtl/common/common.f",
        test_module="dv.common_units.ram_1r1w_tb",
        build_dir="common_units/ram_1r1w_66x53_forced_macro",
        parameters={"DEPTH": 66, "WIDTH": 53, "FORCE_MACRO": 1},
        defines={"MNS_MACROS": 1},
    )
