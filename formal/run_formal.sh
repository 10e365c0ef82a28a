#!/usr/bin/env bash
# Runs every proof of formal/*.sby (each task of it) and fails unless all pass
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=${FORMAL_OUT:-$root/build/formal}
limit=${FORMAL_TIMEOUT:-1200}
export TMPDIR=/tmp

cd "$root" || exit 2
mkdir -p "$out"

passed=0
failed=0

tasks_of() {
  awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF && $1 !~ /^#/ {print $1}' "$1"
}

run_one() {
  local sby=$1 task=$2 name dir log start verdict
  name=$(basename "$sby" .sby)${task:+_$task}
  dir=$out/$name
  log=$out/$name.log
  start=$(date +%s)
  timeout "$limit" sby -f -d "$dir" "$sby" $task >"$log" 2>&1
  local rc=$?
  verdict=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | sed 's/DONE (//')
  if [ $rc -eq 124 ]; then
    verdict="TIMEOUT after ${limit}s"
  elif [ -z "$verdict" ]; then
    verdict="NO RESULT (rc=$rc)"
  fi
  if [ $rc -eq 0 ] && [ "$verdict" = "PASS" ]; then
    passed=$((passed + 1))
    echo "PASS $name ($(($(date +%s) - start)) s)"
  else
    failed=$((failed + 1))
    echo "FAIL $name: $verdict, see $log"
  fi
}

shopt -s nullglob
files=("$root"/formal/*.sby)
if [ ${#files[@]} -eq 0 ]; then
  echo "no proofs found under formal/"
  echo "0 passed, 1 failed"
  exit 1
fi

for sby in "${files[@]}"; do
  tasks=$(tasks_of "$sby")
  if [ -z "$tasks" ]; then
    run_one "formal/$(basename "$sby")" ""
  else
    for task in $tasks; do
      run_one "formal/$(basename "$sby")" "$task"
    done
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
