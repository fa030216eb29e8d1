#!/usr/bin/env bash
# Run every SymbiYosys proof under formal/
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out="$root/build/formal"
mkdir -p "$out"
cd "$root/formal"

# Proofs that fail today, each with its reason; they are reported, listed in
# doc/known_issues.rst, and do not fail the run
declare -A known=(
  [trk_order:bmc]="no engine decides step 12 within the time limit"
)

# Report one line per task from its status file and options
failed=0
for sby_file in *.sby; do
  name=${sby_file%.sby}
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$sby_file" | grep -v '^\[' | grep -v '^$')
  for task in $tasks; do
    dir="$out/${name}_$task"
    echo "formal: running $name $task"
    start=$(date +%s)
    sby -f -d "$dir" "$sby_file" "$task" >"$out/${name}_$task.log" 2>&1
    seconds=$(($(date +%s) - start))
    status=$(cat "$dir/status" 2>/dev/null | awk '{print $1}')
    mode=$(grep -E "^($task: )?mode " "$sby_file" | awk '{print $NF}')
    depth=$(grep -E "^($task: )?depth " "$sby_file" | awk '{print $NF}')
    case "$status:$mode" in
      PASS:prove) echo "formal: $name $task PASS proved (unbounded) ${seconds}s" ;;
      PASS:bmc) echo "formal: $name $task PASS bounded depth $depth ${seconds}s" ;;
      PASS:cover) echo "formal: $name $task PASS every cover reached within $depth ${seconds}s" ;;
      *)
        if [ -n "${known[$name:$task]:-}" ]; then
          echo "formal: $name $task FAIL (${status:-ERROR}) ${seconds}s, known issue: ${known[$name:$task]}"
        else
          echo "formal: $name $task FAIL (${status:-ERROR}) ${seconds}s, see $out/${name}_$task.log"
          failed=1
        fi
        ;;
    esac
  done
done

if [ "$failed" -ne 0 ]; then
  echo "formal: FAILED"
  exit 1
fi
echo "formal: every proof passed except the known issues listed above"
