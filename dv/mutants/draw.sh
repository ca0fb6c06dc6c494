#!/usr/bin/env bash
# Draw mutation sites: three lines per unit, alternately two in control logic
# and one in the datapath or the other way round (15 of each over the ten
# units), and one fault per line from a fixed operator list. Reset branches
# and lines already in the table are not drawn. Appends rows to mutants.tsv.
# Usage: draw.sh [seed] [unit:control|unit:data ...]  (a list draws one line each)
set -euo pipefail
cd "$(dirname "$0")/../.."

seed="${1:-mhn}"
shift || true
wanted=" ${*:-} "
table=dv/mutants/mutants.tsv
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

declare -A unit_files=(
  [ingress]="$(ls rtl/mhn_req_*.v | tr '\n' ' ')"
  [tracker]="$(ls rtl/mhn_tracker*.v | tr '\n' ' ')"
  [proto]="rtl/mhn_proto_engine.v"
  [stash]="rtl/mhn_stash_unit.v"
  [filter]="rtl/mhn_snoop_filter.v $(ls rtl/mhn_sf_*.v | tr '\n' ' ')"
  [snoop]="rtl/mhn_snoop_engine.v $(ls rtl/mhn_se_*.v | tr '\n' ' ')"
  [buffer]="rtl/mhn_data_buffer.v $(ls rtl/mhn_db_*.v | tr '\n' ' ')"
  [memif]="rtl/mhn_mem_if.v rtl/mhn_mi_read.v rtl/mhn_mi_write.v"
  [atomic]="rtl/mhn_atomic_alu.v"
  [regs]="$(ls rtl/mhn_err_*.v | tr '\n' ' ')"
)

# OPERATORS: pattern@replacement (sed -E, first match on the line)
ops=(
  '==@!='
  '!=@=='
  '&&@||'
  '\|\|@\&\&'
  ' < @ <= '
  ' >= @ > '
  " \+ 1'b1@ - 1'b1"
  "<= 1'b1;@<= 1'b0;"
  "<= 1'b0;@<= 1'b1;"
  '\(!@('
  ' & ~@ \& '
)

[ -f "$table" ] || printf 'id\tunit\tkind\tfile\tline\told\tnew\ttest\n' > "$table"
last=$(tail -n +2 "$table" | cut -f1 | tr -d 'M' | sed 's/^0*//' | sort -n | tail -1)
next=$(( ${last:-0} + 1 ))

rand() { openssl enc -aes-256-ctr -pass pass:"$seed-$1" -nosalt </dev/zero 2>/dev/null; }

ctl_first=1
for unit in ingress tracker proto stash filter snoop buffer memif atomic regs; do
  : > "$work/control"; : > "$work/data"
  for f in ${unit_files[$unit]}; do
    awk '/if \(!rst_n\)/ { reset = 1 } reset && /end else/ { reset = 0; next } !reset { print FNR ":" $0 }' "$f" \
      | grep -E "==|!=|&&|\|\|| < | >= |\+ 1'b1|<= 1'b[01];|\(!| & ~" \
      | grep -vE '^[0-9]+:\s*(//|input|output|wire|reg|localparam|parameter|`)' \
      | grep -vE 'rst_n' \
      | while IFS= read -r hit; do
          n=${hit%%:*}; text=${hit#*:}
          old_t=$(printf '%s' "$text" | sed -E 's/^\s+//')
          if cut -f4,6 "$table" | grep -qxF "$f"$'\t'"$old_t"; then continue; fi
          if echo "$text" | grep -qE '\b(if|case|else)\b|_valid|_ready|_state|_count|_reg <= 1'; then
            printf '%s\t%s\t%s\n' "$f" "$n" "$text" >> "$work/control"
          else
            printf '%s\t%s\t%s\n' "$f" "$n" "$text" >> "$work/data"
          fi
        done
  done
  if [ "$ctl_first" -eq 1 ]; then nc=2; nd=1; else nc=1; nd=2; fi
  ctl_first=$((1 - ctl_first))
  if [ "$wanted" != "  " ]; then
    nc=$(tr ' ' '\n' <<< "$wanted" | grep -cx "$unit:control" || true)
    nd=$(tr ' ' '\n' <<< "$wanted" | grep -cx "$unit:data" || true)
    [ $((nc + nd)) -gt 0 ] || continue
  fi
  [ "$(wc -l < "$work/data")" -ge "$nd" ] || { nc=$((nc + nd)); nd=0; }
  [ "$(wc -l < "$work/control")" -ge "$nc" ] || { nd=$((nd + nc)); nc=0; }
  picks=$( { shuf -n "$nc" --random-source=<(rand "$unit-c") "$work/control" | sed 's/^/control\t/';
             shuf -n "$nd" --random-source=<(rand "$unit-d") "$work/data" | sed 's/^/data\t/'; } )
  while IFS=$'\t' read -r kind f n text; do
    [ -n "$kind" ] || continue
    new=""
    for op in $(seq 0 $((${#ops[@]} - 1)) | shuf --random-source=<(rand "$unit-$n")); do
      pat=${ops[$op]%%@*}; rep=${ops[$op]#*@}
      cand=$(printf '%s' "$text" | sed -E "s/$pat/$rep/")
      if [ "$cand" != "$text" ]; then new=$cand; break; fi
    done
    [ -n "$new" ] || continue
    old_t=$(printf '%s' "$text" | sed -E 's/^\s+//')
    new_t=$(printf '%s' "$new" | sed -E 's/^\s+//')
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$kind" "$f" "$n" \
      "$old_t" "$new_t" "-" >> "$table"
    next=$((next + 1))
  done <<< "$picks"
done
echo "$table: $(( $(wc -l < "$table") - 1 )) rows"
