#!/usr/bin/env bash
# Draws new one-line mutants from the unit RTL and appends them to mutants.tsv.
# Usage: draw.sh COUNT SEED FILE...   Lines are drawn once with shuf; each gets the first operator of the
# fixed list that applies to it. Half of the rows come from control lines (if, case, state, valid,
# ready), half from the rest.
set -euo pipefail
count=$1
seed=$2
shift 2
table=$(dirname "$0")/mutants.tsv
[ -f "$table" ] || printf 'id\tfile\tline\tclass\toperator\told\tnew\ttest\n' > "$table"
next=$(($(tail -n +2 "$table" | cut -f1 | sort -n | tail -1) + 1))

# Operators, in order: name, sed pattern on the line, replacement. A <= only counts as a compare
# inside an open parenthesis, so that non-blocking assignments are left alone.
operators=(
  "eq_to_ne#==#!="
  "ne_to_eq#!=#=="
  "and_to_or#&&#||"
  "or_to_and#||#\\&\\&"
  "lt_to_le# < # <= "
  "le_to_lt#(\\([^)]*\\) <= #(\\1 < "
  "gt_to_ge# > # >= "
  "one_to_zero#1'b1#1'b0"
  "zero_to_one#1'b0#1'b1"
  "drop_not#(!#("
  "plus_to_minus# + # - "
  "minus_to_plus# - # + "
)

candidates=$(mktemp)
for file in "$@"; do
  # Only lines of logic: skip comments, declarations, ports and assertions.
  awk -v f="$file" '
    /ASSERTIONS/ { stop = 1 }
    !stop && !/^\s*\/\// && !/^\s*(input|output|logic|localparam|parameter|typedef|import)/ &&
      /(==|!=|&&|\|\||<|>|1.b[01]|\(!| \+ | - )/ { print f "\t" NR }
  ' "$file" >> "$candidates"
done

control=$(mktemp)
data=$(mktemp)
while IFS=$'\t' read -r file line; do
  text=$(sed -n "${line}p" "$file")
  if echo "$text" | grep -qE '\bif\b|\bcase\b|state|valid|ready|_en\b|busy'; then
    printf '%s\t%s\n' "$file" "$line" >> "$control"
  else
    printf '%s\t%s\n' "$file" "$line" >> "$data"
  fi
done < "$candidates"

random_source() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt < /dev/zero 2> /dev/null; }

# Walk each class in its shuffled order and keep the first lines that an operator applies to.
add_rows() {
  local list=$1 class=$2 want=$3 file line text mutated old new entry name pattern replacement
  while IFS=$'\t' read -r file line && [ "$want" -gt 0 ]; do
    [ -n "$file" ] || continue
    if grep -qP "^\d+\t$file\t$line\t" "$table"; then continue; fi
    text=$(sed -n "${line}p" "$file")
    for entry in "${operators[@]}"; do
      IFS='#' read -r name pattern replacement <<< "$entry"
      mutated=$(printf '%s\n' "$text" | sed "s#$pattern#$replacement#")
      if [ "$mutated" != "$text" ]; then
        old=$(printf '%s' "$text" | sed 's/^\s*//')
        new=$(printf '%s' "$mutated" | sed 's/^\s*//')
        printf '%d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$file" "$line" "$class" "$name" "$old" "$new" "TBD" >> "$table"
        next=$((next + 1))
        want=$((want - 1))
        break
      fi
    done
  done < <(shuf --random-source=<(random_source) "$list")
}

half=$(((count + 1) / 2))
add_rows "$control" control "$half"
add_rows "$data" data $((count - half))
rm -f "$candidates" "$control" "$data"
