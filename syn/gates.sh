#!/usr/bin/env bash
# usage: syn/gates.sh SYNTH_WORK_DIR BUILD_DIR TEST
# runs one directed test on the netlist of make synth in Verilator, then starts the netlist from X
# in Icarus and checks its control outputs through and after reset
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$1/results/asap7/cpf_top/base/1_2_yosys.v
build=$(mkdir -p "$2" && cd "$2" && pwd)
test=$3
: "${FLOW_HOME:?gates: FLOW_HOME is not set}"
: "${GATES_TB:?gates: GATES_TB is not set}"
: "${GATES_C:?gates: GATES_C is not set}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v "$cells"/asap7sc7p5t_SEQ_RVT_TT_220101.v)

for file in "$netlist" "${models[@]}"; do
  [ -f "$file" ] || { echo "gates: $file is missing"; exit 1; }
done
for tool in verilator iverilog vvp; do
  command -v $tool > /dev/null || { echo "gates: $tool is not installed"; exit 1; }
done

# the wrapper takes the name cpf_top, so the netlist's top module is renamed
sed 's/^module cpf_top(/module cpf_top_netlist(/' "$netlist" > "$build/netlist.v"
grep -q '^module cpf_top_netlist(' "$build/netlist.v" || { echo "gates: the netlist has no cpf_top"; exit 1; }

cd "$root"
status=0
packages=$(grep '_pkg\.sv$' rtl/cpf_top.f)

# Inlining is off because Verilator's inlining pass was still running after 24 minutes on this
# netlist.
verilator --binary --timing --assert -j 2 -fno-inline -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --timescale 1ns/1ps -Idv/tb \
  -CFLAGS -I"$root/sw/include" -CFLAGS -I"$root/dv/model" -CFLAGS -O0 \
  "${models[@]}" $packages dv/tb/cpf_tb_gates_wrapper.sv "$build/netlist.v" $GATES_TB $GATES_C \
  --top-module cpf_tb_directed --Mdir "$build/obj" -o "$build/Vcpf_tb_gates" > "$build/verilator.log" 2>&1
if [ $? -ne 0 ]; then
  tail -n 30 "$build/verilator.log"
  echo "gates: $test on the netlist: FAIL, the verilator build failed"
  status=1
else
  # the watchdog is shortened because a netlist that hangs would take hours
  "$build/Vcpf_tb_gates" +TEST="$test" +WATCHDOG=50000 +verilator+rand+reset+2 +verilator+seed+1 \
    > "$build/$test.log" 2>&1
  if [ $? -eq 0 ] && grep -qx "$test: PASS" "$build/$test.log"; then
    echo "gates: $test on the netlist: PASS"
  else
    tail -n 20 "$build/$test.log"
    echo "gates: $test on the netlist: FAIL (log $build/$test.log)"
    status=1
  fi
fi

iverilog -g2012 -s cpf_tb_gates_reset -o "$build/reset.vvp" "${models[@]}" "$build/netlist.v" \
  dv/tb/cpf_tb_gates_reset.sv > "$build/iverilog.log" 2>&1 ||
  { tail -n 30 "$build/iverilog.log"; echo "gates: iverilog build failed"; exit 1; }
if grep 'expects [0-9]* bit' "$build/iverilog.log"; then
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
