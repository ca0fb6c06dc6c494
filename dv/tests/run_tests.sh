#!/usr/bin/env bash
# Runs every line of a test list (name, seed, plusargs) on the simulator
# and prints one line per test and the closing count. Lines whose plusargs
# read another test's log (+TPUT_LOG=) run after all the others.
set -u
sim="$1"
list="$2"
known="$3"
logdir="$4"
jobs="${5:-2}"
limit="${SIM_TIME_LIMIT:-600}"

mkdir -p "$logdir"
rm -f "$logdir"/*.log

# one job per list line: log name, test, seed, plusargs
grep -v '^\s*#' "$list" | grep -v '^\s*$' | while read -r name seed args; do
  id="$name"
  case "$args" in
    *+CASE=*) id="case_$(basename "${args##*+CASE=}" .txt)" ;;
  esac
  echo "$logdir/$id.$seed $name $seed $args" | sed 's/ *$//'
done > "$logdir/jobs.txt"
grep -v -- '+TPUT_LOG=' "$logdir/jobs.txt" > "$logdir/jobs1.txt"
grep -- '+TPUT_LOG=' "$logdir/jobs.txt" > "$logdir/jobs2.txt"

run_phase() {
  xargs -r -P "$jobs" -L 1 bash -c '
    log="$0"; name="$1"; seed="$2"; shift 2
    timeout '"$limit"' '"$sim"' +TEST="$name" +SEED="$seed" +verilator+rand+reset+2 \
      +verilator+seed+"$seed" +verilator+error+limit+100000 "$@" > "$log.log" 2>&1
    echo "exit $?" >> "$log.log"
  ' < "$1"
}
run_phase "$logdir/jobs1.txt"
run_phase "$logdir/jobs2.txt"

pass=0
fail=0
known_fail=0
while read -r log name seed args; do
  id="$(basename "$log")"
  reason=""
  if [ -s "$known" ]; then
    reason=$(awk -v n="$name" -v i="$id" -v b="${id%.*}" \
      '$1 == n || $1 == i || $1 == b { $1 = ""; sub(/^ /, ""); print; exit }' "$known")
  fi
  # An assertion or model error fails the test even when the test itself
  # printed PASS, because Verilator goes on after a failed assertion.
  if grep -q "^PASS $name " "$log.log" && grep -q "^exit 0$" "$log.log" \
      && ! grep -q "%Error" "$log.log"; then
    pass=$((pass + 1))
    echo "PASS $id"
  else
    fail=$((fail + 1))
    why=$(grep -m1 -E "ERROR|%Error|exit [1-9]" "$log.log" | cut -c1-160)
    # coverage counts only passing runs, so a failed run's counters, named
    # in its log by dv/coverage/run_sim.sh, move aside
    cov=$(sed -n 's/^coverage file //p' "$log.log" | head -1)
    if [ -n "$cov" ]; then
      mkdir -p "$(dirname "$cov")/failed"
      mv -f "$cov" "$(dirname "$cov")/failed/" 2>/dev/null
    fi
    if [ -n "$reason" ]; then
      known_fail=$((known_fail + 1))
      echo "FAIL $id (known issue: $reason) $why"
    else
      echo "FAIL $id $why"
    fi
  fi
done < "$logdir/jobs.txt"

if [ "$known_fail" -gt 0 ]; then
  echo "$known_fail of the failures are known issues and do not fail the run"
fi
echo "$pass passed, $fail failed"
[ $((fail - known_fail)) -eq 0 ]
