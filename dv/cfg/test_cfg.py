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


def test_scrub_small(monkeypatch):
    """The scrubber's test of egress stateful owners on tb_cfg built with
    MNS_LAYOUT_SMALL, where the egress segment entry has its reduced field
    widths. The other scrubber tests take the full sizes."""
    monkeypatch.setenv("MNS_LAYOUT_SMALL", "1")

    # Build without coverage counters, because the reduced build's counters
    # would be merged by line into the figures of the full-size one
    monkeypatch.delenv("MNS_COVERAGE", raising=False)
    run_unit(
        toplevel="tb_cfg",
        sources=[*SOURCES, *FORMAL_CHECKS],
        test_module="dv.cfg.scrub_tb",
        build_dir="cfg/scrub_small",
        parameters={"N_ECC_SOURCES": 4, "N_INIT_SOURCES": 3},
        defines={"MNS_LAYOUT_SMALL": 1},
        testcase="test_scrub_egress_stateful_owners_at_build_size",
    )
