#!/usr/bin/env bash
set -u
if [ $# -lt 1 ]; then
  echo "usage: $0 OUTDIR [bench:test[:plusargs] ...] | OUTDIR --report" >&2
  exit 2
fi
mkdir -p "$1"
out=$(cd "$1" && pwd)
shift
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
jobs=${JOBS:-4}
timeout_s=${TEST_TIMEOUT:-1200}
known="$root/dv/known_failing.txt"
waivers="$root/dv/coverage_waivers.txt"
target=90
start=$(date +%s)
export out root timeout_s known

report_only=0
if [ "${1:-}" = "--report" ]; then
  report_only=1
  shift
fi

# default list, the same as make test
if [ $# -eq 0 ] && [ $report_only -eq 0 ]; then
  set -- $(printf 'ROOT := %s\ninclude $(ROOT)/dv/tests.mk\nall:\n\t@echo $(TESTS)\n' "$root" \
    | make -s --no-print-directory -f -)
  if [ $# -eq 0 ]; then
    echo "FAIL no tests found in dv/tests.mk"
    exit 1
  fi
fi

build_bench() {
  local bench=$1
  local dir="$out/${bench//\//_}"
  local t0
  t0=$(date +%s)
  mkdir -p "$dir"
  # a failed build must not leave an older binary to be run
  rm -f "$dir/obj/sim"
  local copt=${TEST_COPT:--O0}
  [ -f "$root/dv/$bench/copt" ] && copt=$(cat "$root/dv/$bench/copt")
  if verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style \
      --timescale 1ns/1ps -O2 -j 2 --coverage-line --coverage-user \
      -I"$root/rtl" -I"$root/dv/common" -I"$root/dv/$bench" \
      -CFLAGS "$copt -I$root/dv/model" -Mdir "$dir/obj" -o sim \
      -f "$root/dv/$bench/bench.f" >"$dir/build.log" 2>&1; then
    echo "built $bench in $(($(date +%s) - t0)) s"
  else
    echo "BUILD FAILED $bench (see $dir/build.log)"
    tail -20 "$dir/build.log"
  fi
}

run_one() {
  local spec=$1
  local bench=${spec%%:*}
  local rest=${spec#*:}
  local test=${rest%%:*}
  local args=""
  [ "$rest" != "$test" ] && args=${rest#*:}
  local dir="$out/${bench//\//_}"
  local log="$dir/$test.log"
  local data="$dir/data/$test.dat"
  if [ ! -x "$dir/obj/sim" ]; then
    echo "FAIL $spec (no binary)"
    return
  fi
  mkdir -p "$dir/data"
  rm -f "$data"
  local rc=0
  (cd "$dir" && timeout "$timeout_s" ./obj/sim +test="$test" ${args//,/ } \
    +verilator+coverage+file+"$data" >"$log" 2>&1) || rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q -E "%Error|Assertion failed|TEST FAILED" "$log"; then
    if [ -s "$data" ]; then
      echo "PASS $spec"
    else
      echo "FAIL $spec (no coverage data $data)"
    fi
  else
    rm -f "$data"
    echo "FAIL $spec (rc=$rc, see $log)"
  fi
}
export -f build_bench run_one

failed=0
if [ $report_only -eq 0 ]; then
  # the reference model self-test is a c program with no rtl, so it is left out
  specs=()
  for spec in "$@"; do
    bench=${spec%%:*}
    if [ -x "$root/dv/$bench/build.sh" ]; then
      echo "not instrumented: $spec (own build script, no rtl)"
    elif [ ! -f "$root/dv/$bench/bench.f" ]; then
      echo "FAIL $spec (no dv/$bench/bench.f)"
      failed=1
    else
      specs+=("$spec")
    fi
  done
  if [ ${#specs[@]} -eq 0 ]; then
    echo "FAIL no instrumented tests to run"
    exit 1
  fi

  # data of an earlier run in the same folder would be merged too
  rm -rf "$out"/*/data "$out/merged.dat"

  # top-level benches take longest to build, so they start first
  benches=$(for spec in "${specs[@]}"; do echo "${spec%%:*}"; done | sort -u \
    | awk '{ print (/^top/ ? 0 : 1), $0 }' | sort -k1,1n -k2 | cut -d' ' -f2)
  printf '%s\n' $benches | xargs -P "$jobs" -I{} bash -c 'build_bench {}'
  build_end=$(date +%s)

  results=$(printf '%s\n' "${specs[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}')
  echo "$results" | sort
  run_end=$(date +%s)

  # a listed known issue does not fail the run, but its data is not counted
  while read -r status spec _; do
    [ -z "${status:-}" ] && continue
    [ "$status" = PASS ] && continue
    if [ -f "$known" ] && grep -qxF "$spec" <(sed 's/[[:space:]]*#.*//' "$known"); then
      echo "known issue, not counted: $spec"
    else
      failed=1
    fi
  done <<<"$results"
  echo "build $((build_end - start)) s, tests $((run_end - build_end)) s"
fi

# merge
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
rm -rf "$out/annotated"
if ! verilator_coverage --annotate "$out/annotated" --annotate-points "$out/merged.dat" \
    >"$out/annotate.log" 2>&1; then
  echo "FAIL verilator_coverage --annotate (see $out/annotate.log)"
  failed=1
fi

# report
python3 - "$out/merged.dat" "$waivers" "$target" "$out/uncovered.txt" <<'EOF' || failed=1
import re
import sys
from pathlib import Path

merged, waiver_path, target, uncovered_path = sys.argv[1], Path(sys.argv[2]), float(sys.argv[3]), sys.argv[4]
errors = []
excluded_files = {"rtl/nb_pkg.sv"}

# data file
points = {}
for number, text in enumerate(open(merged, encoding="utf-8", errors="replace"), 1):
    text = text.rstrip("\n")
    if number == 1 and text.startswith("# SystemC::Coverage"):
        continue
    match = re.fullmatch(r"C '(.*)' (\d+)", text)
    if not match:
        errors.append(f"{merged}:{number}: unparsed line")
        continue
    fields = {}
    for item in match.group(1).split("\x01")[1:]:
        key, _, value = item.partition("\x02")
        fields[key] = value
    if not {"f", "l", "t"} <= fields.keys():
        errors.append(f"{merged}:{number}: point without file, line or type")
        continue
    name = fields["f"]
    if not name.startswith("rtl/") or name in excluded_files:
        continue
    key = (name, int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
    entry = points.setdefault(key, {"count": 0, "lines": set()})
    entry["count"] += int(match.group(2))
    for span in filter(None, fields.get("S", "").split(",")):
        low, _, high = span.partition("-")
        entry["lines"].update(range(int(low), int(high or low) + 1))
    if fields["t"] == "line" and not fields.get("S"):
        entry["lines"].add(int(fields["l"]))

# waivers: file, then a line, a range low-high or /regex/ on the source text, then the reason
source = {}
def source_lines(name):
    if name not in source:
        path = Path(name)
        source[name] = path.read_text().splitlines() if path.is_file() else None
    return source[name]

waived = {}
waiver_list = []
if waiver_path.is_file():
    for number, text in enumerate(waiver_path.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        match = re.fullmatch(r"\s*(\S+)\s+(\d+(?:-\d+)?|/.+?/)\s+(\S.*)", text)
        if not match:
            errors.append(f"{waiver_path.name}:{number}: unparsed waiver (file, line or /pattern/, reason)")
            continue
        name, selector, reason = match.groups()
        lines = source_lines(name)
        if lines is None:
            errors.append(f"{waiver_path.name}:{number}: no file {name}")
            continue
        if selector.startswith("/"):
            pattern = re.compile(selector[1:-1])
            chosen = {index + 1 for index, line in enumerate(lines) if pattern.search(line)}
        else:
            low, _, high = selector.partition("-")
            chosen = set(range(int(low), int(high or low) + 1))
            if max(chosen) > len(lines):
                errors.append(f"{waiver_path.name}:{number}: {selector} is past the end of {name}")
                continue
        if not chosen:
            errors.append(f"{waiver_path.name}:{number}: {selector} matches no line of {name}")
            continue
        waived.setdefault(name, set()).update(chosen)
        waiver_list.append((number, name, selector, chosen))
        print(f"waived {name} {selector}: {reason}")

# per-file sums
files = sorted({key[0] for key in points} | {f"rtl/{path.name}" for path in Path("rtl").glob("*.sv")} - excluded_files)
table = []
uncovered = []
cover_missed = []
waiver_used = {number: False for number, *_ in waiver_list}
total = {"lines": [0, 0], "branches": [0, 0], "covers": [0, 0], "waived": 0}
for name in files:
    skip = waived.get(name, set())
    line_hit = {}
    branch = [0, 0]
    cover = [0, 0]
    for key, entry in points.items():
        if key[0] != name:
            continue
        kind, line, comment, count = key[3], key[1], key[4], entry["count"]
        if kind in ("line", "branch"):
            for covered in entry["lines"]:
                line_hit[covered] = line_hit.get(covered, False) or count > 0
        if line in skip:
            for number, wname, _, chosen in waiver_list:
                if wname == name and line in chosen:
                    waiver_used[number] = True
            if kind in ("branch", "user"):
                total["waived"] += 1
            continue
        if kind == "branch":
            branch[0] += count > 0
            branch[1] += 1
            if count == 0:
                uncovered.append(f"{name}:{line}: branch {comment} not taken")
        elif kind == "user":
            cover[0] += count > 0
            cover[1] += 1
            if count == 0:
                cover_missed.append(f"{name}:{line}: cover {comment} never hit")
    for line in sorted(line_hit):
        if line in skip:
            for number, wname, _, chosen in waiver_list:
                if wname == name and line in chosen:
                    waiver_used[number] = True
            total["waived"] += 1
            del line_hit[line]
        elif not line_hit[line]:
            uncovered.append(f"{name}:{line}: line not run")
    lines = [sum(line_hit.values()), len(line_hit)]
    table.append((name, lines, branch, cover))
    for field, value in (("lines", lines), ("branches", branch), ("covers", cover)):
        total[field][0] += value[0]
        total[field][1] += value[1]

for number, used in waiver_used.items():
    if not used:
        errors.append(f"{waiver_path.name}:{number}: waiver matches no coverage point")

def ratio(pair):
    return f"{pair[0]:5d}/{pair[1]:<5d} {100.0 * pair[0] / pair[1]:5.1f} %" if pair[1] else f"{pair[0]:5d}/{pair[1]:<5d}     -  "

print(f"{'file':28s} {'lines':19s} {'branches':19s} {'cover points':19s}")
for name, lines, branch, cover in table:
    note = ""
    if lines[1] == 0 and branch[1] == 0 and cover[1] == 0:
        note = "  no coverage points"
        if re.search(r"^\s*(always\w*|initial)\b", Path(name).read_text(), re.M):
            errors.append(f"{name}: procedural code but no coverage points, so no bench measured it")
    print(f"{name:28s} {ratio(lines)} {ratio(branch)} {ratio(cover)}{note}")
print(f"{'total':28s} {ratio(total['lines'])} {ratio(total['branches'])} {ratio(total['covers'])}")
print(f"waived: {total['waived']} lines and points under {len(waiver_list)} waivers")

Path(uncovered_path).write_text("\n".join(uncovered + cover_missed) + "\n")
print(f"uncovered lines and branches: {uncovered_path}")
for text in cover_missed:
    print(text)

status = 0
for text in errors:
    print(f"FAIL {text}")
    status = 1
for field, label in (("lines", "line"), ("branches", "branch")):
    hit, count = total[field]
    if count == 0 or 100.0 * hit < target * count:
        print(f"FAIL {label} coverage under {target:g} %")
        status = 1
if cover_missed:
    print("FAIL cover points never hit")
    status = 1
sys.exit(status)
EOF

echo "coverage run $(($(date +%s) - start)) s"
if [ $failed -ne 0 ]; then
  echo "coverage FAILED"
  exit 1
fi
echo "coverage passed"
