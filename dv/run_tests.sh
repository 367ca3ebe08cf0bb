#!/usr/bin/env bash
# build each bench once, run every test, print a closing count
# with NB_COVERAGE=1 the benches are built with line, branch and cover point coverage and every
# passing test leaves its data file in <bench>/data
set -u
mkdir -p "$1"
out=$(cd "$1" && pwd)
shift
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
jobs=${JOBS:-$(nproc)}
timeout_s=${TEST_TIMEOUT:-1200}
known="$root/dv/known_failing.txt"
coverage=${NB_COVERAGE:-0}
mkdir -p "$out"

benches=$(for spec in "$@"; do echo "${spec%%:*}"; done | sort -u)

build_bench() {
  local bench=$1
  local dir="$out/${bench//\//_}"
  mkdir -p "$dir"
  # a failed build must not leave an older binary to be run
  rm -f "$dir/obj/sim"
  if [ -x "$root/dv/$bench/build.sh" ]; then
    if [ "$coverage" = 1 ]; then
      echo "not instrumented: $bench (own build script, no rtl)"
      return
    fi
    if "$root/dv/$bench/build.sh" "$dir/obj" >"$dir/build.log" 2>&1; then
      echo "built $bench"
    else
      echo "BUILD FAILED $bench (see $dir/build.log)"
      tail -20 "$dir/build.log"
    fi
    return
  fi
  # testbench coroutines compile slowly when optimized, so benches build at -O0 unless they ask
  local copt=${TEST_COPT:--O0}
  [ -f "$root/dv/$bench/copt" ] && copt=$(cat "$root/dv/$bench/copt")
  local cover_flags=()
  [ "$coverage" = 1 ] && cover_flags=(--coverage-line --coverage-user "$root/dv/coverage.vlt")
  if verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style \
      --timescale 1ns/1ps -O2 -j 2 "${cover_flags[@]}" \
      -I"$root/rtl" -I"$root/dv/common" -I"$root/dv/$bench" \
      -CFLAGS "$copt -I$root/dv/model" -Mdir "$dir/obj" -o sim \
      -f "$root/dv/$bench/bench.f" >"$dir/build.log" 2>&1; then
    echo "built $bench"
  else
    echo "BUILD FAILED $bench (see $dir/build.log)"
    tail -20 "$dir/build.log"
  fi
}
export -f build_bench
export out root coverage

run_one() {
  local spec=$1
  local bench=${spec%%:*}
  local rest=${spec#*:}
  local test=${rest%%:*}
  local args=""
  [ "$rest" != "$test" ] && args=${rest#*:}
  local dir="$out/${bench//\//_}"
  local log="$dir/$test.log"
  if [ "$coverage" = 1 ] && [ -x "$root/dv/$bench/build.sh" ]; then
    echo "SKIP $spec (not instrumented)"
    return
  fi
  if [ ! -x "$dir/obj/sim" ]; then
    echo "FAIL $spec (no binary)"
    return
  fi
  local data="$dir/data/$test.dat"
  local cover_args=()
  if [ "$coverage" = 1 ]; then
    mkdir -p "$dir/data"
    rm -f "$data"
    cover_args=(+verilator+coverage+file+"$data")
  fi
  local rc=0
  (cd "$dir" && timeout "$timeout_s" ./obj/sim +test="$test" ${args//,/ } "${cover_args[@]}" \
    >"$log" 2>&1) || rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q -E "%Error|Assertion failed|TEST FAILED" "$log"; then
    if [ "$coverage" = 1 ] && [ ! -s "$data" ]; then
      echo "FAIL $spec (no coverage data)"
    else
      echo "PASS $spec"
    fi
  else
    rm -f "$data"
    echo "FAIL $spec (rc=$rc, see $log)"
  fi
}
export -f run_one
export timeout_s

printf '%s\n' $benches | xargs -P "$jobs" -I{} bash -c 'build_bench {}'
results=$(printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one {}')
echo "$results" | sort

pass=0
fail=0
known_fail=0
while read -r status spec _; do
  [ -z "${status:-}" ] && continue
  if [ "$status" = PASS ]; then
    pass=$((pass + 1))
  elif [ "$status" = SKIP ]; then
    continue
  elif [ -f "$known" ] && grep -qxF "$spec" <(sed 's/[[:space:]]*#.*//' "$known"); then
    known_fail=$((known_fail + 1))
    echo "known issue, listed in the README: $spec"
  else
    fail=$((fail + 1))
  fi
done <<<"$results"

echo "known issues failing: $known_fail"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
