#!/usr/bin/env bash
# Slow-corner timing of one parse step and of the whole parser

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out_dir=${OUT_DIR:-$root/build/timing}
tops=${TOPS:-mns_parser_step_timing mns_parser}
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp
export PLACE=${PLACE:-0}

mkdir -p "$out_dir"
failed=0
for top in $tops; do
  # Synthesize with buffered fanout
  echo "== synthesize $top ($(date +%T))"
  TOP=$top FLIST="$root/syn/parser.f" OUT_DIR="$out_dir" \
    yosys -q -l "$out_dir/$top.log" -c "$root/syn/synth_buffered.tcl"
  grep -i "chip area" "$out_dir/$top.stat.rpt" | tail -1

  # Time data pins of the mapped netlist
  echo "== time $top ($(date +%T))"
  TOP=$top OUT_DIR="$out_dir" sta -no_init -no_splash -exit "$root/syn/sta_paths.tcl" |
    tee "$out_dir/$top.sta.log"

  # Buffer the nets that ABC cannot see in full, such as those to macro
  # pins, and time again
  echo "== repair and time $top ($(date +%T))"
  TOP=$top OUT_DIR="$out_dir" openroad -no_init -exit "$root/syn/repair_timing.tcl" \
    > "$out_dir/$top.repair.log"
  grep -E '^(==|worst|tns|paths)' "$out_dir/$top.repair.log"

  # Check the worst slack after repair
  slack=$(awk '$1 == "worst" && $2 == "slack" {value = $4} END {print value}' \
    "$out_dir/$top.repair.log")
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
