#!/usr/bin/env bash
# usage: syn/synth.sh WORK_DIR
# synthesizes cpf_top with the OpenROAD flow and times the netlist's data pins at the slow corner,
# for the whole design and into each unit
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
work=$(mkdir -p "$1" && cd "$1" && pwd)
: "${FLOW_HOME:?synth: FLOW_HOME is not set}"

cat > "$work/config.mk" <<CONFIG
export CPF_ROOT = $root
include $root/syn/config.mk
export SYNTH_HIERARCHICAL = 1
# the spatial engine holds little logic outside its table and replay, so the size threshold
# would dissolve it into the top level, and its layout needs its own boundary
export SYNTH_KEEP_MODULES = cpf_spatial\$\$cpf_top.u_spatial
CONFIG

cd "$work"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$work/config.mk" synth > synth.log 2>&1 ||
  { tail -n 30 synth.log; echo "synth: flow failed"; exit 1; }

results=results/asap7/cpf_top/base
libs=$FLOW_HOME/platforms/asap7/lib/NLDM
cat > sta.tcl <<STA
foreach lib [glob $libs/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz $libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib] {
  read_liberty \$lib
}
read_verilog $results/1_2_yosys.v
link_design cpf_top
read_sdc $results/1_synth.sdc
# resets are unbuffered before placement, so only data pins are timed here
set_false_path -to [get_pins -hierarchical */SETN]
set_false_path -to [get_pins -hierarchical */RESETN]
report_checks -path_delay max -format full
report_wns
report_tns

# worst path into each unit, then into the ports and the cells outside the units
set units {}
foreach cell [get_cells *] {
  if {[get_property \$cell is_hierarchical]} { lappend units [get_full_name \$cell] }
}
set endpoints [dict create cpf_top [all_outputs]]
foreach pin [all_registers -data_pins] {
  set owner cpf_top
  foreach unit \$units {
    if {[string first "\$unit/" [get_full_name \$pin]] == 0} { set owner \$unit; break }
  }
  dict lappend endpoints \$owner \$pin
}
foreach unit [concat [lsort \$units] cpf_top] {
  if {![dict exists \$endpoints \$unit]} { puts "unit \$unit: no endpoint"; continue }
  set path [lindex [find_timing_paths -path_delay max -to [dict get \$endpoints \$unit]] 0]
  if {\$path eq ""} { puts "unit \$unit: no constrained path"; continue }
  puts [format "unit %s: worst setup slack %.1f ps, from %s to %s" \$unit [get_property \$path slack] \
    [get_full_name [get_property \$path startpoint]] [get_full_name [get_property \$path endpoint]]]
}
STA
sta -no_splash -exit sta.tcl > sta.log 2>&1 || { tail -n 20 sta.log; echo "synth: sta failed"; exit 1; }

cells=$(awk '/cells$/ {n = $1} END {print n}' reports/asap7/cpf_top/base/synth_stat.txt)
area=$(awk -F: '/Chip area for top module/ {print $2}' reports/asap7/cpf_top/base/synth_stat.txt | tr -d ' ')
wns=$(awk '/^wns/ {print $NF}' sta.log)
tns=$(awk '/^tns/ {print $NF}' sta.log)
if [ -z "$cells" ] || [ -z "$area" ] || [ -z "$wns" ] || [ -z "$tns" ]; then
  echo "synth: a report section is missing"
  exit 1
fi
echo "synth: cells $cells, area $area um2, worst setup slack $wns ps, total negative slack $tns ps (slow corner, before placement)"
grep '^unit ' sta.log | sed 's/^/synth: /' > units.txt || { echo "synth: the per-unit report is missing"; exit 1; }
"$root/syn/synth_units.py" reports/asap7/cpf_top/base/synth_stat.txt | sed 's/^/synth: /' > unit_cells.txt ||
  { echo "synth: the per-unit cell count failed"; exit 1; }
cat unit_cells.txt units.txt
awk '$1 + 0 < 0 {bad = 1} END {exit bad}' <<< "$wns" || { echo "synth: negative slack at 533 MHz"; exit 1; }
! grep -qE 'no endpoint|no constrained path' units.txt || { echo "synth: a unit has no timed path"; exit 1; }
