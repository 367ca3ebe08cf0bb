#!/usr/bin/env python3
"""Count the points of a Verilator coverage data file per specialization and per source place.

usage: coverage_count.py ROOT DATA

Output lines:
  points TYPE instance HIT TOTAL
  points TYPE source HIT TOTAL
  missed TYPE FILE:LINE COMMENT
  unbuilt user FILE NAME
"""
import collections
import glob
import os
import re
import sys

TYPES = ("line", "branch", "user")
ENTRY = re.compile(r"^C '(.*)' (\d+)$")
COVER = re.compile(r"`NB_COVER\(\s*(\w+)")
REQUIRED = ("f", "l", "n", "t", "page", "o")


def fail(message):
    print(f"coverage_count: {message}", file=sys.stderr)
    sys.exit(1)


def source_file(root, name):
    path = os.path.normpath(os.path.join(root, name))
    relative = os.path.relpath(path, root)
    if relative.startswith(".."):
        fail(f"point in {name}, outside {root}")
    if not relative.startswith("rtl" + os.sep):
        fail(f"point in {name}, which is not rtl")
    return relative


def read_points(root, data):
    points = []
    with open(data, encoding="latin-1") as handle:
        header = handle.readline().rstrip("\n")
        if header != "# SystemC::Coverage-3":
            fail(f"{data}: unknown header {header!r}")
        for number, text in enumerate(handle, start=2):
            text = text.rstrip("\n")
            if not text:
                continue
            entry = ENTRY.match(text)
            if not entry:
                fail(f"{data}:{number}: unreadable line")
            keys = {}
            for field in entry.group(1).split("\x01"):
                if not field:
                    continue
                key, separator, value = field.partition("\x02")
                if not separator:
                    fail(f"{data}:{number}: field without a value")
                keys[key] = value
            missing = [key for key in REQUIRED if key not in keys]
            if missing:
                fail(f"{data}:{number}: no {' '.join(missing)}")
            if keys["t"] not in TYPES:
                fail(f"{data}:{number}: point type {keys['t']}")
            points.append((entry.group(1), keys, int(entry.group(2))))
    return points


def main():
    if len(sys.argv) != 3:
        fail("usage: coverage_count.py ROOT DATA")
    root = os.path.abspath(sys.argv[1])
    points = read_points(root, sys.argv[2])

    instance = {kind: {} for kind in TYPES}
    source = {kind: collections.defaultdict(int) for kind in TYPES}
    for raw, keys, count in points:
        kind = keys["t"]
        instance[kind][raw] = instance[kind].get(raw, 0) + count
        place = (source_file(root, keys["f"]), int(keys["l"]), int(keys["n"]), keys["o"])
        source[kind][place] += count

    for kind in TYPES:
        counts = instance[kind].values()
        print(f"points {kind} instance {sum(1 for c in counts if c)} {len(counts)}")
        counts = source[kind].values()
        print(f"points {kind} source {sum(1 for c in counts if c)} {len(counts)}")

    for kind in TYPES:
        for (name, line, _, comment), count in sorted(source[kind].items()):
            if count == 0:
                print(f"missed {kind} {name}:{line} {comment}")

    built = {(name, comment) for (name, _, _, comment) in source["user"]}
    for path in sorted(glob.glob(os.path.join(root, "rtl", "*.sv"))):
        name = os.path.relpath(path, root)
        with open(path, encoding="utf-8") as handle:
            for cover in COVER.findall(handle.read()):
                if (name, cover) not in built:
                    print(f"unbuilt user {name} {cover}")


if __name__ == "__main__":
    main()
