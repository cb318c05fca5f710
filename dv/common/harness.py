"""Verilator build and cocotb run for unit tests."""

import json
import os
import re
import shlex
import shutil
from pathlib import Path
from typing import Iterable, Mapping, Sequence

import cocotb_tools.runner
from cocotb_tools.runner import Verilator, VerilatorControlFile, get_results

REPO_ROOT = Path(__file__).resolve().parents[2]

# Fixed seeds, so every run of a test sees the same stimulus and power-up state
COCOTB_SEED = 20261220
VERILATOR_SEED = 7

BUILD_FAILED_MARKER = "BUILD_FAILED"

# Compile a unit with up to four jobs, counted from the cores this process may
# use. cocotb counts every core of the machine, which ignores taskset.
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = min(4, len(os.sched_getaffinity(0)))

# Line, branch and cover-property counters, switched on by MNS_COVERAGE=1
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

# Compile the per-cycle model code at -O1. On the NIC top, Verilator's
# default -Os ran no faster and took about twice the compile time, over ten
# times with coverage counters. The constructors keep OPT_SLOW (-O0), since
# -O1 on the counter tables takes longer still.
MAKE_ARGS = ["OPT_FAST=-O1"]

# Cover points of the test plan, bound into the top builds under coverage
COVER_FOLDER = REPO_ROOT / "dv" / "cover"

# Compiler cache kept outside the checkout, so that a fresh clone, a mutant's
# copy of rtl/ and a later run reuse the objects of unchanged C++ files
CCACHE_DIR = Path(os.environ.get("MNS_CCACHE_DIR", "/var/tmp/minas-rmt-ccache"))


def use_ccache() -> None:
    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")
        os.environ.setdefault("CCACHE_DIR", str(CCACHE_DIR))


class RelativeVerilator(Verilator):
    """Verilator given its sources relative to the build folder.

    Verilator writes each source's name into the C++ it generates (assertion
    messages), so absolute names would make every checkout and every mutant's
    copy of rtl/ compile different C++ and miss the compiler cache.
    """

    def _build_command(self):
        commands = super()._build_command()
        verilate = commands[0]
        for index, argument in enumerate(verilate):
            path = Path(argument)
            if path.is_absolute() and path.suffix in (".sv", ".v", ".vlt") and path.is_file():
                verilate[index] = os.path.relpath(path, self.build_dir)
        commands[-1].extend(MAKE_ARGS)
        return commands


def rtl_root() -> Path:
    """The rtl/ tree to build from. MNS_RTL_ROOT points at a mutated copy."""
    override = os.environ.get("MNS_RTL_ROOT")
    return Path(override).resolve() if override else REPO_ROOT / "rtl"


def coverage_enabled() -> bool:
    return os.environ.get("MNS_COVERAGE") == "1"


def build_root() -> Path:
    override = os.environ.get("MNS_BUILD_ROOT")
    root = Path(override).resolve() if override else REPO_ROOT / "build"
    # Coverage builds take other arguments, so they get folders of their own
    return root / "coverage" if coverage_enabled() else root


def cover_point_sources() -> list[Path]:
    """The cover modules, then the file that binds them."""
    modules = sorted(COVER_FOLDER.glob("mns_*_cover.sv"))
    return [*modules, COVER_FOLDER / "mns_cover_bind.sv"]


def cover_points_for(files: Sequence[Path]) -> list[Path]:
    """The cover modules bound into a module of a unit build, then the bind file.

    A file holds one module and is named after it. Verilator skips a bind
    whose target is not in the build.
    """
    bind_file = COVER_FOLDER / "mns_cover_bind.sv"
    pairs = re.findall(r"^bind\s+(\w+)\s+(\w+)", bind_file.read_text(), re.MULTILINE)
    modules = {path.stem for path in files}
    covers = [COVER_FOLDER / f"{cover}.sv" for target, cover in pairs if target in modules]
    return [*covers, bind_file] if covers else []


def coverage_data_folder() -> Path:
    return build_root() / "coverage_data"


def coverage_data_file(name: str) -> Path:
    return coverage_data_folder() / (re.sub(r"[^A-Za-z0-9_.-]+", "_", name).strip("_") + ".dat")


def coverage_plusargs(name: str) -> list[str]:
    """The plusarg that sends a coverage build's counters to a file of its own."""
    if not coverage_enabled():
        return []
    path = coverage_data_file(name)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.unlink(missing_ok=True)
    return [f"+verilator+coverage+file+{path}"]


def require_coverage_data(name: str) -> None:
    """Fail a coverage run whose simulation wrote no counters, so that none is lost unseen."""
    if coverage_enabled() and not coverage_data_file(name).is_file():
        raise AssertionError(f"simulation wrote no coverage counters to {coverage_data_file(name)}")


def resolve_source(path: str | Path) -> Path:
    """Map a repository path to a file, taking rtl/ from rtl_root()."""
    path = Path(path)
    if path.is_absolute():
        return path
    if path.parts and path.parts[0] == "rtl":
        return rtl_root().joinpath(*path.parts[1:])
    return REPO_ROOT / path


