#!/usr/bin/env bash
# Unit-by-unit layout for ASAP7
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"

out=$root/build/pnr
cores=${BNV_PNR_CORES:-$(nproc)}
((cores > 4)) && cores=4
max_cells=40000
mkdir -p "$out"

flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk")
flow() {
  "${flow[@]}" "$@"
}

setting() {
  flow BNV_TOP="$1" "${@:3}" "print-$2" | sed -n "s/^$2: //p"
}

units=${BNV_TOP:-$(setting bnv_top BNV_PNR_UNITS)}

# Count the cells of the synthesized unit, kept submodules included
synth_cells() {
  python3 - "$1" <<'EOF'
import re, sys
text = open(sys.argv[1]).read()
text = text.split("=== design hierarchy ===")[-1]
print(re.search(r"^\s*(\d+)\s+(?:\S+\s+)?cells\s*$", text, re.M).group(1))
EOF
}

# Lay out one unit and time it, sampling the machine load once a minute
layout_unit() {
  local unit=$1
  local dir=$out/$unit
  local work=(-C "$dir" BNV_TOP="$unit" BNV_LAYOUT_SIZE=1 NUM_CORES="$cores" WORK_HOME="$dir")
  local base=$dir/reports/asap7/$unit/base
  local status=0
  mkdir -p "$dir"
  rm -f "$dir/status" "$dir/check.txt"
  (while :; do uptime >>"$dir/load.txt"; free -m | sed -n 2p >>"$dir/memory.txt"; sleep 60; done) &
  local sampler=$!
  local sizes
  sizes=$(setting "$unit" VERILOG_TOP_PARAMS BNV_LAYOUT_SIZE=1)
  echo "${sizes:-full}" >"$dir/sizes.txt"
  echo "pnr[$unit]: started $(date +%T) on $cores cores, sizes ${sizes:-(full)}, logs in build/pnr/$unit/logs"

  # Synthesize first, and stop a unit that is too large to lay out whole
  flow "${work[@]}" synth >"$dir/flow.log" 2>&1 || status=$?
  if ((status == 0)); then
    local cells
    cells=$(synth_cells "$base/synth_stat.txt") || cells=unknown
    echo "pnr[$unit]: $cells cells after synthesis"
    if [ "$cells" = unknown ] || ((cells > max_cells)); then
      echo "oversize $cells" >"$dir/status"
    fi
  fi

  # Run the flow to the final layout and check it
  if ((status == 0)) && [ ! -e "$dir/status" ]; then
    /usr/bin/time -f "%e %M" -o "$dir/time.txt" "${flow[@]}" "${work[@]}" finish >>"$dir/flow.log" 2>&1 \
      || status=$?
  fi
  if ((status == 0)) && [ ! -e "$dir/status" ]; then
    echo "pnr[$unit]: routed at $(date +%T), timing with extracted parasitics"
    BNV_REPORT_DIR=$dir flow "${work[@]}" run RUN_SCRIPT="$root/syn/pnr_check.tcl" \
      RUN_LOG_NAME_STEM=bnv_pnr_check >"$dir/check.log" 2>&1 || status=$?
    grep '^pnr:' "$dir/check.log" | sed "s/^pnr:/pnr[$unit]:/" || true
  fi
  kill "$sampler"
  uptime >>"$dir/load.txt"
  if [ ! -e "$dir/status" ]; then
    if ((status == 0)); then
      echo "done" >"$dir/status"
    else
      echo "failed" >"$dir/status"
      tail -20 "$dir/flow.log"
    fi
  fi
  echo "pnr[$unit]: flow $(cat "$dir/status") at $(date +%T)"
}

# Lay out the units one after another, because one detailed route of 35,000
# cells takes about 8 GB
for unit in $units; do
  layout_unit "$unit"
done

# Read every unit's reports and fail on any missing figure or violation
python3 syn/pnr_report.py "$out" $units | tee "$out/summary.txt"
