#!/usr/bin/env bash
# Checks the resize handshake model in each of its runs. Each run sets some
# constants of model/resize.m; a run fails on any error or after five minutes.
# MODEL_RUNS picks runs by name, and MODEL_THREADS sets the checker's threads
# (0, the default, takes every core). MODEL_FAULTS names planted faults (or
# "all") to check instead: each must make every run listed for it fail on
# the expected error.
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

# name, software commits of end 0 (0 for no limit), transactions of end 1,
# transmit reset, receive reset, path failures, paths, search depth (0 is all)
runs=(
  "one_direction 0 0 0 0 0 2 0"
  "transmit_reset 0 0 1 0 0 2 0"
  "receive_reset 0 0 0 1 0 2 0"
  "two_ends 0 9 0 0 0 2 24"
  "auto 0 0 0 0 1 2 0"
  "auto_transmit_reset 3 0 1 0 1 2 0"
  "auto_receive_reset 3 0 0 1 1 2 0"
  "auto_three_paths 0 0 0 0 1 3 0"
)

# Planted faults: name, the constant as the fault sets it, the error that
# must stop each run, and the runs
fault_table=(
  "give_up|RSP_TIMEOUT : TIMEOUT;|responder does not know the switch frame|one_direction"
  "hold_off|HOLD        : TIMEOUT;|answer taken from another transaction|transmit_reset"
  "two_numbers|TXN_MOD     : 2;|answer taken from another transaction|one_direction"
  "old_numbers|TAKEOVER    : 0;|answer taken from another transaction|auto_three_paths auto"
  "no_echo|ECHO_CHECK  : 0;|answer taken that was judged for another target|auto"
  "timer_restart|KEEP_TIMER  : 0;|responder does not know the switch frame|auto"
)

load_now() { cut -d ' ' -f 1 /proc/loadavg; }

# Writes the model of one run, with the fault's constant if one is given
make_model() {
  local model=$1 end0=$2 end1=$3 txr=$4 rxr=$5 auto=$6 paths=$7 fault=${8:-}
  local edits=(
    -e "s/^  END0_TXNS   : [0-9]*;/  END0_TXNS   : $end0;/"
    -e "s/^  END1_TXNS   : [0-9]*;/  END1_TXNS   : $end1;/"
    -e "s/^  TX_RESET    : [0-9];/  TX_RESET    : $txr;/"
    -e "s/^  RX_RESET    : [0-9];/  RX_RESET    : $rxr;/"
    -e "s/^  AUTO        : [0-9];/  AUTO        : $auto;/"
    -e "s/^  NUM_PATHS   : [0-9];/  NUM_PATHS   : $paths;/"
  )
  local constants=("END0_TXNS   : $end0;" "END1_TXNS   : $end1;" "TX_RESET    : $txr;"
                   "RX_RESET    : $rxr;" "AUTO        : $auto;" "NUM_PATHS   : $paths;")
  if [ -n "$fault" ]; then
    edits+=(-e "s/^  ${fault%%:*}: [^-]*;/  $fault/")
    constants+=("$fault")
  fi
  sed "${edits[@]}" "$root/model/resize.m" > "$model"
  for constant in "${constants[@]}"; do
    grep -qF "  $constant" "$model" || { echo "cannot set $constant"; return 1; }
  done
}

# Builds and runs one checker; sets rc, seconds, cpu and states
check() {
  local name=$1 depth=$2 model=$out/resize_$1.m
  local bound=()
  [ "$depth" -gt 0 ] && bound=(--bound "$depth")
  rc=1 seconds=0 cpu=0 states=""
  rumur --quiet --threads "$threads" "${bound[@]}" --output "$out/resize_$name.c" "$model" || return 1
  cc -O2 -mcx16 -o "$out/resize_$name" "$out/resize_$name.c" -lpthread || return 1

  TIMEFORMAT='%R %U %S'
  { time timeout "$limit" "$out/resize_$name" > "$out/resize_$name.log" 2>&1; } 2> "$out/resize_$name.time"
  rc=$?
  local user sys
  read -r seconds user sys < "$out/resize_$name.time"
  seconds=${seconds%.*}
  cpu=$(awk -v u="$user" -v s="$sys" 'BEGIN { printf "%d", u + s }')
  states=$(grep -Eo '[0-9]+ states' "$out/resize_$name.log" | tail -n 1)
}

find_run() {
  local run
  for run in "${runs[@]}"; do
    [ "${run%% *}" = "$1" ] && { echo "$run"; return 0; }
  done
  return 1
}

status=0
ran=0

if [ -n "$faults" ]; then
  for entry in "${fault_table[@]}"; do
    IFS='|' read -r fault constant expected fault_runs <<<"$entry"
    [ "$faults" != all ] && [[ " $faults " != *" $fault "* ]] && continue
    for run_name in $fault_runs; do
      ran=$((ran + 1))
      read -r _ end0 end1 txr rxr auto paths depth <<<"$(find_run "$run_name")"
      name=${fault}_$run_name
      load=$(load_now)
      make_model "$out/resize_$name.m" "$end0" "$end1" "$txr" "$rxr" "$auto" "$paths" "$constant" &&
        check "$name" "$depth" || { echo "FAILED fault $fault in $run_name: cannot build"; status=1; continue; }
      if [ $rc -eq 124 ]; then
        echo "FAILED fault $fault in $run_name: not found within $limit s (${states:-? states})"
        status=1
      elif grep -qF "$expected" "$out/resize_$name.log"; then
        echo "found fault $fault in $run_name: \"$expected\" after ${states:-? states}" \
             "in $seconds s ($cpu s of CPU, $threads threads, load $load)"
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
  read -r name end0 end1 txr rxr auto paths depth <<<"$run"
  [ -n "$only" ] && [[ " $only " != *" $name "* ]] && continue
  ran=$((ran + 1))
  load=$(load_now)
  make_model "$out/resize_$name.m" "$end0" "$end1" "$txr" "$rxr" "$auto" "$paths" &&
    check "$name" "$depth" || { echo "FAILED $name: cannot build"; status=1; continue; }
  if [ $rc -eq 124 ]; then
    echo "FAILED $name: no result within $limit s (${states:-? states})"
    status=1
  elif [ $rc -ne 0 ] || ! grep -q "No error found" "$out/resize_$name.log"; then
    echo "FAILED $name: see $out/resize_$name.log"
    grep -m 1 -iE "error|failed|not hit|not covered" "$out/resize_$name.log"
    status=1
  else
    depth_note=""
    [ "$depth" -gt 0 ] && depth_note=", depth $depth"
    echo "passed $name: ${states:-? states} in $seconds s ($cpu s of CPU, $threads threads," \
         "load $load)$depth_note"
  fi
done
[ "$ran" -gt 0 ] || { echo "no run named ${only}"; status=1; }
exit $status
