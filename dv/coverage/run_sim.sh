#!/usr/bin/env bash
# Runs the top-level simulator with its coverage file named after the test,
# seed and case, so that parallel tests never write the same file.
set -u
name=sim
for arg in "$@"; do
  case "$arg" in
    +TEST=*) name="${arg#+TEST=}" ;;
    +SEED=*) seed="${arg#+SEED=}" ;;
    +CASE=*) case_name="$(basename "${arg#+CASE=}" .txt)" ;;
  esac
done
name="$name.${seed:-0}${case_name:+.$case_name}"
mkdir -p "$SIM_COV_OUT"
echo "coverage file $SIM_COV_OUT/$name.dat"
exec "$SIM_BIN" "$@" +verilator+coverage+file+"$SIM_COV_OUT/$name.dat"
