"""Profile of the Verilated NIC top"""

import argparse
import collections
import os
import re
import subprocess
import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(REPO_ROOT))

PROFILE_ROOT = REPO_ROOT / "build" / "profile"
# The simulator executable, named after the testbench top
MODEL_OBJECT = "tb_nic_top"
SAMPLE_HZ = 499

# perf report line: overhead, samples, command, shared object, symbol
REPORT_LINE = re.compile(r"^\s*([0-9.]+)%\s+(\d+)\s+(\S+)\s+(\S+)\s+\[[.k]\]\s+(.+?)\s*$")
PROFILED_BLOCK = re.compile(r"__PROF__([A-Za-z_0-9]+)__l?([0-9]+)")


def build_profiled():
    """The NIC top with --prof-cfuncs and no coverage counters, in its own build folder."""
    os.environ["MNS_BUILD_ROOT"] = str(PROFILE_ROOT)
    from dv.common import top_runner
    from dv.top import test_top

    top_runner.BUILD_ARGS.append("--prof-cfuncs")
    return top_runner.build_top(
        test_top.TOPLEVEL, test_top.SOURCES, test_top.PUBLIC_SIGNALS, test_top.BUILD_DIR, counters=False
    )


def run(testcase: str, kind: str):
    """One top_tb test on the profiled or the ordinary build, or a phase-timed test on the ordinary build."""
    from dv.common import top_runner
    from dv.top import test_top

    if kind == "profiled":
        target = build_profiled()
        log = top_runner.run_case(target, test_top.TOPLEVEL, "dv.top.top_tb", testcase, counters=False)
    elif kind == "ordinary":
        target = test_top.build()
        log = top_runner.run_case(
            target, test_top.TOPLEVEL, "dv.top.top_tb", testcase, f"perf_{testcase}", counters=False
        )
    else:
        target = test_top.build()
        log = top_runner.run_case(
            target, test_top.TOPLEVEL, "dv.top.profile_phases", testcase, f"phases_{testcase}", counters=False
        )
    print(f"log in {log}", flush=True)
    for line in log.read_text(errors="replace").splitlines():
        if " phase " in line or "PASS" in line:
            print(line)


def record(testcase: str, kind: str):
    """Sample the whole run with perf, then write the reports."""
    if kind == "ordinary":
        from dv.top import test_top

        test_top.build()
    else:
        build_profiled()
    folder = PROFILE_ROOT / kind
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "perf.data").unlink(missing_ok=True)

    # Sample on the CPU clock, because the machine's virtual CPUs have no hardware counters
    print(f"recording {testcase} on the {kind} build with perf", flush=True)
    command = [sys.executable, __file__, "run", testcase, kind]
    perf = ["perf", "record", "-e", "cpu-clock", "-F", str(SAMPLE_HZ), "-o", str(folder / "perf.data"), "--"]
    # Report a failing run as well, then fail, so that a test that does not
    # pass yet can still be profiled
    recorded = subprocess.run([*perf, *command])
    report(kind)
    if recorded.returncode:
        sys.exit(f"{testcase} failed under perf with status {recorded.returncode}, the report covers its run")


