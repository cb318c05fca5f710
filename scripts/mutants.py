#!/usr/bin/env python3
"""Draw one-line RTL mutants into a table and run each against its test."""

import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
TABLE_NOTE = "# Deliberate one-line RTL bugs, each applied to a copy of rtl/ to show that its test catches it"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "kind", "test", "status"]
RETIRED = ("gone", "no-build")
CI_UNITS = ("ingress", "buffer", "parser", "deparser", "egress", "cfg", "stage", "landing")
MAX_WAIVED = 2

# Signals whose next-state logic counts as control
CONTROL_NAME = re.compile(
    r"(state|valid|count|ptr|full|empty|credit|busy|pending|head|tail|grant|ready|flag|active|bank|enable|_en)"
)
DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|localparam|parameter|input|output|inout|typedef|genvar|"
    r"module|endmodule|function|endfunction|import|package|endpackage|for\b|case\b|endcase|default:|"
    r"begin|end\b|else\s+begin)"
)
ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+)?[\w\[\]\.:+\-' ]+?\s*)(<=|=)(\s.*;)\s*$")
CONDITION = re.compile(r"^(\s*(?:end\s+else\s+)?if\s*)\((.*)\)(\s*begin\s*)$")


def unit_files(unit: str) -> list[Path]:
    folder = ROOT / "rtl" / unit
    files = sorted(path for path in folder.glob("*.sv") if path.name != "mns_pkg.sv")
    if not files:
        raise SystemExit(f"no RTL files in {folder}")
    return files


def test_folder(unit: str) -> Path:
    return ROOT / "dv" / ("common_units" if unit == "common" else unit)


def eligible_lines(path: Path) -> list[tuple[int, str, str, str]]:
    """Lines of logic as (number, text, kind, block), outside functions and assertions."""
    lines = path.read_text().splitlines()
    result = []
    in_function = False
    in_checks = False
    block_indent = None
    block = "assign"
    for number, text in enumerate(lines, start=1):
        code = text.split("//", 1)[0].rstrip()
        stripped = code.strip()
        if stripped.startswith("function"):
            in_function = True
        if stripped.startswith("endfunction"):
            in_function = False
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_checks = True
        if stripped.startswith("`endif"):
            in_checks = False
            continue
        if in_function or in_checks or not stripped or stripped.startswith("`"):
            continue
        match = re.match(r"^(\s*)always_(ff|comb)\b", code)
        if match:
            block_indent = len(match.group(1))
            block = match.group(2)
            continue
        if block_indent is not None and re.match(rf"^\s{{{block_indent}}}end\b", code):
            block_indent = None
            continue
        in_block = block_indent is not None

        condition = CONDITION.match(code)
        if condition and in_block:
            result.append((number, text, "control", block))
            continue
        if DECLARATION.match(code):
            continue
        assignment = ASSIGNMENT.match(code)
        if assignment and (in_block or stripped.startswith("assign")):
            target = assignment.group(1).replace("assign", "").strip()
            name = re.split(r"[\[\.]", target)[0]
            is_state = name.endswith(("_nxt", "_r"))
            kind = "control" if in_block and is_state and CONTROL_NAME.search(name) else "data"
            result.append((number, text, kind, block if in_block else "assign"))
    return result


def operators(file_text: str):
    """The fixed fault list, as (name, function from text to mutated text or None)."""

    def replace_first(pattern, replacement):
        def apply(text):
            return re.sub(pattern, replacement, text, count=1) if re.search(pattern, text) else None

        return apply

    def swap_nxt_r(text):
        for match in re.finditer(r"\b(\w+?)_(nxt|r)\b", text):
            base, suffix = match.group(1), match.group(2)
            other = f"{base}_{'r' if suffix == 'nxt' else 'nxt'}"
            if re.search(rf"\b{other}\b", file_text):
                return text[: match.start()] + other + text[match.end() :]
        return None

    return [
        ("eq_to_ne", replace_first(r" == ", " != ")),
        ("ne_to_eq", replace_first(r" != ", " == ")),
        ("and_to_or", replace_first(r" && ", " || ")),
        ("or_to_and", replace_first(r" \|\| ", " && ")),
        ("bitand_to_bitor", replace_first(r" & ", " | ")),
        ("bitor_to_bitand", replace_first(r" \| ", " & ")),
        ("xor_to_or", replace_first(r" \^ ", " | ")),
        ("plus_to_minus", replace_first(r" \+ ", " - ")),
        ("minus_to_plus", replace_first(r" - ", " + ")),
        ("lt_to_le", replace_first(r" < ", " <= ")),
        ("le_to_lt", replace_first(r" <= ", " < ")),
        ("gt_to_ge", replace_first(r" > ", " >= ")),
        ("ge_to_gt", replace_first(r" >= ", " > ")),
        ("one_to_zero", replace_first(r"1'b1", "1'b0")),
        ("zero_to_one", replace_first(r"1'b0", "1'b1")),
        ("zeros_to_ones", replace_first(r"(?<![\w'])'0\b", "'1")),
        ("drop_not", replace_first(r"!(?!=)", "")),
        ("drop_tilde", replace_first(r"~", "")),
        ("swap_nxt_r", swap_nxt_r),
    ]


def mutate(text: str, file_text: str, seed: str, block: str) -> tuple[str, str] | None:
    """Pick a fault for one line, on its right-hand side or condition.

    In always_comb a _nxt variable first takes its _r value, so swapping the
    two there mostly gives an equivalent circuit and is left out.
    """
    code, comment = (text.split("//", 1) + [""])[:2]
    allowed = [(name, op) for name, op in operators(file_text) if not (block == "comb" and name == "swap_nxt_r")]
    condition = CONDITION.match(code)
    if condition:
        head, body, tail = condition.group(1), condition.group(2), condition.group(3)
        choices = [(name, f"{head}({new}){tail}") for name, op in allowed if (new := op(body))]
        choices.append(("invert_condition", f"{head}(!({body})){tail}"))
    else:
        assignment = ASSIGNMENT.match(code)
        if not assignment:
            return None
        head = assignment.group(1) + assignment.group(2)
        body = assignment.group(3)
        choices = [(name, head + new) for name, op in allowed if (new := op(body))]
    if not choices:
        return None
    index = int(hashlib.sha256(seed.encode()).hexdigest(), 16) % len(choices)
    name, new_code = choices[index]
    return name, new_code + ("//" + comment if comment else "")


def read_table(table: Path) -> list[dict]:
    if not table.exists():
        return []
    rows = [line for line in table.read_text().splitlines() if line and not line.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_table(table: Path, rows: list[dict]) -> None:
    table.parent.mkdir(parents=True, exist_ok=True)
    with table.open("w", newline="") as handle:
        handle.write(TABLE_NOTE + "\n")
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE, escapechar="\\", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def catching_test(unit: str, path: Path) -> str:
    """The first test file of the unit that names the module."""
    module = path.stem
    for test in sorted(test_folder(unit).glob("test_*.py")):
        if module in test.read_text():
            return str(test.relative_to(ROOT))
    raise SystemExit(f"no test in {test_folder(unit)} names {module}, pass --test")


def shuffle(candidates: list[str], count: int, seed: str) -> list[str]:
    """Draw count lines with GNU shuf, fed a byte stream derived from seed."""
    if count <= 0 or not candidates:
        return []
    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "random"
        blocks = [hashlib.sha256(f"{seed}/{index}".encode()).digest() for index in range(4096)]
        source.write_bytes(b"".join(blocks))
        lines = Path(folder) / "lines"
        lines.write_text("\n".join(candidates) + "\n")
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}", str(lines)],
            check=True,
            capture_output=True,
            text=True,
        )
    return result.stdout.split()


