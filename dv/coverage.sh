#!/usr/bin/env bash
# line, branch and cover point coverage of the rtl over every test, from verilator_coverage's own
# totals. Exclusions are in dv/coverage.vlt, which verilator reads at the coverage build.
set -u
if [ $# -lt 1 ]; then
  echo "usage: $0 OUTDIR [bench:test[:plusargs] ...]" >&2
  exit 2
fi
mkdir -p "$1"
out=$(cd "$1" && pwd)
shift
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
target=90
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

# data of an earlier run in the same folder would be merged too
rm -rf "$out"/*/data "$out/merged.dat" "$out/annotated"

NB_COVERAGE=1 "$root/dv/run_tests.sh" "$out" "$@" || failed=1

shopt -s nullglob
data=("$out"/*/data/*.dat)
shopt -u nullglob
if [ ${#data[@]} -eq 0 ]; then
  echo "FAIL no coverage data in $out"
  exit 1
fi
if ! verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1; then
  echo "FAIL verilator_coverage --write (see $out/merge.log)"
  exit 1
fi

# the tool's own summary, one line per point type
rm -rf "$out/annotated"
if ! verilator_coverage --annotate "$out/annotated" --annotate-points "$out/merged.dat" \
    >"$out/annotate.log" 2>&1; then
  echo "FAIL verilator_coverage --annotate (see $out/annotate.log)"
  exit 1
fi
cat "$out/annotate.log"

for type in line branch user; do
  summary=$(grep -E "^ +$type +: +[0-9.]+% \( *[0-9]+/ *[0-9]+\)\$" "$out/annotate.log")
  if [ -z "$summary" ]; then
    echo "FAIL no $type line in the coverage summary of $out/annotate.log"
    failed=1
    continue
  fi
  read -r hit total < <(sed -E 's/.*\( *([0-9]+)\/ *([0-9]+)\)$/\1 \2/' <<<"$summary")
  if [ "$total" -eq 0 ]; then
    echo "FAIL no $type coverage points"
    failed=1
  elif [ "$type" = user ]; then
    # the summary counts a cover point once per parameterization of its module, so a point
    # counts as hit when any of its annotated instances was hit
    echo "coverage user: $hit of $total points over every parameterization"
  elif [ $((100 * hit)) -lt $((target * total)) ]; then
    echo "FAIL $type coverage $hit of $total, under $target % (unhit points marked in $out/annotated)"
    failed=1
  fi
done

# cover points from the annotation, which lists each point under its source line. Files
# whose points were all hit at least --annotate-min times are not written.
missed=$(awk '
  match($0, /point: type=user comment=[^ ]+/) {
    name = FILENAME ":" substr($0, RSTART + 25, RLENGTH - 25)
    count = substr($1, 2) + 0
    if (!(name in best) || count > best[name]) best[name] = count
  }
  END { for (name in best) if (best[name] == 0) print name }
' "$out"/annotated/*.sv 2>/dev/null | sort)
if [ -n "$missed" ]; then
  echo "FAIL cover points never hit:"
  sed 's/^/  /' <<<"$missed"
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
