#!/usr/bin/env bash
# Bottom-up synthesis and timing for ASAP7
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"

out=$root/build/syn
jobs=${BNV_SYNTH_JOBS:-2}
cores=${BNV_SYNTH_CORES:-2}
limit=${BNV_SYNTH_TIMEOUT:-1800}
mkdir -p "$out"

flow() {
  make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" "$@"
}

setting() {
  flow BNV_TOP="$1" "print-$2" | sed -n "s/^$2: //p"
}

# Every unit and the top are timed, and those in BNV_SYNTH_BLOCKS (all by
# default) are synthesized again first
blocks="$(setting bnv_top BNV_UNITS) bnv_top"
runs=${BNV_SYNTH_BLOCKS:-$blocks}
netlist() {
  echo "$out/$1/results/asap7/$1/base/1_2_yosys.v"
}

# Simulate the macro-mapped RAM wrappers against a reference array
echo "synth: checking the macro-mapped RAM wrappers in Verilator"
verilator --binary --timing -j 2 +define+BNV_ASAP7_MACROS --top-module bnv_ram_check \
  --Mdir "$out/ram_check" -o ram_check -f syn/macros.f rtl/common/bnv_ram_sp_model.sv \
  rtl/common/bnv_ram_sp.sv rtl/common/bnv_ram_1r1w.sv syn/check/*.sv >"$out/ram_check.log" 2>&1 \
  || { tail -20 "$out/ram_check.log"; echo "synth: RAM check does not build"; exit 1; }
"$out/ram_check/ram_check" | grep '^ram_check:' | tee "$out/ram_check.txt"
grep -q '^ram_check: passed' "$out/ram_check.txt" || { echo "synth: FAILED in the RAM check"; exit 1; }

# Synthesize one block to its netlist under the time limit, sampling the machine load
synth_block() {
  local block=$1
  local dir=$out/$block
  local status=0
  rm -rf "$dir"
  mkdir -p "$dir"
  (while :; do uptime >>"$dir/load.txt"; sleep 60; done) &
  local sampler=$!
  echo "synth[$block]: started $(date +%T), log in build/syn/$block/flow.log"
  /usr/bin/time -f "%e %M" -o "$dir/time.txt" timeout "$limit" \
    make -C "$dir" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    BNV_TOP="$block" BNV_BOTTOM_UP=1 NUM_CORES="$cores" WORK_HOME="$dir" "$(netlist "$block")" \
    >"$dir/flow.log" 2>&1 || status=$?
  kill "$sampler"
  uptime >>"$dir/load.txt"
  if ((status == 124)); then
    echo "timeout" >"$dir/status"
  elif ((status != 0)) || [ ! -s "$(netlist "$block")" ]; then
    echo "failed" >"$dir/status"
  else
    echo "done" >"$dir/status"
  fi
  echo "synth[$block]: $(cat "$dir/status") at $(date +%T) after $(tail -1 "$dir/time.txt" | cut -d' ' -f1) s"
}

# Run the blocks, at most $jobs at a time, unless only timing is asked for
if [ -z "${BNV_STA_ONLY:-}" ]; then
  for block in $runs; do
    while (($(jobs -rp | wc -l) >= jobs)); do
      wait -n || true
    done
    synth_block "$block" &
  done
  wait
fi

# Stop here when only synthesis is asked for
if [ -n "${BNV_SYNTH_NO_STA:-}" ]; then
  bad=""
  for block in $runs; do
    [ "$(cat "$out/$block/status")" = "done" ] || bad="$bad $block"
  done
  echo "synth: timing skipped${bad:+, FAILED for$bad}"
  [ -z "$bad" ]
  exit
fi

# Time each block with the netlists of the blocks below it
wc_libs=$(setting bnv_top WC_LIB_FILES)
bc_libs=$(setting bnv_top BC_LIB_FILES)
failed=""
for block in $blocks; do
  dir=$out/$block
  if [ "$(cat "$dir/status" 2>/dev/null)" != "done" ]; then
    failed="$failed $block"
    continue
  fi
  children=$(setting "$block" "BNV_BLACKBOXES_$block")
  nested=""
  for child in $children; do
    nested="$nested $(setting "$child" "BNV_BLACKBOXES_$child")"
  done
  # A unit without a netlist stays a black box, so the paths between the
  # others are still timed, and the block fails
  netlists=""
  missing=""
  for part in $block $children $nested; do
    if [ "$(cat "$out/$part/status" 2>/dev/null)" != "done" ]; then
      missing="$missing $part"
      continue
    fi
    # OpenSTA reads no parameters on an instance, and a black box keeps those of the RTL
    perl -0pe 's/(\n\s*\\?[\w\$]+)\s+#\(\s*(?:\.\w+\([^()]*\)\s*,?\s*)*\)/$1/g' \
      "$(netlist "$part")" >"$dir/sta_$part.v"
    netlists="$netlists $dir/sta_$part.v"
  done
  echo "${missing:- none}" >"$dir/missing.txt"
  if [ -n "$missing" ]; then
    echo "synth[$block]: no netlist for$missing, timed as black boxes"
    failed="$failed $block"
  fi
  echo "synth[$block]: OpenSTA at the WC and BC corners"
  rm -f "$dir/slack.txt" "$dir/stats.txt"
  BNV_TOP=$block BNV_REPORT_DIR=$dir BNV_NETLISTS=$netlists BNV_CHILDREN="$children" \
    BNV_SDC=$root/syn/bnv_top.sdc BNV_WC_LIBS=$wc_libs BNV_BC_LIBS=$bc_libs \
    /usr/bin/time -f "%e %M" -o "$dir/sta_time.txt" \
    sta -no_splash -exit syn/sta.tcl >"$dir/sta.log" 2>&1 || true
  grep -E '^(sta:|Error)' "$dir/sta.log" | sed "s/^/synth[$block]: /" || true
  if grep -q '^Error' "$dir/sta.log" || ! grep -q '^sta: done' "$dir/sta.log"; then
    failed="$failed $block"
  fi
done

python3 syn/summary.py "$out" $blocks >"$out/summary.txt" || failed="$failed summary"
cat "$out/summary.txt"
if [ -n "$failed" ]; then
  echo "synth: FAILED for$failed"
  exit 1
fi
echo "synth: every block synthesized and timed, summary in build/syn/summary.txt"
