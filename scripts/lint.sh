#!/usr/bin/env bash
# Lint one build with Verilator -Wall and slang
set -euo pipefail
build=$1
params=$2
vflags=()
sflags=()
for p in $params; do
  vflags+=("-G${p}")
  sflags+=("-G" "${p}")
done
echo "lint[$build]: verilator -Wall ${params:-(defaults)}"
verilator --lint-only -Wall --top-module bnv_top rtl/lint_waivers.vlt -f rtl/bnv_top.f "${vflags[@]}"
echo "lint[$build]: slang ${params:-(defaults)}"
out=$(slang --quiet -f rtl/bnv_top.f --top bnv_top "${sflags[@]}" 2>&1) || { echo "$out"; exit 1; }
if grep -q "warning" <<<"$out"; then
  echo "$out"
  exit 1
fi
echo "lint[$build]: clean"
