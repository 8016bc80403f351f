#!/usr/bin/env bash
# usage: syn/pnr.sh WORK_DIR UNIT...
# lays out each unit with the OpenROAD flow from syn/config.mk and syn/constraint.sdc
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
work=$(mkdir -p "$1" && cd "$1" && pwd)
shift
: "${FLOW_HOME:?pnr: FLOW_HOME is not set}"
[ $# -gt 0 ] || { echo "pnr: no unit named"; exit 1; }

status=0
for unit in "$@"; do
  dir=$work/$unit
  mkdir -p "$dir"
  cat > "$dir/config.mk" <<CONFIG
export CPF_ROOT = $root
export DESIGN_NAME = $unit
export POST_FINAL_REPORT_TCL = $dir/clock_latency.tcl
include $root/syn/config.mk
CONFIG

  # clock arrival at the pin that the port delays are timed from, for pnr_check.py
  cat > "$dir/clock_latency.tcl" <<'HOOK'
set file [open $::env(RESULTS_DIR)/6_1_fill.sdc]
regexp -- {-reference_pin \[get_pins \{([^\}]+)\}\]} [read $file] -> reference
close $file
foreach corner $::env(CORNERS) {
  puts "cpf_clock_latency $corner"
  report_clock_latency -scenes $corner
  report_arrival -scene $corner [get_pins $reference]
  puts "cpf_clock_latency end"
}
HOOK
  flow=(make -f "$FLOW_HOME/Makefile" -C "$dir" DESIGN_CONFIG="$dir/config.mk")

  if ! "${flow[@]}" synth > "$dir/synth.log" 2>&1; then
    tail -n 20 "$dir/synth.log"; echo "pnr: $unit: synthesis failed"; status=1; continue
  fi

  # A unit's die is set by its pins when they need more edge than the cell area gives.
  netlist=$dir/results/asap7/$unit/base/1_2_yosys.v
  pins=$(sed -nE 's/^ *(input|output) +(\[([0-9]+):([0-9]+)\])?.*/\3 \4/p' "$netlist" |
    awk '{n += ($1 == "") ? 1 : $1 - $2 + 1} END {print n}')
  area=$(awk -F: "/Chip area for module '.$unit'/ {print \$2}" \
    "$dir/reports/asap7/$unit/base/synth_stat.txt" | tr -d ' ')
  side=$(awk -v p="$pins" -v a="$area" -v u="${CORE_UTILIZATION:-45}" 'BEGIN {
      by_pins = p * 0.1 * 1.3 / 4; by_area = sqrt(a * 100 / u);
      s = by_pins > by_area ? by_pins : by_area; printf "%d", s + 1 }')
  echo "pnr: $unit: $pins pins, $area um2 of cells, core side $side um"
  margin=2
  die=$((side + 2 * margin))

  if ! "${flow[@]}" DIE_AREA="0 0 $die $die" CORE_AREA="$margin $margin $((die - margin)) $((die - margin))" \
      > "$dir/flow.log" 2>&1; then
    tail -n 20 "$dir/flow.log"; echo "pnr: $unit: flow failed"; status=1; continue
  fi
  python3 "$root/syn/pnr_check.py" "$dir" "$unit" || status=1
done
exit $status
