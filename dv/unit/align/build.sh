#!/usr/bin/env bash
# the alignment model's own self-test, a plain c program
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$1"
cc -O2 -Wall -Wextra -Werror -std=c99 -I"$(verilator --getenv VERILATOR_ROOT)/include/vltstd" \
  "$root/dv/model/nb_align.c" "$root/dv/model/test_align.c" -o "$1/sim"
