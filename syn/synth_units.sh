#!/usr/bin/env bash
# Full-size synthesis and timing of every unit

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build
units=${UNITS-cfg ingress ingress_switch egress egress_switch landing landing_switch buffer buffer_switch
  deparser deparser_switch deparser_egress stage stage_egress parser parser_egress core core_switch}
min_available_gb=${MIN_AVAILABLE_GB:-8}
make=${MAKE:-make}

status=0
for unit in $units; do
  # An egress or switch instance is timed as its module with that
  # instance's parameters
  case $unit in
    parser) out_dir=$build/timing ;;
    parser_egress) out_dir=$build/timing_egress ;;
    *) out_dir=$build/unit_timing/$unit ;;
  esac
  module=${unit%_switch}
  top=mns_${module%_egress}
  mkdir -p "$out_dir"

  # Leave a unit out rather than start it short of memory, because each
  # run takes about 3 GB and the machine may be shared
  available_gb=$(awk '$1 == "MemAvailable:" {print int($2 / 1048576)}' /proc/meminfo)
  if ((available_gb < min_available_gb)); then
    echo "== $unit not run, $available_gb GB available and $min_available_gb GB needed"
    status=1
    continue
  fi

  # Remove the last results, so that the table never shows an older run
  rm -f "$out_dir/$top".*

  # Run the unit's own timing flow and keep its wall time and peak memory
  echo "== $unit ($(date +%T))"
  if [[ $unit == parser ]]; then
    TOPS=$top /usr/bin/time -v -o "$out_dir/$top.time" \
      "$make" -C "$root" --no-print-directory parser-timing || status=1
  elif [[ $unit == parser_egress ]]; then
    /usr/bin/time -v -o "$out_dir/$top.time" \
      "$make" -C "$root" --no-print-directory parser-timing PARSER_EGRESS=1 || status=1
  else
    /usr/bin/time -v -o "$out_dir/$top.time" \
      "$make" -C "$root" --no-print-directory unit-timing UNIT="$unit" || status=1
  fi
done

# Print the table of every unit, failing on a missing or unparsed result
echo "== results"
python3 "$root/syn/synth_table.py" "$build" || status=1
exit $status
