#!/usr/bin/env bash
# Checks the resize handshake model in each of its runs. Each run sets some
# constants of model/resize.m; a run fails on any error or after five minutes.
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD:-build}/model
limit=${MODEL_TIME_LIMIT:-300}
mkdir -p "$out"

command -v rumur >/dev/null || { echo "rumur is not installed (apt-get install rumur)"; exit 1; }
command -v cc >/dev/null || { echo "no C compiler"; exit 1; }

# name, transactions of end 1, transmit reset, receive reset, search depth (0 is all)
runs=(
  "one_direction 0 0 0 0"
  "transmit_reset 0 1 0 0"
  "receive_reset 0 0 1 0"
  "two_ends 9 0 0 24"
)

status=0
for run in "${runs[@]}"; do
  read -r name end1 txr rxr depth <<<"$run"
  model=$out/resize_$name.m
  sed -e "s/^  END1_TXNS   : [0-9]*;/  END1_TXNS   : $end1;/" \
      -e "s/^  TX_RESET    : [0-9];/  TX_RESET    : $txr;/" \
      -e "s/^  RX_RESET    : [0-9];/  RX_RESET    : $rxr;/" \
      "$root/model/resize.m" > "$model"
  for constant in "END1_TXNS   : $end1;" "TX_RESET    : $txr;" "RX_RESET    : $rxr;"; do
    grep -q "^  $constant" "$model" || { echo "$name: cannot set $constant"; exit 1; }
  done

  bound=()
  [ "$depth" -gt 0 ] && bound=(--bound "$depth")
  rumur --quiet "${bound[@]}" --output "$out/resize_$name.c" "$model" || { status=1; continue; }
  cc -O2 -mcx16 -o "$out/resize_$name" "$out/resize_$name.c" -lpthread || { status=1; continue; }

  start=$(date +%s)
  timeout "$limit" "$out/resize_$name" > "$out/resize_$name.log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(grep -Eo '[0-9]+ states' "$out/resize_$name.log" | tail -n 1)
  if [ $rc -eq 124 ]; then
    echo "FAILED $name: no result within $limit s"
    status=1
  elif [ $rc -ne 0 ] || ! grep -q "No error found" "$out/resize_$name.log"; then
    echo "FAILED $name: see $out/resize_$name.log"
    sed -n '/error trace/,/^$/p' "$out/resize_$name.log" | head -n 5
    status=1
  else
    echo "passed $name: ${states:-? states} in ${seconds} s${bound:+, depth $depth}"
  fi
done
exit $status
