#!/usr/bin/env bash
# apply each planted test bug of mutants.tsv to a copy of the repository and run its test
set -u
out=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
table="$root/dv/mutants/mutants.tsv"
waived="$root/dv/mutants/waived.tsv"
equivalent="$root/dv/mutants/equivalent.tsv"
jobs=${MUTANT_JOBS:-$(nproc)}
[ -f "$table" ] || { echo "mutants: no table at $table"; exit 1; }
rm -rf "$out"
mkdir -p "$out"
export CCACHE_DIR=${CCACHE_DIR:-$out/ccache}

run_row() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local copy="$out/m$id"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$copy/"
  rm -rf "$copy/dv/mutants"
  # the drawn line, or the nearest line with the same text if edits above it moved it
  if ! python3 "$root/dv/mutants/apply.py" "$copy/$file" "$line" "$old" "$new"; then
    echo "ERROR $id line gone ($file:$line)"
    return
  fi
  local log="$copy/run.log"
  # a faulty line that the project's own elaboration refuses does not build
  if ! (cd "$copy" && slang -q -Irtl -f rtl/nb_obj.f --top nb_top_obj >"$copy/slang.log" 2>&1); then
    echo "ERROR $id does not build (slang, see $copy/slang.log)"
    return
  fi
  local specs=$test
  if [ "${test#*:}" = "$test" ]; then
    specs=$(sed -n 's/^UNIT_TESTS += //p' "$copy/dv/$test/tests.mk")
  fi
  # a listed known failure would kill every mutant, so it is left out
  specs=$(printf '%s\n' $specs | grep -vxF -f <(sed 's/[[:space:]]*#.*//;/^$/d' "$root/dv/known_failing.txt"; echo "-") || true)
  # one test at a time in sorted order, stopping at the first kill, which is then the first
  # failing test in sorted order as in a run of every test. The copy builds in the layout of
  # make test in the default build folder, so the compiler cache serves its unchanged files.
  specs=$(printf '%s\n' $specs | LC_ALL=C sort)
  # shellcheck disable=SC2086
  TEST_TIMEOUT=${MUTANT_TIMEOUT:-600} JOBS=1 NB_STOP_AFTER_FAIL=1 \
    "$copy/dv/run_tests.sh" "$copy/build/test" $specs >"$log" 2>&1
  if grep -q "^BUILD FAILED" "$log"; then
    echo "ERROR $id does not build"
  elif grep "^FAIL " "$log" | grep -qv "rc=124"; then
    echo "KILLED $id by $(grep '^FAIL ' "$log" | grep -v 'rc=124' | head -1 | cut -d' ' -f2)"
  elif grep -q "^FAIL .*rc=124" "$log"; then
    echo "ERROR $id wall-clock time-out, no kill"
  elif grep -q "^PASS " "$log"; then
    echo "SURVIVED $id ($file:$line) against every test of $test"
    # the equivalence proof of a listed survivor runs here, beside the other rows
    if [ -f "$equivalent" ] && cut -f1 "$equivalent" | grep -qx "$id"; then
      local rc=0
      "$root/dv/mutants/prove_equivalent.sh" "$id" "$out/equivalence" >"$copy/prove.log" 2>&1 || rc=$?
      echo "$rc" >"$copy/prove.rc"
    fi
  else
    echo "ERROR $id no result"
  fi
}
export -f run_row
export out root equivalent

results=$(grep -v '^#' "$table" | tail -n +2 | \
  while IFS=$'\t' read -r id unit file line kind test old new; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
  done | xargs -0 -n 6 -P "$jobs" bash -c 'run_row "$@"' _)
echo "$results" | sort -k2 -n

killed=$(grep -c '^KILLED' <<<"$results" || true)
survived=0
errors=$(grep -c '^ERROR' <<<"$results" || true)
while read -r status id _; do
  [ "$status" = SURVIVED ] || continue
  if [ -f "$waived" ] && cut -f1 "$waived" | grep -qx "$id"; then
    echo "waived survivor $id: $(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$waived")"
  elif [ -f "$equivalent" ] && cut -f1 "$equivalent" | grep -qx "$id" \
      && cat "$out/m$id/prove.log" && [ "$(cat "$out/m$id/prove.rc" 2>/dev/null)" = 0 ]; then
    echo "survivor $id proved equivalent: $(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$equivalent")"
  else
    survived=$((survived + 1))
  fi
done <<<"$results"
if [ -f "$waived" ] && [ "$(grep -c . "$waived")" -gt 2 ]; then
  echo "mutants: more than two survivors are waived"
  exit 1
fi
rows=$(grep -v '^#' "$table" | tail -n +2 | grep -c .)
reported=$(grep -c -E '^(KILLED|SURVIVED|ERROR) ' <<<"$results" || true)
echo "mutants: $rows rows, $killed killed, $survived survived unwaived, $errors errors"
if [ "$reported" -ne "$rows" ] || [ "$rows" -eq 0 ]; then
  echo "mutants: $reported of $rows rows gave a result"
  exit 1
fi
[ "$survived" -eq 0 ] && [ "$errors" -eq 0 ]
