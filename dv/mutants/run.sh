#!/usr/bin/env bash
# Run the mutants of mutants.tsv. These are deliberate test bugs: each one is
# applied to a copy of the project under build/mutants/, never to rtl/.
# A mutant is killed when its test fails (a check, an assertion or the cycle
# watchdog). A build error or a wall-clock time-out is not a kill.
# Usage: run.sh [units...]   (default: every unit in the table)
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
out=build/mutants
mkdir -p "$out"
units=" ${*:-} "

killed=0; survived=0; broken=0
results="${RESULTS:-$out/results.tsv}"
: > "$results"
while IFS=$'\t' read -r id unit kind file line old new test; do
  [ "$id" = id ] && continue
  [ "$units" = "  " ] || [[ "$units" == *" $unit "* ]] || continue
  dir="$out/$id"
  rm -rf "$dir"; mkdir -p "$dir"
  cp -r rtl dv Makefile "$dir/"
  # find the drawn line by its text, near its recorded number
  n=$(grep -nF -- "$old" "$dir/$file" | cut -d: -f1 | \
      awk -v l="$line" '{d=$1-l; if (d<0) d=-d; print d, $1}' | sort -n | head -1 | cut -d' ' -f2)
  if [ -z "$n" ]; then
    echo -e "$id\t$unit\tgone" >> "$results"; broken=$((broken+1)); continue
  fi
  OLD="$old" NEW="$new" N="$n" perl -i -pe 'if ($. == $ENV{N}) { my $o = quotemeta($ENV{OLD}); s/$o/$ENV{NEW}/ or die "no match\n"; }' "$dir/$file" \
    || { echo -e "$id\t$unit\tgone" >> "$results"; broken=$((broken+1)); continue; }
  res=survived; by=""
  IFS=';' read -ra tests <<< "$test"
  for t in "${tests[@]}"; do
    if [[ "$t" == top:* ]]; then
      if [ ! -x "$dir/build/sim/obj/mhn_tb_top" ]; then
        ( cd "$dir" && timeout 1800 make sim-build SIM_DIR=build/sim > build.log 2>&1 ) \
          || { res=build-error; break; }
      fi
      IFS=',' read -ra names <<< "${t#top:}"
      for name in "${names[@]}"; do
        ( cd "$dir" && timeout 600 build/sim/obj/mhn_tb_top +TEST="$name" +SEED=1 \
            +verilator+rand+reset+2 +verilator+seed+1 > "run_$name.log" 2>&1 )
        rc=$?
        if [ $rc -eq 124 ]; then res=timeout; break
        elif ! { [ $rc -eq 0 ] && grep -q "^PASS " "$dir/run_$name.log"; }; then
          res=killed; by="$name"; break
        fi
      done
    else
      ( cd "$dir" && timeout 1800 make "build/unit/${t#unit-}/tb" > build.log 2>&1 ) \
        || { res=build-error; break; }
      ( cd "$dir" && timeout 900 make "$t" > "run_$t.log" 2>&1 )
      rc=$?
      if [ $rc -eq 124 ]; then res=timeout
      elif ! { [ $rc -eq 0 ] && grep -q "PASS$" "$dir/run_$t.log"; }; then res=killed; by="$t"; fi
    fi
    [ "$res" = survived ] || break
  done
  case $res in killed) killed=$((killed+1));; survived) survived=$((survived+1));; *) broken=$((broken+1));; esac
  echo -e "$id\t$unit\t$res\t$by" >> "$results"
  echo "$id $unit $res $by"
done < "$table"
echo "mutants: $killed killed, $survived survived, $broken not run"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
