#!/usr/bin/env bash
# line, branch and cover point coverage of the rtl from the data files of run_tests.sh
# exclusions are in dv/coverage.vlt, which every bench build reads
set -u
usage="usage: $0 [--reuse TESTDIR] OUTDIR [bench:test[:plusargs] ...]"
reuse=""
if [ "${1:-}" = --reuse ]; then
  [ $# -ge 3 ] || { echo "$usage" >&2; exit 2; }
  reuse=$2
  [ -d "$reuse" ] && reuse=$(cd "$reuse" && pwd)
  shift 2
fi
[ $# -ge 1 ] || { echo "$usage" >&2; exit 2; }
mkdir -p "$1"
out=$(cd "$1" && pwd)
shift
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
target=90
export NB_COVERAGE=1
start=$(date +%s)
failed=0

# default list, the same as make test
if [ $# -eq 0 ]; then
  set -- $(printf 'ROOT := %s\ninclude $(ROOT)/dv/tests.mk\nall:\n\t@echo $(TESTS)\n' "$root" \
    | make -s --no-print-directory -f -)
  if [ $# -eq 0 ]; then
    echo "FAIL no tests found in dv/tests.mk"
    exit 1
  fi
fi

# the counter on made-up data with a known answer
check="$out/count_check"
rm -rf "$check"
mkdir -p "$check/rtl"
printf '  `NB_COVER(cover_x, a)\n  `NB_COVER(cover_y, b)\n' >"$check/rtl/nb_a.sv"
sed "s|@ROOT@|$check|" "$root/dv/tests/cases/coverage_points.dat" >"$check/points.dat"
if ! python3 "$root/dv/coverage_count.py" "$check" "$check/points.dat" >"$check/count.txt" \
    || ! diff "$root/dv/tests/cases/coverage_points.txt" "$check/count.txt"; then
  echo "FAIL the point counter gives a wrong count on dv/tests/cases/coverage_points.dat"
  exit 1
fi

# data of this run or of an earlier one
rm -rf "$out/merged.dat" "$out/annotated" "$out/count.txt"
tests=$out
if [ -n "$reuse" ] && [ -f "$reuse/stamp" ] \
    && [ "$(cat "$reuse/stamp")" = "$("$root/dv/run_tests.sh" --stamp "$@")" ]; then
  tests=$reuse
  echo "coverage: data of the passing test run in $tests"
else
  [ -n "$reuse" ] && echo "coverage: no passing run of these tests on these sources in $reuse"
  "$root/dv/run_tests.sh" "$out" "$@" || failed=1
fi

# the data file of every test that passed
data=()
for spec in "$@"; do
  bench=${spec%%:*}
  rest=${spec#*:}
  test=${rest%%:*}
  result=$(awk -v spec="$spec" '$2 == spec {print $1}' "$tests/results" 2>/dev/null)
  file="$tests/${bench//\//_}/data/$test.dat"
  if [ -x "$root/dv/$bench/build.sh" ]; then
    echo "coverage: no rtl in $spec"
  elif [ "$result" = PASS ] && [ -s "$file" ]; then
    data+=("$file")
  elif [ "$result" != FAIL ]; then
    echo "FAIL no coverage data of $spec"
    failed=1
  fi
done
if [ ${#data[@]} -eq 0 ]; then
  echo "FAIL no coverage data in $tests"
  exit 1
fi
if ! verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1; then
  echo "FAIL verilator_coverage --write (see $out/merge.log)"
  exit 1
fi

# the tool's own summary, which counts each point per specialization and bench
if ! verilator_coverage --annotate "$out/annotated" --annotate-points "$out/merged.dat" \
    >"$out/annotate.log" 2>&1; then
  echo "FAIL verilator_coverage --annotate (see $out/annotate.log)"
  exit 1
fi
cat "$out/annotate.log"
if ! python3 "$root/dv/coverage_count.py" "$root" "$out/merged.dat" >"$out/count.txt"; then
  echo "FAIL the points of $out/merged.dat cannot be counted"
  exit 1
fi

# hit and total points of one type, as the tool's summary or the counter gives them
tool_points() {
  sed -n -E "s/^ +$1 +: +[0-9.]+% \( *([0-9]+)\/ *([0-9]+)\)\$/\1 \2/p" "$out/annotate.log"
}
counted_points() {
  awk -v type="$1" -v kind="$2" '$1 == "points" && $2 == type && $3 == kind {print $4, $5}' \
    "$out/count.txt"
}

for type in line branch user; do
  tool=$(tool_points "$type")
  instance=$(counted_points "$type" instance)
  if [ -z "$tool" ] || [ "$tool" != "$instance" ]; then
    echo "FAIL the $type points counted per specialization ($instance) differ from the" \
      "tool's summary (${tool:-none})"
    failed=1
  fi
  read -r hit total <<<"$(counted_points "$type" source)"
  if [ -z "${total:-}" ] || [ "$total" -eq 0 ]; then
    echo "FAIL no $type coverage points"
    failed=1
    continue
  fi
  percent=$(awk -v h="$hit" -v t="$total" 'BEGIN {printf "%.1f", 100 * h / t}')
  echo "coverage $type: $hit of $total source points ($percent %)," \
    "${instance/ / of } per specialization"
  if [ "$type" != user ] && [ $((100 * hit)) -lt $((target * total)) ]; then
    echo "FAIL $type coverage under $target %"
    failed=1
  fi
done

grep -E "^missed (line|branch) " "$out/count.txt" | sed 's/^missed /coverage: not hit: /'
if grep -q "^missed user \|^unbuilt user " "$out/count.txt"; then
  echo "FAIL cover points never hit:"
  grep "^missed user \|^unbuilt user " "$out/count.txt" | sed 's/^/  /'
  failed=1
else
  echo "coverage cover points: every one hit"
fi

echo "coverage run $(($(date +%s) - start)) s"
if [ $failed -ne 0 ]; then
  echo "coverage FAILED"
  exit 1
fi
echo "coverage passed"
