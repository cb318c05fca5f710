"""NIC top-level tests, one simulation per test on one shared build"""

import fcntl
import hashlib
import os
import shutil

import pytest
from cocotb_tools.runner import Verilator, VerilatorControlFile, get_results, get_runner

from dv.common.harness import COCOTB_SEED, REPO_ROOT, VERILATOR_SEED, build_root, expand_sources, rtl_root

TOPLEVEL = "tb_nic_top"
SOURCES = ["rtl/nic.f", "dv/top/tb_nic_top.sv"]
PUBLIC_SIGNALS = REPO_ROOT / "dv" / "top" / "tb_nic_top.vlt"
TEST_MODULE = "dv.top.top_tb"
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique"]

TESTS = [
    "first_cycle_after_reset",
    "random_traffic",
    "host_backpressure",
    "credits",
    "drop_reasons",
    "cut_and_oversize_frames",
    "reset_mid_traffic",
    "latency",
    "line_rate",
]

# Tests that fail on a known design fault, each with its reason
KNOWN_FAILURES = {
    "cut_and_oversize_frames": "a long frame cut after its third beat, or longer than 9,212 bytes, ends its payload "
    "without o_payload_last and trips a_end_finds_chain in the buffer's payload writer",
}


class PortsOnlyVerilator(Verilator):
    """Verilator without --public-flat-rw, which makes every signal of the block public.

    Public signals may be written through VPI at any time, so Verilator moves
    the logic behind them into the evaluation of every input change and the
    top level simulates many times slower. tb_nic_top.vlt makes the ports of
    the wrapper and the probes public instead.
    """

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [argument for argument in commands[0] if argument != "--public-flat-rw"]
        return commands


def relative_name(path) -> str:
    """A source's name that does not depend on where the tree is checked out."""
    for root in (rtl_root(), REPO_ROOT):
        if path.is_relative_to(root):
            return str(path.relative_to(root))
    return path.name


def build() -> "os.PathLike":
    """Build the NIC top once. Parallel workers wait for the first one."""
    target = build_root() / "top_nic"
    target.mkdir(parents=True, exist_ok=True)
    with open(target / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        files = expand_sources(SOURCES)
        waivers = rtl_root() / "lint_waivers.vlt"
        digest = hashlib.sha256(" ".join(BUILD_ARGS).encode())
        for path in [*files, waivers, PUBLIC_SIGNALS]:
            if path.is_file():
                digest.update(relative_name(path).encode())
                digest.update(path.read_bytes())
        stamp = target / "build.stamp"
        if stamp.is_file() and stamp.read_text() == digest.hexdigest() and (target / TOPLEVEL).is_file():
            return target
        stamp.unlink(missing_ok=True)
        print(f"building {TOPLEVEL} in {target}", flush=True)
        control = [VerilatorControlFile(waivers)] if waivers.is_file() else []
        control.append(VerilatorControlFile(PUBLIC_SIGNALS))

        # Reuse compiled objects of unchanged generated files
        if shutil.which("ccache"):
            os.environ.setdefault("OBJCACHE", "ccache")
            os.environ.setdefault("CCACHE_DIR", str(REPO_ROOT / "build" / "ccache"))
        runner = PortsOnlyVerilator()
        try:
            runner.build(
                sources=[*control, *files],
                hdl_toplevel=TOPLEVEL,
                build_dir=target,
                build_args=BUILD_ARGS,
                timescale=("1ns", "1ps"),
                log_file=target / "build.log",
            )
        except (RuntimeError, SystemExit):
            log = (target / "build.log").read_text(errors="replace")
            raise AssertionError(f"Verilator build of {TOPLEVEL} failed:\n{log[-6000:]}") from None
        stamp.write_text(digest.hexdigest())
        return target


def run(testcase: str):
    target = build()
    run_dir = target / "run" / testcase
    run_dir.mkdir(parents=True, exist_ok=True)
    results = run_dir / "results.xml"
    results.unlink(missing_ok=True)
    print(f"running {testcase} on {TOPLEVEL}", flush=True)
    env = {"PYTHONPATH": os.pathsep.join(filter(None, [str(REPO_ROOT), os.environ.get("PYTHONPATH")]))}
    try:
        get_runner("verilator").test(
            test_module=TEST_MODULE,
            hdl_toplevel=TOPLEVEL,
            hdl_toplevel_lang="verilog",
            build_dir=target,
            test_dir=run_dir,
            testcase=testcase,
            seed=COCOTB_SEED,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{VERILATOR_SEED}"],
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


@pytest.mark.parametrize(
    "testcase",
    [
        pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN_FAILURES[name], strict=False))
        if name in KNOWN_FAILURES
        else name
        for name in TESTS
    ],
)
def test_top(testcase):
    run(testcase)
