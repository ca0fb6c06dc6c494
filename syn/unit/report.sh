#!/usr/bin/env bash
# Summary of a make synth-unit run; fails when a report or a section is missing.
set -euo pipefail
dir="$1"
for file in "$dir/stat.txt" "$dir/worst_slack.rpt" "$dir/tns.rpt" "$dir/worst_endpoints.rpt" "$dir/worst_summary.rpt" "$dir/worst_paths.rpt"; do
  [ -s "$file" ] || { echo "missing report: $file" >&2; exit 1; }
done

cells=$(grep -m1 -E '^ +[0-9]+ +[0-9.E+-]* *cells$|Number of cells' "$dir/stat.txt" | grep -oE '[0-9]+' | head -1 || true)
area=$(grep -m1 -E 'Chip area' "$dir/stat.txt" | grep -oE '[0-9]+(\.[0-9]+)?' | tail -1 || true)
slack=$(grep -m1 -oE -- '-?[0-9]+(\.[0-9]+)?' "$dir/worst_slack.rpt" || true)
tns=$(grep -m1 -oE -- '-?[0-9]+(\.[0-9]+)?' "$dir/tns.rpt" || true)
[ -n "$cells" ] || { echo "no cell count in $dir/stat.txt" >&2; exit 1; }
[ -n "$area" ] || { echo "no chip area in $dir/stat.txt" >&2; exit 1; }
[ -n "$slack" ] || { echo "no worst slack" >&2; exit 1; }
[ -n "$tns" ] || { echo "no total negative slack" >&2; exit 1; }

echo "cells            $cells"
echo "area (um^2)      $area"
echo "worst slack (ps) $slack"
echo "total neg. (ps)  $tns"
# Summary rows are "start (kind) end (kind) slack".
rows=$(awk 'NF >= 5 && $2 ~ /^\(/ && $4 ~ /^\(/ && $NF ~ /^-?[0-9]+(\.[0-9]+)?$/ {
  printf "%9s  %s -> %s\n", $NF, $1, $3 }' "$dir/worst_summary.rpt")
[ -n "$rows" ] || { echo "no path rows in worst_summary.rpt" >&2; exit 1; }
echo "worst paths (slack in ps, start -> end):"
printf '%s\n' "$rows"