def read_file_list(flist: Path) -> list[Path]:
    """Expand a .f file. Entries of -F files are relative to the file itself."""
    files: list[Path] = []
    tokens = []
    for line in flist.read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line:
            tokens.extend(shlex.split(line))
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-F", "-f"):
            nested = Path(tokens[index + 1])
            if not nested.is_absolute():
                nested = (flist.parent if token == "-F" else Path.cwd()) / nested
            files.extend(read_file_list(nested))
            index += 2
            continue
        if token.startswith(("+", "-")):
            raise ValueError(f"{flist}: option {token} is not supported in file lists")
        files.append((flist.parent / token).resolve())
        index += 1
    return files


def expand_sources(sources: str | Path | Sequence[str | Path]) -> list[Path]:
    if isinstance(sources, (str, Path)):
        sources = [sources]
    files: list[Path] = []
    for source in sources:
        path = resolve_source(source)
        if path.suffix == ".f":
            files.extend(read_file_list(path))
        else:
            files.append(path)
    missing = [str(path) for path in files if not path.is_file()]
    if missing:
        raise FileNotFoundError(f"missing sources: {', '.join(missing)}")
    return files


def macro_models() -> list[Path]:
    return sorted((rtl_root() / "common" / "macros").glob("*.sv"))


def run_unit(
    toplevel: str,
    sources: str | Path | Sequence[str | Path],
    test_module: str,
    build_dir: str,
    parameters: Mapping[str, object] | None = None,
    defines: Mapping[str, object] | None = None,
    extra_args: Iterable[str] | None = None,
    timescale: tuple[str, str] = ("1ns", "1ps"),
    testcase: str | Sequence[str] | None = None,
) -> None:
    """Build toplevel with Verilator into build/<build_dir>/ and run test_module.

    test_module is a dotted module path from the repository root, such as
    dv.common_units.fifo_tb. Defining MNS_MACROS adds the PDK macro models.
    """
    defines = dict(defines or {})
    files = expand_sources(sources)
    if "MNS_MACROS" in defines:
        files.extend(macro_models())
    if coverage_enabled():
        files.extend(cover_points_for(files))
    waivers = rtl_root() / "lint_waivers.vlt"
    control = [VerilatorControlFile(waivers)] if waivers.is_file() else []

    target = build_root() / build_dir
    target.mkdir(parents=True, exist_ok=True)
    marker = target / BUILD_FAILED_MARKER
    marker.unlink(missing_ok=True)

    build_args = [
        "--assert",
        "--x-assign",
        "unique",
        "--x-initial",
        "unique",
        *(extra_args or []),
    ]
    if coverage_enabled():
        build_args.extend(COVERAGE_ARGS)

    use_ccache()
    print(f"building {toplevel} in {target}", flush=True)
    runner = RelativeVerilator()
    try:
        runner.build(
            sources=[*control, *files],
            hdl_toplevel=toplevel,
            build_dir=target,
            parameters=dict(parameters or {}),
            defines=defines,
            build_args=build_args,
            timescale=timescale,
            log_file=target / "build.log",
        )
    except (RuntimeError, SystemExit) as error:
        marker.write_text(f"{error}\n")
        log = (target / "build.log").read_text(errors="replace")
        raise AssertionError(f"Verilator build of {toplevel} failed:\n{log[-6000:]}") from None

    print(f"running {test_module} on {toplevel}", flush=True)
    results = target / "results.xml"
    results.unlink(missing_ok=True)
    env = {
        "PYTHONPATH": os.pathsep.join(filter(None, [str(REPO_ROOT), os.environ.get("PYTHONPATH")])),
        "MNS_PARAMETERS": json.dumps(dict(parameters or {})),
    }

    # Name the counter file after the pytest test, which may build several units
    pytest_test = os.environ.get("PYTEST_CURRENT_TEST", "").split(" ")[0]
    single_case = testcase if isinstance(testcase, str) else None
    coverage_name = ".".join(filter(None, [pytest_test, build_dir, single_case]))
    # A test that expects an assertion to stop the simulator leaves a non-zero
    # exit code, so the results file decides.
    try:
        runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            build_dir=target,
            test_dir=target,
            seed=COCOTB_SEED,
            plusargs=[
                "+verilator+rand+reset+2",
                f"+verilator+seed+{VERILATOR_SEED}",
                *coverage_plusargs(coverage_name),
            ],
            extra_env=env,
            testcase=testcase,
            results_xml=str(results),
            log_file=target / "sim.log",
        )
    except (RuntimeError, SystemExit):
        pass

    log = (target / "sim.log").read_text(errors="replace") if (target / "sim.log").exists() else ""
    if not results.exists():
        raise AssertionError(f"simulation of {toplevel} left no results:\n{log[-6000:]}")
    total, failed = get_results(results)
    if total == 0:
        raise AssertionError(f"{test_module} ran no cocotb test")
    if failed:
        raise AssertionError(f"{failed} of {total} cocotb tests failed in {test_module}:\n{log[-6000:]}")
    require_coverage_data(coverage_name)
    print(f"{total} cocotb tests passed in {test_module}", flush=True)
