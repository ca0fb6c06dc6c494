#!/usr/bin/env bash
# Summary of make pnr; fails on a missing report or section, an unparsed line or a layout miss.
set -euo pipefail

fail() {
  echo "$1" >&2
  exit 2
}

[ "$#" -gt 0 ] || fail "no unit directory given"
miss=0
printf '%-18s %7s %7s %5s %9s %9s %9s %9s %7s %10s %7s %7s\n' unit nets routed drc \
  "setup WC" "hold WC" "setup BC" "hold BC" cells "area um^2" "flow s" "peak MB"
for dir in "$@"; do
  unit=$(basename "$dir")
  corners="$dir/reports/asap7/$unit/base/7_corners.rpt"
  route_log="$dir/logs/asap7/$unit/base/5_2_route.log"
  for file in "$corners" "$route_log"; do
    [ -s "$file" ] || fail "missing report: $file"
  done

  # Every line of the corner report must be one of the known keys.
  declare -A value=()
  while read -r key rest; do
    case "$key" in
      signal_nets|routed_nets|cells|area_um2)
        [[ "$rest" =~ ^[0-9]+(\.[0-9]+)?$ ]] || fail "unparsed line in $corners: $key $rest"
        value[$key]=$rest ;;
      setup_ps|hold_ps)
        [[ "$rest" =~ ^(WC|BC)\ (-?[0-9]+(\.[0-9]+)?)$ ]] || fail "unparsed line in $corners: $key $rest"
        value[$key.${BASH_REMATCH[1]}]=${BASH_REMATCH[2]} ;;
      *) fail "unparsed line in $corners: $key $rest" ;;
    esac
  done < "$corners"
  for key in signal_nets routed_nets cells area_um2 setup_ps.WC hold_ps.WC setup_ps.BC hold_ps.BC; do
    [ -n "${value[$key]:-}" ] || fail "no $key in $corners"
  done

  # The router prints its violation count after every pass; the last one stands.
  drc=$(grep -E 'Number of violations = [0-9]+' "$route_log" | tail -n 1 | grep -oE '[0-9]+\.?$' | tr -d . || true)
  [ -n "$drc" ] || fail "no violation count in $route_log"

  # Each flow step logs "Elapsed time: [h:]m:s.ss ... Peak memory: NKB."
  usage=$(cat "$dir"/logs/asap7/"$unit"/base/[1-6]_*.log | awk '
    /^Elapsed time:/ {
      if (!match($0, /Elapsed time: [0-9:.]+/) || !match($0, /Peak memory: [0-9]+KB/)) { bad = 1; exit }
      split(substr($3, 1, index($3, "[") - 1), part, ":")
      seconds = 0
      for (i = 1; i in part; i++) seconds = seconds * 60 + part[i]
      total += seconds
      peak_text = $0; sub(/.*Peak memory: /, "", peak_text); sub(/KB.*/, "", peak_text)
      if (peak_text + 0 > peak) peak = peak_text + 0
      steps++
    }
    END { if (bad || steps == 0) print "bad"; else printf "%d %d\n", total, peak / 1024 }')
  [[ "$usage" =~ ^[0-9]+\ [0-9]+$ ]] || fail "unparsed step time or memory in $dir/logs"

  printf '%-18s %7s %7s %5s %9s %9s %9s %9s %7s %10s %7s %7s\n' "$unit" "${value[signal_nets]}" \
    "${value[routed_nets]}" "$drc" "${value[setup_ps.WC]}" "${value[hold_ps.WC]}" \
    "${value[setup_ps.BC]}" "${value[hold_ps.BC]}" "${value[cells]}" "${value[area_um2]}" $usage

  if [ "${value[routed_nets]}" != "${value[signal_nets]}" ]; then
    echo "  miss: $unit has unrouted nets"; miss=1
  fi
  if [ "$drc" -ne 0 ]; then
    echo "  miss: $unit has $drc router DRC violations"; miss=1
  fi
  for key in setup_ps.WC hold_ps.WC setup_ps.BC hold_ps.BC; do
    if [[ "${value[$key]}" == -* ]]; then
      echo "  miss: $unit has negative ${key%_ps*} slack at ${key#*.}"; miss=1
    fi
  done
  unset value
done
exit $miss
