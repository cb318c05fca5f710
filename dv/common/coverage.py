"""Line, branch and cover-point coverage of the RTL

python -m dv.common.coverage run [pytest arguments] runs the tests on
coverage builds and then reports. python -m dv.common.coverage report merges
the counter files that are already there.
"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from dataclasses import dataclass, field
from pathlib import Path

from dv.common.harness import COVER_FOLDER, REPO_ROOT, coverage_data_folder, rtl_root

TARGET_PERCENT = 90.0

# Cover points that no test can hit as written, each with its reason
KNOWN_MISSES_FILE = COVER_FOLDER / "known_misses.txt"
EXCLUSIONS = REPO_ROOT / "dv" / "coverage_exclusions.txt"

# Verilator point types that count as lines and as branches
LINE_TYPE = "line"
BRANCH_TYPE = "branch"
USER_TYPE = "user"
SUMMARY_KINDS = (LINE_TYPE, BRANCH_TYPE, USER_TYPE)


class CoverageError(Exception):
    pass


@dataclass
class Point:
    path: str
    line: int
    column: int
    kind: str
    comment: str
    span: str
    hierarchy: str
    count: int


@dataclass
class Exclusion:
    path: str
    first: int
    last: int
    reason: str
    used: int = 0


@dataclass
class Tally:
    total: int = 0
    hit: int = 0
    excluded: int = 0
    missed: list = field(default_factory=list)

    def add(self, point: Point) -> None:
        self.total += 1
        if point.count > 0:
            self.hit += 1
        else:
            self.missed.append(point)

    def percent(self) -> float:
        return 100.0 * self.hit / self.total if self.total else 0.0

    def text(self) -> str:
        return f"{self.percent():5.1f}% ({self.hit}/{self.total})" if self.total else "  none"


def run(command: list[str], **kwargs) -> subprocess.CompletedProcess:
    shown = command if len(command) < 8 else [*command[:4], f"... {len(command) - 4} more"]
    print("+ " + " ".join(shown), flush=True)
    result = subprocess.run(command, text=True, capture_output=True, **kwargs)
    if result.returncode != 0:
        raise CoverageError(f"{command[0]} failed with {result.returncode}:\n{result.stdout}\n{result.stderr}")
    return result


def repository_path(name: str) -> str:
    """A source name as written into the counters, relative to the repository root.

    Verilator gets its sources by names relative to each build folder, so the
    same file shows up as ../../rtl/x.sv or ../../../rtl/x.sv.
    """
    parts = Path(name).parts
    for root in ("rtl", "dv"):
        if root in parts:
            return str(Path(*parts[parts.index(root) :]))
    raise CoverageError(f"counter for a source outside rtl/ and dv/: {name}")


def normalize(source: Path, target: Path) -> None:
    """Rewrite a counter file so that the same source line is one point in every build.

    Each point names its file relative to the build folder, its module with
    the parameter set of that build and its instance path, and the tool
    merges only identical keys. The file becomes its name in the repository,
    the module its plain name, and the instance path is dropped.
    """
    lines = source.read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-3"):
        raise CoverageError(f"{source} is not a Verilator counter file")
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    out = [lines[0]]
    for number, text in enumerate(lines[1:], start=2):
        match = pattern.match(text)
        if not match:
            raise CoverageError(f"{source}:{number}: unparsed line {text!r}")
        items = []
        for item in match.group(1).split("\x01"):
            key, separator, value = item.partition("\x02")
            if not item:
                items.append(item)
            elif not separator:
                raise CoverageError(f"{source}:{number}: unparsed key {item!r}")
            elif key == "f":
                items.append(f"f\x02{repository_path(value)}")
            elif key == "page":
                # Drop the suffix that Verilator gives each parameter set
                items.append(f"page\x02{re.sub(r'__.*$', '', value)}")
            elif key != "h":
                items.append(item)
        out.append(f"C '{chr(1).join(items)}' {match.group(2)}")
    target.write_text("\n".join(out) + "\n")


def read_points(path: Path) -> list[Point]:
    """Points of a merged counter file. Every line must parse."""
    lines = path.read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-3"):
        raise CoverageError(f"{path} is not a Verilator counter file")
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, text in enumerate(lines[1:], start=2):
        match = pattern.match(text)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line {text!r}")
        keys = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            key, separator, value = item.partition("\x02")
            if not separator:
                raise CoverageError(f"{path}:{number}: unparsed key {item!r}")
            keys[key] = value
        missing = [key for key in ("f", "l", "t", "o") if key not in keys]
        if missing:
            raise CoverageError(f"{path}:{number}: point without {', '.join(missing)}")
        points.append(
            Point(
                path=repository_path(keys["f"]),
                line=int(keys["l"]),
                column=int(keys.get("n", "0")),
                kind=keys["t"],
                comment=keys["o"],
                span=keys.get("S", keys["l"]),
                hierarchy=keys.get("h", ""),
                count=int(match.group(2)),
            )
        )
    return points


def read_summary(text: str) -> dict[str, tuple[int, int]]:
    """The totals of verilator_coverage --report summary."""
    totals = {}
    pattern = re.compile(r"^\s+(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)$")
    for line in text.splitlines()[1:]:
        match = pattern.match(line)
        if not match:
            raise CoverageError(f"unparsed summary line {line!r}")
        totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    if LINE_TYPE not in totals:
        raise CoverageError("summary has no line total")
    # The tool leaves out a kind without points
    for kind in SUMMARY_KINDS:
        totals.setdefault(kind, (0, 0))
    return totals


def function_lines(source: str, name: str) -> tuple[int, int]:
    """First and last line of function name() in an RTL source."""
    lines = (rtl_root() / Path(source).relative_to("rtl")).read_text().splitlines()
    first = None
    for number, text in enumerate(lines, start=1):
        if first is None and re.search(rf"\bfunction\b.*\b{name}\s*\(", text):
            first = number
        elif first is not None and re.match(r"^\s*endfunction\b", text):
            return first, number
    raise CoverageError(f"no function {name}() in {source}")


def read_exclusions(path: Path) -> list[Exclusion]:
    """Lines of the form 'rtl/unit/file.sv:FIRST[-LAST] reason' or 'rtl/unit/file.sv@name() reason'.

    The second form names a function, so that it follows the function when
    lines above it change.
    """
    exclusions = []
    pattern = re.compile(r"^(rtl/\S+\.sv)(?::(\d+)(?:-(\d+))?|@(\w+)\(\))\s+(\S.*)$")
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = pattern.match(text)
        if not match:
            raise CoverageError(f"{path}:{number}: exclusion without a file, line or reason: {text!r}")
        if match.group(4):
            first, last = function_lines(match.group(1), match.group(4))
        else:
            first = int(match.group(2))
            last = int(match.group(3) or first)
        if last < first:
            raise CoverageError(f"{path}:{number}: empty line range")
        exclusions.append(Exclusion(match.group(1), first, last, match.group(5)))
    return exclusions


def excluded_by(point: Point, exclusions: list[Exclusion]) -> Exclusion | None:
    for exclusion in exclusions:
        if point.path == exclusion.path and exclusion.first <= point.line <= exclusion.last:
            return exclusion
    return None


def read_known_misses(path: Path) -> dict[str, str]:
    """Lines of the form 'c_name reason'. A missed point listed here does not fail the report."""
    misses = {}
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"^(c_\w+)\s+(\S.*)$", text)
        if not match:
            raise CoverageError(f"{path}:{number}: known miss without a cover point name or reason: {text!r}")
        misses[match.group(1)] = match.group(2)
    return misses


def declared_cover_points() -> dict[tuple[str, int], str]:
    """The labelled cover properties of dv/cover/, by file and line of the property."""
    declared = {}
    for path in sorted(COVER_FOLDER.glob("mns_*_cover.sv")):
        label = None
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            match = re.match(r"^\s*(c_\w+)\s*:\s*(cover property.*)?$", text)
            if match:
                label = (match.group(1), number)
            if label and "cover property" in text:
                name, label_line = label
                # Verilator puts the point on the label when it shares the line
                line = label_line if match and match.group(2) else number
                declared[(str(path.relative_to(REPO_ROOT)), line)] = name
                label = None
    if not declared:
        raise CoverageError(f"no cover property in {COVER_FOLDER}")
    return declared


def unit_of(path: str) -> str:
    """The unit folder under rtl/, with the models of the PDK macros apart."""
    parts = Path(path).parts
    if parts[1:3] == ("common", "macros"):
        return "macros"
    return parts[1] if len(parts) > 2 else parts[0]


def newest_source() -> tuple[float, Path]:
    """The last changed RTL source or cover point file, which every counter file must follow."""
    sources = [path for path in rtl_root().rglob("*") if path.suffix in (".sv", ".svh", ".f", ".vlt")]
    sources.extend(COVER_FOLDER.glob("*.sv"))
    if not sources:
        raise CoverageError(f"no RTL sources under {rtl_root()}")
    return max((path.stat().st_mtime, path) for path in sources)


def report(out_dir: Path) -> int:
    data_files = sorted(coverage_data_folder().glob("*.dat"))
    if not data_files:
        raise CoverageError(f"no counter files in {coverage_data_folder()}")

    # Refuse counters of sources that have changed since, whose lines may have moved
    changed, source = newest_source()
    stale = [path.name for path in data_files if path.stat().st_mtime < changed]
    if stale:
        raise CoverageError(
            f"{len(stale)} counter files are older than {source}, run their tests again: {', '.join(stale[:5])}"
        )
    for tool in ("verilator_coverage",):
        if not shutil.which(tool):
            raise CoverageError(f"{tool} is not on PATH")
    print(f"merging {len(data_files)} counter files", flush=True)

    # Name every point by its line alone, then merge with the tool
    normalized = out_dir / "normalized"
    shutil.rmtree(normalized, ignore_errors=True)
    normalized.mkdir(parents=True)
    for path in data_files:
        normalize(path, normalized / path.name)
    merged = out_dir / "merged.dat"
    run(["verilator_coverage", "--write", str(merged), *sorted(map(str, normalized.glob("*.dat")))])
    summary = read_summary(run(["verilator_coverage", "--report", "summary", str(merged)]).stdout)

    # Keep annotated sources and an lcov file for reading
    shutil.rmtree(out_dir / "annotated", ignore_errors=True)
    run(["verilator_coverage", "--annotate", str(out_dir / "annotated"), "--annotate-min", "1", str(merged)],
        cwd=REPO_ROOT)
    run(["verilator_coverage", "--write-info", str(out_dir / "coverage.info"), str(merged)], cwd=REPO_ROOT)

    points = read_points(merged)

    # Check the parse against the tool's own totals
    for kind in SUMMARY_KINDS:
        mine = [point for point in points if point.kind == kind]
        hit = sum(1 for point in mine if point.count > 0)
        if (hit, len(mine)) != summary[kind]:
            raise CoverageError(
                f"{kind} points read as {hit}/{len(mine)}, verilator_coverage counts {summary[kind]}"
            )

    exclusions = read_exclusions(EXCLUSIONS)
    units: dict[str, dict[str, Tally]] = defaultdict(lambda: {LINE_TYPE: Tally(), BRANCH_TYPE: Tally()})
    total = {LINE_TYPE: Tally(), BRANCH_TYPE: Tally()}
    cover_points: list[Point] = []
    cover_folder = str(COVER_FOLDER.relative_to(REPO_ROOT)) + "/"
    for point in points:
        if point.kind == USER_TYPE:
            if point.path.startswith(("rtl/", cover_folder)):
                cover_points.append(point)
            continue
        if point.kind not in (LINE_TYPE, BRANCH_TYPE) or not point.path.startswith("rtl/"):
            continue
        exclusion = excluded_by(point, exclusions)
        if exclusion:
            exclusion.used += 1
            units[unit_of(point.path)][point.kind].excluded += 1
            if unit_of(point.path) != "macros":
                total[point.kind].excluded += 1
            continue
        units[unit_of(point.path)][point.kind].add(point)
        # The macro models stand in for the PDK and are not taped out
        if unit_of(point.path) != "macros":
            total[point.kind].add(point)

    unused = [exclusion for exclusion in exclusions if exclusion.used == 0]
    if unused:
        lines = ", ".join(f"{exclusion.path}:{exclusion.first}" for exclusion in unused)
        raise CoverageError(f"exclusions that match no counter: {lines}")

    lines = []
    lines.append(f"{'unit':<10} {'line':>22} {'branch':>22} {'excluded':>9}")
    for unit in sorted(units):
        tallies = units[unit]
        excluded = tallies[LINE_TYPE].excluded + tallies[BRANCH_TYPE].excluded
        lines.append(f"{unit:<10} {tallies[LINE_TYPE].text():>22} {tallies[BRANCH_TYPE].text():>22} {excluded:>9}")
    excluded = total[LINE_TYPE].excluded + total[BRANCH_TYPE].excluded
    lines.append(f"{'RTL':<10} {total[LINE_TYPE].text():>22} {total[BRANCH_TYPE].text():>22} {excluded:>9}")

    # Files with the most points never reached
    lines.append("")
    lines.append("files with the most points not reached")
    by_file: dict[str, int] = defaultdict(int)
    for kind in (LINE_TYPE, BRANCH_TYPE):
        for point in total[kind].missed:
            by_file[point.path] += 1
    for path, count in sorted(by_file.items(), key=lambda item: -item[1])[:20]:
        lines.append(f"  {count:5d}  {path}")

    # Every labelled cover property of dv/cover/, run or not
    lines.append("")
    lines.append("cover points")
    counts: dict[tuple[str, int], int] = defaultdict(int)
    for point in cover_points:
        counts[(point.path, point.line)] += point.count
    expected = declared_cover_points()
    known_misses = read_known_misses(KNOWN_MISSES_FILE)
    missed_covers = []
    not_run = []
    for (path, line), name in sorted(expected.items()):
        if (path, line) not in counts:
            state, count = "NOT RUN", ""
            not_run.append(name)
        else:
            count = counts[(path, line)]
            state = "hit" if count > 0 else "MISSED"
            if count == 0 and name not in known_misses:
                missed_covers.append(name)
        known = f", known miss: {known_misses[name]}" if name in known_misses else ""
        lines.append(f"  {state:<7} {count:>10}  {name}  ({path}:{line}){known}")
    unlisted = sorted(set(known_misses) - set(expected.values()))
    if unlisted:
        raise CoverageError(f"known misses without a cover point in dv/cover: {unlisted}")
    unknown = sorted(set(counts) - set(expected))
    if unknown:
        raise CoverageError(f"cover points in the counters without a label in dv/cover: {unknown}")

    missed_text = []
    for point in sorted(total[LINE_TYPE].missed + total[BRANCH_TYPE].missed, key=lambda p: (p.path, p.line)):
        missed_text.append(f"{point.path}:{point.line} {point.kind} {point.comment} lines {point.span}")
    (out_dir / "not_reached.txt").write_text("\n".join(missed_text) + "\n")

    failures = []
    for kind in (LINE_TYPE, BRANCH_TYPE):
        if total[kind].percent() < TARGET_PERCENT:
            failures.append(f"{kind} coverage {total[kind].percent():.1f}% is below {TARGET_PERCENT:.0f}%")
    # Every cover point of the test plan must be hit, so a miss fails the step
    if missed_covers:
        failures.append(f"{len(missed_covers)} of {len(expected)} cover points missed ({', '.join(missed_covers)})")
    if not_run:
        failures.append(f"{len(not_run)} of {len(expected)} cover points in no build that ran")
    lines.append("")
    lines.append(f"{len(data_files)} counter files, {len(exclusions)} exclusions")
    known_missed = [
        name for (path, line), name in sorted(expected.items()) if name in known_misses and not counts.get((path, line))
    ]
    if failures:
        lines.append("coverage target missed: " + "; ".join(failures))
    elif known_missed:
        lines.append(f"coverage target met apart from {len(known_missed)} known misses ({', '.join(known_missed)})")
    else:
        lines.append("coverage target met")

    text = "\n".join(lines) + "\n"
    (out_dir / "report.txt").write_text(text)
    print(text, flush=True)
    print(f"points not reached: {out_dir / 'not_reached.txt'}, annotated sources: {out_dir / 'annotated'}")
    return 1 if failures else 0


def run_tests(pytest_args: list[str]) -> int:
    """Run pytest on coverage builds after clearing the counters of earlier runs."""
    os.environ["MNS_COVERAGE"] = "1"
    shutil.rmtree(coverage_data_folder(), ignore_errors=True)
    started = time.monotonic()
    print(f"running the tests on coverage builds under {coverage_data_folder().parent}", flush=True)
    status = subprocess.call([sys.executable, "-m", "pytest", *pytest_args], cwd=REPO_ROOT)
    print(f"tests took {time.monotonic() - started:.0f} s and returned {status}", flush=True)
    return status


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=["run", "report"])
    parser.add_argument("pytest_args", nargs=argparse.REMAINDER)
    args = parser.parse_args()

    os.environ["MNS_COVERAGE"] = "1"
    test_status = run_tests(args.pytest_args) if args.command == "run" else 0
    try:
        status = report(coverage_data_folder().parent / "report")
    except CoverageError as error:
        print(f"coverage report failed: {error}", flush=True)
        return 1
    if test_status:
        print("some tests failed, so the figures above may be low", flush=True)
    return status or test_status


if __name__ == "__main__":
    sys.exit(main())
