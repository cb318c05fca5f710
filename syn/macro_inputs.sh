#!/usr/bin/env bash
# Unit inputs that reach a RAM macro pin without a flop

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out_dir=${OUT_DIR:-$root/build/macro_inputs}
yosys=${YOSYS:-yosys}
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp

# Each unit as the builds instantiate it: name, file list, parameters
checks=(
  "mns_ingress|nic.f|"
  "mns_ingress|switch.f|N_PORTS=4"
  "mns_nic_port|nic.f|"
  "mns_switch_port|switch.f|"
  "mns_buffer|nic.f|"
  "mns_buffer|switch.f|N_PORTS=4"
  "mns_parser|nic.f|"
  "mns_stage|nic.f|STAGE_ID=0"
  "mns_deparser|nic.f|"
  "mns_deparser|switch.f|N_OUTPUTS=4"
  "mns_egress|nic.f|"
  "mns_egress|switch.f|N_OUTPUTS=4"
  "mns_cfg|nic.f|N_ECC_SOURCES=11 N_INIT_SOURCES=13"
)

mkdir -p "$out_dir"
summary=$out_dir/summary.txt
: >"$summary"
status=0
for check in "${checks[@]}"; do
  IFS='|' read -r unit flist params <<<"$check"
  build=${flist%.f}

  # Both sizes are laid out, and a RAM can be a macro at one size only
  for size in full small; do
    defines=""
    if [[ $size == small ]]; then
      defines="-DMNS_LAYOUT_SMALL"
    fi
    report=${unit}_${build}_${size}.txt
    rm -f "$out_dir/$report"
    echo "== $unit, $build build, $size sizes ($(date +%T))"
    if ! TOP=$unit FLIST="$root/rtl/$flist" PARAMS="$params" DEFINES="$defines" \
      OUT_DIR="$out_dir" REPORT="$report" \
      "$yosys" -q -l "$out_dir/${report%.txt}.log" -c "$root/syn/macro_inputs.tcl"; then
      echo "   the check did not run, see $out_dir/${report%.txt}.log" | tee -a "$summary"
      status=1
      continue
    fi

    # The first line counts the RAMs, every further line is a path
    head -1 "$out_dir/$report" | tee -a "$summary"
    if (($(wc -l <"$out_dir/$report") > 1)); then
      tail -n +2 "$out_dir/$report" | sed 's/^/   /' | tee -a "$summary"
      status=1
    fi
  done
done

if ((status == 0)); then
  echo "== no unit input reaches a macro pin without a flop"
else
  echo "== unit inputs reach macro pins, or a check did not run (summary in $summary)"
fi
exit $status
