"""Test ordering for parallel runs"""

# Folders whose tests simulate a whole top
TOP_FOLDERS = ("switch_top", "top")

# Runs that took longest in the last full run, longest first, named by
# top-level test or by the end of a pytest node id
LONGEST_FIRST = (
    "acceptance_tb.dwrr_backpressured_tenant",
    "acceptance_tb.dwrr_shares",
    "drop_backlog_tb.drop_mode_on_large_backlog",
    "buffer_full_tb.outputs_held_during_fill",
    "buffer_full_tb.no_credit_during_fill",
    "buffer_full_tb.output_trickle_during_fill",
    "buffer_full_tb.credit_trickle_during_fill",
    "buffer_full_tb.long_frames_held_during_fill",
    "scrub_tb.double_bit_error_flags_owner",
    "drops_tb.jumbo_frames_on_four_ports",
    "drops_tb.buffer_full",
    "switch_tb.reset_mid_traffic",
    "top_tb.drop_reasons",
    "acceptance_tb.full_reload",
    "reload_tb.full_reload",
    "top_tb.latency",
    "switch_tb.line_rate",
    "dv/stage/test_stage.py::test_stage",
)

# Test files that run no simulator and take a few seconds
QUICK_FILES = ("test_model.py", "test_scoreboard.py", "test_bank_invariant.py", "test_regs_header.py")


def pytest_collection_modifyitems(session, config, items):
    """Start the long top-level simulations first, one on each worker.

    With --maxschedchunk 1, xdist hands each worker two consecutive tests at
    the start and one at a time after that. A quick test therefore follows
    each long run, so that no worker starts with two long runs.
    """

    def folder(item):
        parts = item.path.parts
        return parts[parts.index("dv") + 1] if "dv" in parts else ""

    def long_rank(item):
        for position, name in enumerate(LONGEST_FIRST):
            if item.name.endswith(f"[{name}]") or item.nodeid.endswith(name):
                return position
        return None

    longest = sorted((item for item in items if long_rank(item) is not None), key=long_rank)
    quick = [item for item in items if item.path.name in QUICK_FILES]
    tops = [item for item in items if item not in longest and folder(item) in TOP_FOLDERS and item not in quick]
    mutants = [item for item in items if item.get_closest_marker("mutant") is not None]
    units = [item for item in items if item not in longest and item not in quick and item not in tops + mutants]

    ordered = []
    for item in longest:
        ordered.append(item)
        if quick:
            ordered.append(quick.pop(0))
    items[:] = ordered + tops + mutants + units + quick
