#!/usr/bin/env bash
# Summary of a make synth run; fails when a report or a section is missing.
set -euo pipefail
dir="$1"
stat="$dir/reports/asap7/mhn_slice/base/synth_stat.txt"
netlist="$dir/results/asap7/mhn_slice/base/1_2_yosys.v"
sta="$dir/sta"
for file in "$stat" "$netlist" "$sta/worst_slack.rpt" "$sta/tns.rpt" "$sta/endpoints.rpt" \
  "$sta/worst_endpoints.rpt" "$sta/worst_summary.rpt" "$sta/worst_paths.rpt"; do
  [ -s "$file" ] || { echo "missing report: $file" >&2; exit 1; }
done

fail() {
  echo "$1" >&2
  exit 1
}

# CELLS, AREA AND MACROS
# With the hierarchy kept, each module section counts only its own cells, so
# the totals are read from the design hierarchy section. A flat run has one
# module section and no hierarchy section.
if grep -q '^=== design hierarchy ===' "$stat"; then
  totals=$(sed -n '/^=== design hierarchy ===/,$p' "$stat")
else
  totals=$(cat "$stat")
fi
cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {print $1; exit}' <<< "$totals")
area=$(grep -m1 -E 'Chip area for (top )?module' <<< "$totals" | grep -oE '[0-9]+(\.[0-9]+)?$' || true)
[ -n "$cells" ] || fail "no cell count in $stat"
[ -n "$area" ] || fail "no chip area in $stat"
macros=$(awk '$NF ~ /^fake(ram|regfile)/ && $1 ~ /^[0-9]+$/ {count += $1} END {print count + 0}' <<< "$totals")
macro_kinds=$(awk '$NF ~ /^fake(ram|regfile)/ && $1 ~ /^[0-9]+$/ {printf "%s%s x%s", sep, $NF, $1; sep = ", "}' <<< "$totals")
[ "$macros" -gt 0 ] || fail "no RAM macros in $stat"

# TIMING
slack=$(grep -m1 -E '^worst slack max' "$sta/worst_slack.rpt" | grep -oE -- '-?[0-9]+(\.[0-9]+)?$' || true)
tns=$(grep -m1 -E '^tns max' "$sta/tns.rpt" | grep -oE -- '-?[0-9]+(\.[0-9]+)?$' || true)
endpoints=$(awk '$1 == "endpoints" {print $2}' "$sta/endpoints.rpt")
failing=$(awk '$1 == "failing" {print $2}' "$sta/endpoints.rpt")
[ -n "$slack" ] || fail "no worst slack in $sta/worst_slack.rpt"
[ -n "$tns" ] || fail "no total negative slack in $sta/tns.rpt"
[ -n "$endpoints" ] && [ -n "$failing" ] || fail "no endpoint counts in $sta/endpoints.rpt"

# Path rows are "start (kind) end (kind) slack"; the unit is the first
# instance name of a pin, and a port belongs to the top.
paths=$(awk '
  function unit(pin, name) {
    name = pin
    gsub(/\\/, "", name)
    if (name !~ /[.\/]/ || name ~ /^[^.]*\/[^\/]*$/ && name !~ /\./) return "top"
    sub(/[.\/].*/, "", name)
    return name
  }
  NF >= 5 && $NF ~ /^-?[0-9]+(\.[0-9]+)?$/ && $2 ~ /^\(/ && $4 ~ /^\(/ {
    printf "%-10s %-10s %9s  %s -> %s\n", unit($1), unit($3), $NF, $1, $3
  }' "$sta/worst_summary.rpt")
[ -n "$paths" ] || fail "no path rows in $sta/worst_summary.rpt"
rows=$(printf '%s\n' "$paths" | wc -l)
[ "$rows" -eq 10 ] || [ "$rows" -eq "$endpoints" ] || fail "$rows path rows in $sta/worst_summary.rpt, expected 10"

echo "cells                $cells"
echo "area (um^2)          $area"
echo "macros               $macros ($macro_kinds)"
echo "worst slack (ps)     $slack"
echo "total neg. slack     $tns"
echo "failing endpoints    $failing of $endpoints"
echo "ten worst paths (start unit, end unit, slack in ps, start -> end):"
printf '%s\n' "$paths"
