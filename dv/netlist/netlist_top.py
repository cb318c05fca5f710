"""NIC top with one unit's synthesized netlist"""

import argparse
import os
import re
import sys
from pathlib import Path

import cocotb

from dv.common.harness import REPO_ROOT, expand_sources, macro_models, rtl_root
from dv.common.seeds import TrafficSeeds
from dv.common.top_runner import LAYOUT_SMALL_DEFINE, LAYOUT_SMALL_ENVIRONMENT, build_top, run_case
from dv.model.mns_model import constants as c
from dv.top.top_tb import IMAGE_DIR, TENANT_IMAGE, TENANT_SEED, random_frames
from dv.top.top_env import NicEnv

TOPLEVEL = "tb_nic_top"
TESTBENCH = REPO_ROOT / "dv" / "top" / "tb_nic_top.sv"
PUBLIC_SIGNALS = REPO_ROOT / "dv" / "top" / "tb_nic_top.vlt"
WRAPPER_DIR = Path(__file__).resolve().parent / "wrap"
UNITS = ["cfg", "ingress", "egress", "buffer", "deparser", "stage", "parser"]
DEFAULT_PACKETS = 300
# Units with several instances of other parameters, of which one takes the netlist
RTL_BESIDE_NETLIST = ["stage"]
# The STAGE_ID of make synth's stage netlist, as dv/netlist/wrap/mns_stage.sv places it
NETLIST_STAGE = 0
# Split the long functions of the flattened gates, which build_top passes to
# Verilator with the defines. Unsplit, the C++ compiler took 7.9 GB on one
# function of 10,763 lines from the reduced parser netlist.
SPLIT_ARGS = ["--output-split-cfuncs", "2000"]


@cocotb.test()
async def random_traffic(dut):
    """Random frames of every tenant program from every module, checked packet by packet."""
    packets = int(os.environ.get("MNS_NETLIST_PACKETS", DEFAULT_PACKETS))
    seeds = TrafficSeeds(TENANT_SEED, TENANT_IMAGE, IMAGE_DIR)
    generator = seeds.generator(2)
    seeds.log(dut._log)
    env = await NicEnv.create(dut)
    await env.start()
    await env.load_image(seeds.image())
    await env.post_all_credits()
    await random_frames(env, packets, generator, seeds.tenants())
    await env.finish()
    env.report_outcomes()
    assert len(env.tx_checked) > 0, "no packet left the netlist top"

    # Show the work of the stage netlist's own programs and stateful ALUs
    if os.environ.get("MNS_NETLIST_UNIT") == "stage":
        modules = {tenant.module for tenant in seeds.tenants() if tenant.stage == NETLIST_STAGE}
        sent = sum(outcome.module in modules for outcome, _ in env.tx_checked)
        updates = sum(update.stage == NETLIST_STAGE for _, update in env.model.stateful_log)
        dut._log.info("stage %d netlist: %d packets of modules %s, %d stateful updates", NETLIST_STAGE, sent,
                      sorted(modules), updates)
        assert sent > 0 and updates > 0, "the stage netlist's own programs saw no traffic"


def renamed_rtl(unit_rtl: Path, folder: Path) -> Path:
    """A copy of the unit's RTL module named mns_<unit>_rtl."""
    name = unit_rtl.stem
    text, count = re.subn(rf"^module {name}\b", f"module {name}_rtl", unit_rtl.read_text(), flags=re.MULTILINE)
    if count != 1:
        raise ValueError(f"{unit_rtl} declares module {name} {count} times")
    copy = folder / f"{name}_rtl.sv"
    copy.write_text(text)
    return copy


def sources(unit: str, netlist: Path) -> list[Path]:
    """The NIC top's files with the unit's RTL module swapped for its wrapper and netlist."""
    unit_rtl = rtl_root() / unit / f"mns_{unit}.sv"
    files = expand_sources("rtl/nic.f")
    if unit_rtl not in files:
        raise FileNotFoundError(f"{unit_rtl} is not in rtl/nic.f")
    files.remove(unit_rtl)

    # Keep the RTL, renamed, for the instances that the netlist does not take
    if unit in RTL_BESIDE_NETLIST:
        files.append(renamed_rtl(unit_rtl, netlist.parent))
    return [*files, WRAPPER_DIR / f"mns_{unit}.sv", netlist, *macro_models(), TESTBENCH]


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit", choices=UNITS)
    parser.add_argument("netlist", type=Path, help="the unit's netlist in generic gates (syn/netlist_sim.tcl)")
    arguments = parser.parse_args()
    if not arguments.netlist.is_file():
        print(f"== no netlist at {arguments.netlist}")
        return 1

    # Build the top at the model's sizes, the reduced ones without coverage counters
    sizes = "reduced" if c.LAYOUT_SMALL else "full"
    defines = [LAYOUT_SMALL_DEFINE] if c.LAYOUT_SMALL else []
    defines.extend(SPLIT_ARGS)
    environment = LAYOUT_SMALL_ENVIRONMENT if c.LAYOUT_SMALL else None
    print(f"== build the NIC top at {sizes} sizes with the {arguments.unit} netlist", flush=True)
    netlist_sources = sources(arguments.unit, arguments.netlist.resolve())
    target = build_top(TOPLEVEL, netlist_sources, PUBLIC_SIGNALS, "top_nic", defines=defines,
                       counters=not c.LAYOUT_SMALL)

    # Run the random traffic
    packets = os.environ.setdefault("MNS_NETLIST_PACKETS", str(DEFAULT_PACKETS))
    os.environ["MNS_NETLIST_UNIT"] = arguments.unit
    print(f"== random traffic, {packets} frames", flush=True)
    try:
        run_case(target, TOPLEVEL, "dv.netlist.netlist_top", "random_traffic", environment=environment,
                 counters=not c.LAYOUT_SMALL)
    except AssertionError as error:
        print(error)
        print(f"== the {arguments.unit} netlist fails the random traffic test")
        return 1
    print(f"== the {arguments.unit} netlist passes the random traffic test")
    return 0


if __name__ == "__main__":
    sys.exit(main())
