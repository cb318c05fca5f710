#!/usr/bin/env bash
# Configuration controller netlist from unknown state through reset

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
netlist=${1:-$root/build/pnr/results/asap7/mns_cfg/base/1_2_yosys.v}
out_dir=${OUT_DIR:-$root/build/netlist}
cells=$flow_home/platforms/asap7/verilog/stdcell

if [[ ! -f $netlist ]]; then
  echo "== no netlist at $netlist, run make pnr DESIGN=mns_cfg first"
  exit 1
fi
mkdir -p "$out_dir"

# Compile the netlist with the PDK cell models and the macro models. The
# PDK's own dff.v repeats the flops of its sequential library, so it is left
# out, and the specify blocks are not needed for a zero-delay run.
echo "== compile $netlist ($(date +%T))"
iverilog -g2012 -o "$out_dir/mns_cfg_reset" -s mns_cfg_reset_tb \
  "$root/dv/netlist/mns_cfg_reset_tb.v" "$netlist" \
  "$cells"/asap7sc7p5t_*.v "$root"/rtl/common/macros/*.sv 2>&1 |
  { grep -v 'ifnone with an edge-sensitive path' || true; }

# Run and require the pass line
echo "== simulate ($(date +%T))"
vvp -n "$out_dir/mns_cfg_reset" | tee "$out_dir/mns_cfg_reset.log"
if ! grep -q '^PASS' "$out_dir/mns_cfg_reset.log"; then
  echo "== mns_cfg netlist fails the reset check"
  exit 1
fi
echo "== mns_cfg netlist leaves reset with every control output known"
