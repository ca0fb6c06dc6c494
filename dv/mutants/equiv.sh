#!/usr/bin/env bash
# Prove a mutant copy's module equivalent to the product's with eqy.
# Usage: equiv.sh <mutant copy> <file of the mutated module> [files it instantiates ...]
# The copy holds the mutated rtl/ and the unmutated gold/rtl/.
set -euo pipefail
copy="$1"
shift
top=$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$1" | head -1)

# Unused nets are purged so that the final value of a loop index is not
# taken for a design signal.
design() {
  printf 'read_verilog -sv -I%s/rtl' "$1"
  shift
  printf ' %s' "$@"
  printf '\nprep -top %s\nmemory_map\nopt_clean -purge\n' "$top"
}

mkdir -p "$copy/eqy"
{
  echo '[gold]'
  design "$PWD/$copy/gold" "${@/#/$PWD/$copy/gold/}"
  echo
  echo '[gate]'
  design "$PWD/$copy" "${@/#/$PWD/$copy/}"
  echo
  printf '[strategy sat]\nuse sat\ndepth 1\n'
} > "$copy/eqy/equiv.eqy"
cd "$copy/eqy"
eqy -f equiv.eqy > equiv.log 2>&1 || { tail -5 equiv.log; exit 1; }
tail -1 equiv.log
