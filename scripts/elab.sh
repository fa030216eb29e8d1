#!/usr/bin/env bash
# Elaborate one build and reject latches, loops and bad drivers
set -euo pipefail
build=$1
params=$2
gflags=""
for p in $params; do
  gflags+=" -G ${p}"
done
mkdir -p build/elab
log=build/elab/${build}.log

# Undriven nets and variables, from the slang front end's own analysis
echo "elab[$build]: slang driver analysis ${params:-(defaults)}"
out=$(slang --quiet -f rtl/bnv_top.f --top bnv_top ${gflags} \
  -Wundriven-net -Wunassigned-variable -Wundriven-port -Wmultiple-always-assigns 2>&1) \
  || { echo "$out"; echo "elab[$build]: FAILED in slang"; exit 1; }
if grep -q "warning" <<<"$out"; then
  echo "$out"
  echo "elab[$build]: FAILED, undriven or multiply assigned signals"
  exit 1
fi

# Latches, combinational loops and multiple drivers, in Yosys
echo "elab[$build]: yosys read_slang ${params:-(defaults)}"
yosys -q -l "$log" -p "
  read_slang -f rtl/bnv_top.f --top bnv_top ${gflags}
  hierarchy -check -top bnv_top
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert -noinit
" >/dev/null || { echo "elab[$build]: FAILED, see $log"; tail -30 "$log"; exit 1; }
echo "elab[$build]: no latch, loop, undriven or multiply driven net"
