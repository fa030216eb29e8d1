#!/usr/bin/env bash
# Run every SymbiYosys proof under formal/
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out="$root/build/formal"
mkdir -p "$out"
cd "$root/formal"

# Proofs that fail today, each with its reason; they are reported, listed in
# doc/known_issues.rst, and do not fail the run
declare -A known=()

# Run one task and report it in one line
run_task() {
  local name=$1 task=$2 sby_file=$1.sby
  local dir="$out/${name}_$task" start seconds status mode depth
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
      fi
      ;;
  esac
}

# Run the tasks side by side, one a core, and report them in file order
jobs_max=${FORMAL_JOBS:-$(nproc)}
list=()
for sby_file in *.sby; do
  name=${sby_file%.sby}
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$sby_file" | grep -v '^\[' | grep -v '^$')
  for task in $tasks; do
    list+=("$name:$task")
    while (($(jobs -rp | wc -l) >= jobs_max)); do
      wait -n
    done
    echo "formal: running $name $task"
    run_task "$name" "$task" >"$out/${name}_$task.result" &
  done
done
wait

failed=0
excused=0
for item in "${list[@]}"; do
  name=${item%%:*}
  task=${item#*:}
  line=$(cat "$out/${name}_$task.result" 2>/dev/null)
  echo "${line:-formal: $name $task FAIL (no result)}"
  case "$line" in
    *PASS*) ;;
    *"known issue"*) excused=1 ;;
    *) failed=1 ;;
  esac
done

if [ "$failed" -ne 0 ]; then
  echo "formal: FAILED"
  exit 1
fi
if [ "$excused" -ne 0 ]; then
  echo "formal: every proof passed except the known issues listed above"
else
  echo "formal: every proof passed"
fi