def changed_lines(path: Path, since: str) -> set[int]:
    """Line numbers of the file that were added or changed after a git revision."""
    result = subprocess.run(
        ["git", "diff", "-U0", since, "--", str(path.relative_to(ROOT))],
        cwd=ROOT,
        check=True,
        capture_output=True,
        text=True,
    )
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        start = int(match.group(1))
        count = int(match.group(2)) if match.group(2) is not None else 1
        numbers.update(range(start, start + count))
    return numbers


def draw(args) -> int:
    table = Path(args.table)
    rows = read_table(table)
    taken = {(row["file"], row["old"].strip()) for row in rows}
    pools: dict[str, list[str]] = {"control": [], "data": []}
    lines: dict[str, tuple[Path, int, str, str]] = {}
    for path in unit_files(args.unit):
        if args.files and path.name not in args.files:
            continue
        relative = str(path.relative_to(ROOT))
        file_text = path.read_text()
        changed = changed_lines(path, args.since) if args.since else None
        for number, text, kind, block in eligible_lines(path):
            if changed is not None and number not in changed:
                continue
            if (relative, text.strip()) in taken or mutate(text, file_text, "", block) is None:
                continue
            key = f"{relative}:{number}"
            pools[kind].append(key)
            lines[key] = (path, number, text, block)
    print(f"{args.unit}: {len(pools['control'])} control and {len(pools['data'])} data lines eligible")

    seed = f"minas-rmt/{args.unit}/{args.seed_tag}/{len(rows)}" if args.seed_tag else f"minas-rmt/{args.unit}/{len(rows)}"
    control_count = min((args.count + 1) // 2, len(pools["control"]))
    data_count = min(args.count - control_count, len(pools["data"]))
    control_count = min(args.count - data_count, len(pools["control"]))
    drawn = [(key, "control") for key in shuffle(pools["control"], control_count, seed + "/control")]
    drawn += [(key, "data") for key in shuffle(pools["data"], data_count, seed + "/data")]

    # Number on from the highest row, or from --first-id within its own range
    numbers = [int(row["id"][1:]) for row in rows]
    if args.first_id:
        next_id = max([args.first_id - 1] + [number for number in numbers if number >= args.first_id]) + 1
    else:
        next_id = max(numbers + [0]) + 1
    for key, kind in drawn:
        path, number, text, block = lines[key]
        name, new = mutate(text, path.read_text(), key, block)
        row = {
            "id": f"M{next_id:03d}",
            "unit": args.unit,
            "file": str(path.relative_to(ROOT)),
            "line": str(number),
            "old": text.strip(),
            "new": new.strip(),
            "kind": kind,
            "test": args.test or catching_test(args.unit, path),
            "status": "drawn",
        }
        rows.append(row)
        next_id += 1
        print(f"  {row['id']} {kind:7} {row['file']}:{number} {name}")
    write_table(table, rows)
    print(f"{len(drawn)} rows added to {table}")
    return 0


def locate(path: Path, number: int, old: str) -> int | None:
    """The line holding old text, at its recorded number or the nearest match."""
    lines = path.read_text().splitlines() if path.exists() else []
    if 0 < number <= len(lines) and lines[number - 1].strip() == old:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
    return min(matches, key=lambda match: abs(match - number)) if matches else None


def apply_row(target: Path, row: dict) -> int | None:
    """Replace the row's old line in a copied file with its new text, returning the line number."""
    number = locate(target, int(row["line"]), row["old"])
    if number is None:
        return None
    lines = target.read_text().splitlines(keepends=True)
    indent = re.match(r"^\s*", lines[number - 1]).group(0)
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return number


def ci_rows(table: Path, units: list[str]) -> list[dict]:
    """Live, unwaived rows of the units whose mutants run in CI."""
    return [
        row
        for row in read_table(table)
        if row["unit"] in units and row["status"] not in RETIRED and not row["status"].startswith("waived")
    ]


def run_one(row: dict, workers: str = "2") -> str:
    work = WORK / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    if apply_row(work / row["file"], row) is None:
        return "gone"

    env = dict(os.environ, MNS_RTL_ROOT=str(work / "rtl"), MNS_BUILD_ROOT=str(work / "build"))
    # Build mutants without coverage even in a coverage run, because a faulty
    # copy of rtl/ must add no counters and builds faster without them
    env.pop("MNS_COVERAGE", None)
    log = work / "pytest.log"
    with log.open("w") as handle:
        result = subprocess.run(
            [sys.executable, "-m", "pytest", "-x", "-q", "-n", workers, row["test"]],
            cwd=ROOT,
            env=env,
            stdout=handle,
            stderr=subprocess.STDOUT,
        )
    if any((work / "build").rglob("BUILD_FAILED")):
        return "build-error"
    return "killed" if result.returncode != 0 else "survived"


def run(args) -> int:
    table = Path(args.table)
    rows = read_table(table)
    # Equivalent mutants stay in the table with their reason, at most two
    waived = [row for row in rows if row["status"].startswith("waived")]
    for row in waived:
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']}: {row['status']}")
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} rows waived, at most {MAX_WAIVED} may be")
        return 1
    selected = [row for row in rows if row["status"] not in RETIRED and row not in waived]
    if args.ci:
        units = args.ci_units.split()
        if not units:
            print("mutants: no unit is listed for CI yet, so no mutant runs")
            return 0
        missing = [unit for unit in units if not any(row["unit"] == unit for row in selected)]
        if missing:
            print(f"mutants: no live rows for CI units {' '.join(missing)} in {table}")
            return 1
        selected = [row for row in selected if row["unit"] in units]
    if not selected:
        print(f"mutants: no rows to run in {table}")
        return 1

    WORK.mkdir(parents=True, exist_ok=True)
    jobs = int(os.environ.get("MUTANT_JOBS", max(1, len(os.sched_getaffinity(0)) // 2)))
    print(f"mutants: {len(selected)} rows, {jobs} at a time", flush=True)

    # Run rows side by side, each with its own copy of rtl/ and build folder
    def attempt(row):
        outcome = run_one(row)
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} against {row['test']}: {outcome}", flush=True)
        return row, outcome

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        outcomes = list(pool.map(attempt, selected))
    for row, outcome in outcomes:
        if outcome == "gone":
            row["status"] = "gone"
        elif outcome == "build-error":
            row["status"] = "no-build"
    write_table(table, rows)

    report = WORK / "report.tsv"
    report.write_text("".join(f"{row['id']}\t{row['unit']}\t{outcome}\n" for row, outcome in outcomes))
    killed = sum(outcome == "killed" for _, outcome in outcomes)
    print(f"mutants: {killed} killed of {len(outcomes)}, report in {report}")
    return 0 if killed == len(outcomes) else 1


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(TABLE))
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="draw lines of a unit and add a row for each")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--test", help="pytest node id that catches the mutants")
    draw_parser.add_argument("--since", help="draw only lines added or changed after this git revision")
    draw_parser.add_argument("--files", nargs="*", help="draw only from these file names of the unit")
    draw_parser.add_argument("--seed-tag", help="word added to the seed of a draw restricted by --since")
    draw_parser.add_argument("--first-id", type=int, help="lowest row number of the new rows")
    run_parser = commands.add_parser("run", help="apply each row to a copy of rtl/ and run its test")
    run_parser.add_argument("--ci", action="store_true", help="only rows of the CI units")
    run_parser.add_argument("--ci-units", default=" ".join(CI_UNITS), help="units whose rows run in CI")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
