"""Run the SymbiYosys proofs of dv/formal at their reduced sizes."""

import argparse
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import time
from dataclasses import dataclass, field, replace
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[2]
FORMAL_DIR = Path(__file__).resolve().parent
sys.path.insert(0, str(REPO_ROOT / "scripts"))
import mutants  # noqa: E402

# Limits of one proof task
TASK_TIMEOUT_SECONDS = 480
TASK_MEMORY_BYTES = 4 << 30


@dataclass
class Proof:
    name: str
    sources: list[str]
    tasks: dict[str, dict[str, int]] = field(default_factory=dict)
    # A bounded check passes at the depth of its .sby file, a proof only by k-induction
    bounded: bool = False
    # Tasks in cover mode, which pass only when every cover statement is reached
    covers: tuple[str, ...] = ()
    # Row of dv/mutants.tsv whose module is copied to src/<module>_mutant.sv
    # with the row applied, for a miter against the original
    mutant: str = ""
    # A Yosys equivalence script <name>.ys instead of a SymbiYosys file
    equivalence: bool = False
    # Left out of make formal, run only when named with --only
    in_ci: bool = True
    timeout: int = TASK_TIMEOUT_SECONDS
    # Keep the concurrent assertions of the RTL modules, rewritten for read_slang
    rtl_asserts: bool = False


