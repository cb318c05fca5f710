#!/usr/bin/env python3
"""Print the layout figures of one block from its flow reports and logs."""

import argparse
import json
import pathlib
import re
import sys


SLACKS = [("setup", "WC"), ("setup", "BC"), ("hold", "WC"), ("hold", "BC")]
NUMBER = r"([-+]?\d+(?:\.\d+)?)"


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


def corner_figures(path, wires):
    lines = read_text(path).splitlines()
    if not lines or not re.fullmatch(wires, lines[0]):
        raise ReportError(f"{path} was not timed from {wires}")
    figures = {}
    for line in lines[1:]:
        match = re.fullmatch(rf"corner (WC|BC) (setup|hold) worst slack {NUMBER} tns {NUMBER}",
                             line)
        if match:
            key = (match.group(1), match.group(2))
            if key in figures:
                raise ReportError(f"{match.group(2)} slack at {match.group(1)} twice in {path}")
            figures[key] = float(match.group(3))
            continue
        match = re.fullmatch(r"corner (WC|BC) nets with wires (\d+) of (\d+)", line)
        if match:
            figures[(match.group(1), "wired")] = int(match.group(2))
            continue
        match = re.fullmatch(r"(unrouted nets|nets without a global route) (\d+) of (\d+)", line)
        if match:
            figures[match.group(1)] = int(match.group(2))
            figures["nets"] = int(match.group(3))
            continue
        raise ReportError(f"unparsed line in {path}: {line}")
    return figures


def require(figures, keys, path):
    for key in keys:
        if key not in figures:
            raise ReportError(f"no {key} figure in {path}")


def require_slacks(figures, path):
    for check, corner in SLACKS:
        if (corner, check) not in figures:
            raise ReportError(f"no {check} slack at {corner} in {path}")


def slack_rows(figures, wires):
    return [(f"{check} worst slack, {corner}{wires} (ps)", f"{figures[(corner, check)]:+.1f}")
            for check, corner in SLACKS]


def slack_misses(figures):
    return [f"{check} worst slack at {corner} is {figures[(corner, check)]:+.1f} ps"
            for check, corner in SLACKS if figures[(corner, check)] < 0]


def require_wires(figures, path):
    # Every net must be timed with its wires at both corners
    for corner in ("WC", "BC"):
        key = (corner, "wired")
        require(figures, [key], path)
        if figures[key] != figures["nets"]:
            raise ReportError(f"{path} times {figures['nets'] - figures[key]} nets without wires "
                              f"at {corner}")


def design_area(path):
    # The last report of the log, after every repair
    matches = re.findall(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$", read_text(path),
                         re.MULTILINE)
    if not matches:
        raise ReportError(f"no design area in {path}")
    return float(matches[-1][0]), float(matches[-1][1])


def print_rows(rows):
    width = max(len(name) for name, _ in rows)
    for name, value in rows:
        print(f"{name:<{width}}  {value}")


def routed_report(logs, reports):
    cells = synth_cells(reports / "synth_stat.txt")
    drc = drc_count(reports / "5_route_drc.rpt", logs / "5_2_route.json")
    slack_path = reports / "6_final_corner_slack.rpt"
    corners = corner_figures(slack_path, r"== wires from \S+\.spef")
    require(corners, ["unrouted nets"], slack_path)
    require_slacks(corners, slack_path)
    require_wires(corners, slack_path)
    area, utilization = design_area(logs / "6_report.log")
    final = read_metrics(logs / "6_report.json", ["finish__design__instance__count"])

    print_rows([
        ("cells after synthesis", f"{cells}"),
        ("instances after layout", f"{final['finish__design__instance__count']}"),
        ("area (um2)", f"{area:.0f}"),
        ("utilization (%)", f"{utilization:.0f}"),
        ("unrouted nets", f"{corners['unrouted nets']} of {corners['nets']}"),
        ("router DRC violations", f"{drc}"),
        *slack_rows(corners, ""),
    ])
    misses = slack_misses(corners)
    if corners["unrouted nets"]:
        misses.append(f"{corners['unrouted nets']} unrouted nets")
    if drc:
        misses.append(f"{drc} router DRC violations")
    for miss in misses:
        print(f"FAIL {miss}")
    if not misses:
        print("PASS")
    return not misses


def global_route_report(logs, reports):
    cells = synth_cells(reports / "synth_stat.txt")
    slack_path = reports / "5_1_grt_corner_slack.rpt"
    corners = corner_figures(slack_path, r"== wires from global routing")
    require(corners, ["nets without a global route"], slack_path)
    require_slacks(corners, slack_path)
    require_wires(corners, slack_path)
    area, utilization = design_area(logs / "5_1_grt.log")
    grt = read_metrics(logs / "5_1_grt.json", ["globalroute__design__instance__count"])

    print("global-route figures, wires estimated from the routing guides")
    print_rows([
        ("cells after synthesis", f"{cells}"),
        ("instances after global routing", f"{grt['globalroute__design__instance__count']}"),
        ("area (um2)", f"{area:.0f}"),
        ("utilization (%)", f"{utilization:.0f}"),
        ("nets without a global route",
         f"{corners['nets without a global route']} of {corners['nets']}"),
        *slack_rows(corners, ", global routing"),
    ])
    misses = slack_misses(corners)
    if corners["nets without a global route"]:
        misses.append(f"{corners['nets without a global route']} nets without a global route")
    for miss in misses:
        print(f"FAIL {miss}")
    if not misses:
        print("global-route figures met, the block is not detail-routed or extracted")
    return not misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=pathlib.Path, help="flow work folder (PNR_WORK)")
    parser.add_argument("design", help="block name (DESIGN)")
    parser.add_argument("--stage", choices=["route", "grt"], default="route",
                        help="last flow stage of the block")
    args = parser.parse_args()

    logs = args.work / "logs" / "asap7" / args.design / "base"
    reports = args.work / "reports" / "asap7" / args.design / "base"
    print(f"== layout figures of {args.design} in {args.work}")

    try:
        if args.stage == "grt":
            met = global_route_report(logs, reports)
        else:
            met = routed_report(logs, reports)
    except ReportError as error:
        print(f"FAIL {error}")
        return 1
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