def report(kind: str):
    """Attribute the samples of the model to RTL modules, source lines and Verilator's own functions."""
    folder = PROFILE_ROOT / kind
    perf_report = folder / "perf_report.txt"
    flat_profile = folder / "flat_profile.txt"
    profcfunc_report = folder / "profcfunc.txt"
    print(f"reading the perf samples in {folder}", flush=True)
    with open(perf_report, "w") as output:
        subprocess.run(
            ["perf", "report", "-i", str(folder / "perf.data"), "--stdio", "--no-children", "-n"]
            + ["--sort", "comm,dso,sym"],
            stdout=output,
            check=True,
        )

    total = 0
    by_object = collections.Counter()
    model = {}
    unparsed = 0
    for line in perf_report.read_text(errors="replace").splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        match = REPORT_LINE.match(line)
        if not match:
            unparsed += 1
            continue
        samples, command, shared_object, symbol = int(match.group(2)), *match.group(3, 4, 5)
        if command != MODEL_OBJECT:
            continue
        total += samples
        by_object[shared_object] += samples
        if shared_object == MODEL_OBJECT:
            model[symbol] = model.get(symbol, 0) + samples
    if unparsed or not total or not model:
        sys.exit(f"perf report unreadable: {unparsed} lines unparsed, {total} samples, {len(model)} model symbols")

    # Write a gprof flat profile of the model for verilator_profcfunc, which
    # needs the argument list that perf leaves off each name
    model_total = sum(model.values())
    with open(flat_profile, "w") as flat:
        for symbol, samples in sorted(model.items(), key=lambda item: -item[1]):
            name = symbol if "(" in symbol else f"{symbol}()"
            flat.write(f"{100 * samples / model_total:10.4f} 0.00 {samples / SAMPLE_HZ:10.4f} 1 {name}\n")
    with open(profcfunc_report, "w") as output:
        subprocess.run(["verilator_profcfunc", str(flat_profile)], stdout=output, check=True)

    print(f"\n{total} samples of the simulator process, by shared object")
    for shared_object, samples in by_object.most_common(8):
        print(f"  {100 * samples / total:5.1f}%  {shared_object}")

    # Split the model's samples by Verilator's evaluation region
    regions = collections.Counter()
    for symbol, samples in model.items():
        region = re.search(r"___(ico|act|nba)_", symbol)
        if region:
            regions[region.group(1)] += samples
        elif "assertOnMask" in symbol or "assertCtlGet" in symbol:
            regions["assertion control"] += samples
        else:
            regions["other"] += samples
    print(f"\n{model_total} samples in the model, by evaluation region")
    for name, samples in regions.most_common():
        print(f"  {100 * samples / model_total:5.1f}%  {name}")

    # Group the model's samples by RTL module and by block
    modules = collections.Counter()
    blocks = collections.Counter()
    for symbol, samples in model.items():
        match = PROFILED_BLOCK.search(symbol)
        if match:
            modules[match.group(1)] += samples
            blocks[f"{match.group(1)}:{match.group(2)}"] += samples
        else:
            name = re.sub(r"\(.*$", "", symbol)
            modules[f"(Verilator) {name}"] += samples
            blocks[f"(Verilator) {name}"] += samples

    print("\nby RTL module or Verilator function")
    for name, samples in modules.most_common(25):
        print(f"  {100 * samples / model_total:5.1f}%  {name}")
    print("\nby RTL block (module:line) or Verilator function")
    for name, samples in blocks.most_common(40):
        print(f"  {100 * samples / model_total:5.1f}%  {name}")
    print(f"\nperf report in {perf_report}, verilator_profcfunc report in {profcfunc_report}")


def main():
    # Profile the builds without coverage counters
    os.environ.pop("MNS_COVERAGE", None)

    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("record", help="build with --prof-cfuncs, run a top_tb test under perf, report")
    command.add_argument("testcase", nargs="?", default="random_traffic")
    command.add_argument("--ordinary", action="store_true", help="sample the ordinary build instead")
    command = commands.add_parser("report", help="report the last recording again")
    command.add_argument("--ordinary", action="store_true", help="the recording of the ordinary build")
    command = commands.add_parser("phases", help="CPU seconds and cycles of each phase of a test, ordinary build")
    command.add_argument("testcase", nargs="?", default="latency")
    command = commands.add_parser("run", help="one run, as perf record calls it")
    command.add_argument("testcase")
    command.add_argument("kind", choices=["profiled", "ordinary", "phases"])
    arguments = parser.parse_args()

    if arguments.command in ("record", "report"):
        kind = "ordinary" if arguments.ordinary else "profiled"
        if arguments.command == "record":
            record(arguments.testcase, kind)
        else:
            report(kind)
    elif arguments.command == "phases":
        run(arguments.testcase, "phases")
    else:
        run(arguments.testcase, arguments.kind)


if __name__ == "__main__":
    main()
