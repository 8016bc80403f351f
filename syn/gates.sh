#!/usr/bin/env bash
# usage: syn/gates.sh SYNTH_WORK_DIR BUILD_DIR
# runs the top-level test cpf_tb_gates_demand on the RTL in Verilator and on the netlist of
# make synth in Icarus, and compares the two, then starts the netlist from X in Icarus and checks
# its control outputs through and after reset
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$1/results/asap7/cpf_top/base/1_2_yosys.v
build=$(mkdir -p "$2" && cd "$2" && pwd)
: "${FLOW_HOME:?gates: FLOW_HOME is not set}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v "$cells"/asap7sc7p5t_SEQ_RVT_TT_220101.v)
verilator=${VERILATOR:-verilator}

for file in "$netlist" "${models[@]}"; do
  [ -f "$file" ] || { echo "gates: $file is missing"; exit 1; }
done
for tool in "$verilator" iverilog vvp; do
  command -v "$tool" > /dev/null || { echo "gates: $tool is not installed"; exit 1; }
done

# The RTL run is the reference of the netlist run, so both must come from the same sources.
source_root=$(sed -n 's/^export CPF_ROOT = //p' "$1/config.mk" 2> /dev/null)
if [ -z "$source_root" ] || [ ! -f "$source_root/rtl/cpf_top.f" ]; then
  echo "gates: the sources that $1 was synthesized from are not found"
  exit 1
fi
for file in rtl/cpf_top.f $(cat "$root/rtl/cpf_top.f"); do
  cmp -s "$root/$file" "$source_root/$file" ||
    { echo "gates: $file differs from the one synthesized in $1 (from $source_root)"; exit 1; }
done

cd "$root"
status=0

# the line and latency a passing run prints, empty if the run did not pass
result_of() {
  if grep -qx 'gates_demand: PASS' "$1"; then
    grep '^gates_demand: request for line' "$1" | tail -n 1
  fi
}

# demand test on the RTL
echo "gates: building the demand test on the RTL"
start=$SECONDS
"$verilator" --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
  --x-assign unique -f rtl/cpf_top.f dv/tb/cpf_tb_gates_demand.sv --top-module cpf_tb_gates_demand \
  --Mdir "$build/rtl_obj" -o "$build/Vcpf_tb_gates_demand" > "$build/rtl_build.log" 2>&1
if [ $? -ne 0 ]; then
  tail -n 30 "$build/rtl_build.log"
  echo "gates: demand test on the RTL: FAIL, the verilator build failed"
  exit 1
fi
"$build/Vcpf_tb_gates_demand" +verilator+rand+reset+2 +verilator+seed+1 > "$build/rtl_demand.log" 2>&1
rtl_result=$(result_of "$build/rtl_demand.log")
grep '^gates_demand: ' "$build/rtl_demand.log" | sed 's/^gates_demand: /gates: rtl: /'
if [ -z "$rtl_result" ]; then
  echo "gates: demand test on the RTL: FAIL (log $build/rtl_demand.log)"
  status=1
else
  echo "gates: demand test on the RTL: PASS in $((SECONDS - start)) s"
fi

# the same test on the netlist
echo "gates: building the demand test on the netlist"
start=$SECONDS
iverilog -g2012 -s cpf_tb_gates_demand -o "$build/demand.vvp" "${models[@]}" "$netlist" \
  dv/tb/cpf_tb_gates_demand.sv > "$build/demand_build.log" 2>&1 ||
  { tail -n 30 "$build/demand_build.log"; echo "gates: demand test on the netlist: FAIL, the iverilog build failed"; exit 1; }
if grep 'expects [0-9]* bit' "$build/demand_build.log"; then
  echo "gates: a port of the demand testbench does not match the netlist"
  exit 1
fi
# about 3 cycles a second, so an hour is far beyond the test's 900 cycles
timeout 3600 vvp -n "$build/demand.vvp" > "$build/netlist_demand.log" 2>&1
netlist_result=$(result_of "$build/netlist_demand.log")
grep '^gates_demand: ' "$build/netlist_demand.log" | sed 's/^gates_demand: /gates: netlist: /'
if [ -z "$netlist_result" ]; then
  echo "gates: demand test on the netlist: FAIL (log $build/netlist_demand.log)"
  status=1
elif [ "$netlist_result" != "$rtl_result" ]; then
  echo "gates: demand test on the netlist: FAIL, the RTL printed \"$rtl_result\""
  status=1
else
  echo "gates: demand test on the netlist: PASS in $((SECONDS - start)) s, the same request and latency as the RTL"
fi

# reset from X
iverilog -g2012 -s cpf_tb_gates_reset -o "$build/reset.vvp" "${models[@]}" "$netlist" \
  dv/tb/cpf_tb_gates_reset.sv > "$build/reset_build.log" 2>&1 ||
  { tail -n 30 "$build/reset_build.log"; echo "gates: reset from X: FAIL, the iverilog build failed"; exit 1; }
if grep 'expects [0-9]* bit' "$build/reset_build.log"; then
  echo "gates: a port of the reset testbench does not match the netlist"
  exit 1
fi
vvp -n "$build/reset.vvp" > "$build/reset.log" 2>&1
rc=$?
grep '^gates_reset: cpf_' "$build/reset.log" | sed 's/^gates_reset: /gates: /'
if [ $rc -eq 0 ] && grep -qx 'gates_reset: PASS' "$build/reset.log"; then
  echo "gates: reset from X: PASS"
else
  tail -n 20 "$build/reset.log"
  echo "gates: reset from X: FAIL (log $build/reset.log)"
  status=1
fi
exit $status
