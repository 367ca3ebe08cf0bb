#!/usr/bin/env bash
# runs the concurrent forms of the formal properties in verilator, bound into two benches
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/formal/sva}
mkdir -p "$out"
out=$(cd "$out" && pwd)
cd "$root"

# bench folder and the tests run with the checkers bound in
runs=(
  "unit/tree full_rate"
  "unit/tree gaps"
  "top uc1"
  "top uc2"
)

pass=0
fail=0
for bench in $(printf '%s\n' "${runs[@]}" | awk '{print $1}' | sort -u); do
  dir="$out/${bench//\//_}"
  mkdir -p "$dir"
  if ! verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
      -O2 -j 2 -I"$root/rtl" -I"$root/dv/$bench" -CFLAGS "-O2 -I$root/dv/model" \
      -Mdir "$dir/obj" -o sim -f "dv/$bench/bench.f" formal/nb_formal_sva.sv >"$dir/build.log" 2>&1; then
    echo "BUILD FAILED $bench (see $dir/build.log)"
  fi
done

for run in "${runs[@]}"; do
  read -r bench test <<<"$run"
  dir="$out/${bench//\//_}"
  log="$dir/$test.log"
  rc=1
  if [ -x "$dir/obj/sim" ]; then
    (cd "$dir" && timeout 1200 ./obj/sim +test="$test" >"$log" 2>&1)
    rc=$?
  fi
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q -E "%Error|assertion .* failed" "$log"; then
    echo "PASS $bench:$test"
    pass=$((pass + 1))
  else
    echo "FAIL $bench:$test (see $log)"
    fail=$((fail + 1))
  fi
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
