#!/usr/bin/env bash
# Checks the resize handshake model in each of its runs. Each run sets some
# constants of model/resize.m; a run fails on any error or after five minutes.
# MODEL_RUNS picks runs by name, and MODEL_THREADS sets the checker's threads
# (0, the default, takes every core). MODEL_FAULTS names planted faults (or
# "all") to check instead: each must stop every run listed for it on the
# expected error.
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD:-build}/model
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-0}
only=${MODEL_RUNS:-}
faults=${MODEL_FAULTS:-}
mkdir -p "$out"

command -v rumur >/dev/null || { echo "rumur is not installed (apt-get install rumur)"; exit 1; }
command -v cc >/dev/null || { echo "no C compiler"; exit 1; }

# Runs: name, then the constants that differ from model/resize.m and the
# search depth (depth=0, the default, explores every state)
runs=(
  "one_direction AUTO=0 END1_TXNS=0 TX_RESET=0 RX_RESET=0"
  "transmit_reset AUTO=0 END1_TXNS=0 RX_RESET=0"
  "receive_reset AUTO=0 END1_TXNS=0 TX_RESET=0"
  "two_ends AUTO=0 END0_TXNS=1 END1_TXNS=1 TX_RESET=0 RX_RESET=0"
  "auto END1_TXNS=0 TX_RESET=0 RX_RESET=0"
  "auto_transmit_reset END0_TXNS=0 END1_TXNS=0 RX_RESET=0"
  "auto_receive_reset END0_TXNS=0 END1_TXNS=0 TX_RESET=0"
  "auto_three_paths NUM_PATHS=3 END1_TXNS=0 TX_RESET=0 RX_RESET=0 BOUNDS=0"
  "auto_refused REFUSALS=1 END1_TXNS=0 TX_RESET=0 RX_RESET=0"
)

# Planted faults: name, the constant that the fault sets, the error that must
# stop each run, and the runs
faults_table=(
  "give_up|RSP_TIMEOUT=TIMEOUT|responder does not know the switch frame|one_direction"
  "hold_off|HOLD=TIMEOUT|answer taken from another transaction|transmit_reset"
  "two_numbers|TXN_MOD=2|answer taken from another transaction|one_direction"
  "old_numbers|TAKEOVER=0|answer taken from another transaction|auto_three_paths auto"
  "no_echo|ECHO_CHECK=0|answer taken that was judged for another target|auto"
  "timer_restart|KEEP_TIMER=0|responder does not know the switch frame|auto"
)

# Writes the model of a run with its constants; sets depth
make_model() {
  local model=$1 setting name value edits=()
  shift
  depth=0
  for setting in "$@"; do
    name=${setting%%=*}
    value=${setting#*=}
    if [ "$name" = depth ]; then
      depth=$value
    else
      edits+=(-e "s/^  $name\( *\): [^;]*;.*/  $name\1: $value;/")
    fi
  done
  sed "${edits[@]}" "$root/model/resize.m" > "$model"
  for setting in "$@"; do
    name=${setting%%=*}
    [ "$name" = depth ] && continue
    grep -Eq "^  $name *: ${setting#*=};$" "$model" || { echo "cannot set $setting"; return 1; }
  done
}

# Builds and runs one checker; sets rc, seconds, cpu and states
check() {
  local name=$1 user sys bound=()
  [ "$depth" -gt 0 ] && bound=(--bound "$depth")
  rc=1 seconds=0 cpu=0 states=""
  rumur --quiet --threads "$threads" "${bound[@]}" --output "$out/resize_$name.c" \
    "$out/resize_$name.m" || return 1
  cc -O2 -mcx16 -o "$out/resize_$name" "$out/resize_$name.c" -lpthread || return 1

  load=$(cut -d ' ' -f 1 /proc/loadavg)
  TIMEFORMAT='%R %U %S'
  { time timeout "$limit" "$out/resize_$name" > "$out/resize_$name.log" 2>&1; } 2> "$out/resize_$name.time"
  rc=$?
  read -r seconds user sys < "$out/resize_$name.time"
  seconds=${seconds%.*}
  cpu=$(awk -v u="$user" -v s="$sys" 'BEGIN { printf "%d", u + s }')
  states=$(grep -Eo '[0-9]+ states(,| explored)' "$out/resize_$name.log" | tail -n 1 | grep -Eo '^[0-9]+ states')
}

settings_of() {
  local run
  for run in "${runs[@]}"; do
    [ "${run%% *}" = "$1" ] && { echo "${run#* }"; return 0; }
  done
  return 1
}

timing() {
  echo "in $seconds s ($cpu s of CPU, $threads threads, load $load at the start)"
}

status=0
ran=0

if [ -n "$faults" ]; then
  for entry in "${faults_table[@]}"; do
    IFS='|' read -r fault constant expected fault_runs <<<"$entry"
    [ "$faults" != all ] && [[ " $faults " != *" $fault "* ]] && continue
    for run_name in $fault_runs; do
      ran=$((ran + 1))
      name=${fault}_$run_name
      read -r -a settings <<<"$(settings_of "$run_name")"
      if ! make_model "$out/resize_$name.m" "${settings[@]}" "$constant" || ! check "$name"; then
        echo "FAILED fault $fault in $run_name: cannot build"
        status=1
      elif [ $rc -eq 124 ]; then
        echo "FAILED fault $fault in $run_name: not found within $limit s (${states:-? states})"
        status=1
      elif grep -qF "$expected" "$out/resize_$name.log"; then
        echo "found fault $fault in $run_name: \"$expected\" after ${states:-? states} $(timing)"
      else
        echo "FAILED fault $fault in $run_name: no \"$expected\", see $out/resize_$name.log"
        status=1
      fi
    done
  done
  [ "$ran" -gt 0 ] || { echo "no fault named ${faults}"; status=1; }
  exit $status
fi

for run in "${runs[@]}"; do
  name=${run%% *}
  [ -n "$only" ] && [[ " $only " != *" $name "* ]] && continue
  ran=$((ran + 1))
  read -r -a settings <<<"${run#* }"
  if ! make_model "$out/resize_$name.m" "${settings[@]}" || ! check "$name"; then
    echo "FAILED $name: cannot build"
    status=1
  elif [ $rc -eq 124 ]; then
    echo "FAILED $name: no result within $limit s (${states:-? states})"
    status=1
  elif [ $rc -ne 0 ] || ! grep -q "No error found" "$out/resize_$name.log"; then
    echo "FAILED $name: see $out/resize_$name.log"
    grep -m 1 -E "Assertion failed|not hit|[Ee]rror" "$out/resize_$name.log"
    status=1
  else
    depth_note=""
    [ "$depth" -gt 0 ] && depth_note=", depth $depth"
    echo "passed $name: ${states:-? states} $(timing)$depth_note"
  fi
done
[ "$ran" -gt 0 ] || { echo "no run named ${only}"; status=1; }
exit $status
