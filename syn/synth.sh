#!/usr/bin/env bash
# Synthesize for ASAP7 with the OpenROAD flow and time the netlist
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
top=${BNV_TOP:-bnv_top}
cores=${BNV_SYNTH_CORES:-$(nproc)}
((cores > 4)) && cores=4
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"

out=$root/build/syn
work=$out/flow
mkdir -p "$work"
flow=(make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  BNV_TOP="$top" NUM_CORES="$cores" WORK_HOME="$work")

results=$work/results/asap7/$top/base
reports=$work/reports/asap7/$top/base

# Time an existing netlist again without synthesizing it
if [ -n "${BNV_STA_ONLY:-}" ]; then
  [ -f "$results/1_2_yosys.v" ] || { echo "synth[$top]: no netlist to time in $results"; exit 1; }
else
  # Simulate the macro-mapped RAM wrappers against a reference array
  echo "synth[$top]: checking the macro-mapped RAM wrappers in Verilator"
  verilator --binary --timing -j 2 +define+BNV_ASAP7_MACROS --top-module bnv_ram_check \
    --Mdir "$out/ram_check" -o ram_check -f syn/macros.f rtl/common/bnv_ram_sp_model.sv \
    rtl/common/bnv_ram_sp.sv rtl/common/bnv_ram_1r1w.sv syn/check/*.sv >"$out/ram_check.log" 2>&1 \
    || { tail -20 "$out/ram_check.log"; echo "synth[$top]: RAM check does not build"; exit 1; }
  "$out/ram_check/ram_check" | grep '^ram_check:' | tee "$out/ram_check.txt"
  grep -q '^ram_check: passed' "$out/ram_check.txt" || { echo "synth[$top]: FAILED in the RAM check"; exit 1; }

  # Run yosys through the flow
  echo "synth[$top]: yosys on $cores cores, log in $work/logs"
  /usr/bin/time -f "%e s, %M KiB peak" -o "$out/${top}_synth_time.txt" \
    "${flow[@]}" synth >"$out/${top}_flow.log" 2>&1 \
    || { tail -40 "$out/${top}_flow.log"; echo "synth[$top]: FAILED"; exit 1; }
  echo "synth[$top]: done in $(cat "$out/${top}_synth_time.txt")"

  cp "$reports/synth_stat.txt" "$out/${top}_stat.txt"

  # Count the memory macros
  echo "synth[$top]: memory macros"
  { grep -oE '^\s*fake(ram7|regfile)_[0-9x]+' "$results/1_2_yosys.v" || true; } | sort | uniq -c \
    | tee "$out/${top}_macros.txt"
fi

# Time both corners
echo "synth[$top]: OpenSTA at the WC and BC corners"
wc_libs=$("${flow[@]}" --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
bc_libs=$("${flow[@]}" --no-print-directory print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
rm -f "$out/${top}_slack.txt"
BNV_TOP=$top BNV_REPORT_DIR=$out BNV_NETLIST=$results/1_2_yosys.v BNV_SDC=$root/syn/bnv_top.sdc \
  BNV_WC_LIBS=$wc_libs BNV_BC_LIBS=$bc_libs \
  sta -no_splash -exit syn/sta.tcl >"$out/${top}_sta.log" 2>&1 || true
grep -E '^(sta:|Error)' "$out/${top}_sta.log" || true
if grep -q '^Error' "$out/${top}_sta.log" || [ ! -s "$out/${top}_slack.txt" ]; then
  echo "synth[$top]: FAILED in OpenSTA, see build/syn/${top}_sta.log"
  exit 1
fi
echo "synth[$top]: reports in build/syn/${top}_*"
