"""Shared Verilator build and per-test runs for the top-level testbenches"""

import ast
import fcntl
import hashlib
import importlib
import os
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path
from typing import Sequence

import cocotb_tools.runner
import pytest
from cocotb_tools.runner import VerilatorControlFile, get_results, get_runner

from dv.common.harness import (
    COCOTB_SEED,
    COVERAGE_ARGS,
    MAKE_ARGS,
    REPO_ROOT,
    VERILATOR_SEED,
    RelativeVerilator,
    build_root,
    cover_point_sources,
    coverage_enabled,
    coverage_plusargs,
    expand_sources,
    require_coverage_data,
    rtl_root,
    use_ccache,
)

# Split generated functions at 500 statements instead of 20,000. GCC takes
# much longer on one huge function than on the same code in small ones, and
# this cut the C++ compile of the NIC top by a quarter at the same
# simulation speed. The unit builds keep the default, since their small
# constructors would spread over many files that each load the
# precompiled header.
BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "--output-split-cfuncs",
    "500",
]

# A top compiles about three hundred C++ files, so use every core for it
# unless MNS_BUILD_JOBS limits the compile jobs on a shared machine
BUILD_JOBS = int(os.environ.get("MNS_BUILD_JOBS", "0")) or len(os.sched_getaffinity(0))
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS

# Overlay bank and landing slot checkers of the formal proofs, bound into
# the units of every top, the egress ones included
BANK_CHECKS = [
    "dv/formal/mns_ingress_bank_check.sv",
    "dv/formal/mns_bank_check.sv",
    "dv/formal/mns_egress_launch_check.sv",
    "dv/formal/mns_landing_slot_check.sv",
    "dv/formal/mns_ingress_bank_bind.sv",
    "dv/formal/mns_parser_bank_bind.sv",
    "dv/formal/mns_stage_bank_bind.sv",
    "dv/formal/mns_deparser_bank_bind.sv",
    "dv/formal/mns_egress_launch_bind.sv",
    "dv/formal/mns_landing_slot_bind.sv",
]

# Top builds that make tops runs at once
BUILDS_AT_ONCE = 2

# The test modules of the top-level testbenches, each with a build() of its
# top, in the order that make tops builds them
TOP_TEST_MODULES = [
    "dv.top.test_top",
    "dv.switch_top.test_switch_top",
    "dv.top.test_top_small",
    "dv.switch_top.test_switch_top_small",
]

# Reduced sizes: the define for Verilator and the switch for the model in the simulation
LAYOUT_SMALL_DEFINE = "+define+MNS_LAYOUT_SMALL"
LAYOUT_SMALL_ENVIRONMENT = {"MNS_LAYOUT_SMALL": "1"}


class PortsOnlyVerilator(RelativeVerilator):
    """Verilator without --public-flat-rw, which makes every signal of the block public.

    Public signals may be written through VPI at any time, so Verilator moves
    the logic behind them into the evaluation of every input change and the
    top level simulates many times slower. A control file beside each wrapper
    makes its ports and probes public instead.
    """

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [argument for argument in commands[0] if argument != "--public-flat-rw"]
        return commands


def relative_name(path: Path) -> str:
    """A source's name that does not depend on where the tree is checked out."""
    for root in (rtl_root(), REPO_ROOT):
        if path.is_relative_to(root):
            return str(path.relative_to(root))
    return path.name


