#!/usr/bin/env bash
# Elaborate one build in Yosys and reject latches, loops and bad drivers
set -euo pipefail
build=$1
params=$2
gflags=""
for p in $params; do
  gflags+=" -G ${p}"
done
log=build/elab/${build}.log
echo "elab[$build]: yosys read_slang ${params:-(defaults)}"
yosys -q -l "$log" -p "
  read_slang -f rtl/bnv_top.f --top bnv_top ${gflags}
  hierarchy -check -top bnv_top
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert -noinit
  opt_expr -mux_undef
  setundef -undriven -anyseq
  select -assert-none t:\$anyseq
" >/dev/null || { echo "elab[$build]: FAILED, see $log"; tail -30 "$log"; exit 1; }
echo "elab[$build]: no latch, loop, undriven or multiply driven net"