# Each task may shrink sizes of mns_pkg, written into src/<task>/mns_pkg.sv
PROOFS = [
    Proof(
        name="fifo",
        sources=["common/mns_pkg.sv", "common/mns_fifo.sv"],
        tasks={"depth4": {}, "depth5": {}, "depth16": {}},
    ),
    Proof(
        name="free_list",
        sources=[
            "common/mns_ram_1r1w.sv",
            "buffer/mns_buffer_pkg.sv",
            "buffer/mns_buffer_free_list.sv",
        ],
        tasks={"rows4": {"ROW_W": 2, "BANK_ROWS": 4}},
    ),
    Proof(
        name="buffer_admission",
        sources=[
            "common/mns_ram_1r1w.sv",
            "common/mns_ram_sp.sv",
            "common/mns_fifo.sv",
            "common/macros/fakeram7_64x21.sv",
            "common/macros/fakeram7_256x32.sv",
            "common/macros/fakeram7_2048x39.sv",
            "common/macros/fakeram7_256x256.sv",
            "buffer/mns_buffer_pkg.sv",
            "buffer/mns_buffer_free_list.sv",
            "buffer/mns_buffer_bank_arbiter.sv",
            "buffer/mns_buffer_cell_store.sv",
            "buffer/mns_buffer_payload_writer.sv",
            "buffer/mns_buffer_header_writer.sv",
            "buffer/mns_buffer_reader.sv",
            "buffer/mns_buffer_release.sv",
            "buffer/mns_buffer_admission.sv",
            "buffer/mns_buffer.sv",
        ],
        # Four banks of 4 rows, and a long packet of 3 payload cells that fits them
        tasks={
            "banks4": {
                "N_MODULES": 2,
                "N_CELLS": 16,
                "BANK_ROWS": 4,
                "ROW_W": 2,
                "MAX_PAYLOAD_CELLS": 3,
                "CELL_COUNT_W": 5,
            },
        },
    ),
    Proof(
        name="egress_queues",
        sources=[
            "common/mns_ram_1r1w.sv",
            "egress/mns_egress_pkg.sv",
            "egress/mns_egress_queues.sv",
        ],
        tasks={
            "queues2": {"N_MODULES": 2, "ROW_W": 1, "BANK_ROWS": 2, "N_CELLS": 8, "LEN_W": 2},
        },
    ),
    Proof(
        name="egress_dwrr",
        sources=["egress/mns_egress_pkg.sv", "egress/mns_egress_dwrr.sv"],
        tasks={"turns3": {"N_MODULES": 3}, "bound3": {"N_MODULES": 3}},
    ),
    Proof(
        name="stage_stateful",
        sources=[
            "common/mns_secded_enc.sv",
            "common/mns_secded_dec.sv",
            "common/mns_ram_1r1w.sv",
            "common/mns_ecc_ram.sv",
            "stage/mns_stage_pkg.sv",
            "stage/mns_stage_stateful.sv",
        ],
        tasks={"words4": {"STATEFUL_WORDS": 4, "STATEFUL_ADDR_W": 2}},
    ),
    Proof(
        name="cfg_sequencer",
        sources=["stage/mns_stage_pkg.sv", "cfg/mns_cfg_pkg.sv", "cfg/mns_cfg_sequencer.sv"],
        tasks={
            "modules33": {"CFG_DATA_W": 64},
            # Stage and unit latencies of one cycle give a pipeline drain of 5 cycles
            "drain5": {
                "N_MODULES": 3,
                "CFG_DATA_W": 64,
                "T_AHEAD": 1,
                "INGRESS_LATENCY": 1,
                "PARSER_LATENCY": 1,
                "N_STAGES": 1,
                "STAGE_LATENCY": 1,
                "DEPARSER_LATENCY": 1,
            },
        },
    ),
    Proof(
        name="cfg_rtl_asserts",
        sources=[
            "stage/mns_stage_pkg.sv",
            "cfg/mns_cfg_pkg.sv",
            "cfg/mns_cfg_irq.sv",
            "cfg/mns_cfg_sequencer.sv",
        ],
        tasks={
            "irq": {},
            "sequencer": {
                "N_MODULES": 3,
                "CFG_DATA_W": 64,
                "T_AHEAD": 1,
                "INGRESS_LATENCY": 1,
                "PARSER_LATENCY": 1,
                "N_STAGES": 1,
                "STAGE_LATENCY": 1,
                "DEPARSER_LATENCY": 1,
            },
        },
        rtl_asserts=True,
    ),
    Proof(
        name="cfg_decoder",
        sources=["stage/mns_stage_pkg.sv", "cfg/mns_cfg_pkg.sv", "cfg/mns_cfg_decoder.sv"],
        tasks={"words2": {"CFG_DATA_W": 128}, "cover": {"CFG_DATA_W": 128}},
        covers=("cover",),
    ),
    Proof(
        name="egress_launch",
        sources=[
            "common/mns_ram_1r1w.sv",
            "common/mns_fifo.sv",
            "egress/mns_egress_pkg.sv",
            "egress/mns_egress_queues.sv",
            "egress/mns_egress_dwrr.sv",
            "egress/mns_egress_credits.sv",
            "egress/mns_egress.sv",
        ],
        # The NIC output with 4 landing slots, as many as its issue FIFO
        # holds, and four switch outputs with 2 slots each
        tasks={
            "slots4": {
                "N_MODULES": 2,
                "ROW_W": 1,
                "BANK_ROWS": 2,
                "N_CELLS": 8,
                "LANDING_SLOTS": 4,
                "LANDING_SLOT_W": 2,
            },
            "switch8": {
                "N_MODULES": 2,
                "ROW_W": 1,
                "BANK_ROWS": 2,
                "N_CELLS": 8,
                "LANDING_SLOTS": 8,
                "LANDING_SLOT_W": 3,
            },
        },
    ),
    Proof(
        name="landing_slots",
        sources=[
            "common/mns_ram_1r1w.sv",
            "common/macros/fakeregfile_32x46.sv",
            "common/macros/fakeregfile_64x64.sv",
            "common/macros/fakeregfile_128x64.sv",
            "common/mns_fifo.sv",
            "landing/mns_landing_pkg.sv",
            "landing/mns_landing_reader.sv",
            "landing/mns_landing_stream.sv",
            "landing/mns_landing.sv",
        ],
        # The NIC output with 4 slots, and four switch outputs with 2 slots each
        tasks={
            "nic4": {"LANDING_SLOTS": 4, "LANDING_SLOT_W": 2},
            "switch8": {"LANDING_SLOTS": 8, "LANDING_SLOT_W": 3},
        },
    ),
    Proof(
        name="overlay_bank",
        sources=[
            "common/mns_fifo.sv",
            "common/mns_ram_1r1w.sv",
            "common/macros/fakeregfile_32x46.sv",
            "common/macros/fakeregfile_64x64.sv",
            "common/macros/fakeregfile_128x64.sv",
            "common/mns_tcam.sv",
            "ingress/mns_ingress_pkg.sv",
            "ingress/mns_ingress_frame.sv",
            "ingress/mns_ingress_classify.sv",
            "ingress/mns_ingress_tables.sv",
            "ingress/mns_ingress_bucket.sv",
            "ingress/mns_ingress_policer.sv",
            "ingress/mns_ingress.sv",
            "parser/mns_parser_pkg.sv",
            "parser/mns_parser_program.sv",
            "parser/mns_parser_step.sv",
            "parser/mns_parser_extract.sv",
            "parser/mns_parser.sv",
            "stage/mns_stage_pkg.sv",
            "stage/mns_h3_pkg.sv",
            "stage/mns_stage_scrub.sv",
            "stage/mns_stage_cfg.sv",
            "stage/mns_stage_overlay.sv",
            "stage/mns_stage_key.sv",
            "stage/mns_stage_range.sv",
            "stage/mns_stage_stateful.sv",
            "stage/mns_stage_hash.sv",
            "stage/mns_stage_exact.sv",
            "stage/mns_stage_stash.sv",
            "stage/mns_stage_ternary.sv",
            "stage/mns_stage_action.sv",
            "stage/mns_stage_vliw.sv",
            "stage/mns_stage_operand.sv",
            "stage/mns_stage_crossbar.sv",
            "stage/mns_stage_alu.sv",
            "stage/mns_stage_alu_array.sv",
            "stage/mns_stage.sv",
            "deparser/mns_deparser_pkg.sv",
            "deparser/mns_deparser_program.sv",
            "deparser/mns_deparser_template.sv",
            "deparser/mns_deparser_writeback.sv",
            "deparser/mns_deparser_prefix.sv",
            "deparser/mns_deparser_checksum.sv",
            "deparser/mns_deparser_editor.sv",
            "deparser/mns_deparser.sv",
        ],
        # Every size of the package, because the table RAMs are free in these proofs
        tasks={
            "ingress": {},
            "parser": {},
            "stage": {},
            "deparser": {},
            "egress_parser": {},
            "egress_stage": {},
            "egress_deparser": {},
        },
    ),
    Proof(
        name="mutant_cfg_banks",
        sources=["stage/mns_stage_pkg.sv", "cfg/mns_cfg_pkg.sv", "cfg/mns_cfg_banks.sv"],
        tasks={"m112": {}},
        mutant="M112",
    ),
    Proof(
        name="deparser_push",
        sources=[
            "deparser/mns_deparser_pkg.sv",
            "deparser/mns_deparser_program.sv",
            "deparser/mns_deparser_template.sv",
            "deparser/mns_deparser_writeback.sv",
            "deparser/mns_deparser_prefix.sv",
            "deparser/mns_deparser_checksum.sv",
            "deparser/mns_deparser_editor.sv",
            "deparser/mns_deparser.sv",
        ],
        tasks={"bound": {}},
    ),
    # About 5 minutes at full size, so it runs under make mutant-proofs only
    Proof(
        name="mutant_deparser_editor",
        sources=["deparser/mns_deparser_pkg.sv", "deparser/mns_deparser_editor.sv"],
        tasks={"m012": {}},
        mutant="M012",
        equivalence=True,
        in_ci=False,
        timeout=1800,
    ),
]


