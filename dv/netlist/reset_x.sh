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

# NO_RESET=1 runs a copy of the testbench that never asserts reset, and
# passes only if the check then fails. A block whose outputs become known
# from idle inputs alone passes the real check without showing its reset.
include_dir=$root/dv/netlist
binary=$out_dir/${unit}_reset
log=$out_dir/${unit}_reset.log
if [[ ${NO_RESET:-0} == 1 ]]; then
  include_dir=$out_dir/no_reset/$unit
  log=$out_dir/${unit}_no_reset.log
  mkdir -p "$include_dir"
  cp "$root"/dv/netlist/*.vh "$testbench" "$include_dir/"
  testbench=$include_dir/${unit}_reset_tb.v
  binary=$include_dir/${unit}_reset
  sed -i "s/rst_n = 1'b0;/rst_n = 1'b1;/" "$include_dir/reset_check.vh"
  if ! grep -q "rst_n = 1'b1;" "$include_dir/reset_check.vh"; then
    echo "== could not make the copy without reset"
    exit 1
  fi
  echo "== $unit with a copy of the check that never asserts reset"
fi

# A netlist of reduced sizes has narrower per-module ports
defines=()
if [[ ${LAYOUT_SMALL:-0} == 1 ]]; then
  defines+=(-DMNS_LAYOUT_SMALL)
fi

# A block of an egress stage, parser or deparser has its own widths
if [[ ${EGRESS:-0} == 1 ]]; then
  defines+=(-DMNS_RESET_EGRESS)
fi

# Compile the netlist with the PDK cell models and the macro models. The
# PDK's own dff.v repeats the flops of its sequential library, so it is left
# out, and the specify blocks are not needed for a zero-delay run.
echo "== compile $unit from $netlist ($(date +%T))"
iverilog -g2012 "${defines[@]}" -I "$include_dir" -o "$binary" -s "${unit}_reset_tb" \
  "$testbench" "$netlist" \
  "$cells"/asap7sc7p5t_*.v "$root"/rtl/common/macros/*.sv 2>&1 |
  { grep -v 'ifnone with an edge-sensitive path' || true; }

# Run and require the pass line
echo "== simulate ($(date +%T))"
vvp -n "$binary" | tee "$log"
if [[ ${NO_RESET:-0} == 1 ]]; then
  if grep -q '^PASS' "$log" || ! grep -q '^FAIL' "$log"; then
    echo "== $unit netlist passes the check without reset, so the check cannot see its reset"
    exit 1
  fi
  echo "== $unit check fails without reset, as it must"
  exit 0
fi
if ! grep -q '^PASS' "$log"; then
  echo "== $unit netlist fails the reset check"
  exit 1
fi
echo "== $unit netlist leaves reset with every control output known"
