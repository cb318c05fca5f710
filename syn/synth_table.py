#!/usr/bin/env python3
"""Table of the full-size unit synthesis and timing results"""

import re
import sys
from datetime import datetime, timezone
from pathlib import Path

UNITS = [
    "cfg",
    "ingress",
    "ingress_switch",
    "egress",
    "egress_switch",
    "landing",
    "landing_switch",
    "buffer",
    "buffer_switch",
    "deparser",
    "deparser_switch",
    "deparser_egress",
    "stage",
    "stage_egress",
    "parser",
    "parser_egress",
    "core",
    "core_switch",
]


class Unparsed(Exception):
    pass


def find_all(pattern: str, path: Path) -> list[re.Match]:
    if not path.is_file():
        raise Unparsed(f"no {path.name}")
    matches = list(re.finditer(pattern, path.read_text(errors="replace"), re.MULTILINE))
    if not matches:
        raise Unparsed(f"no match for {pattern!r} in {path.name}")
    return matches


def find_last(pattern: str, path: Path) -> re.Match:
    return find_all(pattern, path)[-1]


def flop_net(netlist: Path, instance: str) -> str:
    """The net a flop drives, since ABC gives the flop itself a number for a name."""
    text = netlist.read_text(errors="replace")
    match = re.search(rf"\s{re.escape(instance)}\s*\((.*?)\);", text, re.DOTALL)
    if not match:
        return instance
    output = re.search(r"\.QN?\(([^)]*)\)", match.group(1))
    return output.group(1).strip().lstrip("\\").replace(" [", "[") if output else instance


def is_parser(unit: str) -> bool:
    return unit in ("parser", "parser_egress")


def result_dir(build: Path, unit: str) -> Path:
    if unit == "parser":
        return build / "timing"
    if unit == "parser_egress":
        return build / "timing_egress"
    return build / "unit_timing" / unit


def end_points(out_dir: Path, top: str, unit: str) -> str:
    if not is_parser(unit):
        match = find_last(r"^worst path from (\S+) to (\S+)", out_dir / f"{top}.sta.log")
        return f"{match.group(1)} to {match.group(2)}"

    # The parser flow reports instances, so name each flop by the net it drives
    report = out_dir / f"{top}.repaired.rpt"
    start = find_all(r"^Startpoint: (\S+)", report)[0].group(1)
    end = find_all(r"^Endpoint: (\S+)", report)[0].group(1)
    netlist = out_dir / f"{top}.v"
    return f"{flop_net(netlist, start)} to {flop_net(netlist, end)}"


def result(build: Path, unit: str) -> list[str]:
    # An egress or switch instance is its module run with that instance's parameters
    top = f"mns_{unit.removesuffix('_switch').removesuffix('_egress')}"
    out_dir = result_dir(build, unit)
    times = out_dir / f"{top}.time"
    if not times.is_file():
        raise Unparsed("not run")

    # Cells and area as mapped, before buffering
    stat = out_dir / f"{top}.stat.rpt"
    cells = int(find_last(r"^\s*(\d+)\s+\S+\s+cells$", stat).group(1))
    area = float(find_last(rf"^\s*Chip area for (?:top )?module '\\{top}': ([\d.]+)", stat).group(1))

    # Worst setup slack after pre-placement buffering
    log = out_dir / (f"{top}.repair.log" if is_parser(unit) else f"{top}.sta.log")
    slack = float(find_last(r"^worst slack max (-?[\d.]+)", log).group(1))

    # Wall time and peak memory of the whole run
    status = int(find_last(r"Exit status: (\d+)", times).group(1))
    wall = find_last(r"Elapsed \(wall clock\) time .*: ([\d:.]+)", times).group(1)
    peak_kb = int(find_last(r"Maximum resident set size \(kbytes\): (\d+)", times).group(1))
    seconds = 0.0
    for part in wall.split(":"):
        seconds = seconds * 60 + float(part)
    finished = datetime.fromtimestamp(times.stat().st_mtime, timezone.utc).strftime("%Y-%m-%d %H:%M")
    if status != 0 and slack >= 0:
        raise Unparsed(f"flow exited with status {status}")

    return [
        unit,
        f"{cells:,}",
        f"{area:,.0f}",
        f"{slack:+.1f}",
        end_points(out_dir, top, unit),
        f"{seconds / 60:.1f} min",
        f"{peak_kb / 1048576:.1f} GB",
        finished,
    ]


def main() -> int:
    build = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(__file__).resolve().parents[1] / "build"
    header = ["unit", "cells", "area um2", "slack ps", "critical path", "run time", "peak", "finished UTC"]
    rows = []
    failed = 0
    for unit in UNITS:
        try:
            rows.append(result(build, unit))
        except Unparsed as reason:
            rows.append([unit, "-", "-", "-", str(reason), "-", "-", "-"])
            failed += 1
            continue
        if float(rows[-1][3]) < 0:
            failed += 1

    # Print aligned columns, the end points last since they are long
    order = [0, 1, 2, 3, 5, 6, 7, 4]
    widths = [max(len(row[index]) for row in [header, *rows]) for index in order]
    for row in [header, *rows]:
        print("  ".join(row[index].ljust(width) for index, width in zip(order, widths)).rstrip())
    if failed:
        print(f"{failed} of {len(UNITS)} units not run, unparsed or with negative slack")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
