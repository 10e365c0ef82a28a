#!/usr/bin/env bash
# Runs every proof of formal/*.sby (each task of it) side by side and fails unless
# all pass, apart from those named in formal/known_failing.list
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=${FORMAL_OUT:-$root/build/formal}
# Wall-clock limit of one task. CI runs the proofs beside the coverage builds,
# where the slowest task takes about four times its time on a quiet machine.
limit=${FORMAL_TIMEOUT:-1800}
jobs=${FORMAL_JOBS:-4}
known_list=$root/formal/known_failing.list
export TMPDIR=/tmp

cd "$root" || exit 2
mkdir -p "$out"

tasks_of() {
  awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF && $1 !~ /^#/ {print $1}' "$1"
}

# Mode and reach of one task, as "bmc depth 44", "prove" or "cover, reached at step 60"
reach_of() {
  local sby=$1 task=$2 log=$3 cfg mode depth step
  cfg=$(sby --dumpcfg "$sby" $task 2>/dev/null)
  mode=$(echo "$cfg" | awk '$1 == "mode" {print $2}' | tail -n 1)
  depth=$(echo "$cfg" | awk '$1 == "depth" {print $2}' | tail -n 1)
  case $mode in
    bmc) echo "bmc depth ${depth:-20}" ;;
    cover)
      step=$(grep -o 'reached cover statement .* step [0-9]*' "$log" | awk '{print $NF}' | sort -n | tail -n 1)
      echo "cover, reached at step ${step:-?}"
      ;;
    *) echo "${mode:-?}" ;;
  esac
}

# One proof: its verdict line goes to $out/<name>.verdict
run_one() {
  local sby=$1 task=$2 name dir log start verdict rc
  name=$(basename "$sby" .sby)${task:+_$task}
  dir=$out/$name
  log=$out/$name.log
  start=$(date +%s)
  local run_limit=$limit
  # A known failure is reported whatever it does, so it gets a short run
  if [ -f "$known_list" ] && grep -q "^$name " "$known_list"; then
    run_limit=${FORMAL_KNOWN_TIMEOUT:-120}
  fi
  # timed.py records the CPU time of the whole task, solvers included
  rm -f "$out/$name.time"
  python3 "$root/scripts/timed.py" "$name" --record "$out/$name.time" -- \
    timeout "$run_limit" sby -f -d "$dir" "$sby" $task >"$log" 2>&1
  rc=$?
  cpu=$(awk '{printf "%.0f", $3}' "$out/$name.time" 2>/dev/null)
  verdict=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | sed 's/DONE (//')
  if [ $rc -eq 124 ]; then
    verdict="TIMEOUT after ${run_limit}s"
  elif [ -z "$verdict" ]; then
    verdict="NO RESULT (rc=$rc)"
  fi
  if [ $rc -eq 0 ] && [ "$verdict" = "PASS" ]; then
    echo "PASS $name ($(reach_of "$sby" "$task" "$log"), $(($(date +%s) - start)) s, ${cpu:-?} s of CPU)" >"$out/$name.verdict"
  else
    echo "FAIL $name: $verdict, see $log" >"$out/$name.verdict"
  fi
}

shopt -s nullglob
files=("$root"/formal/*.sby)
if [ ${#files[@]} -eq 0 ]; then
  echo "no proofs found under formal/"
  echo "0 passed, 1 failed"
  exit 1
fi

names=()
run_start=$(date +%s)
rm -f "$out"/*.verdict "$out"/*.time
for sby in "${files[@]}"; do
  rel="formal/$(basename "$sby")"
  tasks=$(tasks_of "$sby")
  for task in ${tasks:-""}; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 1; done
    run_one "$rel" "$task" &
    names+=("$(basename "$sby" .sby)${task:+_$task}")
  done
done
wait

passed=0
failed=0
known=0
for name in "${names[@]}"; do
  line=$(cat "$out/$name.verdict" 2>/dev/null || echo "FAIL $name: no verdict")
  # A listed task is reported as known whatever its verdict, so a proof that
  # passes without reaching what it checks never counts as a pass.
  if [ -f "$known_list" ] && grep -q "^$name " "$known_list"; then
    known=$((known + 1))
    echo "KNOWN $line"
    echo "known failure: $(grep "^$name " "$known_list")"
  elif [[ $line == PASS* ]]; then
    passed=$((passed + 1))
    echo "$line"
  else
    failed=$((failed + 1))
    echo "$line"
  fi
done

total_cpu=$(cat "$out"/*.time 2>/dev/null | awk '{s += $3} END {printf "%.0f", s}')
echo "CPU time of the tasks: ${total_cpu:-0} s"
[ $known -gt 0 ] && echo "$known known failures are not counted below"
echo "$passed passed, $failed failed in $(($(date +%s) - run_start)) s"
[ $failed -eq 0 ]
