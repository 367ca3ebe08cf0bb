#!/usr/bin/env bash
# gate-level checks of a synthesized nb_top_obj netlist: reset from X in
# icarus, then the directed top-level test in verilator
set -euo pipefail
mkdir -p "$1"
out=$(cd "$1" && pwd)
shift
netlists=()
for netlist in "$@"; do
  test -s "$netlist" || { echo "gate: no netlist $netlist"; exit 1; }
  netlists+=("$(realpath "$netlist")")
done
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts for the cell models}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/*RVT*.v "$cells/empty.v" dv/gate/nb_gate_macros.sv)
num_trees=${NUM_TREES:-8}

# reset from X
iverilog -g2012 -o "$out/reset.vvp" -s tb_gate_reset rtl/nb_pkg.sv dv/gate/tb_gate_reset.sv \
  "${netlists[@]}" "${models[@]}" >"$out/reset_build.log" 2>&1 ||
  { tail -20 "$out/reset_build.log"; echo "gate: reset bench does not build"; exit 1; }
vvp -n "$out/reset.vvp" >"$out/reset.log" 2>&1 || true
grep -q "GATE RESET PASSED" "$out/reset.log" || { tail -20 "$out/reset.log"; echo "gate: reset check failed"; exit 1; }
grep "cycles checked" "$out/reset.log"

# directed top-level test, the netlist in place of the rtl
rm -f "$out/top/sim"
verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND \
  --timescale 1ns/1ps -O2 -j 2 -Irtl -Idv/top -CFLAGS "-O0 -I$root/dv/model" -Mdir "$out/top" -o sim \
  -GNUM_TREES="$num_trees" --top-module tb_top rtl/nb_pkg.sv "${netlists[@]}" "${models[@]}" \
  dv/model/nb_model.c dv/model/nb_model_pkg.sv dv/top/nb_top_if.sv dv/top/nb_tb_pkg.sv dv/top/tb_top.sv \
  >"$out/top_build.log" 2>&1 || { tail -20 "$out/top_build.log"; echo "gate: top bench does not build"; exit 1; }
(cd "$out" && ./top/sim +test=directed +cases="$root/dv/tests/cases" >"$out/top.log" 2>&1) || true
if grep -q "TEST PASSED" "$out/top.log" && ! grep -q -E "%Error|Assertion failed|TEST FAILED" "$out/top.log"; then
  echo "gate: reset from X and the directed test passed on ${netlists[*]}"
else
  tail -20 "$out/top.log"
  echo "gate: directed test failed on the netlist"
  exit 1
fi
