#!/usr/bin/env bash
# Place and route one unit for ASAP7 with the OpenROAD flow and check it
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
top=${BNV_TOP:-bnv_exc}
cores=$(nproc)
((cores > 4)) && cores=4
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"

out=$root/build/pnr
work=$out/flow
mkdir -p "$work"
flow=(make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  BNV_TOP="$top" NUM_CORES="$cores" WORK_HOME="$work")

# Run the flow to the final layout
echo "pnr[$top]: OpenROAD flow on $cores cores, logs in $work/logs"
/usr/bin/time -f "%e s, %M KiB peak" -o "$out/${top}_time.txt" \
  "${flow[@]}" finish >"$out/${top}_flow.log" 2>&1 \
  || { tail -40 "$out/${top}_flow.log"; echo "pnr[$top]: FAILED in the flow"; exit 1; }
echo "pnr[$top]: flow done in $(cat "$out/${top}_time.txt")"

# Check routing, DRC and slack at both corners
echo "pnr[$top]: checking the routed design"
logs=$work/logs/asap7/$top/base
violations=$(grep -oE 'Total number of violations = [0-9]+|violations = [0-9]+' "$logs/5_2_route.log" \
  | tail -1 | grep -oE '[0-9]+$' || echo unknown)
echo "pnr[$top]: detailed-route DRC violations: $violations" | tee "$out/${top}_drc.txt"
BNV_REPORT_DIR=$out "${flow[@]}" --no-print-directory run RUN_SCRIPT="$root/syn/pnr_check.tcl" \
  RUN_LOG_NAME_STEM=bnv_pnr_check 2>&1 | grep -E '^pnr:|Error' || true
fail=0
[ "$violations" = 0 ] || fail=1
awk '$3 < 0 || $5 < 0 {bad = 1} END {exit bad}' "$out/${top}_slack.txt" || fail=1
if ((fail)); then
  echo "pnr[$top]: FAILED, see build/pnr/${top}_*"
  exit 1
fi
echo "pnr[$top]: routed with no DRC violation and no negative slack"
