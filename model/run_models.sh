#!/usr/bin/env bash
# Checks the resize handshake model in each of its runs. Each run sets some
# constants of model/resize.m; a run fails on any error or after five minutes.
# MODEL_RUNS picks runs by name, and MODEL_THREADS sets the checker's threads
# (0, the default, takes every core).
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD:-build}/model
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-0}
only=${MODEL_RUNS:-}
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

status=0
ran=0
for run in "${runs[@]}"; do
  read -r name end0 end1 txr rxr auto paths depth <<<"$run"
  [ -n "$only" ] && [[ " $only " != *" $name "* ]] && continue
  ran=$((ran + 1))
  model=$out/resize_$name.m
  sed -e "s/^  END0_TXNS   : [0-9]*;/  END0_TXNS   : $end0;/" \
      -e "s/^  END1_TXNS   : [0-9]*;/  END1_TXNS   : $end1;/" \
      -e "s/^  TX_RESET    : [0-9];/  TX_RESET    : $txr;/" \
      -e "s/^  RX_RESET    : [0-9];/  RX_RESET    : $rxr;/" \
      -e "s/^  AUTO        : [0-9];/  AUTO        : $auto;/" \
      -e "s/^  NUM_PATHS   : [0-9];/  NUM_PATHS   : $paths;/" \
      "$root/model/resize.m" > "$model"
  for constant in "END0_TXNS   : $end0;" "END1_TXNS   : $end1;" "TX_RESET    : $txr;" "RX_RESET    : $rxr;" \
                  "AUTO        : $auto;" "NUM_PATHS   : $paths;"; do
    grep -q "^  $constant" "$model" || { echo "$name: cannot set $constant"; exit 1; }
  done

  bound=()
  [ "$depth" -gt 0 ] && bound=(--bound "$depth")
  rumur --quiet --threads "$threads" "${bound[@]}" --output "$out/resize_$name.c" "$model" || { status=1; continue; }
  cc -O2 -mcx16 -o "$out/resize_$name" "$out/resize_$name.c" -lpthread || { status=1; continue; }

  TIMEFORMAT='%0R %0U'
  { time timeout "$limit" "$out/resize_$name" > "$out/resize_$name.log" 2>&1; } 2> "$out/resize_$name.time"
  rc=$?
  read -r seconds cpu < "$out/resize_$name.time"
  states=$(grep -Eo '[0-9]+ states' "$out/resize_$name.log" | tail -n 1)
  if [ $rc -eq 124 ]; then
    echo "FAILED $name: no result within $limit s"
    status=1
  elif [ $rc -ne 0 ] || ! grep -q "No error found" "$out/resize_$name.log"; then
    echo "FAILED $name: see $out/resize_$name.log"
    sed -n '/error trace/,/^$/p' "$out/resize_$name.log" | head -n 5
    status=1
  else
    echo "passed $name: ${states:-? states} in ${seconds} s (${cpu} s of CPU)${bound:+, depth $depth}"
  fi
done
[ "$ran" -gt 0 ] || { echo "no run named ${only}"; status=1; }
exit $status
