#!/usr/bin/env bash
# Ranks units by generic cells from their make synth-count directories.
set -euo pipefail
rows=""
for dir in "$@"; do
  unit=$(basename "$dir")
  stat="$dir/stat.txt"
  [ -s "$stat" ] || { echo "missing report: $stat" >&2; exit 1; }
  [ "$(grep -c '^=== ' "$stat")" -eq 1 ] || { echo "not one flat module in $stat" >&2; exit 1; }
  cells=$(awk '$2 == "cells" && $1 ~ /^[0-9]+$/ { print $1; exit }' "$stat")
  [ -n "$cells" ] || { echo "no cell count in $stat" >&2; exit 1; }
  # Every generic flop type has DFF in its name, for example $_SDFFE_PN0P_.
  flops=$(awk '$2 ~ /^\$_.*DFF.*_$/ { sum += $1 } END { print sum + 0 }' "$stat")
  latches=$(awk '$2 ~ /^\$_.*(DLATCH|SR_).*_$/ { sum += $1 } END { print sum + 0 }' "$stat")
  [ "$latches" -eq 0 ] || { echo "$unit has $latches latches" >&2; exit 1; }
  macros=$(awk '$2 ~ /^fake/ { sum += $1 } END { print sum + 0 }' "$stat")
  rows+="$cells $flops $macros $unit"$'\n'
done
printf '%-22s %10s %8s %7s\n' unit cells flops macros
printf '%s' "$rows" | sort -k1,1nr | awk '{ printf "%-22s %10s %8s %7s\n", $4, $1, $2, $3 }'
