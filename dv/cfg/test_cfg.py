"""Configuration controller unit tests."""

import pytest

from dv.common.harness import run_unit

SOURCES = ["rtl/common/common.f", "rtl/stage/mns_stage_pkg.sv", "rtl/cfg/cfg.f", "dv/cfg/tb_cfg.sv"]

# Checkers of the formal proofs, run here in their concurrent form
FORMAL_CHECKS = [
    "dv/formal/mns_cfg_decoder_check.sv",
    "dv/formal/mns_cfg_decoder_bind.sv",
    "dv/formal/mns_cfg_sequencer_check.sv",
    "dv/formal/mns_cfg_sequencer_bind.sv",
]


@pytest.mark.parametrize("macros", [False, True], ids=["flops", "macros"])
def test_cfg(macros):
    """Every cocotb test of cfg_tb in one simulation of tb_cfg, with the
    counter RAMs as flop arrays and as PDK macro tiles."""
    run_unit(
        toplevel="tb_cfg",
        sources=[*SOURCES, *FORMAL_CHECKS],
        test_module="dv.cfg.cfg_tb",
        build_dir="cfg/macros" if macros else "cfg/flops",
        parameters={"N_ECC_SOURCES": 4, "N_INIT_SOURCES": 3},
        defines={"MNS_MACROS": 1} if macros else None,
    )


def test_scrub():
    """The scrubber's cocotb tests in one simulation of tb_cfg with flop counters."""
    run_unit(
        toplevel="tb_cfg",
        sources=[*SOURCES, *FORMAL_CHECKS],
        test_module="dv.cfg.scrub_tb",
        build_dir="cfg/scrub",
        parameters={"N_ECC_SOURCES": 4, "N_INIT_SOURCES": 3},
    )


def test_egress():
    """The cocotb tests of the egress records, bank counts and holds in one simulation with flop counters."""
    run_unit(
        toplevel="tb_cfg",
        sources=[*SOURCES, *FORMAL_CHECKS],
        test_module="dv.cfg.egress_tb",
        build_dir="cfg/egress",
        parameters={"N_ECC_SOURCES": 4, "N_INIT_SOURCES": 3},
    )
