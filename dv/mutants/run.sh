#!/usr/bin/env bash
# Run the mutants of mutants.tsv. These are deliberate test bugs: each one is
# applied to its own copy of the project under build/mutants/, never to rtl/.
# A mutant is killed when one of its tests fails (a check, an assertion or the
# cycle watchdog). A build error or a wall-clock time-out is not a kill.
# Usage: run.sh [unit or id ...]   (default: every row of the table)
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
known=dv/mutants/known_survivors.txt
out=build/mutants
# One job per core, but no more than one per 4 GB of memory, because each
# job compiles a whole simulator with two compilers at once.
cores=$(nproc)
memory_jobs=$(awk '/^MemTotal:/ {print int($2 / 4194304)}' /proc/meminfo)
[ "$memory_jobs" -ge 1 ] || memory_jobs=1
[ "$memory_jobs" -lt "$cores" ] && cores=$memory_jobs
jobs="${MUTANT_JOBS:-$cores}"
export MUTANT_OPT="${MUTANT_OPT:--O0}"
# Verilator's -j also sets how many files its C++ is grouped into, so every
# copy builds with the same count, or no group of one copy matches the
# compiler cache entries of another.
export MUTANT_BUILD_JOBS=8
# A top-level build can still take 5 GB when its changed line falls in the
# largest group, so only one such build per 6 GB of memory runs at a time.
top_slots=$(awk '/^MemTotal:/ {print int($2 / 6291456)}' /proc/meminfo)
[ "$top_slots" -ge 1 ] || top_slots=1
export TOP_BUILD_SLOTS="$top_slots"
# The copies differ in one line, so nearly all of their generated C++ is the
# same. They share one compiler cache when ccache is installed.
if command -v ccache > /dev/null; then
  # CCACHE_BASEDIR makes the copies' absolute paths relative, without which
  # no top-level compile of one copy hits another copy's cache entry.
  export OBJCACHE=ccache CCACHE_DIR="$PWD/$out/ccache" CCACHE_BASEDIR="$PWD/$out" CCACHE_NOHASHDIR=1 \
    CCACHE_MAXSIZE=20G CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi
mkdir -p "$out"
export MUTANT_OUT="$PWD/$out"
# Mutant builds compile the generated C++ at a lower level than the product
# build and without coverage counters, because most mutants die in their
# first test.
export MUTANT_MAKE_OPT="OPT_FAST=$MUTANT_OPT OPT_GLOBAL=$MUTANT_OPT SIM_COVERAGE=0 UNIT_COVERAGE=0"

# ROWS TO RUN
selected=" ${*:-} "
tail -n +2 "$table" | while IFS=$'\t' read -r id unit _; do
  if [ "$selected" = "  " ] || [[ "$selected" == *" $unit "* ]] || [[ "$selected" == *" $id "* ]]; then
    echo "$id"
  fi
done > "$out/ids.txt"
# rows that end in a proof take longest, so they start first
awk -F'\t' 'NR == FNR { want[$1] = 1; next } FNR > 1 && want[$1] { print ($8 ~ /proof/ ? 0 : 1), $1 }' \
  "$out/ids.txt" "$table" | sort -s -k1,1n | cut -d' ' -f2 > "$out/ids_sorted.txt"
mv "$out/ids_sorted.txt" "$out/ids.txt"

# The control copy is not mutated and runs every test of the selected rows,
# because a failure counts as a kill only where the product passes the test.
awk -F'\t' 'NR == FNR { want[$1] = 1; next } FNR > 1 && want[$1] { print $8 }' "$out/ids.txt" "$table" \
  | tr ';' '\n' | grep -v -e '^eqy' -e '^proof$' | sed 's/^top://' | tr ',' '\n' | awk '!seen[$0]++' \
  | awk '/^unit-/ { u = u (u == "" ? "" : ";") $0; next } { t = t (t == "" ? "top:" : ",") $0 }
         END { print u (u != "" && t != "" ? ";" : "") t }' > "$out/control_tests.txt"

# builds the top level of the copy in $1, in one of the TOP_BUILD_SLOTS
top_build() {
  local dir="$1" slot fd rc
  while :; do
    for slot in $(seq 1 "$TOP_BUILD_SLOTS"); do
      exec {fd}> "$MUTANT_OUT/top_build_$slot.lock"
      if flock -n "$fd"; then
        ( cd "$dir" && timeout 3600 make sim-build SIM_BUILD_JOBS=$MUTANT_BUILD_JOBS $MUTANT_MAKE_OPT \
            > build_top.log 2>&1 )
        rc=$?
        exec {fd}>&-
        return $rc
      fi
      exec {fd}>&-
    done
    sleep 5
  done
}
export -f top_build

