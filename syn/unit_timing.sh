#!/usr/bin/env bash
# Slow-corner timing of one unit at full size

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out_dir=${OUT_DIR:-$root/build/unit_timing}
tops=${TOPS:-mns_stage}
flist=${FLIST:-$root/rtl/nic.f}
export PARAMS=${PARAMS:-}
yosys=${YOSYS:-yosys}
openroad=${OPENROAD:-openroad}
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp

mkdir -p "$out_dir"
failed=0
for top in $tops; do
  # Synthesize with buffered fanout. The core keeps only the interface
  # paths of its units, which are timed alone.
  synth_script=$root/syn/synth_buffered.tcl
  if [[ $top == mns_core ]]; then
    synth_script=$root/syn/interface_synth.tcl
  fi
  echo "== synthesize $top ($(date +%T))"
  TOP=$top FLIST="$flist" OUT_DIR="$out_dir" \
    "$yosys" -q -l "$out_dir/$top.log" -c "$synth_script"
  grep -i "chip area" "$out_dir/$top.stat.rpt" | tail -1

  # Buffer and time data pins before placement
  echo "== buffer and time $top ($(date +%T))"
  TOP=$top OUT_DIR="$out_dir" "$openroad" -no_init -exit "$root/syn/unit_timing.tcl" 2>&1 |
    tee "$out_dir/$top.sta.log"

  # Check the worst slack
  slack=$(awk '$1 == "worst" && $2 == "slack" {value = $4} END {print value}' "$out_dir/$top.sta.log")
  if [[ -z $slack ]]; then
    echo "== $top: no slack reported"
    failed=1
  elif awk -v slack="$slack" 'BEGIN {exit !(slack < 0)}'; then
    echo "== $top fails timing, worst slack $slack ps"
    failed=1
  else
    echo "== $top meets timing, worst slack $slack ps"
  fi
done
exit $failed