def shrink_package(text: str, sizes: dict[str, int]) -> str:
    """Replace the value of each named localparam. A missing name is an error."""
    lines = text.splitlines(keepends=True)
    for name, value in sizes.items():
        prefix = f"  localparam int {name} = "
        matches = [index for index, line in enumerate(lines) if line.startswith(prefix)]
        if len(matches) != 1:
            raise RuntimeError(f"mns_pkg.sv: expected one line starting '{prefix.strip()}', found {len(matches)}")
        lines[matches[0]] = f"{prefix}{value};\n"
    return "".join(lines)


def closing(text: str, opening: int) -> int:
    """Index of the parenthesis that closes the one at opening."""
    depth = 0
    for index in range(opening, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    raise RuntimeError(f"unbalanced parentheses after '{text[opening:opening + 40]}'")


def expand_stable(text: str) -> str:
    """Write $stable(x) as x == $past(x), because read_slang has no $stable."""
    while (start := text.find("$stable(")) >= 0:
        opening = start + len("$stable")
        end = closing(text, opening)
        argument = text[opening + 1 : end]
        text = f"{text[:start]}(({argument}) == $past({argument})){text[end + 1:]}"
    return text


def split_implication(body: str) -> tuple[str, str, str]:
    """Split a property at its first implication outside parentheses."""
    depth = 0
    for index, character in enumerate(body):
        depth += {"(": 1, ")": -1}.get(character, 0)
        if depth == 0 and body[index : index + 3] in ("|->", "|=>"):
            return body[:index].strip(), body[index : index + 3], body[index + 3 :].strip()
    return body.strip(), "", ""


def one_expression(spec: str, name: str) -> str:
    """Rewrite the property of one assertion as a single expression."""
    clock = re.match(r"\s*@\s*\([^()]*\)\s*", spec)
    if not clock:
        raise RuntimeError(f"{name}: property without a clock: {spec.strip()}")
    head, rest = spec[: clock.end()], spec[clock.end() :]
    disable = ""
    found = re.match(r"disable\s+iff\s*", rest)
    if found:
        end = closing(rest, found.end())
        disable = rest[found.end() + 1 : end]
        head += rest[: end + 1] + " "
        rest = rest[end + 1 :]
    if re.search(r"##|\[\*|\[=|\[->|\$(rose|fell|changed)\b", rest):
        raise RuntimeError(f"{name}: sequence operators are not rewritten: {rest.strip()}")

    # Collect the causes of a chain of implications, before and after its next-cycle step
    earlier = []
    later = []
    body = rest.strip()
    while True:
        cause, operator, effect = split_implication(body)
        if not operator:
            break
        later.append(cause)
        if operator == "|=>":
            if earlier or not disable or "$" in "".join(later):
                raise RuntimeError(f"{name}: next-cycle implication not rewritten: {rest.strip()}")
            earlier, later = later, []
        body = effect
        if body.startswith("(") and closing(body, 0) == len(body) - 1:
            body = body[1:-1].strip()
    if not earlier and not later:
        return head + expand_stable(body)

    # A next-cycle implication is also disabled by a reset in the cycle of its cause
    guard = [f"({expand_stable(cause)})" for cause in later]
    if earlier:
        guard = [f"$past(!({disable}))", f"$past({' && '.join(f'({cause})' for cause in earlier)})"] + guard
    return f"{head}!({' && '.join(guard)}) || ({expand_stable(body)})"


def rewrite_assertions(text: str, name: str) -> tuple[str, int]:
    """Rewrite every concurrent assertion of an RTL file and count them."""
    pieces = []
    position = 0
    count = 0
    for match in re.finditer(r"\bassert\s+property\s*\(", text):
        opening = match.end() - 1
        end = closing(text, opening)
        pieces.append(text[position : opening + 1])
        pieces.append(one_expression(text[opening + 1 : end], name))
        position = end
        count += 1
    pieces.append(text[position:])
    return "".join(pieces), count


def limit_memory() -> None:
    resource.setrlimit(resource.RLIMIT_AS, (TASK_MEMORY_BYTES, TASK_MEMORY_BYTES))


def bounded_script(text: str, depth: int) -> str:
    """The same tasks as a bounded check without the induction strengthening."""
    lines = []
    for line in text.splitlines():
        if line.split(":")[-1].strip().startswith("mode "):
            line = line.split("mode ")[0] + "mode bmc"
        elif line.split(":")[-1].strip().startswith("depth "):
            line = line.split("depth ")[0] + f"depth {depth}"
        line = line.replace("read_slang -D FORMAL", "read_slang -D FORMAL -D MNS_FORMAL_PROPERTIES_ONLY")
        lines.append(line)
    return "\n".join(lines) + "\n"


def prepare(proof: Proof, rtl_root: Path, work: Path, check_depth: int | None) -> None:
    if work.exists():
        shutil.rmtree(work)
    (work / "src").mkdir(parents=True)
    if proof.equivalence:
        shutil.copy(FORMAL_DIR / f"{proof.name}.ys", work)
    else:
        script = (FORMAL_DIR / f"{proof.name}.sby").read_text()
        if check_depth is not None:
            script = bounded_script(script, check_depth)
        (work / f"{proof.name}.sby").write_text(script)
    for checker in FORMAL_DIR.glob("*.sv"):
        shutil.copy(checker, work)
    for source in proof.sources:
        shutil.copy(rtl_root / source, work / "src")
        if proof.rtl_asserts and not source.endswith("_pkg.sv"):
            copy = work / "src" / Path(source).name
            text, count = rewrite_assertions(copy.read_text(), source)
            if count == 0:
                raise RuntimeError(f"{source}: no concurrent assertion to prove")
            copy.write_text(text)
            print(f"   {count} assertions of {source} rewritten", flush=True)
    package = (rtl_root / "common" / "mns_pkg.sv").read_text()
    for task, sizes in proof.tasks.items():
        (work / "src" / task).mkdir()
        (work / "src" / task / "mns_pkg.sv").write_text(shrink_package(package, sizes))
    if proof.mutant:
        write_mutant(proof.mutant, rtl_root, work / "src")


def write_mutant(row_id: str, rtl_root: Path, folder: Path) -> None:
    """Copy the module of a mutant row with the row applied and the module renamed."""
    rows = [row for row in mutants.read_table(mutants.TABLE) if row["id"] == row_id]
    if len(rows) != 1:
        raise RuntimeError(f"{mutants.TABLE.name}: expected one row {row_id}, found {len(rows)}")
    row = rows[0]
    source = rtl_root / Path(row["file"]).relative_to("rtl")
    target = folder / f"{source.stem}_mutant.sv"
    shutil.copy(source, target)
    number = mutants.apply_row(target, row)
    if number is None:
        raise RuntimeError(f"{row_id}: line '{row['old']}' not found in {source}")
    text, renamed = re.subn(rf"^module {source.stem}\b", f"module {source.stem}_mutant", target.read_text(), count=1, flags=re.M)
    if renamed != 1:
        raise RuntimeError(f"{row_id}: no module {source.stem} in {source}")
    target.write_text(text)
    print(f"   {row_id} applied to {source.name} line {number}: {row['new']}", flush=True)


def run_equivalence(proof: Proof, task: str, work: Path) -> tuple[str, str, float]:
    """Run a Yosys equivalence script and return its status, the cells proved and its time."""
    start = time.monotonic()
    log = work / f"{task}.log"
    env = dict(os.environ, TMPDIR="/tmp", TERM=os.environ.get("TERM", "dumb"))
    with subprocess.Popen(
        ["yosys", "-q", "-l", log.name, "-s", f"{proof.name}.ys"],
        cwd=work,
        env=env,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
        preexec_fn=limit_memory,
        start_new_session=True,
    ) as process:
        try:
            output, _ = process.communicate(timeout=proof.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
            return "TIMEOUT", f"stopped after {proof.timeout} s", time.monotonic() - start
    elapsed = time.monotonic() - start
    text = log.read_text() if log.is_file() else ""
    counts = re.findall(r"Of those cells (\d+) are proven and (\d+) are unproven", text)
    if process.returncode != 0 or not counts or counts[-1][1] != "0" or "Equivalence successfully proven!" not in text:
        tail = "\n".join(output.splitlines()[-5:])
        return "FAIL", f"not proved (exit {process.returncode}), see {log}\n{tail}", elapsed
    return "PASS", f"equivalence, {counts[-1][0]} $equiv cells proved", elapsed


def run_task(proof: Proof, task: str, work: Path, check_depth: int | None) -> tuple[str, str, float]:
    """Run one task and return its status, the way it closed and its time."""
    if proof.equivalence:
        return run_equivalence(proof, task, work)
    start = time.monotonic()
    env = dict(os.environ, TMPDIR="/tmp", TERM=os.environ.get("TERM", "dumb"))
    with subprocess.Popen(
        ["sby", "-f", f"{proof.name}.sby", task],
        cwd=work,
        env=env,
        stdout=subprocess.PIPE,
        stderr=subprocess.PIPE,
        text=True,
        preexec_fn=limit_memory,
        start_new_session=True,
    ) as process:
        try:
            stdout, stderr = process.communicate(timeout=proof.timeout)
        except subprocess.TimeoutExpired:
            # Stop the whole group, because sby leaves its solvers running when it is killed alone
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
            return "TIMEOUT", f"stopped after {proof.timeout} s", time.monotonic() - start
    elapsed = time.monotonic() - start
    status_file = work / f"{proof.name}_{task}" / "status"
    if not status_file.is_file():
        tail = "\n".join(stdout.splitlines()[-5:] + stderr.splitlines()[-5:])
        return "ERROR", f"no status written (exit {process.returncode})\n{tail}", elapsed
    words = status_file.read_text().split()
    status = words[0] if words else "ERROR"
    closed = ""
    reached = 0
    unreached = []
    for line in stdout.splitlines():
        if "successful proof by k-induction" in line:
            closed = "k-induction"
        elif "failed assertion" in line or "counterexample trace" in line:
            closed += "\n    " + line.split("summary:", 1)[-1].strip()
        elif "Reached cover statement" in line:
            reached += 1
        elif "Unreached cover statement" in line:
            unreached.append(line.split(": ")[-1].strip())
    if task in proof.covers:
        if status == "PASS" and (reached == 0 or unreached):
            status = "ERROR"
        closed = f"cover, {reached} reached" + "".join(f"\n    unreached {name}" for name in unreached)
    elif status == "PASS" and (proof.bounded or check_depth is not None):
        closed = f"bounded, depth {sby_depth(work / f'{proof.name}.sby', task)}"
    elif status == "PASS" and closed != "k-induction":
        status, closed = "ERROR", "passed without a k-induction proof"
    return status, closed, elapsed


def sby_depth(sby: Path, task: str) -> str:
    for line in sby.read_text().splitlines():
        if line.startswith("depth ") or line.startswith(f"{task}: depth "):
            return line.split()[-1]
    raise RuntimeError(f"{sby}: no depth option for {task}")


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl-root", type=Path, default=Path(os.environ.get("MNS_RTL_ROOT", REPO_ROOT / "rtl")))
    parser.add_argument("--build", type=Path, default=REPO_ROOT / "build" / "formal")
    parser.add_argument("--only", nargs="*", help="proofs or proof:task to run")
    parser.add_argument(
        "--check-depth",
        type=int,
        help="run a bounded check of this depth with the properties alone, to show that a broken copy fails",
    )
    parser.add_argument(
        "--mutant",
        help="apply this row of dv/mutants.tsv in the mutant proofs instead of their own, to show that the miter fails",
    )
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("formal: sby not found", file=sys.stderr)
        return 1

    failures = []
    start = time.monotonic()
    for proof in PROOFS:
        selected = [
            task
            for task in proof.tasks
            if (not args.only and proof.in_ci)
            or (args.only and (proof.name in args.only or f"{proof.name}:{task}" in args.only))
        ]
        if not selected:
            continue
        work = args.build.resolve() / proof.name
        if args.mutant and proof.mutant:
            proof = replace(proof, mutant=args.mutant)
        try:
            prepare(proof, args.rtl_root.resolve(), work, args.check_depth)
        except RuntimeError as error:
            print(f"== formal {proof.name} not prepared: {error}", flush=True)
            failures += [f"{proof.name}:{task}" for task in selected]
            continue
        for task in selected:
            if args.check_depth is not None and task in proof.covers:
                print(f"== formal {proof.name}:{task} skipped, a cover task has no bounded form", flush=True)
                continue
            if args.check_depth is not None and proof.equivalence:
                print(f"== formal {proof.name}:{task} skipped, an equivalence check has no bounded form", flush=True)
                continue
            print(f"== formal {proof.name}:{task}", flush=True)
            status, closed, elapsed = run_task(proof, task, work, args.check_depth)
            print(f"   {status} in {elapsed:.0f} s {closed}", flush=True)
            if status != "PASS":
                failures.append(f"{proof.name}:{task}")

    print(f"== formal done in {time.monotonic() - start:.0f} s", flush=True)
    if failures:
        print(f"formal: not proved: {' '.join(failures)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
