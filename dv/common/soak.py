"""Random traffic on both tops with chosen seeds"""

import argparse
import os
import re
import sys
import time

from dv.common.seeds import SEED_VARIABLE
from dv.common.top_runner import run_case
from dv.switch_top import test_switch_top
from dv.top import test_top

# Build name, test module of the build, testbench module and cocotb test
SOAK_TESTS = [
    ("nic", test_top, "dv.top.top_tb", "random_traffic"),
    ("nic", test_top, "dv.top.top_tb", "host_backpressure"),
    ("nic", test_top, "dv.top.top_tb", "reset_mid_traffic"),
    ("switch", test_switch_top, "dv.switch_top.switch_tb", "random_traffic"),
    ("switch", test_switch_top, "dv.switch_top.switch_tb", "reset_mid_traffic"),
]

# Seeded runs that fail on a listed design fault, keyed (build, test, seed), each with its reason
KNOWN_FAILURES: dict[tuple[str, str, int], str] = {}

SEED_LINE = re.compile(r"seed " + SEED_VARIABLE + r"=(-?\d+)")
FRAMES_LINE = re.compile(r"outcomes of (\d+) frames")
CHECKED_LINE = re.compile(r"packets checked: (\d+)")
ERROR_LINE = re.compile(r"(AssertionError.*|ERROR .*)")


def last_match(pattern: re.Pattern, text: str) -> str | None:
    found = pattern.findall(text)
    return found[-1] if found else None


def run_one(build: str, module, testbench: str, test: str, seed: int) -> tuple[bool, str]:
    """Run one test with one seed and return its outcome and the fields of its line."""
    os.environ[SEED_VARIABLE] = str(seed)
    started = time.monotonic()
    target = module.build()
    log_path = target / "run" / f"{test}_seed_{seed}" / "sim.log"
    passed, reason = True, ""
    try:
        run_case(target, module.TOPLEVEL, testbench, test, run_name=f"{test}_seed_{seed}")
    except AssertionError as error:
        passed, reason = False, str(error).splitlines()[0]
    log = log_path.read_text(errors="replace") if log_path.is_file() else ""

    # Fail a run whose log does not show the chosen seed or its packet count
    logged_seed = last_match(SEED_LINE, log)
    frames, checked = last_match(FRAMES_LINE, log), last_match(CHECKED_LINE, log)
    if passed and logged_seed != str(seed):
        passed, reason = False, f"log shows seed {logged_seed}, not {seed}"
    if passed and checked is None:
        passed, reason = False, "log gives no packet count"
    if not passed:
        reason = last_match(ERROR_LINE, log) or reason

    fields = f"{frames or '-'} frames, {checked or '-'} packets checked, {time.monotonic() - started:.0f} s"
    if not passed:
        fields += f", {reason.strip()[:200]}, log {log_path}"
    return passed, fields


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("seeds", nargs="+", type=int)
    parser.add_argument("--build", choices=sorted({entry[0] for entry in SOAK_TESTS}), action="append")
    parser.add_argument("--test", choices=sorted({entry[3] for entry in SOAK_TESTS}), action="append")
    arguments = parser.parse_args()
    chosen = [
        entry
        for entry in SOAK_TESTS
        if (not arguments.build or entry[0] in arguments.build) and (not arguments.test or entry[3] in arguments.test)
    ]

    # Build each top before the first run
    for build, module in dict((build, module) for build, module, _, _ in chosen).items():
        print(f"== build {build}", flush=True)
        module.build()

    # Run every test once per seed
    unexpected = 0
    lines = []
    for seed in arguments.seeds:
        for build, module, testbench, test in chosen:
            print(f"== seed {seed}, {build} {test}", flush=True)
            passed, fields = run_one(build, module, testbench, test, seed)
            known = KNOWN_FAILURES.get((build, test, seed))
            if passed:
                outcome = "pass" if known is None else "pass, listed as a known failure"
            elif known is not None:
                outcome = f"known failure ({known})"
            else:
                outcome = "FAIL"
                unexpected += 1
            line = f"seed {seed:<6} {build:<7} {test:<17} {outcome:<6} {fields}"
            lines.append(line)
            print(line, flush=True)

    # Summary of every run
    print("== soak results", flush=True)
    for line in lines:
        print(line)
    print(f"== {len(lines)} runs, {unexpected} unexpected failures", flush=True)
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
