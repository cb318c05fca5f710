#!/usr/bin/env bash
# Unit netlist from unknown state through reset

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
unit=${1:?usage: reset_x.sh UNIT NETLIST}
netlist=${2:-$root/build/pnr/results/asap7/$unit/base/1_2_yosys.v}
out_dir=${OUT_DIR:-$root/build/netlist}
cells=$flow_home/platforms/asap7/verilog/stdcell
testbench=$root/dv/netlist/${unit}_reset_tb.v

if [[ ! -f $testbench ]]; then
  echo "== no reset testbench for $unit ($testbench)"
  exit 1
fi
if [[ ! -f $netlist ]]; then
  echo "== no netlist at $netlist, run make pnr DESIGN=$unit first"
  exit 1
fi
mkdir -p "$out_dir"

# A netlist of reduced sizes has narrower per-module ports
defines=()
if [[ ${LAYOUT_SMALL:-0} == 1 ]]; then
  defines+=(-DMNS_LAYOUT_SMALL)
fi

# Compile the netlist with the PDK cell models and the macro models. The
# PDK's own dff.v repeats the flops of its sequential library, so it is left
# out, and the specify blocks are not needed for a zero-delay run.
echo "== compile $unit from $netlist ($(date +%T))"
iverilog -g2012 "${defines[@]}" -I "$root/dv/netlist" -o "$out_dir/${unit}_reset" -s "${unit}_reset_tb" \
  "$testbench" "$netlist" \
  "$cells"/asap7sc7p5t_*.v "$root"/rtl/common/macros/*.sv 2>&1 |
  { grep -v 'ifnone with an edge-sensitive path' || true; }

# Run and require the pass line
echo "== simulate ($(date +%T))"
vvp -n "$out_dir/${unit}_reset" | tee "$out_dir/${unit}_reset.log"
if ! grep -q '^PASS' "$out_dir/${unit}_reset.log"; then
  echo "== $unit netlist fails the reset check"
  exit 1
fi
echo "== $unit netlist leaves reset with every control output known"
