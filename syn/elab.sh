#!/usr/bin/env bash
# yosys elaboration checks: no latch, combinational loop, undriven or multiply driven net, no initial value
set -euo pipefail
build=$1
top=$2
out=$3
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts for the macro and cell views}"
platform=$FLOW_HOME/platforms/asap7
mkdir -p "$out"
log=$out/elab_$build.log

yosys -l "$log" -q -p "
  read_liberty -lib $platform/lib/NLDM/fakeram7_256x32.lib $platform/lib/NLDM/fakeram7_256x256.lib
  read_liberty -lib $platform/lib/NLDM/fakeregfile_64x64.lib
  read_liberty -lib $platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  read_slang -D SYNTHESIS -I rtl -f rtl/nb_$build.f --top $top
  hierarchy -check -top $top
  proc
  opt_clean
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  select -assert-none w:* a:init %i
  stat -top $top
" >/dev/null

grep -q "Printing statistics" "$log" || { echo "elab $build: no statistics in $log"; exit 1; }
echo "elab $build: no latch, loop, undriven or multiply driven net, no initial value"