def build_top(
    toplevel: str,
    sources: Sequence[str],
    public_signals: Path,
    build_dir: str,
    defines: Sequence[str] = (),
    counters: bool = True,
) -> Path:
    """Build one top once. Parallel workers wait for the first one and share it.

    A build with counters=False has no coverage counters even under MNS_COVERAGE=1.
    """
    target = build_root() / build_dir
    target.mkdir(parents=True, exist_ok=True)
    with open(target / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        files = expand_sources(list(sources))
        build_args = [*BUILD_ARGS, *defines]
        if counters and coverage_enabled():
            build_args.extend(COVERAGE_ARGS)
            files.extend(cover_point_sources())
        waivers = rtl_root() / "lint_waivers.vlt"
        digest = hashlib.sha256(" ".join(build_args + MAKE_ARGS).encode())
        for path in [*files, waivers, public_signals]:
            if path.is_file():
                digest.update(relative_name(path).encode())
                digest.update(path.read_bytes())
        stamp = target / "build.stamp"
        if stamp.is_file() and stamp.read_text() == digest.hexdigest() and (target / toplevel).is_file():
            return target
        stamp.unlink(missing_ok=True)
        print(f"building {toplevel} in {target}", flush=True)
        control = [VerilatorControlFile(waivers)] if waivers.is_file() else []
        control.append(VerilatorControlFile(public_signals))

        # Reuse compiled objects of unchanged generated files
        use_ccache()
        try:
            PortsOnlyVerilator().build(
                sources=[*control, *files],
                hdl_toplevel=toplevel,
                build_dir=target,
                build_args=build_args,
                timescale=("1ns", "1ps"),
                log_file=target / "build.log",
            )
        except (RuntimeError, SystemExit):
            log = (target / "build.log").read_text(errors="replace")
            raise AssertionError(f"Verilator build of {toplevel} failed:\n{log[-6000:]}") from None
        stamp.write_text(digest.hexdigest())
        return target


def run_case(
    target: Path,
    toplevel: str,
    test_module: str,
    testcase: str,
    run_name: str | None = None,
    environment: dict | None = None,
    counters: bool = True,
) -> Path:
    """Run one cocotb test of test_module in its own folder and fail on anything but one pass.

    The folder is named after the testbench and the test, or after run_name,
    so that runs of one test with other seeds keep their own logs.
    environment is added to the simulation's, and counters=False runs a
    build made without counters. Returns the simulation log.
    """
    # Name the folder and the counters by testbench too, because two
    # testbenches of one top hold tests of the same name and run side by side
    case = f"{test_module.rsplit('.', 1)[-1]}.{testcase}"
    run_dir = target / "run" / (run_name or case)
    run_dir.mkdir(parents=True, exist_ok=True)
    results = run_dir / "results.xml"
    results.unlink(missing_ok=True)
    print(f"running {test_module}.{testcase} on {toplevel}", flush=True)
    coverage_name = f"{target.name}.{case}"
    env = {"PYTHONPATH": os.pathsep.join(filter(None, [str(REPO_ROOT), os.environ.get("PYTHONPATH")]))}
    env.update(environment or {})
    try:
        get_runner("verilator").test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            build_dir=target,
            test_dir=run_dir,
            testcase=testcase,
            seed=COCOTB_SEED,
            plusargs=[
                "+verilator+rand+reset+2",
                f"+verilator+seed+{VERILATOR_SEED}",
                *(coverage_plusargs(coverage_name) if counters else []),
            ],
            extra_env=env,
            results_xml=str(results),
            log_file=run_dir / "sim.log",
        )
    except (RuntimeError, SystemExit):
        pass
    log = (run_dir / "sim.log").read_text(errors="replace") if (run_dir / "sim.log").exists() else ""
    if not results.exists():
        raise AssertionError(f"{testcase} left no results:\n{log[-6000:]}")
    total, failed = get_results(results)
    if total != 1:
        raise AssertionError(f"{testcase} ran {total} cocotb tests")
    if failed:
        raise AssertionError(f"{testcase} failed:\n{log[-6000:]}")
    if counters:
        require_coverage_data(coverage_name)
    return run_dir / "sim.log"


def cocotb_tests(path: Path) -> tuple[list[str], dict[str, str]]:
    """The cocotb tests of a testbench module, in file order, and its KNOWN_FAILURES.

    The file is read as source, so collection needs no simulator. A module
    with no cocotb test is an error, not an empty suite.
    """
    tree = ast.parse(path.read_text(), filename=str(path))
    names = []
    known: dict[str, str] = {}
    for node in tree.body:
        if isinstance(node, ast.AsyncFunctionDef):
            for decorator in node.decorator_list:
                target = decorator.func if isinstance(decorator, ast.Call) else decorator
                if isinstance(target, ast.Attribute) and target.attr == "test":
                    names.append(node.name)
        if isinstance(node, ast.Assign) and any(
            isinstance(name, ast.Name) and name.id == "KNOWN_FAILURES" for name in node.targets
        ):
            known = ast.literal_eval(node.value)
    if not names:
        raise ValueError(f"{path} holds no cocotb test")
    unknown = set(known) - set(names)
    if unknown:
        raise ValueError(f"{path} lists known failures of tests it lacks: {', '.join(sorted(unknown))}")
    return names, known


def cocotb_params(folder: Path, pattern: str = "*_tb.py") -> list:
    """One pytest parameter per cocotb test of every testbench module in folder.

    A known failure runs and is reported as an expected failure, so it never
    fails the suite, and it turns into a pass as soon as its fix lands.
    """
    params = []
    for path in sorted(folder.glob(pattern)):
        module = ".".join(path.relative_to(REPO_ROOT).with_suffix("").parts)
        names, known = cocotb_tests(path)
        for name in names:
            marks = [pytest.mark.xfail(reason=known[name], strict=False)] if name in known else []
            params.append(pytest.param(module, name, id=f"{path.stem}.{name}", marks=marks))
    return params


def build_all() -> int:
    """Build every top, two at a time, so that the tests find their builds ready."""
    started = time.monotonic()

    modules = [importlib.import_module(name) for name in TOP_TEST_MODULES]

    # Build the two full-size tops first with half the cores each, because
    # 66 tests wait for them and 2 for the reduced-size ones. Run as a script,
    # this file is not the module the test modules import, so the setting
    # goes on the runner itself.
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = max(1, BUILD_JOBS // BUILDS_AT_ONCE)

    def build_one(module):
        module.build()
        print(f"built {module.BUILD_DIR} in {time.monotonic() - started:.0f} s", flush=True)

    with ThreadPoolExecutor(max_workers=BUILDS_AT_ONCE) as pool:
        list(pool.map(build_one, modules))
    return 0


if __name__ == "__main__":
    sys.exit(build_all())
