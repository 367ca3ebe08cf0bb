#!/usr/bin/env bash
# runs the concurrent forms of the formal properties in verilator, bound into the benches below
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/formal/sva}
jobs=${FORMAL_JOBS:-$(nproc)}
limit=${SVA_TIMEOUT:-1200}
mkdir -p "$out"
out=$(cd "$out" && pwd)
cd "$root"

# compiler cache of the verilated c++, as in make test
objcache=0
if command -v ccache >/dev/null; then
  export CCACHE_DIR=${CCACHE_DIR:-$out/ccache}
  export CCACHE_BASEDIR=$root
  export CCACHE_SLOPPINESS=pch_defines,time_macros
  objcache=1
fi

# bench folder and the tests run with the checkers bound in, the top-level benches first because
# they build and run longest
runs=(
  "top uc2"
  "top commit_traffic"
  "top commit_resync"
  "top uc4"
  "top_twr uc2"
  "top_twr commit_resync"
  "top_twr uc4"
  "unit/tree full_rate"
  "unit/tree gaps"
  "unit/tree banks"
  "unit/tree write_inactive"
  "unit/tree equal"
  "unit/acc directed"
  "unit/acc random"
  "unit/acc banks"
  "unit/acc bank_write"
  "unit/dec banks"
  "unit/dec playback"
  "unit/dec errored"
  "unit/dec prescale_edges"
  "unit/dec prescale_write"
  "unit/dec prescale_write_event"
  "unit/dec mask_veto"
  "unit/dec bank_write"
  "unit/dec random"
  "unit/dec delay_0"
  "unit/dec delay_1"
  "unit/dec delay_37"
  "unit/dec delay_63"
  "unit/dec delay_sweep"
  "unit/dec reset"
  "unit/csr access"
  "unit/csr interrupts"
  "unit/csr read_timing"
  "unit/spy capture_short"
  "unit/spy capture_wrap"
  "unit/spy readout_wrap"
  "unit/spy stop_error"
  "unit/spy stop_command"
  "unit/spy playback"
  "unit/spy refusals"
  "unit/spy reset_readout"
  "unit/spy committed"
  "unit/spy committed_arm"
  "unit/spy command_at_stop"
  "unit/spy range_edges"
  "unit/spy playback_cancel"
  "unit/spy register_rules"
  "unit/spy stop_timing"
  "unit/spy arm_in_drain"
  "unit/spy ring_restart"
  "unit/spy status_end"
  "unit/spy playback_restart"
  "unit/spy held_setup"
  "unit/spy end_meet"
  "unit/spy run_end_timing"
)

build_bench() {
  local bench=$1
  local dir="$out/${bench//\//_}"
  mkdir -p "$dir"
  rm -f "$dir/obj/sim"
  local cache_flags=()
  [ "$objcache" = 1 ] && cache_flags=(-MAKEFLAGS OBJCACHE=ccache)
  # -O0 even where the bench asks for more, because the tests below are short and an optimized
  # testbench compiles for minutes
  local copt=${TEST_COPT:--O0}
  if ! verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
      -O2 -j 2 "${cache_flags[@]}" -I"$root/rtl" -I"$root/dv/$bench" -CFLAGS "$copt -I$root/dv/model" \
      -Mdir "$dir/obj" -o sim -f "dv/$bench/bench.f" formal/nb_formal_pkg.sv formal/nb_core_flight.sv \
      formal/nb_dec_clear_delay.sv formal/nb_spy_regs_ref.sv formal/nb_formal_sva.sv \
      >"$dir/build.log" 2>&1; then
    echo "BUILD FAILED $bench (see $dir/build.log)"
  elif [ "${NB_KEEP_OBJECTS:-0}" != 1 ]; then
    rm -f "$dir/obj"/*.gch "$dir/obj"/*.o "$dir/obj"/*.a
  fi
  return 0
}

run_test() {
  local bench=$1 test=$2
  local dir="$out/${bench//\//_}"
  local log="$dir/$test.log"
  local rc=1
  if [ -x "$dir/obj/sim" ]; then
    (cd "$dir" && timeout "$limit" ./obj/sim +test="$test" >"$log" 2>&1)
    rc=$?
  fi
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" \
      && ! grep -q -E "%Error|Assertion failed|assertion .* failed|TEST FAILED" "$log"; then
    echo "PASS $bench:$test"
  else
    echo "FAIL $bench:$test (rc=$rc, see $log)"
  fi
}
export -f build_bench run_test
export root out limit objcache

# each test starts as soon as its own bench is built
state="$out/.schedule"
rm -rf "$state"
mkdir -p "$state"
mapfile -t benches < <(printf '%s\n' "${runs[@]}" | awk '{print $1}' | awk '!seen[$0]++')
{
  echo "SHELL := /bin/bash"
  echo ".PHONY: all"
  printf 'all:'
  for r in "${!runs[@]}"; do printf ' run%d' "$r"; done
  echo
  for b in "${!benches[@]}"; do
    printf 'build%d:\n\t@build_bench %q >%q\n' "$b" "${benches[b]}" "$state/build$b"
  done
  for r in "${!runs[@]}"; do
    read -r bench test <<<"${runs[r]}"
    for b in "${!benches[@]}"; do
      [ "${benches[b]}" = "$bench" ] \
        && printf 'run%d: build%d\n\t@run_test %q %q >%q\n' "$r" "$b" "$bench" "$test" "$state/run$r"
    done
  done
} >"$state/schedule.mk"
"$root/dv/run_schedule.sh" "$state/schedule.mk" "$jobs"

cat "$state"/build* 2>/dev/null
results=$(for r in "${!runs[@]}"; do
  cat "$state/run$r" 2>/dev/null || echo "FAIL ${runs[r]/ /:} (no result)"
done)
echo "$results" | LC_ALL=C sort

pass=$(grep -c '^PASS ' <<<"$results" || true)
fail=$((${#runs[@]} - pass))
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
