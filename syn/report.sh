#!/usr/bin/env bash
# Summary of a make synth run; fails when a report or a section is missing.
set -euo pipefail
dir="$1"
stat="$dir/reports/asap7/mhn_slice/base/synth_stat.txt"
for file in "$stat" "$dir/sta/worst_slack.rpt" "$dir/sta/worst_endpoints.rpt" "$dir/sta/worst_paths.rpt"; do
  [ -s "$file" ] || { echo "missing report: $file" >&2; exit 1; }
done

cells=$(grep -m1 -E '^ +[0-9]+ +[0-9.]+ +cells$|Number of cells' "$stat" | grep -oE '[0-9]+' | head -1 || true)
area=$(grep -m1 -E 'Chip area' "$stat" | grep -oE '[0-9]+(\.[0-9]+)?' | tail -1 || true)
macros=$(grep -cE '^ +fakeram' "$dir/results/asap7/mhn_slice/base/1_2_yosys.v" || true)
slack=$(grep -m1 -oE -- '-?[0-9]+(\.[0-9]+)?' "$dir/sta/worst_slack.rpt" || true)
[ -n "$cells" ] || { echo "no cell count in $stat" >&2; exit 1; }
[ -n "$area" ] || { echo "no chip area in $stat" >&2; exit 1; }
[ -n "$slack" ] || { echo "no worst slack" >&2; exit 1; }

echo "cells            $cells"
echo "area (um^2)      $area"
echo "macros           $macros"
echo "worst slack (ps) $slack"
echo "ten worst endpoints:"
grep -E '^\S+ +-?[0-9.]+ +-?[0-9.]+ +-?[0-9.]+ +\((MET|VIOLATED)\)' "$dir/sta/worst_endpoints.rpt" | head -10 \
  || { echo "no endpoint rows in worst_endpoints.rpt" >&2; exit 1; }