# builds the unit bench $2 (unit-<name>) of the copy in $1
unit_build() {
  ( cd "$1" && timeout 3600 make "build/unit/${2#unit-}/tb" UNIT_BUILD_JOBS=$MUTANT_BUILD_JOBS $MUTANT_MAKE_OPT \
      > "build_$2.log" 2>&1 )
}
export -f unit_build

# runs the test $2 in the copy in $1: 0 when it passes, 124 on a wall-clock
# time-out, and 1 on a failed check, assertion or cycle watchdog
run_test() {
  local dir="$1" name="$2" rc
  case "$name" in
    unit-*)
      ( cd "$dir" && timeout 900 make -s "$name" UNIT_COVERAGE=0 > "run_$name.log" 2>&1 )
      rc=$?
      [ $rc -eq 124 ] && return 124
      [ $rc -eq 0 ] && grep -qx "unit ${name#unit-}: PASS" "$dir/run_$name.log"
      ;;
    *)
      ( cd "$dir" && timeout 900 build/sim/obj/mhn_tb_top +TEST="$name" +SEED=1 \
          +verilator+rand+reset+2 +verilator+seed+1 > "run_$name.log" 2>&1 )
      rc=$?
      [ $rc -eq 124 ] && return 124
      [ $rc -eq 0 ] && grep -q "^PASS " "$dir/run_$name.log" && ! grep -q "%Error" "$dir/run_$name.log"
      ;;
  esac
}
export -f run_test

# The control copy runs first and alone: its builds fill the compiler cache
# on every core, and its tests run side by side. The mutant copies then
# compile only the files that their one changed line touches.
run_control() {
  local out="$1" dir="$out/control" start t res=passed by=""
  start=$(date +%s)
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv Makefile "$dir/"
  tr ';' '\n' < "$out/control_tests.txt" > "$dir/groups.txt"
  if grep -q '^top:' "$dir/groups.txt"; then
    top_build "$dir" || res=build-error
  fi
  for t in $(grep '^unit-' "$dir/groups.txt"); do
    [ "$res" = passed ] || break
    unit_build "$dir" "$t" || res=build-error
  done
  if [ "$res" = passed ]; then
    { grep '^unit-' "$dir/groups.txt"; grep '^top:' "$dir/groups.txt" | sed 's/^top://' | tr ',' '\n'; } \
      > "$dir/tests.txt"
    # a test that fails on the product cannot tell a mutant apart, and
    # known_fail.txt names it
    xargs -r -P "$(nproc)" -I{} bash -c 'run_test "$1" "$2" \
      || grep -qE "^($2|$2\.1)( |$)" dv/tests/known_fail.txt || echo "$2" > "$1/failed_$2"' \
      _ "$dir" {} < "$dir/tests.txt"
    if ls "$dir"/failed_* > /dev/null 2>&1; then
      res=failed
      by=$(cat "$dir"/failed_* | tr '\n' ',' | sed 's/,$//')
    fi
  fi
  printf 'control\tnone\t%s\t%s\t%s\n' "$res" "$by" $(( $(date +%s) - start )) > "$dir/result"
  [ "$res" = passed ] && rm -rf "$dir/rtl" "$dir/dv" "$dir/build"
}


