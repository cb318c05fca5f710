#!/usr/bin/env python3
"""Print the layout figures of one block from its flow reports and logs."""

import argparse
import json
import pathlib
import re
import sys


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace")


def read_metrics(path, keys):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"unreadable {path}: {error}") from error
    values = {}
    for key in keys:
        if key not in metrics:
            raise ReportError(f"no {key} in {path}")
        values[key] = metrics[key]
    return values


def synth_cells(path):
    # Count of the top module, submodules included after flattening
    text = read_text(path)
    match = re.search(r"^\s+(\d+)\s+\S+\s+cells$", text, re.MULTILINE)
    if not match:
        raise ReportError(f"no cell count in {path}")
    return int(match.group(1))


def drc_count(report_path, metrics_path):
    # The router's own count must agree with the violations it wrote out
    metric = read_metrics(metrics_path, ["detailedroute__route__drc_errors"])
    count = int(metric["detailedroute__route__drc_errors"])
    listed = len(re.findall(r"^\s*violation type:", read_text(report_path), re.MULTILINE))
    if listed != count:
        raise ReportError(f"{report_path} lists {listed} violations, the router counted {count}")
    return count


def corner_figures(path):
    lines = read_text(path).splitlines()
    if not lines or not re.fullmatch(r"== wires from \S+\.spef", lines[0]):
        raise ReportError(f"{path} was not timed with extracted parasitics")
    figures = {}
    for line in lines[1:]:
        match = re.fullmatch(r"corner (WC|BC) (setup|hold) worst slack (\S+) tns (\S+)", line)
        if match:
            figures[(match.group(1), match.group(2))] = float(match.group(3))
            continue
        match = re.fullmatch(r"unrouted nets (\d+) of (\d+)", line)
        if match:
            figures["unrouted"] = int(match.group(1))
            figures["nets"] = int(match.group(2))
            continue
        raise ReportError(f"unparsed line in {path}: {line}")
    for key in [("WC", "setup"), ("BC", "hold"), "unrouted"]:
        if key not in figures:
            raise ReportError(f"no {key} figure in {path}")
    return figures


def design_area(path):
    match = re.search(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$", read_text(path),
                      re.MULTILINE)
    if not match:
        raise ReportError(f"no design area in {path}")
    return float(match.group(1)), float(match.group(2))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=pathlib.Path, help="flow work folder (PNR_WORK)")
    parser.add_argument("design", help="block name (DESIGN)")
    args = parser.parse_args()

    logs = args.work / "logs" / "asap7" / args.design / "base"
    reports = args.work / "reports" / "asap7" / args.design / "base"
    print(f"== layout figures of {args.design} in {args.work}")

    try:
        cells = synth_cells(reports / "synth_stat.txt")
        drc = drc_count(reports / "5_route_drc.rpt", logs / "5_2_route.json")
        corners = corner_figures(reports / "6_final_corner_slack.rpt")
        area, utilization = design_area(logs / "6_report.log")
        final = read_metrics(logs / "6_report.json", ["finish__design__instance__count"])
    except ReportError as error:
        print(f"FAIL {error}")
        return 1

    rows = [
        ("cells after synthesis", f"{cells}"),
        ("instances after layout", f"{final['finish__design__instance__count']}"),
        ("area (um2)", f"{area:.0f}"),
        ("utilization (%)", f"{utilization:.0f}"),
        ("unrouted nets", f"{corners['unrouted']} of {corners['nets']}"),
        ("router DRC violations", f"{drc}"),
        ("setup worst slack, WC (ps)", f"{corners[('WC', 'setup')]:+.1f}"),
        ("hold worst slack, BC (ps)", f"{corners[('BC', 'hold')]:+.1f}"),
    ]
    width = max(len(name) for name, _ in rows)
    for name, value in rows:
        print(f"{name:<{width}}  {value}")

    met = (corners["unrouted"] == 0 and drc == 0 and corners[("WC", "setup")] >= 0
           and corners[("BC", "hold")] >= 0)
    print("PASS" if met else "FAIL figures miss their targets")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
