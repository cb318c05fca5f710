"""Packet buffer unit tests.

They cover mns_buffer and its blocks: mns_buffer_free_list,
mns_buffer_bank_arbiter, mns_buffer_cell_store, mns_buffer_payload_writer,
mns_buffer_header_writer, mns_buffer_reader, mns_buffer_release and
mns_buffer_admission.
"""

import pytest

from dv.common.harness import run_unit

SOURCES = ["rtl/common/common.f", "rtl/buffer/buffer.f"]

# Checkers of the formal proofs, run here in their concurrent form
FORMAL_CHECKS = [
    "dv/formal/mns_fifo_check.sv",
    "dv/formal/mns_fifo_bind.sv",
    "dv/formal/mns_buffer_free_list_check.sv",
    "dv/formal/mns_buffer_free_list_bind.sv",
]

# The one-port build shares every block but the per-port payload state
ONE_PORT_TESTS = [
    "init_and_first_access",
    "two_cell_header_then_short",
    "random_traffic",
    "drops_after_launch",
    "cut_payload_chains",
    "reset_in_mid_traffic",
]


@pytest.mark.parametrize("n_ports", [4, 1])
def test_buffer(n_ports):
    run_unit(
        toplevel="mns_buffer",
        sources=[*SOURCES, *FORMAL_CHECKS],
        test_module="dv.buffer.buffer_tb",
        build_dir=f"buffer/ports{n_ports}",
        parameters={"N_PORTS": n_ports},
        testcase=None if n_ports == 4 else ONE_PORT_TESTS,
    )