run_one() {
  local id="$1" table="$2" out="$3"
  local row unit kind file line old new tests dir n res by t name rc start
  start=$(date +%s)
  dir="$out/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv Makefile "$dir/"
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ unit kind file line old new tests <<< "$row"
  mkdir "$dir/gold"
  cp -r rtl "$dir/gold/"

  # the drawn statement, found by its text nearest its recorded line
  n=$(grep -nF -- "$old" "$dir/$file" 2>/dev/null | cut -d: -f1 | \
      awk -v l="$line" '{d = $1 - l; if (d < 0) d = -d; print d, $1}' | sort -n | head -1 | cut -d' ' -f2)
  if [ -z "$n" ] || ! OLD="$old" NEW="$new" N="$n" perl -i -pe \
      'if ($. == $ENV{N}) { my $o = quotemeta($ENV{OLD}); s/$o/$ENV{NEW}/ or die "no match\n"; }' "$dir/$file"; then
    printf '%s\t%s\tgone\t\t0\n' "$id" "$unit" > "$dir/result"
    return
  fi

  res=survived
  by=""
  IFS=';' read -ra groups <<< "$tests"
  for t in "${groups[@]}"; do
    if [[ "$t" == top:* ]]; then
      IFS=',' read -ra names <<< "${t#top:}"
      for name in "${names[@]}"; do
        # a test that fails on the product cannot tell a mutant apart
        if grep -qE "^($name|$name\.1)( |$)" dv/tests/known_fail.txt; then
          res="known-fail test $name"
          break
        fi
        if [ ! -x "$dir/build/sim/obj/mhn_tb_top" ]; then
          top_build "$dir" || { res=build-error; break; }
        fi
        run_test "$dir" "$name"
        rc=$?
        if [ $rc -eq 124 ]; then
          res=timeout
          break
        elif [ $rc -ne 0 ]; then
          res=killed
          by="$name"
          break
        fi
      done
    elif [ "$t" = proof ]; then
      # A mutant that only changes a register while its valid is low is
      # proved equivalent by the miter of dv/formal/<id>.proof.
      if timeout 3600 dv/formal/mutant_proof.py "$id" > "$dir/proof.log" 2>&1; then
        res=equivalent
      fi
      break
    elif [[ "$t" == eqy* ]]; then
      # A mutant no test can see is proved equivalent instead. The group
      # names the files that the mutated module instantiates.
      IFS=',' read -ra names <<< "${t#eqy}"
      names=("${names[@]/#:/}")
      if timeout 900 dv/mutants/equiv.sh "$dir" "$file" ${names[@]+"${names[@]}"} > "$dir/eqy.log" 2>&1; then
        res=equivalent
      fi
      break
    else
      unit_build "$dir" "$t" || { res=build-error; break; }
      run_test "$dir" "$t"
      rc=$?
      if [ $rc -eq 124 ]; then
        res=timeout
      elif [ $rc -ne 0 ]; then
        res=killed
        by="$t"
      fi
    fi
    [ "$res" = survived ] || break
  done
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$res" "$by" $(( $(date +%s) - start )) > "$dir/result"
  # keep the copy only where it explains a result other than a kill
  if [ "$res" = killed ] || [ "$res" = equivalent ]; then
    rm -rf "$dir/rtl" "$dir/dv" "$dir/build" "$dir/gold"
  fi
}
export -f run_one

start=$(date +%s)
run_control "$out"
cut -f1-5 "$out/control/result"
if [ "$(cut -f3 "$out/control/result")" = passed ]; then
  xargs -r -P "$jobs" -I{} bash -c 'run_one "$1" "$2" "$3"; cut -f1-5 "$3/$1/result"' _ {} "$table" "$out" \
    < "$out/ids.txt"
fi
sed -i '1i control' "$out/ids.txt"

# SUMMARY
killed=0
equivalent=0
survived=0
not_run=0
unexpected=0
results="$out/results.tsv"
printf 'id\tunit\tresult\tkilled by\tseconds\n' > "$results"
while read -r id; do
  if [ ! -s "$out/$id/result" ]; then
    printf '%s\t?\tno result\t\t\n' "$id" >> "$results"
    not_run=$((not_run + 1))
    unexpected=$((unexpected + 1))
    continue
  fi
  cat "$out/$id/result" >> "$results"
  res=$(cut -f3 "$out/$id/result")
  case "$id:$res" in
    control:passed) ;;
    control:*)
      unexpected=$((unexpected + 1))
      echo "the unmutated control copy fails ($res $(cut -f4 "$out/$id/result")), so no kill counts"
      ;;
    *:killed) killed=$((killed + 1)) ;;
    *:equivalent) equivalent=$((equivalent + 1)) ;;
    *:survived)
      survived=$((survived + 1))
      # Only a waived row excuses a survivor. A row recorded as equivalent
      # by proof does not, because its proof has just failed.
      if ! grep -qE "^$id waived:" "$known" 2>/dev/null; then
        unexpected=$((unexpected + 1))
        echo "survivor not waived in $known: $id"
      fi
      ;;
    *)
      not_run=$((not_run + 1))
      unexpected=$((unexpected + 1))
      echo "mutant not run ($res): $id"
      ;;
  esac
done < "$out/ids.txt"
echo "mutants: $killed killed, $equivalent equivalent, $survived survived, $not_run not run in $(( $(date +%s) - start )) s" \
  "with $jobs jobs (results in $results)"
[ "$unexpected" -eq 0 ]
